// Admission accounts proof harness

// Every input of admission is a free input of the harness, within the rules of its interfaces.
// The bound ledger checker asserts that every account equals the cells charged, refunded,
// corrected at enqueue, allocated, freed and moved on the interfaces. The enqueue ring and the
// placement record FIFOs are replaced by one-word stand-ins, so an enqueue takes any record and the
// last word written.
module gt_admission_formal
  import gt_pkg::*;
#(
    parameter int SCOPE = 0,
    parameter bit REACH = 1'b0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic        [ NUM_PIPES-1:0]          in_dec_valid,
    input decision_t   [ NUM_PIPES-1:0]          in_dec,
    input logic        [ NUM_PIPES-1:0]          in_frame_valid,
    input logic        [ NUM_PIPES-1:0]          in_place_valid,
    input logic        [ NUM_PIPES-1:0]          in_place_release,
    input wframe_t     [ NUM_PIPES-1:0]          in_place,
    input logic        [ NUM_PIPES-1:0][    1:0] in_alloc_cells,
    input logic        [ 2*NUM_PIPES:0]          in_free_valid,
    input acct_t       [ 2*NUM_PIPES:0]          in_free_acct,
    input logic        [ 2*NUM_PIPES:0][    2:0] in_free_cells,
    input logic        [NUM_GROUPS-1:0][ROW_W:0] in_group_free,
    input logic                                  in_move_req,
    input logic                                  in_move_to_reclaim,
    input logic        [    PORT_W-1:0]          in_move_port,
    input logic        [BE_CLASS_W-1:0]          in_move_cls,
    input logic                                  in_move_from_shared,
    input logic        [CELL_CNT_W-1:0]          in_move_cells,
    input global_cfg_t                           in_global_cfg
);

  localparam int ACCT_W = CELL_CNT_W + 2;
  localparam int RESET_CLOCKS = 3;
  localparam int SCOPE_FRAMES = 1;
  localparam int SCOPE_MOVES = 2;
  localparam int SHORT_BYTES = 192;
  localparam int ALPHA_ONE = 6;

  logic         [ NUM_PIPES-1:0]                                 drop_valid;
  logic         [ NUM_PIPES-1:0][        PORT_W-1:0]             drop_port;
  drop_reason_e [ NUM_PIPES-1:0]                                 drop_reason;
  logic         [ NUM_PIPES-1:0][         LEN_W-1:0]             drop_bytes;
  logic         [ NUM_PIPES-1:0]                                 admit_valid;
  logic signed  [    ACCT_W-1:0]                                 inflight_cells;
  logic         [ NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used;
  logic signed  [    ACCT_W-1:0]                                 shared_used;
  logic         [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used;
  logic         [ NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_cells;
  logic         [CELL_CNT_W-1:0]                                 group_floor;
  logic                                                          align_error;

  gt_decision_if decision[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_store_if store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cell_event_if cell_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_acct_move_if acct_move (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_enq_if enq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Drive every interface input from the harness inputs
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_decision
    assign decision[k].valid = in_dec_valid[k];
    assign decision[k].decision = in_dec[k];
  end

  assign store.frame_valid = in_frame_valid;
  assign store.place_valid = in_place_valid;
  assign store.place_release = in_place_release;
  assign store.place = in_place;
  assign cell_event.alloc_cells = in_alloc_cells;
  assign cell_event.free_valid = in_free_valid;
  assign cell_event.free_acct = in_free_acct;
  assign cell_event.free_cells = in_free_cells;
  assign cell_event.group_free = in_group_free;
  assign acct_move.req = in_move_req;
  assign acct_move.to_reclaim = in_move_to_reclaim;
  assign acct_move.port = in_move_port;
  assign acct_move.cls = in_move_cls;
  assign acct_move.from_shared = in_move_from_shared;
  assign acct_move.cells = in_move_cells;
  assign cfg.global_cfg = in_global_cfg;

  gt_admission u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .decision      (decision),
      .store         (store),
      .cell_event    (cell_event),
      .acct_move     (acct_move),
      .enq           (enq),
      .cfg           (cfg),
      .drop_valid    (drop_valid),
      .drop_port     (drop_port),
      .drop_reason   (drop_reason),
      .drop_bytes    (drop_bytes),
      .admit_valid   (admit_valid),
      .inflight_cells(inflight_cells),
      .reserve_used  (reserve_used),
      .shared_used   (shared_used),
      .class_used    (class_used),
      .reclaim_cells (reclaim_cells),
      .group_floor   (group_floor),
      .align_error   (align_error)
  );

`ifdef FORMAL
  logic [1:0] reset_count = '0;

  // Hold reset for the first clocks, so that every unreset pipeline stage is loaded
  always_ff @(posedge clk) begin
    if (reset_count != 2'(RESET_CLOCKS)) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  always_comb begin
    if (reset_count != 2'(RESET_CLOCKS)) begin
      assume (!rst_n);
    end
  end

  // Keep every decision within the frame limit, every best-effort class within the package, and
  // the refusal reasons of the account checks to admission, since the mapper never gives them
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_length
    always_comb begin
      assume (in_dec[k].length <= LEN_W'(MAX_FRAME_BYTES));
      if (!in_dec[k].detnet) begin
        assume (in_dec[k].index < 3'(NUM_BE_CLASSES));
      end
      assume (in_dec[k].drop != DROP_RESERVE_FULL);
      assume (in_dec[k].drop != DROP_POOL_FULL);
      assume (in_dec[k].drop != DROP_CLASS_THRESHOLD);
    end
  end

  // Report every free and every allocation as one cell, as the buffer manager does
  for (genvar s = 0; s <= 2 * NUM_PIPES; s++) begin : g_free
    always_comb begin
      if (in_free_valid[s]) begin
        assume (in_free_cells[s] == 3'd1);
      end
    end
  end

  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_alloc
    always_comb begin
      assume (in_alloc_cells[k] <= 2'd1);
    end
  end

  // Frames: one decision, enqueue and free a clock, short frames, ports enabled, alpha 1, no moves
  if (SCOPE == SCOPE_FRAMES) begin : g_frames
    for (genvar k = 0; k < NUM_PIPES; k++) begin : g_short
      always_comb begin
        assume (in_dec[k].length <= LEN_W'(SHORT_BYTES));
      end
    end

    always_comb begin
      assume ($countones(in_dec_valid) <= 1);
      assume ($countones(enq.valid) <= 1);
      assume ($countones(in_free_valid) <= 1);
      assume (!in_move_req);
      assume (in_global_cfg.port_enable == '1);
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        assume (in_global_cfg.alpha_log2[b] == ALPHA_W'(ALPHA_ONE));
      end
    end
  end

  // Moves: demotions and reclaim moves with one free a clock, no frames
  if (SCOPE == SCOPE_MOVES) begin : g_moves
    always_comb begin
      assume (in_dec_valid == '0);
      assume (in_frame_valid == '0);
      assume ($countones(in_free_valid) <= 1);
    end
  end

  // Reach clocks with several events of a kind, a long frame enqueued, and moves among frames
  if (REACH) begin : g_reach
    always_comb begin
      if (rst_n) begin
        cover ($countones(admit_valid) >= 2);
        cover ($countones(admit_valid | drop_valid) == NUM_PIPES);
        cover ($countones(enq.valid) >= 2);
        cover ($countones(in_free_valid) >= 3);
        cover (enq.valid[0] && (enq.desc[0].length > LEN_W'(SHORT_BYTES)) &&
               (enq.desc[0].cells > 1));
        cover (acct_move.grant && (admit_valid != '0));
        cover (in_move_req && in_move_to_reclaim && (in_free_valid != '0) && (admit_valid != '0));
      end
    end
  end
`endif

endmodule
