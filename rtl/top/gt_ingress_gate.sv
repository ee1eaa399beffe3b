// Ingress pipe gate

module gt_ingress_gate
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pipes at the top-level ports
    input  logic [NUM_PIPES-1:0] port_tvalid,
    output logic [NUM_PIPES-1:0] port_tready,

    // Pipes inside
    output logic [NUM_PIPES-1:0] lane_tvalid,
    input  logic [NUM_PIPES-1:0] lane_tready,

    // Regulator holds
    input logic [NUM_PIPES-1:0] hold,

    // Initialization
    input  logic                 buffer_init_done,
    input  logic [NUM_PIPES-1:0] regulator_init_done,
    input  logic                 statistics_init_done,
    output logic                 init_done
);

  logic                 init_seen;
  logic [NUM_PIPES-1:0] ingress_open;

  // Flag the end of initialization once the free lists are full and the flow tables and counters
  // are swept
  assign init_done = buffer_init_done && (&regulator_init_done) && statistics_init_done;

  // Open the pipes a clock after initialization ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else begin
      init_seen <= init_done;
    end
  end

  // Close a pipe before that, and for one clock on a regulator hold. Both tready and the
  // tvalid that the write lane and parser see are gated, so no unit takes a beat that the
  // source still holds. The buffer manager enters reset a clock after rst_n, so rst_n itself
  // closes the pipes to keep tready low on every clock of reset.
  assign ingress_open = {NUM_PIPES{rst_n && init_seen}} & ~hold;

  // Gate both sides of each pipe
  assign lane_tvalid  = port_tvalid & ingress_open;
  assign port_tready  = lane_tready & ingress_open;

endmodule
