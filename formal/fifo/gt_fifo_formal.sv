// FIFO proof harness

module gt_fifo_formal #(
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 2,
    parameter int DATA_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic [DATA_W-1:0] push_value,
    input logic              pop_ready,
    input logic              pick_first,
    input logic              pick_second
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  // Drive only the low bits, so a wide RAM-backed FIFO keeps a small state
  assign push_data = WIDTH'(push_value);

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

`ifdef FORMAL
  logic               push_fire;
  logic               pop_fire;
  logic               started = 1'b0;
  logic [COUNT_W-1:0] model_count;
  logic               past_hold;
  logic [ DATA_W-1:0] past_pop_value;

  // Two tracked entries, each idle, held or gone
  logic               first_held;
  logic               first_gone;
  logic [COUNT_W-1:0] first_ahead;
  logic [ DATA_W-1:0] first_value;
  logic               second_held;
  logic               second_gone;
  logic [COUNT_W-1:0] second_ahead;
  logic [ DATA_W-1:0] second_value;
  logic               pick_first_now;
  logic               pick_second_now;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Count words as the interface moves them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // Arm the first tracker on any push, and the second on a later push
  assign pick_first_now = push_fire && pick_first && !first_held && !first_gone;
  assign pick_second_now = push_fire && pick_second && !second_held && !second_gone &&
      (first_held || first_gone);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_held  <= 1'b0;
      first_gone  <= 1'b0;
      second_held <= 1'b0;
      second_gone <= 1'b0;
    end else begin
      if (pick_first_now) begin
        first_held  <= 1'b1;
        first_ahead <= model_count - COUNT_W'(pop_fire);
        first_value <= push_value;
      end else if (first_held && pop_fire) begin
        if (first_ahead == '0) begin
          first_held <= 1'b0;
          first_gone <= 1'b1;
        end else begin
          first_ahead <= first_ahead - 1'b1;
        end
      end
      if (pick_second_now) begin
        second_held  <= 1'b1;
        second_ahead <= model_count - COUNT_W'(pop_fire);
        second_value <= push_value;
      end else if (second_held && pop_fire) begin
        if (second_ahead == '0) begin
          second_held <= 1'b0;
          second_gone <= 1'b1;
        end else begin
          second_ahead <= second_ahead - 1'b1;
        end
      end
    end
  end

  // Remember an offered word that was not taken
  always_ff @(posedge clk) begin
    past_hold      <= rst_n && pop_valid && !pop_ready;
    past_pop_value <= pop_data[DATA_W-1:0];
  end

  // Closed in reset
  always_comb begin
    if (!rst_n) begin
      assert (!push_ready && !pop_valid);
    end
  end

  // Count bounds and handshake rules
  always_comb begin
    if (rst_n && started) begin
      assert (count == model_count);
      assert (count <= FULL_COUNT);
      assert (push_ready == (count != FULL_COUNT));
      assert (pop_valid == (count != '0));
    end
  end

  // Hold an offered word until it is taken
  always_comb begin
    if (rst_n && past_hold) begin
      assert (pop_valid);
      assert (pop_data[DATA_W-1:0] == past_pop_value);
    end
  end

  // Pop each tracked word in its turn, with its value, once
  always_comb begin
    if (rst_n && first_held && first_ahead == '0) begin
      assert (pop_valid);
      assert (pop_data[DATA_W-1:0] == first_value);
    end
    if (rst_n && second_held && second_ahead == '0) begin
      assert (pop_valid);
      assert (pop_data[DATA_W-1:0] == second_value);
    end
  end

  // Keep the second word behind the first
  always_comb begin
    if (rst_n && first_held && second_held) begin
      assert (second_ahead > first_ahead);
    end
    if (rst_n && second_held) begin
      assert (first_held || first_gone);
      assert (second_ahead < model_count);
    end
    if (rst_n && first_held) begin
      assert (first_ahead < model_count);
    end
  end
`endif

endmodule
