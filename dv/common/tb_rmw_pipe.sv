// Read-modify-write pipeline testbench

module tb_rmw_pipe;

  localparam int NUM_UNITS = 3;
  localparam int MAX_CYCLES = 200000;

  logic                 clk;
  logic [NUM_UNITS-1:0] done;
  int                   checks [NUM_UNITS];
  int                   errors [NUM_UNITS];
  int                   cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A small table for dense collisions, a flow-sized table, and one that steals at once
  tb_rmw_pipe_harness #(
      .DEPTH      (16),
      .WIDTH      (32),
      .STEAL_AFTER(7),
      .CLOCKS     (40000)
  ) u_small (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_rmw_pipe_harness #(
      .DEPTH      (1024),
      .WIDTH      (72),
      .STEAL_AFTER(1023),
      .CLOCKS     (40000)
  ) u_flows (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_rmw_pipe_harness #(
      .DEPTH      (4),
      .WIDTH      (9),
      .STEAL_AFTER(0),
      .CLOCKS     (20000)
  ) u_tiny (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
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
