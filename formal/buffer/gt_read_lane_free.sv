// Free-output stand-in for the read lane

// Every output is free, except that no read is asked at the position of the clock or from the
// second clock of a reset on, which the read_position proof shows for the lane itself.
module gt_read_lane
  import gt_pkg::*;
#(
    parameter int LANE    = 0,
    parameter int NUM_CTX = 32
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic               [               3:0]                   phase,
    input  logic                                                      init_done,
    input  logic                                                      commit_valid,
    input  commit_t                                                   commit_in,
    output logic                                                      commit_ready,
    output logic               [BEATS_PER_CELL-1:0]                   read_valid,
    output logic               [BEATS_PER_CELL-1:0][       ROW_W-1:0] read_row,
    input  logic               [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] read_code,
    output logic                                                      link_read_valid,
    output logic               [         ROW_W-1:0]                   link_read_row,
    input  logic               [        CELL_W-1:0]                   link_read_cell,
    input  logic                                                      link_read_fatal,
    output logic                                                      discard_valid,
    output desc_t                                                     discard_desc,
    output acct_t                                                     discard_acct,
    input  logic                                                      discard_ready,
    output logic                                                      free_valid,
    output logic               [        CELL_W-1:0]                   free_cell,
    output acct_t                                                     free_acct,
    input  logic                                                      free_ready,
           gt_egress_if.buffer                                        egress,
    output logic                                                      ecc_corrected,
    output logic                                                      ecc_uncorrectable
);

  (* anyseq *)logic                                         any_commit_ready;
  (* anyseq *)logic         [BEATS_PER_CELL-1:0]            any_read_valid;
  (* anyseq *)logic         [BEATS_PER_CELL-1:0][ROW_W-1:0] any_read_row;
  (* anyseq *)logic                                         any_link_read_valid;
  (* anyseq *)logic         [         ROW_W-1:0]            any_link_read_row;
  (* anyseq *)logic                                         any_discard_valid;
  (* anyseq *)desc_t                                        any_discard_desc;
  (* anyseq *)acct_t                                        any_discard_acct;
  (* anyseq *)logic                                         any_free_valid;
  (* anyseq *)logic         [        CELL_W-1:0]            any_free_cell;
  (* anyseq *)acct_t                                        any_free_acct;
  (* anyseq *)logic                                         any_out_valid;
  (* anyseq *)logic         [        DATA_W-1:0]            any_out_data;
  (* anyseq *)logic         [        KEEP_W-1:0]            any_out_keep;
  (* anyseq *)logic                                         any_out_last;
  (* anyseq *)logic                                         any_out_error;
  (* anyseq *)egress_meta_t                                 any_out_meta;
  (* anyseq *)logic         [               1:0]            any_ecc;

  logic                                         reset_q;
  logic                                         quiet;

  // Ask nothing from the second clock of a reset on, as the unit's own proof shows
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  assign quiet = !rst_n && reset_q;

  // Keep off the position the write lanes own on this clock
  always_comb begin
    read_valid = quiet ? '0 : any_read_valid;
    read_valid[phase[1:0]] = 1'b0;
  end

  assign commit_ready = any_commit_ready;
  assign read_row = any_read_row;
  assign link_read_valid = !quiet && any_link_read_valid;
  assign link_read_row = any_link_read_row;
  assign discard_valid = any_discard_valid;
  assign discard_desc = any_discard_desc;
  assign discard_acct = any_discard_acct;
  assign free_valid = any_free_valid;
  assign free_cell = any_free_cell;
  assign free_acct = any_free_acct;
  assign egress.valid = any_out_valid;
  assign egress.data = any_out_data;
  assign egress.keep = any_out_keep;
  assign egress.last = any_out_last;
  assign egress.error = any_out_error;
  assign egress.meta = any_out_meta;
  assign ecc_corrected = any_ecc[0];
  assign ecc_uncorrectable = any_ecc[1];

endmodule
