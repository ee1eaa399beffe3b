// Free-output stand-in for the write lane

// Every output is free, except that no write is asked from the second clock of a reset on, which
// the write_quiet proof shows for the lane itself. The buffer manager alone decides which bank a
// write reaches.
module gt_write_lane
  import gt_pkg::*;
#(
    parameter  int LANE        = 0,
    parameter  int POOL_DEPTH  = 8,
    parameter  int LIST_DEPTH  = 64,
    parameter  int FRAME_DEPTH = 32,
    localparam int POOL_CNT_W  = $clog2(POOL_DEPTH + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic          [             3:0]                 phase,
    input  logic                                             init_done,
    input  logic                                             cells_low,
           gt_axis_if.dst                                    ingress,
    output logic                                             frame_valid,
    input  logic                                             verdict_valid,
    input  logic                                             release_frame,
    input  qid_t                                             verdict_queue,
    output logic                                             place_valid,
    output logic                                             place_release,
    output wframe_t                                          place,
    output logic                                             refill_ready,
    input  logic                                             refill_valid,
    input  logic          [       ROW_W-1:0]                 refill_row,
    output logic                                             write_valid,
    output logic          [       ROW_W-1:0]                 write_row,
    output logic          [BEAT_STORE_W-1:0]                 write_code,
    output logic                                             link_valid,
    output logic          [      CELL_W-1:0]                 link_cell,
    output logic                                             release_valid,
    output logic          [      CELL_W-1:0]                 release_cell,
    output acct_t                                            release_acct,
    input  logic                                             release_ready,
    output logic                                             alloc_cell,
    output logic          [  NUM_GROUPS-1:0][POOL_CNT_W-1:0] pool_count_next
);

  (* anyseq *)logic                                       any_ready;
  (* anyseq *)logic                                       any_frame_valid;
  (* anyseq *)logic                                       any_place_valid;
  (* anyseq *)logic                                       any_place_release;
  (* anyseq *)wframe_t                                    any_place;
  (* anyseq *)logic                                       any_refill_ready;
  (* anyseq *)logic                                       any_write_valid;
  (* anyseq *)logic    [       ROW_W-1:0]                 any_write_row;
  (* anyseq *)logic    [BEAT_STORE_W-1:0]                 any_write_code;
  (* anyseq *)logic                                       any_link_valid;
  (* anyseq *)logic    [      CELL_W-1:0]                 any_link_cell;
  (* anyseq *)logic                                       any_release_valid;
  (* anyseq *)logic    [      CELL_W-1:0]                 any_release_cell;
  (* anyseq *)acct_t                                      any_release_acct;
  (* anyseq *)logic                                       any_alloc_cell;
  (* anyseq *)logic    [  NUM_GROUPS-1:0][POOL_CNT_W-1:0] any_pool_count_next;

  logic                                       reset_q;
  logic                                       quiet;

  // Ask nothing from the second clock of a reset on, as the unit's own proof shows
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  assign quiet = !rst_n && reset_q;

  assign ingress.tready = any_ready;
  assign frame_valid = any_frame_valid;
  assign place_valid = any_place_valid;
  assign place_release = any_place_release;
  assign place = any_place;
  assign refill_ready = any_refill_ready;
  assign write_valid = !quiet && any_write_valid;
  assign write_row = any_write_row;
  assign write_code = any_write_code;
  assign link_valid = any_link_valid;
  assign link_cell = any_link_cell;
  assign release_valid = any_release_valid;
  assign release_cell = any_release_cell;
  assign release_acct = any_release_acct;
  assign alloc_cell = any_alloc_cell;
  assign pool_count_next = any_pool_count_next;

endmodule
