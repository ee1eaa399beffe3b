// Free-output stand-in for the reclaim walker

// Every output is free, except that a link is read only in a group whose port the read lane leaves
// idle and never from the second clock of a reset on, which the reclaim_cells proof shows for the
// walker itself.
module gt_reclaim_walker
  import gt_pkg::*;
#(
    parameter int NUM_WALK = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
           gt_reclaim_if.buffer                              reclaim,
    input  logic                [ NUM_PORTS-1:0]             discard_valid,
    input  desc_t               [ NUM_PORTS-1:0]             discard_desc,
    input  acct_t               [ NUM_PORTS-1:0]             discard_acct,
    output logic                [ NUM_PORTS-1:0]             discard_ready,
    input  logic                [NUM_GROUPS-1:0]             link_idle,
    output logic                [NUM_GROUPS-1:0]             link_read_valid,
    output logic                [NUM_GROUPS-1:0][ ROW_W-1:0] link_read_row,
    input  logic                [NUM_GROUPS-1:0][CELL_W-1:0] link_read_cell,
    input  logic                [NUM_GROUPS-1:0]             link_read_fatal,
    output logic                                             free_valid,
    output logic                [    CELL_W-1:0]             free_cell,
    output acct_t                                            free_acct,
    input  logic                                             free_ready
);

  (* anyseq *)logic                              any_reclaim_ready;
  (* anyseq *)logic  [ NUM_PORTS-1:0]            any_discard_ready;
  (* anyseq *)logic  [NUM_GROUPS-1:0]            any_link_read_valid;
  (* anyseq *)logic  [NUM_GROUPS-1:0][ROW_W-1:0] any_link_read_row;
  (* anyseq *)logic                              any_free_valid;
  (* anyseq *)logic  [    CELL_W-1:0]            any_free_cell;
  (* anyseq *)acct_t                             any_free_acct;

  logic                              reset_q;
  logic                              quiet;

  // Ask nothing from the second clock of a reset on, as the unit's own proof shows
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  assign quiet = !rst_n && reset_q;

  assign reclaim.ready = any_reclaim_ready;
  assign discard_ready = any_discard_ready;
  assign link_read_valid = quiet ? '0 : any_link_read_valid & link_idle;
  assign link_read_row = any_link_read_row;
  assign free_valid = any_free_valid;
  assign free_cell = any_free_cell;
  assign free_acct = any_free_acct;

endmodule
