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

  // Lemmas for the ledger proofs. Each ties a stage of admission to the ledger checker's copy of
  // it, so that every account's ledger follows in one step of induction once the lemmas are
  // assumed. The lemma proof asserts them alone, and a ledger proof never asserts them.
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic [ACCT_W-1:0] value_t;

  // Enqueue ring word, as admission packs it
  typedef struct packed {
    qid_t                     qid;
    logic [LEN_W-1:0]         length;
    logic [TAG_W-1:0]         tag;
    tag_loc_t                 tag_loc;
    logic                     detnet;
    logic [FRAME_CELLS_W-1:0] cells;
  } hold_t;

  hold_t [NUM_PIPES-1:0] ring_word;
  logic  [1:0]           up_q = '0;
  logic                  warm;

  assign ring_word = u_dut.u_enqueue.u_hold.word;
  assign warm = (reset_count == 2'(RESET_CLOCKS));

  // Count the clocks since reset was last asserted, up to two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= '0;
    end else if (up_q != 2'd2) begin
      up_q <= up_q + 1'b1;
    end
  end

  // Return the cells of a frame by its length, in the ledger's own terms
  function automatic value_t cells_of(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] beats;
    beats = ((LEN_W + 1)'(length) + (LEN_W + 1)'(BEAT_BYTES - 1)) >> BEAT_SHIFT;
    if (beats <= (LEN_W + 1)'(3)) begin
      return value_t'(1);
    end
    return value_t'((beats + (LEN_W + 1)'(3 + BEATS_PER_CELL - 1)) >> $clog2(BEATS_PER_CELL));
  endfunction

  // Settings, demotion answers and per-lane stage contents
  always_comb begin
    if (warm) begin
      f_lemma_enable : assert (u_dut.u_verdict.port_enable_q == u_dut.u_admission_accounts_checker.enable_q);
      f_lemma_answer :
      assert ((u_dut.answer_port_q == u_dut.u_admission_accounts_checker.move_port_q) &&
              (u_dut.answer_cls_q == u_dut.u_admission_accounts_checker.move_cls_q) &&
              (u_dut.answer_cells_q == u_dut.u_admission_accounts_checker.move_cells_q));
    end
  end

  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_lemma_lane
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      always_comb begin
        if (warm) begin
          f_lemma_reserve_hot :
          assert (u_dut.s2_reserve_hot_q[k][p] ==
                  (u_dut.s2_detnet_q[k] && (u_dut.s2_dec_q[k].port == PORT_W'(p))));
        end
      end

      for (genvar b = 0; b < NUM_BE_CLASSES; b++) begin : g_class
        always_comb begin
          if (warm) begin
            f_lemma_class_hot :
            assert (u_dut.s2_class_hot_q[k][p][b] ==
                    (!u_dut.s2_detnet_q[k] && (u_dut.s2_dec_q[k].port == PORT_W'(p)) &&
                     (u_dut.s2_dec_q[k].index == 3'(b))));
          end
        end
      end
    end

    always_comb begin
      if (warm) begin
        f_lemma_cells :
        assert ((u_dut.u_verdict.s1_dec_q[k].length <= LEN_W'(MAX_FRAME_BYTES)) &&
                (u_dut.s2_dec_q[k].length <= LEN_W'(MAX_FRAME_BYTES)) &&
                (u_dut.u_verdict.s1_cells_q[k] == cells_of(u_dut.u_verdict.s1_dec_q[k].length)) &&
                (u_dut.s2_cells_q[k] == cells_of(u_dut.s2_dec_q[k].length)) &&
                (u_dut.u_verdict.s1_detnet_q[k] == u_dut.u_verdict.s1_dec_q[k].detnet) &&
                (u_dut.s2_detnet_q[k] == u_dut.s2_dec_q[k].detnet));
      end
      if (warm && (up_q != '0)) begin
        f_lemma_ring_word : assert (value_t'(ring_word[k].cells) == cells_of(ring_word[k].length));
      end
      if (warm && (up_q == 2'd2)) begin
        f_lemma_ring_read :
        assert (value_t'(u_dut.u_enqueue.hold_out[k].cells) == cells_of(u_dut.u_enqueue.hold_out[k].length));
      end
      if (warm && (up_q != 2'd2)) begin
        f_lemma_ring_quiet : assert ((u_dut.u_enqueue.enq_due_q[k] == '0) && ((up_q != '0) || !u_dut.s2_admit_q[k]));
      end
      if (rst_n) begin
        f_lemma_record :
        assert (u_dut.u_verdict.record_valid_q[k] == u_dut.u_admission_accounts_checker.frame_delay_q[k]);
        f_lemma_check :
        assert ((u_dut.u_verdict.s1_charged_q[k] == u_dut.u_admission_accounts_checker.check_q[k].valid) &&
                (!u_dut.u_verdict.s1_charged_q[k] ||
                 ((u_dut.u_verdict.s1_detnet_q[k] == u_dut.u_admission_accounts_checker.check_q[k].detnet) &&
                  (u_dut.u_verdict.s1_dec_q[k].port == u_dut.u_admission_accounts_checker.check_q[k].port) &&
                  (u_dut.u_verdict.s1_dec_q[k].index == u_dut.u_admission_accounts_checker.check_q[k].index) &&
                  (u_dut.u_verdict.s1_cells_q[k] == u_dut.u_admission_accounts_checker.check_q[k].cells))));
        f_lemma_verdict :
        assert ((u_dut.u_admission_accounts_checker.verdict_q[k].valid ==
                 (u_dut.s2_refund_q[k] || u_dut.s2_admit_q[k])) &&
                !(u_dut.s2_refund_q[k] && u_dut.s2_admit_q[k]) &&
                (!u_dut.u_admission_accounts_checker.verdict_q[k].valid ||
                 ((u_dut.s2_detnet_q[k] == u_dut.u_admission_accounts_checker.verdict_q[k].detnet) &&
                  (u_dut.s2_dec_q[k].port == u_dut.u_admission_accounts_checker.verdict_q[k].port) &&
                  (u_dut.s2_dec_q[k].index == u_dut.u_admission_accounts_checker.verdict_q[k].index) &&
                  (u_dut.s2_cells_q[k] == u_dut.u_admission_accounts_checker.verdict_q[k].cells))));
      end
    end
  end

  // Charges, events and enqueue corrections waiting to reach the accounts
  always_comb begin
    value_t inflight;
    value_t shared;
    inflight = '0;
    shared   = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      inflight = inflight + u_dut.excess_q[k];
      if (u_dut.excess_shared_q[k]) begin
        shared = shared + u_dut.excess_q[k];
      end
    end
    if (rst_n) begin
      f_lemma_charge :
      assert ((u_dut.s1_charge_total_q == u_dut.u_admission_accounts_checker.charge_inflight_q) &&
              (u_dut.s1_charge_shared_q == u_dut.u_admission_accounts_checker.charge_shared_q) &&
              (u_dut.s1_charge_reserve_q == u_dut.u_admission_accounts_checker.charge_reserve_q) &&
              (u_dut.s1_charge_class_q == u_dut.u_admission_accounts_checker.charge_class_q));
      f_lemma_event :
      assert ((u_dut.u_admission_accounts_checker.event_inflight_q == u_dut.u_accounts.delta_inflight_q) &&
              (u_dut.u_admission_accounts_checker.event_shared_q == u_dut.u_accounts.delta_shared_q) &&
              (u_dut.u_admission_accounts_checker.event_reserve_q == u_dut.u_accounts.delta_reserve_q) &&
              (u_dut.u_admission_accounts_checker.event_class_q == u_dut.u_accounts.delta_class_q) &&
              (u_dut.u_admission_accounts_checker.event_reclaim_q == u_dut.u_accounts.delta_reclaim_q));
      f_lemma_returned_pool :
      assert ((u_dut.u_admission_accounts_checker.returned_inflight_q == inflight) &&
              (u_dut.u_admission_accounts_checker.returned_shared_q == shared));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lemma_port
    always_comb begin
      value_t reserve;
      value_t [NUM_BE_CLASSES-1:0] cls;
      reserve = '0;
      cls = '0;
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (u_dut.excess_reserve_hot_q[k][p]) begin
          reserve = reserve + u_dut.excess_q[k];
        end
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          if (u_dut.excess_class_hot_q[k][p][b]) begin
            cls[b] = cls[b] + u_dut.excess_q[k];
          end
        end
      end
      if (rst_n) begin
        f_lemma_returned_port :
        assert ((u_dut.u_admission_accounts_checker.returned_reserve_q[p] == reserve) &&
                (u_dut.u_admission_accounts_checker.returned_class_q[p] == cls));
      end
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
