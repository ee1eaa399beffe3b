// FIFO testbench

module tb_fifo;

  localparam int NUM_UNITS = 6;
  localparam int MAX_CYCLES = 200000;

  logic                 clk;
  logic [NUM_UNITS-1:0] done;
  int                   checks [NUM_UNITS];
  int                   errors [NUM_UNITS];
  int                   cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Flop FIFOs of several depths, and RAM-backed ones
  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_flop_4 (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_fifo_harness #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_flop_5 (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_fifo_harness #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_flop_1 (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_fifo_harness #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_flop_64 (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  tb_fifo_harness #(
      .WIDTH(20),
      .DEPTH(300)
  ) u_ram_300 (
      .clk   (clk),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  tb_fifo_harness #(
      .WIDTH(14),
      .DEPTH(4096)
  ) u_ram_4096 (
      .clk   (clk),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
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
