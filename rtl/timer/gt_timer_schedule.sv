// Cycle timer time left and boundaries

module gt_timer_schedule
  import gt_pkg::*;
  import gt_timer_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            port_enable,
    input  logic                            swap_arm,
    input  logic             [BCOUNT_W-1:0] swap_bcount,
    input  logic                            enabled,
    input  logic                            other_ok,
    input  logic             [     N_W-1:0] act_n,
    input  logic             [    TC_W-1:0] act_tc,
    input  logic             [     N_W-1:0] oth_n,
    input  logic             [    TC_W-1:0] oth_tc,
    input  split_t                          adv_q,
    input  div_state_e                      div_state,
    input  div_kind_e                       div_kind,
    input  logic             [ CYCLE_W-1:0] div_id,
    input  logic signed      [   REM_W-1:0] to_next,
    input  logic                            swap_ready,
    input  logic             [ CYCLE_W-1:0] swap_id,
    input  logic signed      [   REM_W-1:0] swap_to_next,
    input  logic             [   REM_W-1:0] step_acc_low,
    input  logic             [   ACC_W-1:0] step_ahead,
    input  logic                            class_ok_q,
    input  logic signed      [         4:0] class_j_q,
    input  logic             [         3:0] class_hit_q,
    input  logic                            step_start,
    input  logic                            start_enable,
    input  logic                            start_swap,
    input  logic                            in_classify,
           gt_timer_if.timer                tmr,
    output logic                            running,
    output logic                            bank,
    output logic                            start_pending,
    output split_t                          remain,
    output split_t                          remain_new,
    output logic signed      [   REM_W-1:0] remain_whole,
    output logic                            swap_now_based,
    output logic                            swap_hit,
    output logic                            bnd_valid,
    output logic                            bnd_swap,
    output logic                            accept,
    output logic                            swap_event,
    output logic                            swap_break,
    output logic                            resync_event
);

  typedef enum logic [2:0] {
    BK_NORMAL = 3'd0,
    BK_SKIP   = 3'd1,
    BK_JUMP   = 3'd2,
    BK_START  = 3'd3
  } bkind_e;

  // Schedule state
  logic   [ CYCLE_W-1:0] cur_id;
  logic   [BCOUNT_W-1:0] bcount;
  logic   [BCOUNT_W-1:0] bcount_next;
  logic   [BCOUNT_W-1:0] bcount_after;
  logic   [  SKIP_W-1:0] skips;
  logic   [    SKIP_W:0] skip_total;
  logic                  jump_pending;
  logic   [ CYCLE_W-1:0] pending_id;
  logic                  due;
  logic                  swap_hit_after;
  logic                  issue;

  // Held boundary
  bkind_e                bnd_kind;
  logic   [ CYCLE_W-1:0] bnd_id;
  logic   [   MAX_N-1:0] bnd_mask;
  logic                  bnd_resync;

  // Candidates for the next time left, each formed in halves
  split_t                remain_less;
  split_t                remain_with_tc;
  split_t                remain_cut;
  split_t                remain_new_less;
  split_t                derived_left;
  split_t                swap_left;
  split_t                elapsed_more;
  split_t                elapsed_less;
  split_t                elapsed_start;
  split_t                elapsed;
  logic   [   REM_W-1:0] tc_wide;

  // Decide whether the next boundary is the swap point
  assign swap_hit = swap_arm && other_ok && (bcount_next == swap_bcount);
  assign swap_hit_after = swap_arm && other_ok && (bcount_after == swap_bcount);
  assign swap_now_based = (skips != '0) || jump_pending;
  assign remain_whole = split_to_whole(remain);

  // Find the time left at or below zero from the halves, without adding the carry. The upper half
  // plus a carry of k is negative when the upper half is below -k, and zero when it equals -k.
  function automatic logic at_or_below_zero(input split_t value);
    logic near;
    logic negative;
    logic zero_high;
    near = 1'b0;
    negative = 1'b0;
    zero_high = 1'b0;
    for (int k = -(2 ** (CARRY_W - 1)); k < 2 ** (CARRY_W - 1); k++) begin
      if (value.carry == CARRY_W'(k)) begin
        for (int j = 1; j <= 2 ** (CARRY_W - 1); j++) begin
          if ((k > 0) && (j <= k)) begin
            near = near || (value.high == REM_HIGH_W'(-j));
          end
          if ((k < 0) && (j <= -k)) begin
            near = near || (value.high == REM_HIGH_W'(j - 1));
          end
        end
        negative = (k > 0) ? (value.high[REM_HIGH_W-1] && !near) :
            (value.high[REM_HIGH_W-1] || near);
        zero_high = value.high == REM_HIGH_W'(-k);
      end
    end
    return negative || (zero_high && (value.low == '0));
  endfunction

  assign due = at_or_below_zero(remain);

  // Show a held boundary only while port_enable is high, so that the scheduler and the timer
  // drop it on the same clock. A held boundary implies running, where enabled equals
  // port_enable, so the register alone gates the handshake and the bank range checks stay off it.
  assign issue = bnd_valid && port_enable;
  assign accept = issue && tmr.boundary_ready;

  // Add new skips behind the pending ones, which already count in the distance
  assign skip_total = {1'b0, skips} + (SKIP_W + 1)'(class_hit_q);

  // Form every candidate for the next time left, and for the registers that follow the new grid.
  // Each is kept in halves, so no carry runs past the lower half in a clock.
  assign tc_wide = REM_W'({act_tc, {FRAC_W{1'b0}}});

  // Lower the time left by the advance
  assign remain_less = split_of(
      add3(
          low_of(remain.low), ~low_of(adv_q.low), '0, 2'b01
      ),
      add3_high(
          high_of(
              remain.high
          ),
          ~high_of(
              adv_q.high
          ),
          carries(
              remain.carry, 1'b0, adv_q.carry, 1'b1
          ),
          2'b01)
  );
  assign remain_new_less = split_of(
      add3(
          low_of(remain_new.low), ~low_of(adv_q.low), '0, 2'b01
      ),
      add3_high(
          high_of(
              remain_new.high
          ),
          ~high_of(
              adv_q.high
          ),
          carries(
              remain_new.carry, 1'b0, adv_q.carry, 1'b1
          ),
          2'b01)
  );

  // Add Tc at a boundary, and take away the step sum of a kept cycle
  assign remain_with_tc = split_of(
      add3(
          low_of(remain.low), ~low_of(adv_q.low), low_of(tc_wide[REM_LOW_W-1:0]), 2'b01
      ),
      add4_high(
          high_of(
              remain.high
          ),
          ~high_of(
              adv_q.high
          ),
          high_of(
              tc_wide[REM_W-1:REM_LOW_W]
          ),
          carries(
              remain.carry, 1'b0, adv_q.carry, 1'b1
          ),
          3'b001)
  );
  assign remain_cut = split_of(
      add3(
          low_of(remain.low), ~low_of(adv_q.low), ~low_of(step_acc_low[REM_LOW_W-1:0]), 2'b11
      ),
      add4_high(
          high_of(
              remain.high
          ),
          ~high_of(
              adv_q.high
          ),
          ~high_of(
              step_acc_low[REM_W-1:REM_LOW_W]
          ),
          carries(
              remain.carry, 1'b0, adv_q.carry, 1'b1
          ),
          3'b011)
  );

  // Time left to a derived boundary, from the time elapsed since the snapshot
  assign derived_left = split_of(
      add3(
          low_of(to_next[REM_LOW_W-1:0]), ~low_of(elapsed.low), ~low_of(adv_q.low), 2'b11
      ),
      add4_high(
          high_of(
              to_next[REM_W-1:REM_LOW_W]
          ),
          ~high_of(
              elapsed.high
          ),
          ~high_of(
              adv_q.high
          ),
          carries(
              elapsed.carry, 1'b1, adv_q.carry, 1'b1
          ),
          3'b011)
  );
  assign swap_left = split_of(
      add3(
          low_of(swap_to_next[REM_LOW_W-1:0]), ~low_of(elapsed.low), ~low_of(adv_q.low), 2'b11
      ),
      add4_high(
          high_of(
              swap_to_next[REM_W-1:REM_LOW_W]
          ),
          ~high_of(
              elapsed.high
          ),
          ~high_of(
              adv_q.high
          ),
          carries(
              elapsed.carry, 1'b1, adv_q.carry, 1'b1
          ),
          3'b011)
  );

  // Count the time elapsed since the snapshot
  assign elapsed_more = split_of(
      add3(
          low_of(elapsed.low), low_of(adv_q.low), '0, 2'b00
      ),
      add3_high(
          high_of(
              elapsed.high
          ),
          high_of(
              adv_q.high
          ),
          carries(
              elapsed.carry, 1'b0, adv_q.carry, 1'b0
          ),
          2'b00)
  );
  assign elapsed_less = split_of(
      add3(
          low_of(adv_q.low), ~low_of(remain.low), '0, 2'b01
      ),
      add3_high(
          high_of(
              adv_q.high
          ),
          ~high_of(
              remain.high
          ),
          carries(
              adv_q.carry, 1'b0, remain.carry, 1'b1
          ),
          2'b01)
  );
  assign elapsed_start = (start_swap && !step_start && !swap_now_based) ? elapsed_less : adv_q;

  // Follow the new grid while the divider works
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed    <= '0;
      remain_new <= '0;
    end else if ((step_start || start_enable || start_swap) && enabled) begin
      elapsed <= elapsed_start;
    end else begin
      elapsed <= elapsed_more;
      if (div_state == DS_RESULT) begin
        remain_new <= derived_left;
      end else begin
        remain_new <= remain_new_less;
      end
    end
  end

  // Keep the schedule and issue boundaries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running       <= 1'b0;
      remain        <= '0;
      cur_id        <= '0;
      bcount        <= '0;
      bcount_next   <= BCOUNT_W'(1'b1);
      bcount_after  <= BCOUNT_W'(2'd2);
      bank          <= 1'b0;
      skips         <= '0;
      jump_pending  <= 1'b0;
      start_pending <= 1'b0;
      pending_id    <= '0;
      bnd_valid     <= 1'b0;
      bnd_kind      <= BK_NORMAL;
      bnd_swap      <= 1'b0;
      bnd_id        <= '0;
      bnd_mask      <= '0;
      bnd_resync    <= 1'b0;
      swap_event    <= 1'b0;
      swap_break    <= 1'b0;
      resync_event  <= 1'b0;
    end else if (!enabled) begin
      running       <= 1'b0;
      skips         <= '0;
      jump_pending  <= 1'b0;
      start_pending <= 1'b0;
      bnd_valid     <= 1'b0;
      swap_event    <= 1'b0;
      swap_break    <= 1'b0;
      resync_event  <= 1'b0;
    end else begin
      swap_event   <= 1'b0;
      swap_break   <= 1'b0;
      resync_event <= 1'b0;

      // Lower the time left every clock
      remain       <= remain_less;

      // Take the start derivation, unless a step restarts it
      if ((div_state == DS_RESULT) && (div_kind == DIV_ENABLE) && !step_start) begin
        remain        <= derived_left;
        pending_id    <= div_id;
        start_pending <= 1'b1;
      end
      if (step_start && !running) begin
        start_pending <= 1'b0;
      end

      // Apply a classified step
      if (div_state == DS_APPLY) begin
        if (class_ok_q && (class_j_q <= 5'sd0)) begin
          remain <= remain_cut;
        end else if (class_ok_q && !skip_total[SKIP_W]) begin
          remain <= remain_new_less;
          skips  <= SKIP_W'(skip_total);
        end else begin
          remain       <= remain_new_less;
          skips        <= '0;
          jump_pending <= 1'b1;
          pending_id   <= div_id;
        end
      end

      // Take the held boundary
      if (accept) begin
        bnd_valid    <= 1'b0;
        bcount       <= bcount_next;
        bcount_next  <= bcount_after;
        bcount_after <= bcount_after + 1'b1;
        cur_id       <= bnd_id;
        case (bnd_kind)
          BK_NORMAL: begin
            if (!bnd_swap) begin
              remain <= remain_with_tc;
            end
          end
          BK_SKIP: begin
            skips <= skips - 1'b1;
          end
          BK_JUMP: begin
            jump_pending <= 1'b0;
            resync_event <= 1'b1;
          end
          BK_START: begin
            start_pending <= 1'b0;
          end
          default: begin
          end
        endcase
        // Issue the next skipped boundary on the clock after this one is taken. A step outcome
        // that waits to be classified goes first, because it may still drop the skips.
        if ((bnd_kind == BK_SKIP) && (skips > SKIP_W'(1)) && !swap_hit_after && !bnd_swap &&
            (div_state != DS_GAP)) begin
          bnd_valid  <= 1'b1;
          bnd_id     <= next_id(bnd_id, act_n);
          bnd_mask   <= MAX_N'(1) << bnd_id;
          bnd_resync <= 1'b0;
        end
        if (bnd_swap) begin
          remain       <= swap_left;
          bank         <= ~bank;
          skips        <= '0;
          jump_pending <= 1'b0;
          swap_event   <= 1'b1;
          swap_break   <= bnd_resync && (bnd_kind != BK_JUMP);
        end
      end

      // Issue the next boundary
      if (!bnd_valid && !in_classify) begin
        if (start_pending && !step_start) begin
          bnd_valid  <= 1'b1;
          bnd_kind   <= BK_START;
          bnd_swap   <= 1'b0;
          bnd_id     <= pending_id;
          bnd_mask   <= '1;
          bnd_resync <= 1'b1;
          running    <= 1'b1;
        end else if (running && (jump_pending || (skips != '0) || due)) begin
          if (!swap_hit || swap_ready) begin
            bnd_valid <= 1'b1;
            bnd_kind  <= jump_pending ? BK_JUMP : ((skips != '0) ? BK_SKIP : BK_NORMAL);
            bnd_swap  <= swap_hit;
            if (swap_hit) begin
              bnd_id <= swap_id;
              if (jump_pending || (swap_id != next_id(cur_id, act_n))) begin
                bnd_mask   <= '1;
                bnd_resync <= 1'b1;
              end else begin
                bnd_mask   <= MAX_N'(1) << cur_id;
                bnd_resync <= 1'b0;
              end
            end else if (jump_pending) begin
              bnd_id     <= pending_id;
              bnd_mask   <= '1;
              bnd_resync <= 1'b1;
            end else begin
              bnd_id     <= next_id(cur_id, act_n);
              bnd_mask   <= MAX_N'(1) << cur_id;
              bnd_resync <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Next ID modulo N
  function automatic logic [CYCLE_W-1:0] next_id(input logic [CYCLE_W-1:0] id,
                                                 input logic [N_W-1:0] n);
    return ({1'b0, id} + 1'b1 >= n) ? '0 : id + 1'b1;
  endfunction

  // Drive the timer interface
  assign tmr.running = running;
  assign tmr.boundary = issue;
  assign tmr.cycle_id = issue ? bnd_id : cur_id;
  assign tmr.bcount = issue ? bcount_next : bcount;
  assign tmr.n = (issue && bnd_swap) ? oth_n : act_n;
  assign tmr.bank = (issue && bnd_swap) ? ~bank : bank;
  assign tmr.resync = issue && bnd_resync;
  assign tmr.flush_mask = issue ? bnd_mask : '0;

  // Time left, registered
  logic signed [   ACC_W-1:0] remain_view;
  logic        [REMAIN_W-1:0] remain_ns_q;
  logic        [REMAIN_W-1:0] remain_now_ns_q;
  logic        [REMAIN_W-1:0] remain_commit_ns_q;
  logic                       remain_zero;

  // Time left at the commit clock and the boundary announcement
  localparam int ADV_W = REM_LOW_W + 4;
  localparam int COMMIT_CLOCKS = 13;
  localparam int AHEAD_CLOCKS = 10;
  logic        [   ADV_W-1:0] adv_commit;
  logic        [   ADV_W-1:0] adv_ahead;
  logic        [   ADV_W-1:0] adv_ahead_full;
  logic signed [   ACC_W-1:0] remain_commit_view;
  split_t                     adv_ahead_split;
  split_t                     ahead_diff;
  logic                       ahead_near;
  logic                       ahead_armed;
  logic                       ahead_reload;
  logic                       ahead_ok;
  logic                       step_busy;
  logic                       ahead_q;
  logic                       ahead_bank_q;
  logic        [REMAIN_W-1:0] ahead_len_q;

  // Show the time left in the new time base while a forward step is derived, because the
  // cycle in force ends no later than that whatever the derivation finds
  assign remain_view = add3_acc(
      ACC_W'(signed'({
        remain.high, remain.low
      })),
      ACC_W'(signed'({
        remain.carry, {REM_LOW_W{1'b0}}
      })),
      ~step_ahead,
      2'b01
  );

  // Take 13 advances more away for the commit clock, as a fourth term of the same sum
  assign remain_commit_view = ACC_W'(signed'({remain.high, remain.low})) +
      ACC_W'(signed'({remain.carry, {REM_LOW_W{1'b0}}})) + ~step_ahead + ~ACC_W'(adv_commit) +
      ACC_W'(2);
  assign remain_zero = !enabled || !running || bnd_valid || (skips != '0) || jump_pending ||
      start_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_ns_q <= '0;
      remain_now_ns_q <= '0;
      remain_commit_ns_q <= '0;
    end else begin
      if (remain_zero || remain_commit_view[ACC_W-1]) begin
        remain_commit_ns_q <= '0;
      end else if (|remain_commit_view[ACC_W-2:FRAC_W+REMAIN_W]) begin
        remain_commit_ns_q <= '1;
      end else begin
        remain_commit_ns_q <= remain_commit_view[FRAC_W+REMAIN_W-1:FRAC_W];
      end
      if (!enabled || !running || bnd_valid || (skips != '0) || jump_pending || start_pending ||
          remain_whole[REM_W-1]) begin
        remain_ns_q <= '0;
      end else if (|remain_whole[REM_W-2:FRAC_W+REMAIN_W]) begin
        remain_ns_q <= '1;
      end else begin
        remain_ns_q <= remain_whole[FRAC_W+REMAIN_W-1:FRAC_W];
      end
      if (!enabled || !running || bnd_valid || (skips != '0) || jump_pending || start_pending ||
          remain_view[ACC_W-1]) begin
        remain_now_ns_q <= '0;
      end else if (|remain_view[ACC_W-2:FRAC_W+REMAIN_W]) begin
        remain_now_ns_q <= '1;
      end else begin
        remain_now_ns_q <= remain_view[FRAC_W+REMAIN_W-1:FRAC_W];
      end
    end
  end

  // Clear the time left on the clock port_enable falls, because the registers above follow it a
  // clock later and running is still high then
  assign tmr.remain_ns = port_enable ? remain_ns_q : '0;
  assign tmr.remain_now_ns = port_enable ? remain_now_ns_q : '0;
  assign tmr.remain_commit_ns = port_enable ? remain_commit_ns_q : '0;

  // Multiply the advance by the clocks to predict. The announcement takes one part in 256 off,
  // so that a node time that slows down moves it later, never earlier.
  assign adv_ahead_full = ADV_W'(adv_q.low * AHEAD_CLOCKS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adv_commit <= '0;
      adv_ahead  <= '0;
    end else begin
      adv_commit <= ADV_W'(adv_q.low * COMMIT_CLOCKS);
      adv_ahead  <= adv_ahead_full - (adv_ahead_full >> 8);
    end
  end

  // Announce a boundary that will be issued as a normal one, on the first clock the node time
  // AHEAD_CLOCKS after the time left was taken is predicted at or past it. A boundary that cannot
  // be announced on that clock is not announced later, because its cycle would then be counted
  // from after its start.
  // A swap boundary is never announced, because a step after the announcement discards the
  // prepared swap and holds its boundary for up to two derivations
  assign step_busy = step_start || ((div_state != DS_IDLE) && (div_kind != DIV_SWAP)) ||
      in_classify || (step_ahead != '0);
  assign ahead_ok = enabled && running && !start_pending && !bnd_valid && !due && (skips == '0) &&
      !jump_pending && !step_busy && !swap_hit;
  assign ahead_near = at_or_below_zero(ahead_diff);
  assign adv_ahead_split = whole_to_split(REM_W'(adv_ahead));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_diff   <= '0;
      ahead_armed  <= 1'b0;
      ahead_reload <= 1'b0;
      ahead_q      <= 1'b0;
      ahead_bank_q <= 1'b0;
      ahead_len_q  <= '0;
    end else begin
      // Keep the difference in halves like the time left, so no carry crosses them
      ahead_diff <= split_of(
          add3(low_of(remain.low), ~low_of(adv_ahead_split.low), '0, 2'b01),
          add3_high(high_of(remain.high), ~high_of(adv_ahead_split.high),
                    carries(remain.carry, 1'b0, adv_ahead_split.carry, 1'b1), 2'b01)
      );
      ahead_q <= ahead_armed && ahead_near && ahead_ok;

      // Arm again once the time left is above the announcement point. The difference follows
      // the time left a clock later, so it is not trusted on the clock after a take or an
      // outcome, which load the time left anew.
      ahead_reload <= accept || in_classify;
      if (!running || accept || in_classify || (ahead_armed && ahead_near)) begin
        ahead_armed <= 1'b0;
      end else if (!ahead_near && !ahead_reload) begin
        ahead_armed <= 1'b1;
      end
      ahead_bank_q <= swap_hit ? ~bank : bank;
      ahead_len_q  <= swap_hit ? REMAIN_W'(oth_tc >> 1) : REMAIN_W'(act_tc);
    end
  end

  // Drop the announcement on the clock port_enable falls, as the boundary it names is not issued
  assign tmr.ahead = ahead_q && port_enable;
  assign tmr.ahead_bank = ahead_bank_q;
  assign tmr.ahead_len_ns = ahead_len_q;

endmodule
