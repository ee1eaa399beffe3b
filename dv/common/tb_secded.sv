// SECDED testbench

module tb_secded;

  localparam int NUM_UNITS = 4;
  localparam int MAX_CYCLES = 10000;

  logic                 clk;
  logic [NUM_UNITS-1:0] done;
  int                   checks [NUM_UNITS];
  int                   errors [NUM_UNITS];
  int                   cycles;

  initial clk = 1'b0;
  always #50 clk = ~clk;

  // Data lanes, links, free-list entries and descriptor words
  tb_secded_harness #(
      .DATA_W(64),
      .WORDS (40)
  ) u_lane (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_secded_harness #(
      .DATA_W(14),
      .WORDS (200)
  ) u_link (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_secded_harness #(
      .DATA_W(16),
      .WORDS (200)
  ) u_entry (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_secded_harness #(
      .DATA_W(52),
      .WORDS (40)
  ) u_descriptor (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  // Stop a run that does not finish
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("TEST FAILED watchdog after %0d clocks", cycles);
      $fatal(1, "watchdog");
    end
  end

  // Sum the results
  initial begin
    int total_checks;
    int total_errors;
    cycles = 0;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      total_checks += checks[unit];
      total_errors += errors[unit];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED checks=%0d", total_checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", total_errors, total_checks);
    end
    $finish;
  end

endmodule
