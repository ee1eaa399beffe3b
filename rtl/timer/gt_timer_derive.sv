// Cycle timer derivation

module gt_timer_derive
  import gt_pkg::*;
  import gt_timer_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enabled,
    input  logic                      running,
    input  logic                      start_pending,
    input  logic        [        1:0] warm,
    input  logic        [ FULL_W-1:0] ptp_q3,
    input  logic                      step_seen,
    input  logic        [ FULL_W-1:0] step_full,
    input  logic        [    N_W-1:0] act_n,
    input  logic        [   TC_W-1:0] act_tc,
    input  logic        [ TIME_W-1:0] act_phase,
    input  logic        [    N_W-1:0] oth_n,
    input  logic        [   TC_W-1:0] oth_tc,
    input  logic        [ TIME_W-1:0] oth_phase,
    input  split_t                    remain,
    input  split_t                    remain_new,
    input  logic        [  REM_W-1:0] remain_whole,
    input  logic                      swap_now_based,
    input  logic                      swap_hit,
    input  logic                      bnd_valid,
    input  logic                      bnd_swap,
    input  logic                      accept,
    output div_state_e                div_state,
    output div_kind_e                 div_kind,
    output logic        [CYCLE_W-1:0] div_id,
    output logic signed [  REM_W-1:0] to_next,
    output logic                      swap_ready,
    output logic        [CYCLE_W-1:0] swap_id,
    output logic signed [  REM_W-1:0] swap_to_next,
    output logic        [  REM_W-1:0] step_acc_low,
    output logic        [  ACC_W-1:0] step_ahead,
    output logic                      class_ok_q,
    output logic signed [        4:0] class_j_q,
    output logic        [        3:0] class_hit_q,
    output logic                      step_start,
    output logic                      start_enable,
    output logic                      start_swap,
    output logic                      in_classify
);

  localparam int DIV_REM_W = TC_W + 1;
  localparam int DIV_STEPS = TIME_W;
  localparam int STEP_CNT_W = $clog2(DIV_STEPS + 1);
  localparam int MULTIPLE_W = TC_W + 4;
  localparam int CLASS_COUNT = MAX_N + 1;
  localparam int FORM_SLICE_W = 28;
  localparam int GAP_HIGH_W = ACC_W - REM_LOW_W;

  // Step sum
  logic signed [     ACC_W-1:0] step_acc;
  logic                         step_huge;
  logic        [     ACC_W-1:0] step_small;
  logic        [     ACC_W-1:0] acc_next;
  logic        [ ACC_SLICE_W:0] acc_low_sum;
  logic        [ ACC_SLICE_W:0] acc_mid_sum;
  logic        [ ACC_TOP_W-1:0] acc_top_sum;
  logic                         acc_top_carry;
  logic                         acc_negative;
  logic                         acc_huge;

  // Divider
  logic        [    FULL_W-1:0] div_time;
  logic signed [     REM_W-1:0] div_offset;
  logic        [    FULL_W-1:0] offset_full;
  logic        [    FULL_W-1:0] phase_minus;
  logic        [    FULL_W-1:0] form_sum;
  logic        [    FULL_W-1:0] form_carry;
  logic                         sum_carry;
  logic        [    TIME_W-1:0] dividend;
  logic        [    FRAC_W-1:0] div_frac;
  logic        [ DIV_REM_W-1:0] div_rem;
  logic        [STEP_CNT_W-1:0] div_count;
  logic        [      TC_W-1:0] div_tc;
  logic        [       N_W-1:0] div_n;
  logic        [    TIME_W-1:0] div_phase;
  logic                         div_busy;
  logic        [   DIV_REM_W:0] rem_shift;
  logic                         quotient_bit;
  logic        [         N_W:0] id_twice;
  logic        [    FRAC_W-1:0] frac_rest;
  logic        [      TC_W-1:0] grid_rest;

  // Step classification
  logic        [ REM_LOW_W-1:0] gap_low;
  logic                         gap_borrow;
  logic signed [           1:0] distance_carry;
  logic        [GAP_HIGH_W-1:0] gap_high;
  logic        [GAP_HIGH_W-1:0] distance_base;
  logic                         half_carry;
  logic signed [     ACC_W-1:0] distance;
  logic        [           3:0] class_hit;
  logic signed [           4:0] class_j;
  logic                         class_ok;
  logic signed [MULTIPLE_W-1:0] tc_multiple    [CLASS_COUNT];

  // Find a step too large for the sum
  assign step_huge = !((&step_full[FULL_W-1:ACC_W-1]) || !(|step_full[FULL_W-1:ACC_W-1]));
  assign step_small = step_full[ACC_W-1:0];

  // Hold boundaries while a step is classified
  assign in_classify = (div_state == DS_GAP) || (div_state == DS_SUM_LOW) ||
      (div_state == DS_SUM_HIGH) || (div_state == DS_CLASSIFY) || (div_state == DS_APPLY);

  // Start derivations: a step restarts whatever runs, and a start not yet raised
  assign step_start = step_seen && (running || div_busy || start_pending);
  assign div_busy = (div_state != DS_IDLE);
  assign start_enable = enabled && !running && !start_pending && (warm == 2'd3) && !div_busy;
  assign start_swap = running && swap_hit && !swap_ready && !div_busy && !start_pending &&
      !bnd_valid;

  // Pass the low bits of the sum on for a kept cycle
  assign step_acc_low = step_acc[REM_W-1:0];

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

endmodule
