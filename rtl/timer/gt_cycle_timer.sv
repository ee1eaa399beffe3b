// Cycle timer of one egress port

module gt_cycle_timer
  import gt_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                 [TIME_W-1:0] ptp_ns,
    input  logic                 [FRAC_W-1:0] ptp_frac,
    input  logic                              ptp_step,
           gt_cfg_if.unit                     cfg,
           gt_timer_if.timer                  tmr,
           gt_port_stat_if.timer              stat,
    output logic                              swap_event,
    output logic                              swap_break,
    output logic                              resync_event
);

  // Fixed-point time in units of 2^-16 ns
  localparam int FULL_W = TIME_W + FRAC_W;
  localparam int LOW_W = 32 + FRAC_W;
  localparam int PART_W = LOW_W / 2;
  localparam int ADV_HIGH_W = LOW_W - PART_W;
  localparam int REM_W = 40;
  localparam int REM_LOW_W = REM_W / 2;
  localparam int REM_HIGH_W = REM_W - REM_LOW_W;
  localparam int ACC_W = 50;
  localparam int DIV_REM_W = TC_W + 1;
  localparam int DIV_STEPS = TIME_W;
  localparam int STEP_CNT_W = $clog2(DIV_STEPS + 1);
  localparam int SKIP_W = 5;
  localparam int MULTIPLE_W = TC_W + 4;
  localparam int CLASS_COUNT = MAX_N + 1;
  localparam int CARRY_W = 3;
  localparam int SMALL_W = CARRY_W + 2;
  localparam int SUM_W = REM_LOW_W + CARRY_W;
  localparam int SLICE_W = 20;
  localparam int STEP_SLICES = FULL_W / SLICE_W;
  localparam int FORM_SLICE_W = 28;
  localparam int ACC_SLICE_W = 17;
  localparam int ACC_TOP_W = ACC_W - 2 * ACC_SLICE_W;
  localparam int GAP_HIGH_W = ACC_W - REM_LOW_W;

  // Time kept in halves, with the carry out of the lower half not yet added to the upper
  typedef struct packed {
    logic signed [CARRY_W-1:0] carry;
    logic [REM_HIGH_W-1:0]     high;
    logic [REM_LOW_W-1:0]      low;
  } split_t;

  typedef enum logic [1:0] {
    DIV_ENABLE = 2'd0,
    DIV_STEP   = 2'd1,
    DIV_SWAP   = 2'd2
  } div_kind_e;

  typedef enum logic [3:0] {
    DS_IDLE      = 4'd0,
    DS_FORM_LOW  = 4'd1,
    DS_FORM_MID  = 4'd2,
    DS_FORM_HIGH = 4'd3,
    DS_DIV_START = 4'd4,
    DS_DIVIDE    = 4'd5,
    DS_TO_NEXT   = 4'd6,
    DS_RESULT    = 4'd7,
    DS_GAP       = 4'd8,
    DS_SUM_LOW   = 4'd9,
    DS_SUM_HIGH  = 4'd10,
    DS_CLASSIFY  = 4'd11,
    DS_APPLY     = 4'd12
  } div_state_e;

  typedef enum logic [2:0] {
    BK_NORMAL = 3'd0,
    BK_SKIP   = 3'd1,
    BK_JUMP   = 3'd2,
    BK_START  = 3'd3
  } bkind_e;

  // Settings of both banks
  logic        [        N_W-1:0] act_n;
  logic        [       TC_W-1:0] act_tc;
  logic        [     TIME_W-1:0] act_phase;
  logic        [        N_W-1:0] oth_n;
  logic        [       TC_W-1:0] oth_tc;
  logic        [     TIME_W-1:0] oth_phase;
  logic                          bank;
  logic                          active_ok;
  logic                          other_ok;
  logic                          enabled;

  // Time pipeline
  logic        [     FULL_W-1:0] ptp_q;
  logic        [     FULL_W-1:0] ptp_qq;
  logic        [     FULL_W-1:0] ptp_q3;
  logic                          step_q;
  logic                          step_qq;
  logic        [            1:0] warm;
  split_t                        adv_raw;
  logic        [       PART_W:0] adv_low_q;
  logic        [ ADV_HIGH_W-1:0] adv_high_q;
  logic        [ ADV_HIGH_W-1:0] adv_high_less_q;
  logic                          adv_prev_ok;
  logic        [      LOW_W-1:0] adv_prev;
  logic        [      LOW_W-1:0] adv_hold;
  logic        [      LOW_W-1:0] adv_last;
  split_t                        adv_q;
  logic        [     FULL_W-1:0] step_csa_a;
  logic        [     FULL_W-1:0] step_csa_b;
  logic        [     FULL_W-1:0] step_csa_c;
  logic        [     FULL_W-1:0] step_csa_sum;
  logic        [     FULL_W-1:0] step_csa_carry;
  logic        [      SLICE_W:0] step_part        [STEP_SLICES];
  logic        [STEP_SLICES-1:0] step_slice_carry;
  logic        [     FULL_W-1:0] step_full;
  logic                          step_seen;
  logic                          step_huge;
  logic        [      ACC_W-1:0] step_small;

  // Schedule state
  logic                          running;
  split_t                        remain;
  logic signed [      REM_W-1:0] remain_whole;
  logic        [    CYCLE_W-1:0] cur_id;
  logic        [   BCOUNT_W-1:0] bcount;
  logic        [   BCOUNT_W-1:0] bcount_next;
  logic        [   BCOUNT_W-1:0] bcount_after;
  logic        [     SKIP_W-1:0] skips;
  logic        [       SKIP_W:0] skip_total;
  logic                          jump_pending;
  logic                          start_pending;
  logic        [    CYCLE_W-1:0] pending_id;
  logic                          due;

  // Held boundary
  logic                          bnd_valid;
  bkind_e                        bnd_kind;
  logic                          bnd_swap;
  logic        [    CYCLE_W-1:0] bnd_id;
  logic        [      MAX_N-1:0] bnd_mask;
  logic                          bnd_resync;
  logic                          accept;

  // Candidates for the next time left, each formed in halves
  split_t                        remain_less;
  split_t                        remain_with_tc;
  split_t                        remain_cut;
  split_t                        remain_new_less;
  split_t                        derived_left;
  split_t                        swap_left;
  split_t                        elapsed_more;
  split_t                        elapsed_less;
  split_t                        elapsed_start;
  logic        [      REM_W-1:0] tc_wide;

  // Divider
  div_state_e                    div_state;
  div_kind_e                     div_kind;
  logic        [     FULL_W-1:0] div_time;
  logic signed [      REM_W-1:0] div_offset;
  logic        [     FULL_W-1:0] offset_full;
  logic        [     FULL_W-1:0] phase_minus;
  logic        [     FULL_W-1:0] form_sum;
  logic        [     FULL_W-1:0] form_carry;
  logic                          sum_carry;
  logic        [     TIME_W-1:0] dividend;
  logic        [     FRAC_W-1:0] div_frac;
  logic        [  DIV_REM_W-1:0] div_rem;
  logic        [    CYCLE_W-1:0] div_id;
  logic        [ STEP_CNT_W-1:0] div_count;
  logic        [       TC_W-1:0] div_tc;
  logic        [        N_W-1:0] div_n;
  logic        [     TIME_W-1:0] div_phase;
  logic signed [      REM_W-1:0] to_next;
  split_t                        elapsed;
  split_t                        remain_new;
  logic signed [      ACC_W-1:0] step_acc;
  logic        [      ACC_W-1:0] step_ahead;
  logic        [      ACC_W-1:0] acc_next;
  logic        [  ACC_SLICE_W:0] acc_low_sum;
  logic        [  ACC_SLICE_W:0] acc_mid_sum;
  logic        [  ACC_TOP_W-1:0] acc_top_sum;
  logic                          acc_top_carry;
  logic                          acc_negative;
  logic                          acc_huge;
  logic        [  REM_LOW_W-1:0] gap_low;
  logic                          gap_borrow;
  logic signed [            1:0] distance_carry;
  logic        [ GAP_HIGH_W-1:0] gap_high;
  logic        [ GAP_HIGH_W-1:0] distance_base;
  logic                          half_carry;
  logic signed [      ACC_W-1:0] distance;
  logic        [            3:0] class_hit;
  logic signed [            4:0] class_j;
  logic                          class_ok;
  logic signed [            4:0] class_j_q;
  logic                          class_ok_q;
  logic        [            3:0] class_hit_q;
  logic                          swap_ready;
  logic        [    CYCLE_W-1:0] swap_id;
  logic signed [      REM_W-1:0] swap_to_next;
  logic                          swap_hit;
  logic                          swap_hit_after;
  logic                          swap_now_based;
  logic                          div_busy;
  logic                          start_enable;
  logic                          start_swap;
  logic                          step_start;
  logic                          in_classify;
  logic        [    DIV_REM_W:0] rem_shift;
  logic                          quotient_bit;
  logic        [          N_W:0] id_twice;
  logic        [     FRAC_W-1:0] frac_rest;
  logic        [       TC_W-1:0] grid_rest;
  logic signed [ MULTIPLE_W-1:0] tc_multiple      [CLASS_COUNT];

  // Add in three slices at once, each without the carry of the slice below, then add those
  // carries. A carry passes a slice only when the slice is all ones, so an AND of the slice
  // stands in for its chain.
  function automatic logic [ACC_W-1:0] add_acc(input logic [ACC_W-1:0] left,
                                               input logic [ACC_W-1:0] right, input logic carry);
    logic [ACC_SLICE_W:0] low;
    logic [ACC_SLICE_W:0] mid;
    logic [ACC_TOP_W-1:0] high;
    logic                 high_carry;
    low = {1'b0, left[ACC_SLICE_W-1:0]} + {1'b0, right[ACC_SLICE_W-1:0]} +
        (ACC_SLICE_W + 1)'(carry);
    mid = {1'b0, left[2*ACC_SLICE_W-1:ACC_SLICE_W]} + {1'b0, right[2*ACC_SLICE_W-1:ACC_SLICE_W]};
    high = left[ACC_W-1:2*ACC_SLICE_W] + right[ACC_W-1:2*ACC_SLICE_W];
    high_carry = mid[ACC_SLICE_W] || (low[ACC_SLICE_W] && (&mid[ACC_SLICE_W-1:0]));
    return {
      high + ACC_TOP_W'(high_carry),
      mid[ACC_SLICE_W-1:0] + ACC_SLICE_W'(low[ACC_SLICE_W]),
      low[ACC_SLICE_W-1:0]
    };
  endfunction

  function automatic logic [ACC_W-1:0] add3_acc(
      input logic [ACC_W-1:0] first, input logic [ACC_W-1:0] second, input logic [ACC_W-1:0] third,
      input logic [1:0] ones);
    logic [ACC_W-1:0] sum_bits;
    logic [ACC_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[ACC_W-2:0] & second[ACC_W-2:0]) | (first[ACC_W-2:0] & third[ACC_W-2:0]) |
        (second[ACC_W-2:0] & third[ACC_W-2:0]);
    return add_acc(sum_bits, {majority, ones[1]}, ones[0]);
  endfunction

  // Add three terms of one half through a carry-save layer. The ones of negated terms enter as
  // the free low carry bit and the carry input.
  function automatic logic [SUM_W-1:0] add3(input logic [SUM_W-1:0] first,
                                            input logic [SUM_W-1:0] second,
                                            input logic [SUM_W-1:0] third, input logic [1:0] ones);
    logic [SUM_W-1:0] sum_bits;
    logic [SUM_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
        (second[SUM_W-2:0] & third[SUM_W-2:0]);
    return sum_bits + {majority, ones[1]} + SUM_W'(ones[0]);
  endfunction

  function automatic logic [SUM_W-1:0] add4(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [SUM_W-1:0] fourth, input logic [2:0] ones);
    logic [SUM_W-1:0] sum_bits;
    logic [SUM_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
        (second[SUM_W-2:0] & third[SUM_W-2:0]);
    return add3(sum_bits, {majority, ones[2]}, fourth, ones[1:0]);
  endfunction

  // Halves of a split time, widened for a sum
  function automatic logic [SUM_W-1:0] low_of(input logic [REM_LOW_W-1:0] low);
    return SUM_W'(low);
  endfunction

  function automatic logic [SUM_W-1:0] high_of(input logic [REM_HIGH_W-1:0] high);
    return SUM_W'(high);
  endfunction

  function automatic logic [REM_HIGH_W-1:0] add3_high(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [1:0] ones);
    return REM_HIGH_W'(add3(first, second, third, ones));
  endfunction

  function automatic logic [REM_HIGH_W-1:0] add4_high(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [SUM_W-1:0] fourth, input logic [2:0] ones);
    return REM_HIGH_W'(add4(first, second, third, fourth, ones));
  endfunction

  // Sum of two pending carries, each added or taken away
  function automatic logic [SUM_W-1:0] carries(
      input logic signed [CARRY_W-1:0] first, input logic first_minus,
      input logic signed [CARRY_W-1:0] second, input logic second_minus);
    logic signed [SMALL_W-1:0] first_part;
    logic signed [SMALL_W-1:0] second_part;
    first_part  = first_minus ? -SMALL_W'(first) : SMALL_W'(first);
    second_part = second_minus ? -SMALL_W'(second) : SMALL_W'(second);
    return SUM_W'(first_part + second_part);
  endfunction

  // Build a split time from the sums of its halves
  function automatic split_t split_of(input logic [SUM_W-1:0] low_sum,
                                      input logic [REM_HIGH_W-1:0] high_sum);
    split_t value;
    value.carry = low_sum[SUM_W-1:REM_LOW_W];
    value.high  = high_sum;
    value.low   = low_sum[REM_LOW_W-1:0];
    return value;
  endfunction

  function automatic split_t whole_to_split(input logic [REM_W-1:0] whole);
    split_t value;
    value.carry = '0;
    value.high  = whole[REM_W-1:REM_LOW_W];
    value.low   = whole[REM_LOW_W-1:0];
    return value;
  endfunction

  function automatic logic [REM_W-1:0] split_to_whole(input split_t value);
    return {value.high + REM_HIGH_W'(value.carry), value.low};
  endfunction

  // Select settings
  assign act_n = cfg.port_cfg[PORT][bank].n;
  assign act_tc = cfg.port_cfg[PORT][bank].tc_ns;
  assign act_phase = cfg.port_cfg[PORT][bank].phase_ns;
  assign oth_n = cfg.port_cfg[PORT][~bank].n;
  assign oth_tc = cfg.port_cfg[PORT][~bank].tc_ns;
  assign oth_phase = cfg.port_cfg[PORT][~bank].phase_ns;
  assign active_ok = (act_n >= N_W'(MIN_N)) && (act_n <= N_W'(MAX_N)) &&
      (act_tc >= TC_W'(MIN_TC_NS)) && (act_tc <= TC_W'(MAX_TC_NS));
  assign other_ok = (oth_n >= N_W'(MIN_N)) && (oth_n <= N_W'(MAX_N)) &&
      (oth_tc >= TC_W'(MIN_TC_NS)) && (oth_tc <= TC_W'(MAX_TC_NS));
  assign enabled = cfg.global_cfg.port_enable[PORT] && (running || active_ok);

  // Register node time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptp_q   <= '0;
      ptp_qq  <= '0;
      ptp_q3  <= '0;
      step_q  <= 1'b0;
      step_qq <= 1'b0;
      warm    <= '0;
    end else begin
      ptp_q   <= {ptp_ns, ptp_frac};
      ptp_qq  <= ptp_q;
      ptp_q3  <= ptp_qq;
      step_q  <= ptp_step;
      step_qq <= step_q;
      if (warm != 2'd3) begin
        warm <= warm + 2'd1;
      end
    end
  end

  // Take the advance from the low bits in halves, and the last normal advance on a step clock
  assign adv_raw.carry = {CARRY_W{ptp_q[REM_LOW_W-1:0] < ptp_qq[REM_LOW_W-1:0]}};
  assign adv_raw.high  = ptp_q[REM_W-1:REM_LOW_W] - ptp_qq[REM_W-1:REM_LOW_W];
  assign adv_raw.low   = ptp_q[REM_LOW_W-1:0] - ptp_qq[REM_LOW_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adv_q <= '0;
    end else if (warm < 2'd2) begin
      adv_q <= '0;
    end else if (step_q) begin
      adv_q <= whole_to_split(REM_W'(adv_last));
    end else begin
      adv_q <= adv_raw;
    end
  end

  // Keep the last advance a clock late, with the upper half taken both with and without the
  // borrow of the lower, because the 48-bit subtract and a select do not fit one clock. The last
  // advance is the one of the clock before, unless that clock stepped or the pipeline was filling.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adv_low_q       <= '0;
      adv_high_q      <= '0;
      adv_high_less_q <= '0;
      adv_prev_ok     <= 1'b0;
      adv_hold        <= '0;
    end else begin
      adv_low_q       <= {1'b0, ptp_q[PART_W-1:0]} - {1'b0, ptp_qq[PART_W-1:0]};
      adv_high_q      <= ptp_q[LOW_W-1:PART_W] - ptp_qq[LOW_W-1:PART_W];
      adv_high_less_q <= ptp_q[LOW_W-1:PART_W] - ptp_qq[LOW_W-1:PART_W] - 1'b1;
      adv_prev_ok     <= (warm >= 2'd2) && !step_q;
      adv_hold        <= adv_last;
    end
  end

  assign adv_prev = {adv_low_q[PART_W] ? adv_high_less_q : adv_high_q, adv_low_q[PART_W-1:0]};
  assign adv_last = adv_prev_ok ? adv_prev : adv_hold;

  // Measure a step as the jump less the normal advance, over two clocks
  // Subtract both terms through one carry-save layer and add the pair in four slices at once,
  // each without the carry of the slice below. The next clock adds those carries, which only
  // ripple through a slice that is all ones, so an AND of the slice stands in for its chain.
  assign step_csa_a = ptp_q;
  assign step_csa_b = ~ptp_qq;
  assign step_csa_c = ~FULL_W'(adv_last);
  assign step_csa_sum = step_csa_a ^ step_csa_b ^ step_csa_c;
  assign step_csa_carry = {
    (step_csa_a[FULL_W-2:0] & step_csa_b[FULL_W-2:0]) |
        (step_csa_a[FULL_W-2:0] & step_csa_c[FULL_W-2:0]) |
        (step_csa_b[FULL_W-2:0] & step_csa_c[FULL_W-2:0]),
    1'b1
  };

  // Find the carry into each slice from the slices below
  always_comb begin
    logic carry;
    carry = 1'b0;
    step_slice_carry = '0;
    for (int slice = 1; slice < STEP_SLICES; slice++) begin
      carry = step_part[slice-1][SLICE_W] || (carry && (&step_part[slice-1][SLICE_W-1:0]));
      step_slice_carry[slice] = carry;
    end
  end

  assign step_huge  = !((&step_full[FULL_W-1:ACC_W-1]) || !(|step_full[FULL_W-1:ACC_W-1]));
  assign step_small = step_full[ACC_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slice = 0; slice < STEP_SLICES; slice++) begin
        step_part[slice] <= '0;
      end
      step_full <= '0;
      step_seen <= 1'b0;
    end else begin
      for (int slice = 0; slice < STEP_SLICES; slice++) begin
        step_part[slice] <= {1'b0, step_csa_sum[slice*SLICE_W+:SLICE_W]} +
            {1'b0, step_csa_carry[slice*SLICE_W+:SLICE_W]} + (SLICE_W + 1)'(slice == 0);
        step_full[slice*SLICE_W+:SLICE_W] <= step_part[slice][SLICE_W-1:0] +
            SLICE_W'(step_slice_carry[slice]);
      end
      step_seen <= step_qq && (warm == 2'd3);
    end
  end

  // Report steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tmr.step          <= 1'b0;
      tmr.step_delta_ns <= '0;
    end else begin
      tmr.step          <= step_seen;
      tmr.step_delta_ns <= $signed(step_full[FULL_W-1:FRAC_W]);
    end
  end

  // Decide whether the next boundary is the swap point
  assign swap_hit = cfg.swap_arm[PORT] && other_ok && (bcount_next == cfg.swap_bcount[PORT]);
  assign swap_hit_after = cfg.swap_arm[PORT] && other_ok && (bcount_after == cfg.swap_bcount[PORT]);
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
  assign in_classify = (div_state == DS_GAP) || (div_state == DS_SUM_LOW) ||
      (div_state == DS_SUM_HIGH) || (div_state == DS_CLASSIFY) || (div_state == DS_APPLY);
  assign accept = bnd_valid && tmr.boundary_ready;

  // Add new skips behind the pending ones, which already count in the distance
  assign skip_total = {1'b0, skips} + (SKIP_W + 1)'(class_hit_q);

  // Start derivations: a step restarts whatever runs, and a start not yet raised
  assign step_start = step_seen && (running || div_busy || start_pending);
  assign div_busy = (div_state != DS_IDLE);
  assign start_enable = enabled && !running && !start_pending && (warm == 2'd3) && !div_busy;
  assign start_swap = running && swap_hit && !swap_ready && !div_busy && !start_pending &&
      !bnd_valid;

  // Add a step to the sum
  assign acc_next = add_acc(step_acc, step_small, 1'b0);

  // Find the sign of the new sum from the top slice taken without its carry, so that the select
  // of the forward part waits for no chain but the top slice's own
  assign acc_low_sum = {1'b0, step_acc[ACC_SLICE_W-1:0]} + {1'b0, step_small[ACC_SLICE_W-1:0]};
  assign acc_mid_sum = {1'b0, step_acc[2*ACC_SLICE_W-1:ACC_SLICE_W]} +
      {1'b0, step_small[2*ACC_SLICE_W-1:ACC_SLICE_W]};
  assign acc_top_sum = step_acc[ACC_W-1:2*ACC_SLICE_W] + step_small[ACC_W-1:2*ACC_SLICE_W];
  assign acc_top_carry = acc_mid_sum[ACC_SLICE_W] ||
      (acc_low_sum[ACC_SLICE_W] && (&acc_mid_sum[ACC_SLICE_W-1:0]));
  assign acc_negative = acc_top_sum[ACC_TOP_W-1] ^ (acc_top_carry && (&acc_top_sum[ACC_TOP_W-2:0]));

  // Take the offset and the phase from the derivation time through one carry-save layer
  assign offset_full = FULL_W'(div_offset);
  assign phase_minus = ~{div_phase, {FRAC_W{1'b0}}};
  assign form_sum = div_time ^ offset_full ^ phase_minus;
  assign form_carry = {
    (div_time[FULL_W-2:0] & offset_full[FULL_W-2:0]) |
        (div_time[FULL_W-2:0] & phase_minus[FULL_W-2:0]) |
        (offset_full[FULL_W-2:0] & phase_minus[FULL_W-2:0]),
    1'b1
  };

  // Split the time to the next grid boundary at the binary point. The remainder is below Tc, so
  // the whole nanoseconds never go negative when a fraction is borrowed.
  assign frac_rest = ~div_frac + 1'b1;
  assign grid_rest = div_tc - TC_W'(div_rem) - TC_W'(div_frac != '0);

  // Quotient step
  assign rem_shift = {div_rem, dividend[TIME_W-1]};
  assign quotient_bit = (rem_shift >= {2'b00, div_tc});
  assign id_twice = {1'b0, div_id, quotient_bit};

  // Keep the multiples of Tc for the distance classes, which hold still through a derivation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < CLASS_COUNT; j++) begin
        tc_multiple[j] <= '0;
      end
    end else begin
      for (int j = 0; j < CLASS_COUNT; j++) begin
        tc_multiple[j] <= MULTIPLE_W'(j - 1) * $signed({1'b0, div_tc});
      end
    end
  end

  // Carries into the upper half of the distance
  assign distance_carry = $signed({1'b0, half_carry}) - $signed({1'b0, gap_borrow});

  // Distance classes: -1 to N - 1 cycles
  always_comb begin
    class_ok  = 1'b0;
    class_j   = '0;
    class_hit = '0;
    for (int j = -1; j < MAX_N; j++) begin
      if (!acc_huge && (j < int'(div_n)) && (distance[FRAC_W-1:0] == '0) &&
          (distance[ACC_W-1:FRAC_W] == (ACC_W - FRAC_W)'(tc_multiple[j+1]))) begin
        class_ok = 1'b1;
        class_j  = 5'(j);
      end
    end
    class_hit = class_j[3:0];
  end

  // Run the divider
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_state     <= DS_IDLE;
      div_kind      <= DIV_ENABLE;
      div_time      <= '0;
      div_offset    <= '0;
      sum_carry     <= 1'b0;
      dividend      <= '0;
      div_frac      <= '0;
      div_rem       <= '0;
      div_id        <= '0;
      div_count     <= '0;
      div_tc        <= '0;
      div_n         <= '0;
      div_phase     <= '0;
      to_next       <= '0;
      step_acc      <= '0;
      step_ahead    <= '0;
      acc_huge      <= 1'b0;
      gap_low       <= '0;
      gap_borrow    <= 1'b0;
      gap_high      <= '0;
      distance_base <= '0;
      half_carry    <= 1'b0;
      distance      <= '0;
      class_ok_q    <= 1'b0;
      class_j_q     <= '0;
      class_hit_q   <= '0;
      swap_ready    <= 1'b0;
      swap_id       <= '0;
      swap_to_next  <= '0;
    end else if (!enabled) begin
      div_state  <= DS_IDLE;
      swap_ready <= 1'b0;
      step_acc   <= '0;
      step_ahead <= '0;
      acc_huge   <= 1'b0;
    end else begin
      // Swap results serve one boundary, and only while it stays armed
      if ((accept && bnd_swap) || !swap_hit) begin
        swap_ready <= 1'b0;
      end

      if (step_start || start_enable || start_swap) begin
        // Snapshot the time aligned with the time left
        div_state  <= DS_FORM_LOW;
        div_time   <= ptp_q3;
        div_offset <= '0;
        if (step_start) begin
          div_kind   <= running ? DIV_STEP : DIV_ENABLE;
          swap_ready <= 1'b0;
          div_tc     <= act_tc;
          div_n      <= act_n;
          div_phase  <= act_phase;
          // Add up the steps of one step derivation. The sum is zero outside one, so the
          // adder needs no operand select behind the divider state.
          if (running) begin
            step_acc   <= $signed(acc_next);
            step_ahead <= acc_negative ? '0 : acc_next;
            acc_huge   <= acc_huge || step_huge;
          end
        end else if (start_enable) begin
          div_kind  <= DIV_ENABLE;
          div_tc    <= act_tc;
          div_n     <= act_n;
          div_phase <= act_phase;
        end else begin
          div_kind   <= DIV_SWAP;
          div_offset <= swap_now_based ? '0 : remain_whole;
          div_tc     <= oth_tc;
          div_n      <= oth_n;
          div_phase  <= oth_phase;
        end
      end else begin
        case (div_state)
          DS_IDLE: begin
          end

          // Add the carry-save pair in three slices, each with the carry of the slice below
          DS_FORM_LOW: begin
            {sum_carry, dividend[FORM_SLICE_W-FRAC_W-1:0], div_frac} <=
                {1'b0, form_sum[FORM_SLICE_W-1:0]} + {1'b0, form_carry[FORM_SLICE_W-1:0]};
            div_state <= DS_FORM_MID;
          end
          DS_FORM_MID: begin
            {sum_carry, dividend[2*FORM_SLICE_W-FRAC_W-1:FORM_SLICE_W-FRAC_W]} <=
                {1'b0, form_sum[2*FORM_SLICE_W-1:FORM_SLICE_W]} + {1'b0, form_carry[2*FORM_SLICE_W-1:FORM_SLICE_W]} +
                (FORM_SLICE_W + 1)'(sum_carry);
            div_state <= DS_FORM_HIGH;
          end
          DS_FORM_HIGH: begin
            dividend[TIME_W-1:2*FORM_SLICE_W-FRAC_W] <= form_sum[FULL_W-1:2*FORM_SLICE_W] +
                form_carry[FULL_W-1:2*FORM_SLICE_W] + (FULL_W - 2 * FORM_SLICE_W)'(sum_carry);
            div_state <= DS_DIV_START;
          end
          DS_DIV_START: begin
            div_rem <= '0;
            div_id <= '0;
            div_count <= '0;
            div_state <= DS_DIVIDE;
          end

          // One quotient bit a clock, with the quotient modulo N alongside
          DS_DIVIDE: begin
            div_rem  <= quotient_bit ? DIV_REM_W'(rem_shift - {2'b00, div_tc}) :
                DIV_REM_W'(rem_shift);
            dividend <= {dividend[TIME_W-2:0], 1'b0};
            div_id <= (id_twice >= {1'b0, div_n}) ? CYCLE_W'(id_twice - div_n) : CYCLE_W'(id_twice);
            div_count <= div_count + 1'b1;
            if (div_count == STEP_CNT_W'(DIV_STEPS - 1)) begin
              div_state <= DS_TO_NEXT;
            end
          end

          // Time from the derivation time to the next grid boundary
          DS_TO_NEXT: begin
            to_next   <= $signed(REM_W'({grid_rest, frac_rest}));
            div_state <= DS_RESULT;
          end
          DS_RESULT: begin
            if (div_kind == DIV_SWAP) begin
              // The first new cycle lasts at least half a new cycle
              if (to_next[REM_W-1:FRAC_W-1] < (REM_W - FRAC_W + 1)'(div_tc)) begin
                swap_to_next <= {
                  to_next[REM_W-1:FRAC_W] + (REM_W - FRAC_W)'(div_tc), to_next[FRAC_W-1:0]
                };
                swap_id <= (div_id == CYCLE_W'(div_n - 1'b1)) ? '0 : div_id + 1'b1;
              end else begin
                swap_to_next <= to_next;
                swap_id      <= div_id;
              end
              swap_ready <= 1'b1;
              div_state  <= DS_IDLE;
            end else if (div_kind == DIV_ENABLE) begin
              div_state <= DS_IDLE;
            end else begin
              div_state <= DS_GAP;
            end
          end

          // Classify the step once no boundary is held
          // Both time-left registers fall by the same advance from here to the outcome, so
          // their gap taken a clock early still holds when the step sum is added. The gap is
          // kept in halves, with the borrow of the lower half left to the next clock.
          DS_GAP: begin
            if (!bnd_valid) begin
              {gap_borrow, gap_low} <= {1'b0, remain_new.low} - {1'b0, remain.low};
              gap_high <= GAP_HIGH_W'(add3_acc(
                  ACC_W'(signed'(remain_new.high)),
                  ~ACC_W'(signed'(remain.high)),
                  ACC_W'(signed'(SMALL_W'(carries(
                      remain_new.carry, 1'b0, remain.carry, 1'b1
                  )))),
                  2'b01
              ));
              div_state <= DS_SUM_LOW;
            end
          end

          // Add the step sum to both halves at once, and the carries of the lower half on the
          // next clock, so that no carry runs through all 50 bits in a clock
          DS_SUM_LOW: begin
            {half_carry, distance[REM_LOW_W-1:0]} <= {1'b0, gap_low} +
                {1'b0, step_acc[REM_LOW_W-1:0]};
            distance_base <= gap_high + step_acc[ACC_W-1:REM_LOW_W];
            div_state <= DS_SUM_HIGH;
          end
          DS_SUM_HIGH: begin
            distance[ACC_W-1:REM_LOW_W] <= distance_base + GAP_HIGH_W'(distance_carry);
            div_state <= DS_CLASSIFY;
          end
          DS_CLASSIFY: begin
            class_ok_q  <= class_ok;
            class_j_q   <= class_j;
            class_hit_q <= class_hit;
            div_state   <= DS_APPLY;
          end
          DS_APPLY: begin
            step_acc   <= '0;
            step_ahead <= '0;
            acc_huge   <= 1'b0;
            div_state  <= DS_IDLE;
          end
          default: begin
            step_acc   <= '0;
            step_ahead <= '0;
            acc_huge   <= 1'b0;
            div_state  <= DS_IDLE;
          end
        endcase
      end
    end
  end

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
          low_of(remain.low), ~low_of(adv_q.low), ~low_of(step_acc[REM_LOW_W-1:0]), 2'b11
      ),
      add4_high(
          high_of(
              remain.high
          ),
          ~high_of(
              adv_q.high
          ),
          ~high_of(
              step_acc[REM_W-1:REM_LOW_W]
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
  assign tmr.boundary = bnd_valid;
  assign tmr.cycle_id = bnd_valid ? bnd_id : cur_id;
  assign tmr.bcount = bnd_valid ? bcount_next : bcount;
  assign tmr.n = (bnd_valid && bnd_swap) ? oth_n : act_n;
  assign tmr.bank = (bnd_valid && bnd_swap) ? ~bank : bank;
  assign tmr.resync = bnd_valid && bnd_resync;
  assign tmr.flush_mask = bnd_valid ? bnd_mask : '0;
  assign stat.resync = resync_event;

  // Time left, registered
  logic signed [   ACC_W-1:0] remain_view;
  logic        [REMAIN_W-1:0] remain_ns_q;
  logic        [REMAIN_W-1:0] remain_now_ns_q;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_ns_q <= '0;
      remain_now_ns_q <= '0;
    end else begin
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
  assign tmr.remain_ns = cfg.global_cfg.port_enable[PORT] ? remain_ns_q : '0;
  assign tmr.remain_now_ns = cfg.global_cfg.port_enable[PORT] ? remain_now_ns_q : '0;

endmodule
