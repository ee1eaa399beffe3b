// One-entry stand-in for the placement record FIFO

// A record arrives on free inputs at any clock, so one entry is enough to give every enqueue any
// placed cell count. The full depth is covered by the FIFO proofs.
module gt_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  logic held;

  // Hold one record until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (push_valid && push_ready) begin
      held <= 1'b1;
    end else if (pop_valid && pop_ready) begin
      held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      pop_data <= push_data;
    end
  end

  assign push_ready = !held;
  assign pop_valid  = held;
  assign count      = COUNT_W'(held);

endmodule
