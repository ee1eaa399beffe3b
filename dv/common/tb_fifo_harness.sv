// FIFO harness for one size

module tb_fifo_harness #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CLOCKS = 20000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  gt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // Reference queue and coverage of the edges
  logic [WIDTH-1:0] model       [$];
  int               full_clocks;
  int               empty_pops;
  int               full_pushes;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      wide[chunk*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("fifo %0dx%0d: %s (model holds %0d, count %0d)", DEPTH, WIDTH, what, model.size(),
             count);
    end
  endtask

  // Compare the outputs with the queue before this clock's transfers
  task automatic check_outputs();
    check(32'(count) == model.size(), "count differs");
    check(push_ready == (model.size() < DEPTH), "push_ready differs");
    check(pop_valid == (model.size() != 0), "pop_valid differs");
    if (pop_valid && model.size() != 0) begin
      check(pop_data === model[0], $sformatf("pop_data %h, expected %h", pop_data, model[0]));
    end
  endtask

  // Run clocks with the given push and pop probabilities in percent
  task automatic run_phase(input int clocks, input int push_percent, input int pop_percent);
    for (int clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      check_outputs();
      push_valid = ($urandom_range(99) < push_percent);
      push_data  = random_word();
      pop_ready  = ($urandom_range(99) < pop_percent);
      if (model.size() == DEPTH) begin
        full_clocks++;
        if (push_valid) full_pushes++;
      end
      if (model.size() == 0 && pop_ready) empty_pops++;
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end
  endtask

  // Reset in the middle of traffic, then push on the first clock after
  task automatic reset_now();
    @(negedge clk);
    rst_n = 1'b0;
    push_valid = 1'b1;
    pop_ready = 1'b1;
    repeat (2) begin
      @(negedge clk);
      check(!push_ready && !pop_valid, "handshake open in reset");
    end
    model.delete();
    rst_n = 1'b1;
    push_data = random_word();
    pop_ready = 1'b0;
    #1;
    check(push_ready && !pop_valid, "not ready on the first clock after reset");
    if (push_ready) begin
      model.push_back(push_data);
    end
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    full_clocks = 0;
    empty_pops = 0;
    full_pushes = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill to full, drain to empty, then mix
    run_phase(DEPTH + 4, 100, 0);
    run_phase(DEPTH + 8, 0, 100);
    run_phase(CLOCKS / 4, 90, 40);
    run_phase(CLOCKS / 4, 40, 90);
    reset_now();
    run_phase(CLOCKS / 4, 100, 100);
    run_phase(CLOCKS / 4, 60, 60);
    reset_now();
    run_phase(DEPTH * 2 + 8, 95, 10);
    run_phase(DEPTH * 2 + 8, 10, 95);
    @(negedge clk);
    check_outputs();

    $display(
        "tb_fifo: %0dx%0d done, checks=%0d errors=%0d full clocks=%0d pushes at full=%0d pops at empty=%0d",
        DEPTH, WIDTH, checks, errors, full_clocks, full_pushes, empty_pops);
    if (full_pushes == 0 || empty_pops == 0) begin
      errors++;
      $error("fifo %0dx%0d: full or empty never met", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
