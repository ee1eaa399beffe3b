// Cycle timer node time and steps

module gt_timer_measure
  import gt_pkg::*;
  import gt_timer_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic             [TIME_W-1:0] ptp_ns,
    input  logic             [FRAC_W-1:0] ptp_frac,
    input  logic                          ptp_step,
           gt_timer_if.timer              tmr,
    output logic             [FULL_W-1:0] ptp_q3,
    output logic             [       1:0] warm,
    output split_t                        adv_q,
    output logic                          step_seen,
    output logic             [FULL_W-1:0] step_full
);

  localparam int PART_W = LOW_W / 2;
  localparam int ADV_HIGH_W = LOW_W - PART_W;
  localparam int SLICE_W = 20;
  localparam int STEP_SLICES = FULL_W / SLICE_W;

  // Time pipeline
  logic   [     FULL_W-1:0] ptp_q;
  logic   [     FULL_W-1:0] ptp_qq;
  logic                     step_q;
  logic                     step_qq;
  split_t                   adv_raw;
  logic   [       PART_W:0] adv_low_q;
  logic   [ ADV_HIGH_W-1:0] adv_high_q;
  logic   [ ADV_HIGH_W-1:0] adv_high_less_q;
  logic                     adv_prev_ok;
  logic   [      LOW_W-1:0] adv_prev;
  logic   [      LOW_W-1:0] adv_hold;
  logic   [      LOW_W-1:0] adv_last;
  logic   [     FULL_W-1:0] step_csa_a;
  logic   [     FULL_W-1:0] step_csa_b;
  logic   [     FULL_W-1:0] step_csa_c;
  logic   [     FULL_W-1:0] step_csa_sum;
  logic   [     FULL_W-1:0] step_csa_carry;
  logic   [      SLICE_W:0] step_part        [STEP_SLICES];
  logic   [STEP_SLICES-1:0] step_slice_carry;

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

endmodule
