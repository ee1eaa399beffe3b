// Egress scheduler of one port

module gt_egress_scheduler
  import gt_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic                  clk,
    input logic                  rst_n,
          gt_timer_if.sched      tmr,
          gt_queue_port_if.sched queues,
          gt_commit_if.sched     commit_lane,
          gt_cycle_if.sched      cycle,
          gt_cfg_if.unit         cfg,
          gt_depart_if.sched     depart,
          gt_port_stat_if.sched  stat
);

  localparam int SETTLE_CLOCKS = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);
  localparam int REMAIN_STEP_NS = 8;
  localparam int STEP_BLOCK_CLOCKS = 4;
  localparam int STEP_BLOCK_W = $clog2(STEP_BLOCK_CLOCKS + 1);
  localparam int AVAIL_W = LEN_W + 3;
  localparam int PEND_CASES = 8;
  localparam int DEF_W = QUANTUM_W + 2;
  localparam int COMMIT_DEPTH = 4;
  localparam int LOG_DEPTH = 64;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int QUEUE_ROOM = 2;
  localparam int LOG_ROOM = LOG_DEPTH - COMMIT_DEPTH - 2;
  localparam int SEQ_W = 8;
  localparam int BOUNDARY_BLOCK_CLOCKS = 6;
  localparam int BOUNDARY_BLOCK_W = $clog2(BOUNDARY_BLOCK_CLOCKS + 1);


  typedef enum logic [2:0] {
    ST_STOP   = 3'd0,
    ST_RUN    = 3'd1,
    ST_FLUSH  = 3'd2,
    ST_WAIT   = 3'd3,
    ST_RESUME = 3'd4
  } state_e;

  typedef enum logic [1:0] {
    BE_NONE      = 2'd0,
    BE_SEND_TURN = 2'd1,
    BE_SEND_NEW  = 2'd2,
    BE_NEW_EMPTY = 2'd3
  } be_action_e;

  // Decision for one value of the pending queue's flags
  typedef struct packed {
    logic                      stale;
    logic                      send;
    logic                      hold;
    be_action_e                be_action;
    logic [BE_CLASS_W-1:0]     be_class;
    logic [NUM_BE_CLASSES-1:0] passed;
    logic                      deq;
    logic                      act;
    logic [QIDX_W-1:0]         target;
  } choice_t;

  // Commit buffer entry: the commit and what the log needs
  typedef struct packed {
    commit_t            commit;
    logic [MODEL_W-1:0] wire_time;
    logic [1:0]         step_gen;
    logic               bank;
    logic               early;
  } pending_t;

  // Sequence and cycle state
  state_e                                            state;
  logic                                              orphan_flush;
  logic        [         CYCLE_W-1:0]                cur_id;
  logic        [        BCOUNT_W-1:0]                cur_bcount;
  logic        [             N_W-1:0]                cur_n;
  logic                                              cur_bank;
  logic        [           MAX_N-1:0]                valid_ids;
  logic        [           MAX_N-1:0]                orphans;
  logic        [           MAX_N-1:0]                new_valid_ids;
  logic        [                 1:0]                step_gen;
  logic                                              held;
  logic                                              cooldown;
  logic        [        SETTLE_W-1:0]                settle;
  logic        [        REMAIN_W-1:0]                remain_last;
  logic                                              remain_jump;
  logic                                              accept;
  logic                                              orphan_valid;
  logic        [           MAX_N-1:0]                cycle_nonempty_q;
  logic        [           MAX_N-1:0]                orphan_mask;
  logic                                              orphan_demote;
  logic        [      BE_CLASS_W-1:0]                orphan_class;
  logic                                              step_forward;
  logic        [    STEP_BLOCK_W-1:0]                step_block;

  // Early commits towards the next boundary
  logic        [         CYCLE_W-1:0]                next_id;
  logic                                              early_open;
  logic                                              early_fire;
  logic                                              la_next_ok;
  logic                                              la_window;
  logic        [         MODEL_W-1:0]                held_wire;
  logic                                            early_room;
  logic                                              sent_early_q;
  logic        [         CYCLE_W-1:0]                sent_id_q;
  logic                                              follow_now;
  logic        [BOUNDARY_BLOCK_W-1:0]                boundary_block;
  logic                                              rebase;
  logic        [                 1:0]                early_gap;

  // Owner of the allowance term, by its place in the commit log
  logic                                              owner_set;
  logic                                              owner_valid;
  logic                                              owner_clear;
  logic        [           SEQ_W-1:0]                owner_index;
  logic        [           SEQ_W-1:0]                owner_distance;
  logic        [           SEQ_W-1:0]                log_pushes;
  logic        [           SEQ_W-1:0]                frames_taken;
  logic                                              window_ok;
  logic        [         MODEL_W-1:0]                allow_u;

  // Settings of the bank in force
  logic        [                15:0]                guard_ns;
  logic        [                15:0]                allowance_ns;
  logic        [                15:0]                lead_ns;
  logic        [                 7:0]                overhead;
  logic        [     BYTE_TIME_W-1:0]                byte_time;
  logic                                              boundary_demote;
  logic        [  NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum;

  // Transmit model
  logic                                              rate_valid;
  logic        [         MODEL_W-1:0]                drain;
  logic        [         MODEL_W-1:0]                guard_wide;
  logic        [         MODEL_W-1:0]                bound_u;
  logic signed [         AVAIL_W-1:0]                avail_len;
  logic                                              lead_ok;
  logic signed [         AVAIL_W-1:0]                avail_len_ahead;

  // Look-ahead stage
  logic                                              pend_valid;
  logic        [          QIDX_W-1:0]                pend_queue;
  logic                                              pend_be;
  logic        [      BE_CLASS_W-1:0]                pend_class;
  logic        [  NUM_BE_CLASSES-1:0]                pend_mask;
  logic        [  NUM_BE_CLASSES-1:0][    LEN_W-1:0] ahead_len;
  logic        [  NUM_BE_CLASSES-1:0]                ahead_fits;
  logic        [  NUM_BE_CLASSES-1:0]                ahead_within;
  logic        [  NUM_BE_CLASSES-1:0]                ahead_within_plus;
  logic        [      BE_CLASS_W-1:0]                search_start;
  logic        [        BE_CLASS_W:0]                search_open;
  logic        [        BE_CLASS_W:0]                search_with;
  logic                                              la_pend_cycle;
  logic                                              la_pend_be;
  logic        [          QIDX_W-1:0]                la_pend_queue;
  logic                                              la_turn_send;
  logic                                              la_turn_pend;
  logic                                              la_open_found;
  logic        [      BE_CLASS_W-1:0]                la_open_class;
  logic                                              la_open_plus;
  logic                                              la_with_found;
  logic        [      BE_CLASS_W-1:0]                la_with_class;
  logic                                              la_with_pend;
  logic                                              la_with_plus;
  logic        [  NUM_BE_CLASSES-1:0]                la_open_passed;
  logic        [  NUM_BE_CLASSES-1:0]                la_with_passed;
  logic        [  NUM_BE_CLASSES-1:0]                ahead_waiting;
  logic        [  NUM_BE_CLASSES-1:0]                passed_q;
  logic                                              la_cycle_nonempty;
  logic                                              la_cycle_stale;
  logic                                              la_cycle_fits;

  // Decision
  logic                                              can_decide;
  logic                                              orphan_start;
  logic        [           LEN_W-1:0]                pend_len;
  logic        [           TAG_W-1:0]                pend_tag;
  logic        [                 2:0]                pend_flags;
  choice_t     [      PEND_CASES-1:0]                choices;
  choice_t                                           choice;
  logic                                              pend_nonempty;
  logic                                              pend_fits;
  logic        [           DEF_W-1:0]                pend_deficit;
  logic        [           DEF_W-1:0]                pend_deficit_plus;
  logic                                              pend_within;
  logic                                              pend_within_plus;
  logic                                              cycle_stale;
  logic                                              cycle_send;
  logic                                              cycle_hold;
  logic        [      BE_CLASS_W-1:0]                pointer;
  logic                                              turn;
  logic        [  NUM_BE_CLASSES-1:0][    DEF_W-1:0] deficit;
  logic        [  NUM_BE_CLASSES-1:0][    DEF_W-1:0] deficit_plus;
  logic                                              drained_check;
  logic        [      BE_CLASS_W-1:0]                drained_class;
  be_action_e                                        be_action;
  logic        [      BE_CLASS_W-1:0]                be_class;
  logic                                              decide;
  logic                                              decide_normal;
  logic                                              deq_send;
  logic        [          QIDX_W-1:0]                deq_queue;
  logic                                              deq_fire;
  deq_op_e                                           deq_op;
  logic                                              deq_valid_q;
  logic        [          QIDX_W-1:0]                deq_queue_q;
  deq_op_e                                           deq_op_q;


  // Registered decision
  logic                                              sent_q;
  logic        [          QIDX_W-1:0]                sent_queue_q;
  be_action_e                                        be_action_q;
  logic        [      BE_CLASS_W-1:0]                be_class_q;
  logic        [           LEN_W-1:0]                sent_len_q;
  logic                                              stale_drop_q;

  // Commit buffer and log
  pending_t                                          push_entry;
  logic                                              push_valid;
  logic                                              commit_push_ready;
  pending_t                                          pop_entry;
  logic                                              pop_valid;
  logic                                              pop_ready;
  logic        [    COMMIT_CNT_W-1:0]                commit_count;
  logic                                              pop_discard;
  depart_log_t                                       log_push_entry;
  logic                                              log_push_valid;
  logic                                              log_push_ready;
  logic        [       LOG_CNT_W-1:0]                log_count;
  logic                                              discard_drop_q;
  logic                                              discard_step_q;
  logic        [         MODEL_W-1:0]                discard_wire_q;

  // Published cycle
  logic                                              cycle_running;
  logic                                              cycle_boundary;
  logic        [         CYCLE_W-1:0]                cycle_id_out;
  logic        [        BCOUNT_W-1:0]                cycle_bcount_out;
  logic        [             N_W-1:0]                cycle_n_out;
  logic                                              cycle_bank_out;

  // Select the bank in force
  // Register the settings in force, which change only between decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_ns        <= '0;
      allowance_ns    <= '0;
      lead_ns         <= '0;
      overhead        <= '0;
      byte_time       <= '0;
      boundary_demote <= 1'b0;
      quantum         <= '0;
    end else begin
      guard_ns        <= cfg.port_cfg[PORT][cur_bank].guard_ns;
      allowance_ns    <= cfg.port_cfg[PORT][cur_bank].allowance_ns;
      lead_ns         <= cfg.port_cfg[PORT][cur_bank].lead_ns;
      overhead        <= cfg.port_cfg[PORT][cur_bank].overhead_bytes;
      byte_time       <= cfg.port_cfg[PORT][cur_bank].byte_time_fs;
      boundary_demote <= cfg.port_cfg[PORT][cur_bank].boundary_demote;
      quantum         <= cfg.port_cfg[PORT][cur_bank].quantum;
    end
  end

  // Transmit model
  gt_egress_tx_model u_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .byte_time      (byte_time),
      .guard_ns       (guard_ns),
      .allowance_ns   (allowance_ns),
      .lead_ns        (lead_ns),
      .overhead       (overhead),
      .remain_now_ns  (tmr.remain_now_ns),
      .sent_q         (sent_q),
      .sent_early_q   (sent_early_q),
      .sent_len_q     (sent_len_q),
      .held_wire      (held_wire),
      .rebase         (rebase),
      .drop_event     (depart.taken_drop || discard_drop_q),
      .owner_clear    (owner_clear),
      .mac_backlog    (depart.mac_backlog),
      .taken_valid    (depart.taken_valid),
      .taken_wire     (depart.taken_wire),
      .discard_wire   (discard_wire_q),
      .owner_set      (owner_set),
      .window_ok      (window_ok),
      .allow_out      (allow_u),
      .rate_valid     (rate_valid),
      .drain          (drain),
      .bound_u        (bound_u),
      .guard_wide     (guard_wide),
      .avail_len      (avail_len),
      .lead_ok        (lead_ok),
      .avail_len_ahead(avail_len_ahead)
  );

  // Current cycle queue and orphaned cycle queues
  assign valid_ids = MAX_N'((9'd1 << cur_n) - 9'd1);
  assign new_valid_ids = MAX_N'((9'd1 << tmr.n) - 9'd1);
  assign orphans = cycle_nonempty_q & ~valid_ids;

  // Decide every other clock at most
  assign orphan_start = (state == ST_RUN) && (orphans != '0) && !tmr.boundary;
  assign can_decide = (state == ST_RUN) && tmr.running && !tmr.boundary && !cooldown &&
      rate_valid && (settle == '0) && !orphan_start && (commit_count <= COMMIT_CNT_W'(QUEUE_ROOM)) &&
      (log_count <= LOG_CNT_W'(LOG_ROOM)) && commit_push_ready && log_push_ready &&
      !(pop_valid && pop_discard);

  // Wait for the limit to settle after the time left jumps (a boundary or a step taking effect)
  assign remain_jump = (tmr.remain_now_ns > remain_last) ||
      ((remain_last - tmr.remain_now_ns) > REMAIN_W'(REMAIN_STEP_NS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle      <= SETTLE_W'(SETTLE_CLOCKS);
      remain_last <= '0;
    end else begin
      remain_last <= tmr.remain_now_ns;
      if (remain_jump || accept || step_forward) begin
        settle <= SETTLE_W'(SETTLE_CLOCKS);
      end else if (settle != '0) begin
        settle <= settle - 1'b1;
      end
    end
  end

  // Look ahead: compare every head a clock before the decision. The queue of the latest decision
  // (pending) shows its new head only on the clock of the next decision, so its flags are left
  // open here and both searches are kept, one with it eligible and one without.
  assign pend_valid = cooldown;
  assign pend_queue = sent_queue_q;
  assign pend_be    = pend_valid && pend_queue[QIDX_W-1];
  assign pend_class = pend_queue[BE_CLASS_W-1:0];
  assign pend_mask  = pend_be ? (NUM_BE_CLASSES'(1) << pend_class) : '0;

  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      ahead_len[c] = queues.head[NUM_BE_CLASSES+c].length;
      ahead_fits[c] = queues.nonempty[NUM_BE_CLASSES+c] &&
          ($signed(AVAIL_W'(ahead_len[c])) <= avail_len_ahead);
      ahead_within[c] = ({{(DEF_W - LEN_W) {1'b0}}, ahead_len[c]} <= deficit[c]);
      ahead_within_plus[c] = ({{(DEF_W - LEN_W) {1'b0}}, ahead_len[c]} <= deficit_plus[c]);
    end
  end

  assign search_start = pointer + BE_CLASS_W'(turn);
  assign search_open  = first_in_turn(ahead_fits & ~pend_mask, search_start);
  assign search_with  = first_in_turn((ahead_fits & ~pend_mask) | pend_mask, search_start);

  // Classes that hold frames but whose head does not fit. The pending class is never among those
  // a search passes over, because the previous decision left it last in the search order.
  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      ahead_waiting[c] = queues.nonempty[NUM_BE_CLASSES+c] && !ahead_fits[c] && !pend_mask[c];
    end
  end

  // Classes ahead of the first eligible one in the search order, worked out beside the search
  function automatic logic [NUM_BE_CLASSES-1:0] passed_over(
      input logic [NUM_BE_CLASSES-1:0] waiting, input logic [NUM_BE_CLASSES-1:0] eligible,
      input logic [BE_CLASS_W-1:0] start);
    logic [NUM_BE_CLASSES-1:0] passed;
    logic [BE_CLASS_W-1:0] candidate;
    logic seen;
    passed = '0;
    seen   = 1'b0;
    for (int i = 0; i < NUM_BE_CLASSES; i++) begin
      candidate = start + BE_CLASS_W'(i);
      passed[candidate] = waiting[candidate] && !seen;
      seen = seen || eligible[candidate];
    end
    return (eligible != '0) ? passed : '0;
  endfunction

  // First class of the mask in the order start, start + 1, and so on
  function automatic logic [BE_CLASS_W:0] first_in_turn(input logic [NUM_BE_CLASSES-1:0] mask,
                                                        input logic [BE_CLASS_W-1:0] start);
    logic [BE_CLASS_W-1:0] candidate;
    logic [  BE_CLASS_W:0] found;
    found = '0;
    for (int i = NUM_BE_CLASSES - 1; i >= 0; i--) begin
      candidate = start + BE_CLASS_W'(i);
      if (mask[candidate]) begin
        found = {1'b1, candidate};
      end
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_pend_cycle     <= 1'b0;
      la_pend_be        <= 1'b0;
      la_pend_queue     <= '0;
      la_turn_send      <= 1'b0;
      la_turn_pend      <= 1'b0;
      la_open_found     <= 1'b0;
      la_open_class     <= '0;
      la_open_plus      <= 1'b0;
      la_with_found     <= 1'b0;
      la_with_class     <= '0;
      la_with_pend      <= 1'b0;
      la_with_plus      <= 1'b0;
      la_open_passed    <= '0;
      la_with_passed    <= '0;
      la_cycle_nonempty <= 1'b0;
      la_cycle_stale    <= 1'b0;
      la_cycle_fits     <= 1'b0;
      la_next_ok        <= 1'b0;
      la_window         <= 1'b0;
    end else begin
      la_pend_cycle <= pend_valid && !pend_queue[QIDX_W-1];
      la_pend_be <= pend_be;
      la_pend_queue <= pend_queue;
      la_turn_send <= turn && !pend_mask[pointer] && ahead_fits[pointer] && ahead_within[pointer];
      la_turn_pend <= turn && pend_mask[pointer];
      la_open_found <= search_open[BE_CLASS_W];
      la_open_class <= search_open[BE_CLASS_W-1:0];
      la_open_plus <= ahead_within_plus[search_open[BE_CLASS_W-1:0]];
      la_with_found <= search_with[BE_CLASS_W];
      la_with_class <= search_with[BE_CLASS_W-1:0];
      la_with_pend <= pend_mask[search_with[BE_CLASS_W-1:0]];
      la_with_plus <= ahead_within_plus[search_with[BE_CLASS_W-1:0]];
      la_open_passed <= passed_over(ahead_waiting, ahead_fits & ~pend_mask, search_start);
      la_with_passed <= passed_over(
          ahead_waiting, (ahead_fits & ~pend_mask) | pend_mask, search_start
      );
      la_cycle_nonempty <= queues.nonempty[{1'b0, cur_id}];
      la_cycle_stale <= queues.head[{1'b0, cur_id}].tag != cur_bcount[TAG_W-1:0];
      la_cycle_fits <= ($signed(AVAIL_W'(queues.head[{1'b0, cur_id}].length)) <= avail_len_ahead);
      la_next_ok        <= !(pend_valid && (pend_queue == {1'b0, next_id})) && (early_gap == '0) &&
          queues.nonempty[{1'b0, next_id}] &&
          (queues.head[{1'b0, next_id}].tag == (cur_bcount[TAG_W-1:0] + 1'b1)) &&
          early_room;
      la_window <= window_ok;
    end
  end

  // Next cycle queue
  assign next_id = ((N_W'(cur_id) + 1'b1) == cur_n) ? '0 : cur_id + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_open   <= 1'b0;
      held_wire    <= '0;
      early_room   <= 1'b0;
      sent_early_q <= 1'b0;
      sent_id_q    <= '0;
      rebase       <= 1'b0;
      early_gap    <= '0;
    end else begin
      sent_early_q <= early_fire;
      // Space early decisions so that each sees the wire time of the one before
      if (early_fire) begin
        early_gap <= 2'd2;
      end else if (early_gap != '0) begin
        early_gap <= early_gap - 1'b1;
      end
      sent_id_q <= early_fire ? next_id : cur_id;
      if (accept || (state == ST_STOP)) begin
        early_open <= 1'b0;
        held_wire  <= '0;
      end else begin
        if (early_fire) begin
          early_open <= 1'b1;
        end
        if (sent_q && sent_early_q) begin
          held_wire <= held_wire + MODEL_W'({(LEN_W + 1)'(sent_len_q) + (LEN_W + 1)'(overhead),
                                             4'b0000});
        end
      end
      early_room <= (held_wire < allow_u);
      // Keep the model behind the held frames whatever a PTP step does to the time left
      rebase <= early_open && !accept && (settle == '0);
    end
  end

  // Follow the owner of the allowance term by its place in the commit log. An owner set while
  // commits wait in the buffer takes the place of the newest, which a discard ahead of it only
  // moves later, so the term is never cleared early.
  assign owner_distance = frames_taken - owner_index - 1'b1;
  assign owner_clear = owner_valid && !owner_distance[SEQ_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid  <= 1'b0;
      owner_index  <= '0;
      log_pushes   <= '0;
      frames_taken <= '0;
    end else begin
      log_pushes   <= log_pushes + SEQ_W'(log_push_valid);
      frames_taken <= frames_taken + SEQ_W'(depart.taken_frames);
      if (owner_set) begin
        owner_valid <= 1'b1;
        owner_index <= log_pushes + SEQ_W'(commit_count) + SEQ_W'(sent_q) - 1'b1;
      end else if (owner_clear) begin
        owner_valid <= 1'b0;
      end
    end
  end

  // Decide: work out the choice for each value of the pending queue's three flags from registered
  // state alone, and let the flags, compared from its new head, pick one at the end
  assign pend_len = queues.head[la_pend_queue].length;
  assign pend_tag = queues.head[la_pend_queue].tag;
  assign pend_nonempty = queues.nonempty[la_pend_queue];
  assign pend_fits = !avail_len[AVAIL_W-1] &&
      ((|avail_len[AVAIL_W-2:LEN_W]) || (pend_len <= avail_len[LEN_W-1:0]));
  assign pend_deficit = deficit[la_pend_queue[BE_CLASS_W-1:0]];
  assign pend_deficit_plus = deficit_plus[la_pend_queue[BE_CLASS_W-1:0]];
  assign pend_within = (|pend_deficit[DEF_W-1:LEN_W]) || (pend_len <= pend_deficit[LEN_W-1:0]);
  assign pend_within_plus = (|pend_deficit_plus[DEF_W-1:LEN_W]) ||
      (pend_len <= pend_deficit_plus[LEN_W-1:0]);

  assign pend_flags = la_pend_cycle ?
      {pend_fits, pend_tag != cur_bcount[TAG_W-1:0], pend_nonempty} :
      ({pend_within_plus, pend_within, pend_nonempty && pend_fits} & {3{la_pend_be}});

  for (genvar f = 0; f < PEND_CASES; f++) begin : g_choice
    always_comb begin
      logic c_nonempty;
      logic c_stale;
      logic c_fits;
      logic x_eligible;
      logic x_within_plus;
      logic be_open;
      logic turn_send;
      logic next_found;
      choice_t pick;

      // Cycle queue, from the flags when it is pending
      c_nonempty = la_pend_cycle ? f[0] : la_cycle_nonempty;
      c_stale = c_nonempty && (la_pend_cycle ? f[1] : la_cycle_stale);
      c_fits = lead_ok && (la_pend_cycle ? f[2] : la_cycle_fits);
      pick = '0;
      pick.be_class = pointer;
      pick.stale = c_stale;
      pick.send = c_nonempty && !c_stale && !held && c_fits;
      pick.hold = c_nonempty && !c_stale && !held && !c_fits && lead_ok;
      be_open = !c_nonempty || held || pick.hold;

      // Best effort, with the pending class from the flags
      x_eligible = la_pend_be && f[0];
      x_within_plus = f[2];
      turn_send = lead_ok && (la_turn_pend ? (x_eligible && f[1]) : la_turn_send);
      next_found = lead_ok && (x_eligible ? la_with_found : la_open_found);
      if (be_open && !c_stale) begin
        if (turn_send) begin
          pick.be_action = BE_SEND_TURN;
        end else if (next_found) begin
          pick.be_class = x_eligible ? la_with_class : la_open_class;
          pick.passed   = x_eligible ? la_with_passed : la_open_passed;
          if (x_eligible ? (la_with_pend ? x_within_plus : la_with_plus) : la_open_plus) begin
            pick.be_action = BE_SEND_NEW;
          end else begin
            pick.be_action = BE_NEW_EMPTY;
          end
        end
      end

      // Dequeue
      pick.deq = pick.stale || pick.send || (pick.be_action == BE_SEND_TURN) ||
          (pick.be_action == BE_SEND_NEW);
      pick.act = pick.stale || pick.send || (pick.be_action != BE_NONE);
      pick.target = (pick.stale || pick.send) ? QIDX_W'(cur_id) :
          QIDX_W'(NUM_BE_CLASSES + int'(pick.be_class));
      choices[f] = pick;
    end
  end

  assign choice = choices[pend_flags];
  assign cycle_stale = choice.stale;
  assign cycle_send = choice.send;
  assign cycle_hold = choice.hold;
  assign be_action = choice.be_action;
  assign be_class = choice.be_class;
  // Commit the next cycle queue's head early once nothing else can go before the boundary, and
  // nothing else until the boundary is taken
  assign early_fire = can_decide && la_next_ok && (early_open || (la_window && !choice.act));
  assign decide_normal = can_decide && choice.act && !early_open && !early_fire;
  assign deq_send = early_fire || (choice.deq && !choice.stale);
  assign decide = decide_normal || early_fire;
  assign deq_queue = early_fire ? {1'b0, next_id} : choice.target;

  // Register the dequeue towards the queue manager, which applies it on the clock it arrives
  assign deq_fire = early_fire || (decide_normal && choice.deq);
  assign deq_op = (cycle_stale && !early_fire) ? (boundary_demote ? DEQ_DEMOTE : DEQ_DROP) :
      DEQ_SEND;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_valid_q <= 1'b0;
      deq_queue_q <= '0;
      deq_op_q    <= DEQ_SEND;
    end else begin
      deq_valid_q <= deq_fire;
      deq_queue_q <= deq_queue;
      deq_op_q    <= deq_op;
    end
  end

  assign queues.deq_valid = deq_valid_q;
  assign queues.deq_queue = deq_queue_q;
  assign queues.deq_op = deq_op_q;

  // Register the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cooldown     <= 1'b0;
      sent_q       <= 1'b0;
      sent_queue_q <= '0;
      be_action_q  <= BE_NONE;
      be_class_q   <= '0;
      passed_q     <= '0;
      sent_len_q   <= '0;
      stale_drop_q <= 1'b0;
      held         <= 1'b0;
      pointer      <= '0;
      turn         <= 1'b0;
    end else begin
      cooldown <= decide;
      sent_q   <= decide && deq_send;
      if (decide) begin
        sent_queue_q <= deq_queue;
      end
      be_action_q  <= (decide_normal && !cycle_stale && !cycle_send) ? be_action : BE_NONE;
      be_class_q   <= be_class;
      passed_q     <= (decide_normal && !cycle_stale && !cycle_send) ? choice.passed : '0;
      sent_len_q   <= queues.head[deq_queue].length;
      stale_drop_q <= decide_normal && cycle_stale && !boundary_demote;
      if (accept || tmr.step) begin
        held <= 1'b0;
      end else if (can_decide && cycle_hold && !early_open && !early_fire) begin
        held <= 1'b1;
      end
      if (decide_normal && !cycle_stale && !cycle_send) begin
        case (be_action)
          BE_SEND_NEW: begin
            pointer <= be_class;
            turn    <= 1'b1;
          end
          BE_NEW_EMPTY: begin
            pointer <= be_class + 1'b1;
            turn    <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Update deficits a clock after the decision, and clear one on the clock a send is seen to
  // have left its queue empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_check <= 1'b0;
      drained_class <= '0;
    end else begin
      drained_check <= sent_q && sent_queue_q[QIDX_W-1];
      drained_class <= sent_queue_q[BE_CLASS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit      <= '0;
      deficit_plus <= '0;
    end else begin
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        if ((be_action_q != BE_NONE) && (be_class_q == BE_CLASS_W'(c))) begin
          case (be_action_q)
            BE_SEND_TURN: begin
              deficit[c] <= deficit[c] - DEF_W'(sent_len_q);
              deficit_plus[c] <= credit(deficit[c] - DEF_W'(sent_len_q), quantum[c]);
            end
            BE_SEND_NEW: begin
              deficit[c] <= deficit_plus[c] - DEF_W'(sent_len_q);
              deficit_plus[c] <= credit(deficit_plus[c] - DEF_W'(sent_len_q), quantum[c]);
            end
            default: begin
              deficit[c] <= deficit_plus[c];
              deficit_plus[c] <= credit(deficit_plus[c], quantum[c]);
            end
          endcase
        end else if (passed_q[c]) begin
          // Credit a class passed over for time with the quantum of the turn it missed
          deficit[c] <= deficit_plus[c];
          deficit_plus[c] <= credit(deficit_plus[c], quantum[c]);
        end else if (drained_check && (drained_class == BE_CLASS_W'(c)) &&
                     !queues.nonempty[NUM_BE_CLASSES+c]) begin
          deficit[c] <= '0;
          deficit_plus[c] <= DEF_W'(quantum[c]);
        end else begin
          deficit_plus[c] <= credit(deficit[c], quantum[c]);
        end
      end
    end
  end

  // Add a quantum, holding at the largest deficit
  function automatic logic [DEF_W-1:0] credit(input logic [DEF_W-1:0] value,
                                              input logic [QUANTUM_W-1:0] amount);
    logic [DEF_W:0] sum;
    sum = {1'b0, value} + (DEF_W + 1)'(amount);
    return sum[DEF_W] ? '1 : sum[DEF_W-1:0];
  endfunction

  // Order boundaries and orphan flushes
  assign accept = tmr.boundary && tmr.boundary_ready;
  assign tmr.boundary_ready = rst_n && ((state == ST_RUN) || (state == ST_STOP));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= ST_STOP;
      orphan_flush     <= 1'b0;
      cur_id           <= '0;
      cur_bcount       <= '0;
      cur_n            <= N_W'(MAX_N);
      cur_bank         <= 1'b0;
      step_gen         <= '0;
      orphan_valid     <= 1'b0;
      orphan_mask      <= '0;
      orphan_demote    <= 1'b0;
      orphan_class     <= '0;
      cycle_running    <= 1'b0;
      cycle_boundary   <= 1'b0;
      cycle_id_out     <= '0;
      cycle_bcount_out <= '0;
      cycle_n_out      <= '0;
      cycle_bank_out   <= 1'b0;
    end else begin
      orphan_valid   <= 1'b0;
      cycle_boundary <= 1'b0;
      if (tmr.step) begin
        step_gen <= step_gen + 1'b1;
      end
      case (state)
        ST_STOP, ST_RUN: begin
          if (accept) begin
            // Take the boundary, flushing in the same clock
            cur_id       <= tmr.cycle_id;
            cur_bcount   <= tmr.bcount;
            cur_n        <= tmr.n;
            cur_bank     <= tmr.bank;
            orphan_flush <= 1'b0;
            state        <= ST_FLUSH;
          end else if (orphan_start && tmr.running) begin
            orphan_flush  <= 1'b1;
            orphan_valid  <= 1'b1;
            orphan_mask   <= orphans;
            orphan_demote <= boundary_demote;
            orphan_class  <= cfg.port_cfg[PORT][cur_bank].demote_class;
            state         <= ST_FLUSH;
          end else if (!tmr.running) begin
            cycle_running <= 1'b0;
            state         <= ST_STOP;
          end
        end
        ST_FLUSH: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (queues.flush_done) begin
            // Publish the new cycle once the flush is done
            if (!orphan_flush) begin
              cycle_running    <= tmr.running;
              cycle_boundary   <= 1'b1;
              cycle_id_out     <= cur_id;
              cycle_bcount_out <= cur_bcount;
              cycle_n_out      <= cur_n;
              cycle_bank_out   <= cur_bank;
            end
            state <= ST_RESUME;
          end
        end
        ST_RESUME: begin
          state <= tmr.running ? ST_RUN : ST_STOP;
        end
        default: begin
          state <= ST_STOP;
        end
      endcase
    end
  end

  // Flush the ending queue and every nonempty orphan on the clock a boundary is taken. A dequeue
  // of the clock before is applied ahead of the detach by the queue manager. Orphans are taken
  // from a registered copy of nonempty, because one that fills meanwhile gets an orphan flush.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_nonempty_q <= '0;
    end else begin
      cycle_nonempty_q <= queues.nonempty[MAX_N-1:0];
    end
  end

  assign queues.flush_valid = accept || orphan_valid;
  assign queues.flush_mask = accept ? (tmr.flush_mask | (cycle_nonempty_q & ~new_valid_ids)) :
      orphan_mask;
  assign queues.flush_demote = accept ? cfg.port_cfg[PORT][tmr.bank].boundary_demote :
      orphan_demote;
  assign queues.flush_class = accept ? cfg.port_cfg[PORT][tmr.bank].demote_class : orphan_class;

  // Published cycle of this port
  assign cycle.running[PORT] = cycle_running;
  assign cycle.boundary[PORT] = cycle_boundary;
  assign cycle.cycle_id[PORT] = cycle_id_out;
  assign cycle.bcount[PORT] = cycle_bcount_out;
  assign cycle.n[PORT] = cycle_n_out;
  assign cycle.bank[PORT] = cycle_bank_out;

  // Build the commit from the head, which holds until the second clock after the dequeue
  always_comb begin
    desc_t head_sent;
    head_sent = queues.head[sent_queue_q];
    push_entry = '0;
    push_entry.commit.desc = head_sent;
    push_entry.commit.cycle_id = sent_id_q;
    push_entry.commit.acct.port = PORT_W'(PORT);
    if (!sent_queue_q[QIDX_W-1]) begin
      push_entry.commit.acct.kind = ACCT_RESERVE;
      push_entry.commit.rewrite   = REWRITE_CYCLE;
    end else begin
      push_entry.commit.acct.kind = ACCT_SHARED;
      push_entry.commit.acct.cls  = sent_queue_q[BE_CLASS_W-1:0];
      push_entry.commit.rewrite   = head_sent.detnet ? REWRITE_DEMOTED : REWRITE_NONE;
    end
    push_entry.wire_time = MODEL_W'({
      (LEN_W + 1)'(head_sent.length) + (LEN_W + 1)'(overhead), 4'b0000
    });
    push_entry.step_gen = step_gen;
    push_entry.bank = cur_bank;
    push_entry.early = sent_early_q;
  end
  assign push_valid = sent_q;

  gt_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(COMMIT_DEPTH)
  ) u_commit_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(commit_push_ready),
      .push_data (push_entry),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_entry),
      .count     (commit_count)
  );

  // Discard a DetNet commit held past its boundary
  assign pop_discard = (pop_entry.commit.rewrite == REWRITE_CYCLE) &&
      (pop_entry.commit.desc.tag != cur_bcount[TAG_W-1:0]) &&
      !(pop_entry.early && (pop_entry.commit.desc.tag == (cur_bcount[TAG_W-1:0] + 1'b1)));
  assign pop_ready = commit_lane.ready[PORT];

  always_comb begin
    commit_t out;
    out = pop_entry.commit;
    out.discard = pop_discard;
    commit_lane.commit[PORT] = out;
  end
  assign commit_lane.valid[PORT] = pop_valid;

  // Log every commit that will reach the rewriter
  always_comb begin
    log_push_entry           = '0;
    log_push_entry.length    = pop_entry.commit.desc.length;
    log_push_entry.wire_time = pop_entry.wire_time;
    log_push_entry.check     = (pop_entry.commit.rewrite == REWRITE_CYCLE);
    log_push_entry.tag       = pop_entry.commit.desc.tag;
    log_push_entry.step_gen  = pop_entry.step_gen;
    log_push_entry.bank      = pop_entry.bank;
    log_push_entry.rewrite   = pop_entry.commit.rewrite;
    log_push_entry.early     = pop_entry.early;
  end
  assign log_push_valid = pop_valid && pop_ready && !pop_discard;

  gt_fifo #(
      .WIDTH($bits(depart_log_t)),
      .DEPTH(LOG_DEPTH)
  ) u_commit_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(log_push_valid),
      .push_ready(log_push_ready),
      .push_data (log_push_entry),
      .pop_valid (depart.log_valid),
      .pop_ready (depart.log_ready),
      .pop_data  (depart.log_entry),
      .count     (log_count)
  );

  // Report drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_drop_q <= 1'b0;
      discard_step_q <= 1'b0;
      discard_wire_q <= '0;
    end else begin
      discard_drop_q <= pop_valid && pop_ready && pop_discard;
      discard_wire_q <= (pop_valid && pop_ready && pop_discard) ? pop_entry.wire_time : '0;
      discard_step_q <= (pop_entry.step_gen != step_gen);
    end
  end

  assign stat.drop_valid = stale_drop_q || discard_drop_q;
  assign stat.drop_reason = stale_drop_q ? DROP_STALE :
      (!discard_drop_q ? DROP_NONE : (discard_step_q ? DROP_PTP_STEP : DROP_BOUNDARY));

  // Close the departure check from a forward step until its time left has been converted
  assign step_forward = tmr.step && !tmr.step_delta_ns[TIME_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_block <= '0;
    end else if (step_forward) begin
      step_block <= STEP_BLOCK_W'(STEP_BLOCK_CLOCKS);
    end else if (step_block != '0) begin
      step_block <= step_block - 1'b1;
    end
  end

  // Hold DetNet departures after a boundary until the limits follow the new time left, and note
  // whether the boundary followed the cycle that early frames were committed for
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_block <= '0;
      follow_now     <= 1'b0;
    end else begin
      if (accept) begin
        boundary_block <= BOUNDARY_BLOCK_W'(BOUNDARY_BLOCK_CLOCKS);
        follow_now     <= !tmr.resync && (tmr.cycle_id == next_id);
      end else if (boundary_block != '0) begin
        boundary_block <= boundary_block - 1'b1;
      end
    end
  end

  // Limits for the departure check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depart.tag_now      <= '0;
      depart.step_gen_now <= '0;
      depart.drain        <= '0;
      depart.bound        <= '0;
      depart.limit        <= '0;
      depart.check_hold   <= 1'b0;
      depart.follow_now   <= 1'b0;
      depart.bank_now     <= 1'b0;
    end else begin
      depart.tag_now      <= cur_bcount[TAG_W-1:0];
      depart.step_gen_now <= step_gen;
      depart.drain        <= drain;
      depart.check_hold   <= step_forward || (step_block != '0) || accept || (boundary_block != '0);
      depart.follow_now   <= follow_now;
      depart.bank_now     <= cur_bank;
      if (step_forward || (step_block != '0)) begin
        depart.bound <= '0;
        depart.limit <= '0;
      end else begin
        depart.bound <= bound_u;
        depart.limit <= (bound_u > guard_wide) ? bound_u - guard_wide : '0;
      end
    end
  end

endmodule
