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

  localparam int RATE_W = 17;
  localparam logic [31:0] RATE_DIVIDEND = 32'd4096000000;
  localparam int RATE_STEPS = 32;
  localparam int RATE_CNT_W = $clog2(RATE_STEPS + 1);
  localparam int MARGIN_CLOCKS = 14;
  localparam int SLICE_W = 6;
  localparam int SLICES = 3;
  localparam int PART_W = 16 + SLICE_W;
  localparam int NUM_CONV = 4;
  localparam int CONV_REMAIN = 0;
  localparam int CONV_GUARD = 1;
  localparam int CONV_ALLOW = 2;
  localparam int CONV_LEAD = 3;
  localparam int SETTLE_CLOCKS = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);
  localparam int REMAIN_STEP_NS = 8;
  localparam int STEP_BLOCK_CLOCKS = 4;
  localparam int STEP_BLOCK_W = $clog2(STEP_BLOCK_CLOCKS + 1);
  localparam int PROD_W = 16 + RATE_W;
  localparam int LEN_S_W = MODEL_W - 2;
  localparam int DEF_W = QUANTUM_W + 2;
  localparam int COMMIT_DEPTH = 4;
  localparam int LOG_DEPTH = 64;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int QUEUE_ROOM = 2;
  localparam int LOG_ROOM = LOG_DEPTH - COMMIT_DEPTH - 2;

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

  // Commit buffer entry: the commit and what the log needs
  typedef struct packed {
    commit_t            commit;
    logic [MODEL_W-1:0] wire_time;
    logic [1:0]         step_gen;
    logic               bank;
  } pending_t;

  // Sequence and cycle state
  state_e                                          state;
  logic                                            orphan_flush;
  logic        [       CYCLE_W-1:0]                cur_id;
  logic        [      BCOUNT_W-1:0]                cur_bcount;
  logic        [           N_W-1:0]                cur_n;
  logic                                            cur_bank;
  logic        [         MAX_N-1:0]                valid_ids;
  logic        [         MAX_N-1:0]                orphans;
  logic        [         MAX_N-1:0]                new_valid_ids;
  logic        [               1:0]                step_gen;
  logic                                            held;
  logic                                            cooldown;
  logic        [      SETTLE_W-1:0]                settle;
  logic        [      REMAIN_W-1:0]                remain_last;
  logic                                            remain_jump;
  logic                                            accept;
  logic                                            orphan_valid;
  logic        [         MAX_N-1:0]                cycle_nonempty_q;
  logic        [         MAX_N-1:0]                orphan_mask;
  logic                                            orphan_demote;
  logic        [    BE_CLASS_W-1:0]                orphan_class;
  logic                                            step_forward;
  logic        [  STEP_BLOCK_W-1:0]                step_block;

  // Settings of the bank in force
  logic        [              15:0]                guard_ns;
  logic        [              15:0]                allowance_ns;
  logic        [              15:0]                lead_ns;
  logic        [               7:0]                overhead;
  logic        [   BYTE_TIME_W-1:0]                byte_time;
  logic                                            boundary_demote;
  logic        [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum;

  // Rate divider
  logic        [   BYTE_TIME_W-1:0]                rate_input;
  logic                                            rate_valid;
  logic                                            rate_busy;
  logic        [    RATE_CNT_W-1:0]                rate_count;
  logic        [              31:0]                rate_dividend;
  logic        [     BYTE_TIME_W:0]                rate_rem;
  logic        [              31:0]                rate_quotient;
  logic        [        RATE_W-1:0]                rate;
  logic        [   BYTE_TIME_W+1:0]                rate_shift;

  // Model in sixteenths of a byte time
  logic        [        PROD_W-1:0]                remain_prod;
  logic        [        PROD_W-1:0]                guard_prod;
  logic        [        PROD_W-1:0]                allow_prod;
  logic        [        PROD_W-1:0]                lead_prod;
  logic        [       MODEL_W-1:0]                drain;
  logic        [       MODEL_W-1:0]                margin;
  logic        [       MODEL_W-1:0]                guard_u;
  logic        [       MODEL_W-1:0]                guard_wide;
  logic        [       MODEL_W-1:0]                allow_u;
  logic        [       MODEL_W-1:0]                lead_u;
  logic        [       MODEL_W-1:0]                bound_u;
  logic        [       MODEL_W-1:0]                busy;
  logic        [       MODEL_W-1:0]                queued;
  logic        [       MODEL_W-1:0]                busy_eff;
  logic        [       MODEL_W-1:0]                start_u;
  logic signed [       MODEL_W+1:0]                limit_s;
  logic signed [       MODEL_W+1:0]                room_s;
  logic signed [       MODEL_W+1:0]                lead_room_s;
  logic signed [       LEN_S_W-1:0]                avail_len;
  logic                                            lead_ok;
  logic        [           LEN_W:0]                wire_hist_1;
  logic        [           LEN_W:0]                wire_hist_2;
  logic        [           LEN_W:0]                wire_hist_3;
  logic        [           LEN_W:0]                wire_hist_4;
  logic        [       MODEL_W-1:0]                busy_start;
  logic                                            commit_land;
  logic        [       MODEL_W-1:0]                commit_wire;
  logic        [       MODEL_W-1:0]                queue_less;
  logic        [       MODEL_W-1:0]                held_back;
  logic        [       MODEL_W-1:0]                floor_u;
  logic        [         LEN_W+2:0]                wire_recent;

  // Decision
  logic                                            can_decide;
  logic                                            orphan_start;
  logic        [         LEN_W-1:0]                head_len;
  logic        [         TAG_W-1:0]                head_tag;
  logic                                            nonempty_c;
  logic                                            cycle_stale;
  logic                                            cycle_fits;
  logic                                            cycle_send;
  logic                                            cycle_hold;
  logic                                            be_open;
  logic        [NUM_BE_CLASSES-1:0]                be_eligible;
  logic        [NUM_BE_CLASSES-1:0][    LEN_W-1:0] be_len;
  logic        [    BE_CLASS_W-1:0]                pointer;
  logic                                            turn;
  logic        [NUM_BE_CLASSES-1:0][    DEF_W-1:0] deficit;
  logic        [NUM_BE_CLASSES-1:0][    DEF_W-1:0] deficit_plus;
  logic                                            turn_send;
  logic        [NUM_BE_CLASSES-1:0]                within_deficit;
  logic        [NUM_BE_CLASSES-1:0]                within_deficit_plus;
  logic                                            next_found;
  logic        [    BE_CLASS_W-1:0]                next_class;
  be_action_e                                      be_action;
  logic        [    BE_CLASS_W-1:0]                be_class;
  logic                                            decide;
  logic                                            deq_send;
  logic        [        QIDX_W-1:0]                deq_queue;

  // Registered decision
  logic                                            sent_q;
  logic        [        QIDX_W-1:0]                sent_queue_q;
  be_action_e                                      be_action_q;
  logic        [    BE_CLASS_W-1:0]                be_class_q;
  logic        [         LEN_W-1:0]                sent_len_q;
  logic                                            stale_drop_q;

  // Commit buffer and log
  pending_t                                        push_entry;
  logic                                            push_valid;
  logic                                            commit_push_ready;
  pending_t                                        pop_entry;
  logic                                            pop_valid;
  logic                                            pop_ready;
  logic        [  COMMIT_CNT_W-1:0]                commit_count;
  logic                                            pop_discard;
  depart_log_t                                     log_push_entry;
  logic                                            log_push_valid;
  logic                                            log_push_ready;
  logic        [     LOG_CNT_W-1:0]                log_count;
  logic                                            discard_drop_q;
  logic                                            discard_step_q;
  logic        [       MODEL_W-1:0]                discard_wire_q;

  // Published cycle
  logic                                            cycle_running;
  logic                                            cycle_boundary;
  logic        [       CYCLE_W-1:0]                cycle_id_out;
  logic        [      BCOUNT_W-1:0]                cycle_bcount_out;
  logic        [           N_W-1:0]                cycle_n_out;
  logic                                            cycle_bank_out;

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

  // Convert the byte time into bytes per ns times 4096, one quotient bit a clock
  assign rate_shift = {rate_rem, rate_dividend[31]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_input    <= '0;
      rate_valid    <= 1'b0;
      rate_busy     <= 1'b0;
      rate_count    <= '0;
      rate_dividend <= '0;
      rate_rem      <= '0;
      rate_quotient <= '0;
      rate          <= '0;
    end else if (!rate_busy) begin
      if (!rate_valid || (rate_input != byte_time)) begin
        rate_valid    <= 1'b0;
        rate_busy     <= (byte_time != '0);
        rate_input    <= byte_time;
        rate_count    <= '0;
        rate_dividend <= RATE_DIVIDEND;
        rate_rem      <= '0;
        rate_quotient <= '0;
      end
    end else if (rate_count == RATE_CNT_W'(RATE_STEPS)) begin
      rate_busy  <= 1'b0;
      rate_valid <= 1'b1;
      rate       <= (|rate_quotient[31:RATE_W]) ? '1 : rate_quotient[RATE_W-1:0];
    end else begin
      if (rate_shift >= {2'b00, rate_input}) begin
        rate_rem      <= (BYTE_TIME_W + 1)'(rate_shift - {2'b00, rate_input});
        rate_quotient <= {rate_quotient[30:0], 1'b1};
      end else begin
        rate_rem      <= (BYTE_TIME_W + 1)'(rate_shift);
        rate_quotient <= {rate_quotient[30:0], 1'b0};
      end
      rate_dividend <= {rate_dividend[30:0], 1'b0};
      rate_count    <= rate_count + 1'b1;
    end
  end

  // Multiply times in ns by the rate over two clocks, in three slices of rate bits
  logic [NUM_CONV-1:0][15:0] conv_in;
  logic [NUM_CONV-1:0][SLICES-1:0][SLICE_W-1:0] rate_copy;
  logic [NUM_CONV-1:0][SLICES-1:0][PART_W-1:0] conv_part;
  logic [NUM_CONV-1:0][PROD_W-1:0] conv_sum;

  assign conv_in[CONV_REMAIN] = tmr.remain_now_ns;
  assign conv_in[CONV_GUARD]  = guard_ns;
  assign conv_in[CONV_ALLOW]  = allowance_ns;
  assign conv_in[CONV_LEAD]   = lead_ns;

  // Keep a copy of the rate per product to limit its fan-out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_copy <= '0;
      conv_part <= '0;
      conv_sum  <= '0;
    end else begin
      for (int i = 0; i < NUM_CONV; i++) begin
        rate_copy[i] <= (SLICES * SLICE_W)'(rate);
        for (int j = 0; j < SLICES; j++) begin
          conv_part[i][j] <= slice_product(conv_in[i], rate_copy[i][j]);
        end
        conv_sum[i] <= PROD_W'(conv_part[i][0]) + (PROD_W'(conv_part[i][1]) << SLICE_W) +
            (PROD_W'(conv_part[i][2]) << (2 * SLICE_W));
      end
    end
  end

  // Multiply 16 bits by 6, as six shifted partial products
  function automatic logic [PART_W-1:0] slice_product(input logic [15:0] value,
                                                      input logic [SLICE_W-1:0] slice);
    logic [PART_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < SLICE_W; k++) begin
      if (slice[k]) begin
        sum = sum + (PART_W'(value) << k);
      end
    end
    return sum;
  endfunction

  // Convert times in ns into model units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_prod <= '0;
      guard_prod  <= '0;
      allow_prod  <= '0;
      lead_prod   <= '0;
      drain       <= '0;
      margin      <= '0;
      guard_u     <= '0;
      allow_u     <= '0;
      lead_u      <= '0;
      bound_u     <= '0;
      guard_wide  <= '0;
    end else begin
      remain_prod <= conv_sum[CONV_REMAIN];
      guard_prod <= conv_sum[CONV_GUARD];
      allow_prod <= conv_sum[CONV_ALLOW];
      lead_prod <= conv_sum[CONV_LEAD];
      drain <= MODEL_W'((PROD_W'(rate) * 5) >> 9);
      margin <= MODEL_W'(drain * MARGIN_CLOCKS);
      guard_u <= MODEL_W'((guard_prod + 255) >> 8);
      guard_wide <= guard_u + {drain[MODEL_W-3:0], 2'b00};
      allow_u <= MODEL_W'((allow_prod + 255) >> 8);
      lead_u <= MODEL_W'(lead_prod >> 8);
      bound_u     <= ((remain_prod >> 8) > PROD_W'(margin)) ?
          MODEL_W'((remain_prod >> 8) - PROD_W'(margin)) : '0;
    end
  end

  // Follow the model: busy time, bytes the MAC has not taken, and the start of a new frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      busy_start  <= '0;
      commit_land <= 1'b0;
      commit_wire <= '0;
      queue_less  <= '0;
      queued      <= '0;
      held_back   <= '0;
      floor_u     <= '0;
      busy_eff    <= '0;
      start_u     <= '0;
      limit_s     <= '0;
      room_s      <= '0;
      lead_room_s <= '0;
    end else begin
      // A commit lands in two clocks: the start first, then the frame's wire time
      floor_u <= (held_back > allow_u) ? held_back : allow_u;
      busy_start <= (busy > floor_u) ? busy - drain : floor_u - drain;
      commit_land <= sent_q;
      commit_wire <= sent_q ? pending_wire(sent_len_q, overhead) : '0;
      if (commit_land) begin
        busy <= busy_start + commit_wire - drain;
      end else begin
        busy <= (busy > drain) ? busy - drain : '0;
      end
      queue_less <= (depart.taken_valid ? depart.taken_wire : '0) + discard_wire_q;
      queued <= queue_next(queued, commit_wire, queue_less);
      held_back <= depart.mac_backlog + queued;
      busy_eff <= (busy > held_back) ? busy : held_back;
      start_u <= (busy_eff > allow_u) ? busy_eff : allow_u;
      limit_s <= $signed({2'b00, bound_u}) - $signed({2'b00, guard_u});
      room_s <= limit_s - $signed({2'b00, start_u});
      lead_room_s <= $signed({2'b00, lead_u}) - $signed({2'b00, start_u});
    end
  end

  // Queue total after commits, frames taken by the MAC and discards
  function automatic logic [MODEL_W-1:0] queue_next(input logic [MODEL_W-1:0] value,
                                                    input logic [MODEL_W-1:0] add,
                                                    input logic [MODEL_W-1:0] less);
    logic [MODEL_W+1:0] sum;
    sum = {2'b00, value} + {2'b00, add} - {2'b00, less};
    return sum[MODEL_W+1] ? '0 : MODEL_W'(sum);
  endfunction

  // Wire time of a frame in model units
  function automatic logic [MODEL_W-1:0] pending_wire(input logic [LEN_W-1:0] length,
                                                      input logic [7:0] over);
    return MODEL_W'({(LEN_W + 1)'(length) + (LEN_W + 1)'(over), 4'b0000});
  endfunction

  // Room in bytes for the next decision, less the frames committed since the model last saw them
  assign wire_recent = (sent_q ? (LEN_W + 3)'(sent_len_q) + (LEN_W + 3)'(overhead) : '0) +
      (LEN_W + 3)'(wire_hist_1) + (LEN_W + 3)'(wire_hist_2) + (LEN_W + 3)'(wire_hist_3) +
      (LEN_W + 3)'(wire_hist_4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wire_hist_1 <= '0;
      wire_hist_2 <= '0;
      wire_hist_3 <= '0;
      wire_hist_4 <= '0;
      avail_len   <= '0;
      lead_ok     <= 1'b0;
    end else begin
      wire_hist_1 <= sent_q ? (LEN_W + 1)'(sent_len_q) + (LEN_W + 1)'(overhead) : '0;
      wire_hist_2 <= wire_hist_1;
      wire_hist_3 <= wire_hist_2;
      wire_hist_4 <= wire_hist_3;
      avail_len <= $signed(
          LEN_S_W'(room_s >>> 4)
      ) - $signed(
          LEN_S_W'(overhead)
      ) - $signed(
          LEN_S_W'(wire_recent)
      );
      lead_ok <= (lead_room_s - $signed((MODEL_W + 2)'({wire_recent, 4'b0000}))) > 0;
    end
  end

  // Current cycle queue and orphaned cycle queues
  assign valid_ids = MAX_N'((9'd1 << cur_n) - 9'd1);
  assign new_valid_ids = MAX_N'((9'd1 << tmr.n) - 9'd1);
  assign orphans = queues.nonempty[MAX_N-1:0] & ~valid_ids;
  assign head_len = queues.head[{1'b0, cur_id}].length;
  assign head_tag = queues.head[{1'b0, cur_id}].tag;
  assign nonempty_c = queues.nonempty[{1'b0, cur_id}];

  // Decide every other clock at most
  assign orphan_start = (state == ST_RUN) && (orphans != '0) && !tmr.boundary;
  assign can_decide = (state == ST_RUN) && tmr.running && !tmr.boundary && !cooldown &&
      rate_valid && (settle == '0) && !orphan_start && (commit_count <= COMMIT_CNT_W'(QUEUE_ROOM)) &&
      (log_count <= LOG_CNT_W'(LOG_ROOM)) && commit_push_ready && log_push_ready &&
      !(pop_valid && pop_discard);

  assign cycle_stale = nonempty_c && (head_tag != cur_bcount[TAG_W-1:0]);
  assign cycle_fits = lead_ok && ($signed(LEN_S_W'(head_len)) <= avail_len);
  assign cycle_send = nonempty_c && !cycle_stale && !held && cycle_fits;
  assign cycle_hold = nonempty_c && !cycle_stale && !held && !cycle_fits && lead_ok;
  assign be_open = !nonempty_c || held || cycle_hold;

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

  // Compare every class head at once, and select by class only after the search
  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      be_len[c] = queues.head[NUM_BE_CLASSES+c].length;
      be_eligible[c] = queues.nonempty[NUM_BE_CLASSES+c] && lead_ok &&
          ($signed(LEN_S_W'(be_len[c])) <= avail_len);
      within_deficit[c] = ({{(DEF_W - LEN_W) {1'b0}}, be_len[c]} <= deficit[c]);
      within_deficit_plus[c] = ({{(DEF_W - LEN_W) {1'b0}}, be_len[c]} <= deficit_plus[c]);
    end
  end

  // Find the next class to take a turn, from the pointer on
  always_comb begin
    logic [BE_CLASS_W-1:0] candidate;
    next_found = 1'b0;
    next_class = '0;
    for (int i = NUM_BE_CLASSES - 1; i >= 0; i--) begin
      candidate = pointer + BE_CLASS_W'(turn) + BE_CLASS_W'(i);
      if (be_eligible[candidate]) begin
        next_found = 1'b1;
        next_class = candidate;
      end
    end
  end

  assign turn_send = turn && be_eligible[pointer] && within_deficit[pointer];

  always_comb begin
    be_action = BE_NONE;
    be_class  = pointer;
    if (be_open) begin
      if (turn_send) begin
        be_action = BE_SEND_TURN;
        be_class  = pointer;
      end else if (next_found) begin
        be_class  = next_class;
        be_action = within_deficit_plus[next_class] ? BE_SEND_NEW : BE_NEW_EMPTY;
      end
    end
  end

  // Dequeue in the clock of the decision
  assign deq_send = cycle_send || (!cycle_stale && ((be_action == BE_SEND_TURN) ||
                                                    (be_action == BE_SEND_NEW)));
  assign decide = can_decide && (cycle_stale || cycle_send || (be_action != BE_NONE));
  assign deq_queue = (cycle_stale || cycle_send) ? QIDX_W'(cur_id) :
      QIDX_W'(NUM_BE_CLASSES + int'(be_class));

  assign queues.deq_valid = rst_n && can_decide && (cycle_stale || deq_send);
  assign queues.deq_queue = deq_queue;
  assign queues.deq_op = cycle_stale ? (boundary_demote ? DEQ_DEMOTE : DEQ_DROP) : DEQ_SEND;

  // Register the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cooldown     <= 1'b0;
      sent_q       <= 1'b0;
      sent_queue_q <= '0;
      be_action_q  <= BE_NONE;
      be_class_q   <= '0;
      sent_len_q   <= '0;
      stale_drop_q <= 1'b0;
      held         <= 1'b0;
      pointer      <= '0;
      turn         <= 1'b0;
    end else begin
      cooldown     <= decide;
      sent_q       <= decide && deq_send;
      sent_queue_q <= deq_queue;
      be_action_q  <= (decide && !cycle_stale && !cycle_send) ? be_action : BE_NONE;
      be_class_q   <= be_class;
      sent_len_q   <= cycle_send ? head_len : be_len[be_class];
      stale_drop_q <= decide && cycle_stale && !boundary_demote;
      if (accept || tmr.step) begin
        held <= 1'b0;
      end else if (can_decide && cycle_hold) begin
        held <= 1'b1;
      end
      if (decide && !cycle_stale && !cycle_send) begin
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

  // Update deficits a clock after the decision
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
              deficit_plus[c] <= deficit[c] - DEF_W'(sent_len_q) + DEF_W'(quantum[c]);
            end
            BE_SEND_NEW: begin
              deficit[c] <= deficit_plus[c] - DEF_W'(sent_len_q);
              deficit_plus[c] <= deficit_plus[c] - DEF_W'(sent_len_q) + DEF_W'(quantum[c]);
            end
            default: begin
              deficit[c] <= deficit_plus[c];
              deficit_plus[c] <= deficit_plus[c] + DEF_W'(quantum[c]);
            end
          endcase
        end else if (!queues.nonempty[NUM_BE_CLASSES+c]) begin
          deficit[c] <= '0;
          deficit_plus[c] <= DEF_W'(quantum[c]);
        end else begin
          deficit_plus[c] <= deficit[c] + DEF_W'(quantum[c]);
        end
      end
    end
  end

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
    push_entry.commit.cycle_id = cur_id;
    push_entry.commit.acct.port = PORT_W'(PORT);
    if (!sent_queue_q[QIDX_W-1]) begin
      push_entry.commit.acct.kind = ACCT_RESERVE;
      push_entry.commit.rewrite   = REWRITE_CYCLE;
    end else begin
      push_entry.commit.acct.kind = ACCT_SHARED;
      push_entry.commit.acct.cls  = sent_queue_q[BE_CLASS_W-1:0];
      push_entry.commit.rewrite   = head_sent.detnet ? REWRITE_DEMOTED : REWRITE_NONE;
    end
    push_entry.wire_time = pending_wire(head_sent.length, overhead);
    push_entry.step_gen  = step_gen;
    push_entry.bank      = cur_bank;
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
      (pop_entry.commit.desc.tag != cur_bcount[TAG_W-1:0]);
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

  // Limits for the departure check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depart.tag_now      <= '0;
      depart.step_gen_now <= '0;
      depart.drain        <= '0;
      depart.bound        <= '0;
      depart.limit        <= '0;
      depart.check_hold   <= 1'b0;
    end else begin
      depart.tag_now      <= cur_bcount[TAG_W-1:0];
      depart.step_gen_now <= step_gen;
      depart.drain        <= drain;
      depart.check_hold   <= step_forward || (step_block != '0);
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
