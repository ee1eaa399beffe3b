// Egress scheduler of one port

module gt_egress_scheduler
  import gt_pkg::*;
  import gt_egress_pkg::*;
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

  localparam int AVAIL_W = LEN_W + 3;
  localparam int PEND_CASES = 8;
  localparam int DEF_W = QUANTUM_W + 2;
  localparam int QUEUE_ROOM = 2;
  localparam int LOG_ROOM = LOG_DEPTH - COMMIT_DEPTH - 2;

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

  // Sequence and cycle state
  state_e                                          state;
  logic        [       CYCLE_W-1:0]                cur_id;
  logic        [         TAG_W-1:0]                cur_tag;
  logic        [           N_W-1:0]                cur_n;
  logic                                            cur_bank;
  logic        [               1:0]                step_gen;
  logic                                            held;
  logic                                            cooldown;
  logic        [      SETTLE_W-1:0]                settle;
  logic                                            accept;
  logic                                            orphan_start;

  // Early commits towards the next boundary
  logic        [       CYCLE_W-1:0]                next_id;
  logic                                            early_open;
  logic                                            early_fire;
  logic                                            la_next_ok;
  logic                                            la_window;
  logic        [       MODEL_W-1:0]                held_wire;
  logic                                            early_room;
  logic                                            sent_early_q;
  logic                                            rebase;
  logic        [               1:0]                early_gap;

  // Owner of the allowance term
  logic                                            owner_set;
  logic                                            owner_clear;
  logic                                            window_ok;
  logic        [       MODEL_W-1:0]                allow_u;

  // Settings of the bank in force
  logic        [              15:0]                guard_ns;
  logic        [              15:0]                allowance_ns;
  logic        [              15:0]                lead_ns;
  logic        [               7:0]                overhead;
  logic        [   BYTE_TIME_W-1:0]                byte_time;
  logic                                            boundary_demote;
  logic        [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum;

  // Transmit model
  logic                                            rate_valid;
  logic        [       MODEL_W-1:0]                drain;
  logic        [       MODEL_W-1:0]                guard_wide;
  logic        [       MODEL_W-1:0]                bound_u;
  logic        [       MODEL_W-1:0]                bound_next;
  logic        [       MODEL_W-1:0]                limit_next;
  logic        [              15:0]                step_ns;
  logic        [       MODEL_W-1:0]                step_u;
  logic                                            lead_ok;
  logic signed [       AVAIL_W-1:0]                avail_len_ahead;

  // Look-ahead stage
  logic                                            pend_valid;
  logic        [        QIDX_W-1:0]                pend_queue;
  logic                                            la_pend_cycle;
  logic                                            la_pend_be;
  logic        [        QIDX_W-1:0]                la_pend_queue;
  logic                                            la_turn_send;
  logic                                            la_turn_pend;
  logic                                            la_open_found;
  logic        [    BE_CLASS_W-1:0]                la_open_class;
  logic                                            la_open_plus;
  logic                                            la_with_found;
  logic        [    BE_CLASS_W-1:0]                la_with_class;
  logic                                            la_with_pend;
  logic                                            la_with_plus;
  logic        [NUM_BE_CLASSES-1:0]                la_open_passed;
  logic        [NUM_BE_CLASSES-1:0]                la_with_passed;
  logic                                            la_cycle_nonempty;
  logic                                            la_cycle_stale;
  logic                                            la_cycle_fits;
  logic signed [       AVAIL_W-1:0]                la_avail;

  // Decision
  logic                                            can_decide;
  logic        [         LEN_W-1:0]                pend_len;
  logic        [         TAG_W-1:0]                pend_tag;
  logic        [               2:0]                pend_flags;
  choice_t     [    PEND_CASES-1:0]                choices;
  choice_t                                         choice;
  logic                                            pend_nonempty;
  logic                                            pend_fits;
  logic                                            pend_within;
  logic                                            pend_within_plus;
  logic                                            cycle_stale;
  logic                                            cycle_send;
  logic                                            cycle_hold;
  logic        [    BE_CLASS_W-1:0]                pointer;
  be_action_e                                      be_action;
  logic        [    BE_CLASS_W-1:0]                be_class;
  logic                                            decide;
  logic                                            decide_normal;
  logic                                            deq_send;
  logic        [        QIDX_W-1:0]                deq_queue;
  logic                                            deq_fire;
  deq_op_e                                         deq_op;
  logic                                            deq_valid_q;
  logic        [        QIDX_W-1:0]                deq_queue_q;
  deq_op_e                                         deq_op_q;

  // Registered decision
  logic                                            sent_q;
  logic        [        QIDX_W-1:0]                sent_queue_q;
  logic        [         LEN_W-1:0]                sent_len_q;
  logic                                            stale_drop_q;

  // Commit buffer and log
  logic                                            commit_push_ready;
  logic                                            pop_valid;
  logic        [  COMMIT_CNT_W-1:0]                commit_count;
  logic                                            pop_discard;
  logic                                            log_push_ready;
  logic        [     LOG_CNT_W-1:0]                log_count;
  logic                                            discard_drop_q;
  logic        [       MODEL_W-1:0]                discard_wire_q;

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
      .remain_commit_ns(tmr.remain_commit_ns),
      .next_len_ns    (tmr.ahead_len_ns),
      .step_ns        (step_ns),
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
      .bound_next     (bound_next),
      .limit_next     (limit_next),
      .step_u         (step_u),
      .lead_ok        (lead_ok),
      .avail_len_ahead(avail_len_ahead)
  );

  // Boundary ordering and flushes
  gt_egress_boundary #(
      .PORT(PORT)
  ) u_boundary (
      .clk            (clk),
      .rst_n          (rst_n),
      .tmr            (tmr),
      .queues         (queues),
      .cycle          (cycle),
      .cfg            (cfg),
      .depart         (depart),
      .boundary_demote(boundary_demote),
      .next_id        (next_id),
      .drain          (drain),
      .bound_u        (bound_u),
      .guard_wide     (guard_wide),
      .bound_next     (bound_next),
      .limit_next     (limit_next),
      .step_u         (step_u),
      .step_ns        (step_ns),
      .state          (state),
      .accept         (accept),
      .cur_id         (cur_id),
      .cur_tag        (cur_tag),
      .cur_n          (cur_n),
      .cur_bank       (cur_bank),
      .step_gen       (step_gen),
      .orphan_start   (orphan_start),
      .settle         (settle)
  );

  // Decide every other clock at most
  assign can_decide = (state == ST_RUN) && tmr.running && !tmr.boundary && !cooldown &&
      rate_valid && (settle == '0) && !orphan_start && (commit_count <= COMMIT_CNT_W'(QUEUE_ROOM)) &&
      (log_count <= LOG_CNT_W'(LOG_ROOM)) && commit_push_ready && log_push_ready &&
      !(pop_valid && pop_discard);

  // Look ahead: compare every head a clock before the decision. The queue of the latest decision
  // (pending) shows its new head only on the clock of the next decision, so its flags are left
  // open here and both searches are kept, one with it eligible and one without.
  assign pend_valid = cooldown;
  assign pend_queue = sent_queue_q;

  // Look ahead at the cycle queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_pend_cycle     <= 1'b0;
      la_pend_queue     <= '0;
      la_cycle_nonempty <= 1'b0;
      la_cycle_stale    <= 1'b0;
      la_cycle_fits     <= 1'b0;
      la_avail          <= '0;
      la_next_ok        <= 1'b0;
      la_window         <= 1'b0;
    end else begin
      la_pend_cycle <= pend_valid && !pend_queue[QIDX_W-1];
      la_pend_queue <= pend_queue;
      la_cycle_nonempty <= queues.nonempty[{1'b0, cur_id}];
      la_cycle_stale <= queues.nonempty[{1'b0, cur_id}] &&
          (queues.head[{1'b0, cur_id}].tag != cur_tag);
      la_cycle_fits <= queues.nonempty[{1'b0, cur_id}] &&
          ($signed(AVAIL_W'(queues.head[{1'b0, cur_id}].length)) <= avail_len_ahead);
      la_avail <= avail_len_ahead;
      la_next_ok        <= !(pend_valid && (pend_queue == {1'b0, next_id})) && (early_gap == '0) &&
          queues.nonempty[{1'b0, next_id}] &&
          (queues.head[{1'b0, next_id}].tag == (cur_tag + 1'b1)) &&
          early_room;
      la_window <= window_ok;
    end
  end

  // Look ahead at the best-effort classes
  gt_egress_dwrr #(
      .AVAIL_W(AVAIL_W),
      .DEF_W  (DEF_W)
  ) u_dwrr (
      .clk             (clk),
      .rst_n           (rst_n),
      .queues          (queues),
      .quantum         (quantum),
      .avail_len_ahead (avail_len_ahead),
      .pend_valid      (pend_valid),
      .pend_queue      (pend_queue),
      .la_pend_class   (la_pend_queue[BE_CLASS_W-1:0]),
      .pend_len        (pend_len),
      .decide_normal   (decide_normal),
      .cycle_stale     (cycle_stale),
      .cycle_send      (cycle_send),
      .be_action       (be_action),
      .be_class        (be_class),
      .choice_passed   (choice.passed),
      .sent_q          (sent_q),
      .sent_queue_q    (sent_queue_q),
      .sent_len_q      (sent_len_q),
      .la_pend_be      (la_pend_be),
      .la_turn_send    (la_turn_send),
      .la_turn_pend    (la_turn_pend),
      .la_open_found   (la_open_found),
      .la_open_class   (la_open_class),
      .la_open_plus    (la_open_plus),
      .la_with_found   (la_with_found),
      .la_with_class   (la_with_class),
      .la_with_pend    (la_with_pend),
      .la_with_plus    (la_with_plus),
      .la_open_passed  (la_open_passed),
      .la_with_passed  (la_with_passed),
      .pointer         (pointer),
      .pend_within     (pend_within),
      .pend_within_plus(pend_within_plus)
  );

  // Next cycle queue
  assign next_id = ((N_W'(cur_id) + 1'b1) == cur_n) ? '0 : cur_id + 1'b1;

  // Decide: work out the choice for each value of the pending queue's three flags from registered
  // state alone, and let the flags, compared from its new head, pick one at the end
  assign pend_len = pend_nonempty ? queues.head[la_pend_queue].length : '0;
  assign pend_tag = pend_nonempty ? queues.head[la_pend_queue].tag : '0;
  assign pend_nonempty = queues.nonempty[la_pend_queue];
  // Compare the pending head with the room of the look-ahead, so that every head of the decision
  // meets one room
  assign pend_fits = !la_avail[AVAIL_W-1] &&
      ((|la_avail[AVAIL_W-2:LEN_W]) || (pend_len <= la_avail[LEN_W-1:0]));

  assign pend_flags = la_pend_cycle ?
      {pend_fits, pend_tag != cur_tag, pend_nonempty} :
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
      sent_len_q   <= '0;
      stale_drop_q <= 1'b0;
      held         <= 1'b0;
    end else begin
      cooldown <= decide;
      sent_q   <= decide && deq_send;
      if (decide) begin
        sent_queue_q <= deq_queue;
      end
      sent_len_q   <= queues.head[deq_queue].length;
      stale_drop_q <= decide_normal && cycle_stale && !boundary_demote;
      if (accept || tmr.step) begin
        held <= 1'b0;
      end else if (can_decide && cycle_hold && !early_open && !early_fire) begin
        held <= 1'b1;
      end
    end
  end

  // Commit path with early commits
  gt_egress_commit #(
      .PORT(PORT)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .queues           (queues),
      .commit_lane      (commit_lane),
      .depart           (depart),
      .stat             (stat),
      .state            (state),
      .accept           (accept),
      .cur_id           (cur_id),
      .cur_tag          (cur_tag),
      .cur_bank         (cur_bank),
      .step_gen         (step_gen),
      .settle           (settle),
      .next_id          (next_id),
      .early_fire       (early_fire),
      .sent_q           (sent_q),
      .sent_queue_q     (sent_queue_q),
      .sent_len_q       (sent_len_q),
      .stale_drop_q     (stale_drop_q),
      .overhead         (overhead),
      .allow_u          (allow_u),
      .owner_set        (owner_set),
      .early_open       (early_open),
      .early_room       (early_room),
      .early_gap        (early_gap),
      .sent_early_q     (sent_early_q),
      .held_wire        (held_wire),
      .rebase           (rebase),
      .owner_clear      (owner_clear),
      .commit_count     (commit_count),
      .commit_push_ready(commit_push_ready),
      .log_count        (log_count),
      .log_push_ready   (log_push_ready),
      .pop_valid        (pop_valid),
      .pop_discard      (pop_discard),
      .discard_drop_q   (discard_drop_q),
      .discard_wire_q   (discard_wire_q)
  );

endmodule
