// Transmit time model of one egress port

module gt_egress_tx_model
  import gt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [BYTE_TIME_W-1:0] byte_time,
    input  logic        [           15:0] guard_ns,
    input  logic        [           15:0] allowance_ns,
    input  logic        [           15:0] lead_ns,
    input  logic        [            7:0] overhead,
    input  logic        [   REMAIN_W-1:0] remain_commit_ns,
    input  logic        [   REMAIN_W-1:0] next_len_ns,
    input  logic        [           15:0] step_ns,
    input  logic                          sent_q,
    input  logic                          sent_early_q,
    input  logic        [      LEN_W-1:0] sent_len_q,
    input  logic        [    MODEL_W-1:0] held_wire,
    input  logic                          rebase,
    input  logic                          drop_event,
    input  logic                          owner_clear,
    input  logic        [    MODEL_W-1:0] mac_backlog,
    input  logic                          taken_valid,
    input  logic        [    MODEL_W-1:0] taken_wire,
    input  logic        [    MODEL_W-1:0] discard_wire,
    output logic                          owner_set,
    output logic                          window_ok,
    output logic        [    MODEL_W-1:0] allow_out,
    output logic                          rate_valid,
    output logic        [    MODEL_W-1:0] drain,
    output logic        [    MODEL_W-1:0] bound_u,
    output logic        [    MODEL_W-1:0] guard_wide,
    output logic        [    MODEL_W-1:0] bound_next,
    output logic        [    MODEL_W-1:0] limit_next,
    output logic        [    MODEL_W-1:0] step_u,
    output logic                          lead_ok,
    output logic signed [      LEN_W+2:0] avail_len_ahead
);

  localparam int RATE_W = 17;
  localparam int RATE_Q_W = 32;
  localparam int DRAIN_Q_W = 26;
  localparam logic [63:0] RATE_DIVIDEND = 64'd4096000000;
  localparam logic [63:0] DRAIN_DIVIDEND = 64'd40000000;
  localparam int MARGIN_CLOCKS = 1;
  localparam int SLICE_W = 6;
  localparam int SLICES = 3;
  localparam int PART_W = 16 + SLICE_W;
  localparam int NUM_CONV = 6;
  localparam int CONV_REMAIN = 0;
  localparam int CONV_GUARD = 1;
  localparam int CONV_ALLOW = 2;
  localparam int CONV_LEAD = 3;
  localparam int CONV_NEXT = 4;
  localparam int CONV_STEP = 5;
  localparam int PROD_W = 16 + RATE_W + 1;
  localparam int LEN_S_W = MODEL_W - 2;
  localparam int MARGIN_W = MODEL_W + 2;
  localparam int AVAIL_W = LEN_W + 3;
  localparam logic signed [LEN_S_W-1:0] AVAIL_MAX = LEN_S_W'((1 << (AVAIL_W - 1)) - 1);

  // Divider results
  logic                                                   divide_start;
  logic                                                   divide_started;
  logic        [BYTE_TIME_W-1:0]                          divide_input;
  logic                                                   rate_busy;
  logic                                                   drain_busy;
  logic        [   RATE_Q_W-1:0]                          rate_quotient;
  logic        [BYTE_TIME_W-1:0]                          rate_remainder;
  logic        [  DRAIN_Q_W-1:0]                          drain_quotient;
  logic        [BYTE_TIME_W-1:0]                          drain_remainder;
  logic        [     RATE_W-1:0]                          rate;
  logic        [       RATE_W:0]                          rate_up;
  logic        [    MODEL_W-1:0]                          drain_whole;
  logic        [BYTE_TIME_W-1:0]                          drain_fraction;
  logic        [BYTE_TIME_W-1:0]                          drain_accum;
  logic        [  BYTE_TIME_W:0]                          drain_sum;

  // Conversions of times in ns
  logic        [   NUM_CONV-1:0][      15:0]              conv_in;
  logic        [   NUM_CONV-1:0][SLICES-1:0][SLICE_W-1:0] rate_copy;
  logic        [   NUM_CONV-1:0][SLICES-1:0][ PART_W-1:0] conv_part;
  logic        [   NUM_CONV-1:0][PROD_W-1:0]              conv_sum;
  logic        [     PROD_W-1:0]                          remain_prod;
  logic        [     PROD_W-1:0]                          guard_prod;
  logic        [     PROD_W-1:0]                          allow_prod;
  logic        [     PROD_W-1:0]                          lead_prod;
  logic        [     PROD_W-1:0]                          next_prod;
  logic        [    MODEL_W-1:0]                          margin;
  logic        [    MODEL_W-1:0]                          allow_u;
  logic        [    MODEL_W-1:0]                          lead_u;

  // Busy time
  logic        [    MODEL_W-1:0]                          busy;
  logic        [    MODEL_W-1:0]                          drain_ceil;
  logic        [    MODEL_W-1:0]                          guard_u;
  logic        [    MODEL_W-1:0]                          queued;
  logic        [    MODEL_W-1:0]                          busy_eff;
  logic        [    MODEL_W-1:0]                          start_u;
  logic signed [    MODEL_W+1:0]                          limit_s;
  logic signed [    MODEL_W+1:0]                          room_s;
  logic signed [    MODEL_W+1:0]                          lead_room_s;
  logic        [    MODEL_W-1:0]                          busy_start;
  logic                                                   commit_land;
  logic        [    MODEL_W-1:0]                          commit_wire;
  logic        [    MODEL_W-1:0]                          taken_now;
  logic        [    MODEL_W-1:0]                          backlog_q;
  logic        [    MODEL_W-1:0]                          backlog_q2;
  logic        [    MODEL_W-1:0]                          taken_q;
  logic        [    MODEL_W-1:0]                          held_back;
  logic        [    MODEL_W-1:0]                          floor_u;
  logic        [    MODEL_W-1:0]                          remain_u;
  logic        [    MODEL_W-1:0]                          release_u;
  logic        [    MODEL_W-1:0]                          rebase_floor;
  logic        [    MODEL_W-1:0]                          busy_keep;
  logic        [    MODEL_W-1:0]                          drop_floor;
  logic                                                   live;
  logic                                                   own_q;
  logic                                                   drop_pending;

  // Frames committed since the model last saw them
  logic        [        LEN_W:0]                          wire_hist_1;
  logic        [        LEN_W:0]                          wire_hist_2;
  logic        [        LEN_W:0]                          wire_hist_3;
  logic        [        LEN_W:0]                          wire_hist_4;
  logic        [      LEN_W+2:0]                          wire_recent;
  logic        [        LEN_W:0]                          wire_last;
  logic signed [   MARGIN_W-1:0]                          lead_margin;
  logic signed [    LEN_S_W-1:0]                          avail_full;
  logic signed [    LEN_S_W-1:0]                          avail_full_over;
  logic signed [    AVAIL_W-1:0]                          avail_len;
  logic signed [    AVAIL_W-1:0]                          avail_less_over;

  // Divide once after reset and whenever the byte time changes
  assign divide_start = !rate_busy && !drain_busy && (byte_time != '0) &&
      (!divide_started || (divide_input != byte_time));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_started <= 1'b0;
      divide_input   <= '0;
      rate_valid     <= 1'b0;
      rate           <= '0;
      rate_up        <= '0;
      drain_whole    <= '0;
      drain_fraction <= '0;
    end else if (byte_time == '0) begin
      divide_started <= 1'b0;
      rate_valid     <= 1'b0;
    end else if (divide_start) begin
      divide_started <= 1'b1;
      divide_input   <= byte_time;
      rate_valid     <= 1'b0;
    end else if (divide_started && !rate_busy && !drain_busy && !rate_valid) begin
      rate_valid <= 1'b1;
      rate <= (|rate_quotient[RATE_Q_W-1:RATE_W]) ? '1 : rate_quotient[RATE_W-1:0];
      rate_up        <= (|rate_quotient[RATE_Q_W-1:RATE_W]) ? '1 :
          {1'b0, rate_quotient[RATE_W-1:0]} + (RATE_W + 1)'(rate_remainder != '0);
      drain_whole <= drain_quotient;
      drain_fraction <= drain_remainder;
    end
  end

  gt_egress_divider #(
      .DIVIDEND_W(RATE_Q_W),
      .DIVIDEND  (RATE_DIVIDEND),
      .DIVISOR_W (BYTE_TIME_W)
  ) u_rate_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .divisor  (byte_time),
      .busy     (rate_busy),
      .quotient (rate_quotient),
      .remainder(rate_remainder)
  );

  gt_egress_divider #(
      .DIVIDEND_W(DRAIN_Q_W),
      .DIVIDEND  (DRAIN_DIVIDEND),
      .DIVISOR_W (BYTE_TIME_W)
  ) u_drain_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .divisor  (byte_time),
      .busy     (drain_busy),
      .quotient (drain_quotient),
      .remainder(drain_remainder)
  );

  // Drain the exact wire time of each clock by carrying the remainder of the division, so the
  // model never drifts from the wire over a long busy stretch
  assign drain_sum = {1'b0, drain_accum} + {1'b0, drain_fraction};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_accum <= '0;
      drain       <= '0;
      drain_ceil  <= '0;
    end else if (!rate_valid) begin
      drain_accum <= '0;
      drain       <= '0;
      drain_ceil  <= '0;
    end else begin
      drain_ceil <= drain_whole + MODEL_W'(drain_fraction != '0);
      if (drain_sum >= {1'b0, divide_input}) begin
        drain_accum <= BYTE_TIME_W'(drain_sum - {1'b0, divide_input});
        drain       <= drain_whole + 1'b1;
      end else begin
        drain_accum <= BYTE_TIME_W'(drain_sum);
        drain       <= drain_whole;
      end
    end
  end

  // Multiply times in ns by the rate over two clocks, in three slices of rate bits. Limits that
  // must not be overstated use the rate rounded down, amounts that must not be understated the
  // rate rounded up.
  assign conv_in[CONV_REMAIN] = remain_commit_ns;
  assign conv_in[CONV_GUARD]  = guard_ns;
  assign conv_in[CONV_ALLOW]  = allowance_ns;
  assign conv_in[CONV_LEAD]   = lead_ns;
  assign conv_in[CONV_NEXT]   = next_len_ns;
  assign conv_in[CONV_STEP]   = step_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_copy <= '0;
      conv_part <= '0;
      conv_sum  <= '0;
    end else begin
      for (int i = 0; i < NUM_CONV; i++) begin
        if ((i == CONV_GUARD) || (i == CONV_ALLOW) || (i == CONV_STEP)) begin
          rate_copy[i] <= rate_up;
        end else begin
          rate_copy[i] <= (SLICES * SLICE_W)'(rate);
        end
        for (int j = 0; j < SLICES; j++) begin
          conv_part[i][j] <= slice_product(conv_in[i], rate_copy[i][j]);
        end
        conv_sum[i] <= PROD_W'(conv_part[i][0]) + (PROD_W'(conv_part[i][1]) << SLICE_W) +
            (PROD_W'(conv_part[i][2]) << (2 * SLICE_W));
      end
    end
  end

  // Multiply 16 bits by 6, as six shifted partial products
  // Add them as a tree of three levels, not a chain of six, to keep the
  // multiply within the clock.
  function automatic logic [PART_W-1:0] slice_product(input logic [15:0] value,
                                                      input logic [SLICE_W-1:0] slice);
    logic [SLICE_W-1:0][PART_W-1:0] part;
    for (int k = 0; k < SLICE_W; k++) begin
      part[k] = slice[k] ? (PART_W'(value) << k) : '0;
    end
    return ((part[0] + part[1]) + (part[2] + part[3])) + (part[4] + part[5]);
  endfunction

  // Convert times in ns into model units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_prod  <= '0;
      guard_prod   <= '0;
      allow_prod   <= '0;
      lead_prod    <= '0;
      next_prod    <= '0;
      margin       <= '0;
      guard_u      <= '0;
      allow_u      <= '0;
      lead_u       <= '0;
      bound_u      <= '0;
      guard_wide   <= '0;
      bound_next   <= '0;
      limit_next   <= '0;
      step_u       <= '0;
      remain_u     <= '0;
      release_u    <= '0;
      rebase_floor <= '0;
    end else begin
      remain_prod <= conv_sum[CONV_REMAIN];
      guard_prod <= conv_sum[CONV_GUARD];
      allow_prod <= conv_sum[CONV_ALLOW];
      lead_prod <= conv_sum[CONV_LEAD];
      next_prod <= conv_sum[CONV_NEXT];
      margin <= MODEL_W'(drain_ceil * MARGIN_CLOCKS);
      guard_u <= MODEL_W'((guard_prod + 255) >> 8);
      guard_wide <= guard_u + {drain_ceil[MODEL_W-3:0], 2'b00};
      allow_u <= MODEL_W'((allow_prod + 255) >> 8);
      lead_u <= MODEL_W'(lead_prod >> 8);
      bound_u     <= ((remain_prod >> 8) > PROD_W'(margin)) ?
          MODEL_W'((remain_prod >> 8) - PROD_W'(margin)) : '0;
      remain_u <= MODEL_W'(remain_prod >> 8);
      bound_next <= MODEL_W'(next_prod >> 8);
      limit_next <= (bound_next > guard_wide) ? bound_next - guard_wide : '0;
      step_u <= MODEL_W'((conv_sum[CONV_STEP] + 255) >> 8);
      release_u <= {drain_ceil[MODEL_W-5:0], 4'b0000} + {drain_ceil[MODEL_W-4:0], 3'b000};
      rebase_floor <= remain_u + release_u + held_wire;
    end
  end

  // Follow the allowance term, the bytes the MAC has not taken, and the start of a new frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= '0;
      busy_start   <= '0;
      busy_keep    <= '0;
      live         <= 1'b0;
      own_q        <= 1'b0;
      drop_pending <= 1'b0;
      commit_land  <= 1'b0;
      commit_wire  <= '0;
      backlog_q    <= '0;
      backlog_q2   <= '0;
      taken_q      <= '0;
      queued       <= '0;
      held_back    <= '0;
      busy_eff     <= '0;
      start_u      <= '0;
      limit_s      <= '0;
      room_s       <= '0;
      lead_room_s  <= '0;
      window_ok    <= 1'b0;
    end else begin
      // Land a commit in two clocks: the start first, then the frame's wire time. A frame owns
      // the term when its allowance reaches past what the MAC and the queue already hold.
      busy_start <= (busy > floor_u) ? busy - drain : floor_u - drain;
      busy_keep <= (busy > drain) ? busy - drain : '0;
      own_q <= sent_early_q || ((allow_u + {drain_ceil[MODEL_W-3:0], 2'b00}) > held_back);
      commit_land <= sent_q;
      commit_wire <= sent_q ? pending_wire(sent_len_q, overhead) : '0;
      if (drop_event) begin
        drop_pending <= 1'b1;
      end else if (!commit_land) begin
        drop_pending <= 1'b0;
      end

      if (commit_land && own_q) begin
        busy <= busy_start + commit_wire - drain;
        live <= 1'b1;
      end else if (commit_land && live && !owner_clear) begin
        busy <= busy_keep + commit_wire - drain;
      end else if (commit_land) begin
        busy <= '0;
        live <= 1'b0;
      end else if (drop_pending || rebase) begin
        // Keep the time of a dropped frame, or of frames held for the boundary, until the
        // frames committed so far have reached the MAC
        busy <= (busy > drop_floor) ? busy - drain :
            ((drop_floor > drain) ? drop_floor - drain : '0);
        live <= 1'b1;
      end else if (owner_clear || !live) begin
        busy <= '0;
        live <= 1'b0;
      end else begin
        busy <= (busy > drain) ? busy - drain : '0;
      end

      taken_q <= taken_now + discard_wire;
      queued <= queue_next(queued, commit_wire, taken_q);
      backlog_q <= mac_backlog;
      backlog_q2 <= backlog_q;
      held_back <= backlog_q2 + queued + commit_wire;
      busy_eff <= (busy > held_back) ? busy : held_back;
      start_u <= (busy_eff > allow_u) ? busy_eff : allow_u;
      limit_s <= $signed({2'b00, bound_u}) - $signed({2'b00, guard_u});
      room_s <= limit_s - $signed({2'b00, start_u});
      lead_room_s <= $signed({2'b00, lead_u}) - $signed({2'b00, start_u});
      window_ok <= (bound_u <= allow_u) && (busy_eff <= bound_u);
    end
  end

  assign floor_u = sent_early_q ? rebase_floor : allow_u;
  assign drop_floor = (drop_pending && (held_back > (rebase ? rebase_floor : '0))) ? held_back :
      (rebase ? rebase_floor : '0);
  assign owner_set = (commit_land && own_q) || (!commit_land && (drop_pending || rebase));
  assign allow_out = allow_u;

  // Take a frame out of the queue total a clock after the MAC backlog gains it, and add the backlog
  // two clocks late, so that the two never count the frame together. The held-back total takes a
  // commit from commit_wire, a clock ahead of the queue total, so that it reaches the busy time on
  // the same clock through both B and Q.
  assign taken_now = taken_valid ? taken_wire : '0;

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

  // Room in bytes for the next decision, less the frames committed since the model last saw them.
  // It is clamped to the range that a frame length can be compared with, and kept once more less
  // the overhead for the look-ahead below.
  assign avail_full = $signed(
      LEN_S_W'(room_s >>> 4)
  ) - $signed(
      LEN_S_W'(overhead)
  ) - $signed(
      LEN_S_W'(wire_recent)
  );
  assign avail_full_over = $signed(
      LEN_S_W'(room_s >>> 4)
  ) - $signed(
      LEN_S_W'({overhead, 1'b0})
  ) - $signed(
      LEN_S_W'(wire_recent)
  );

  function automatic logic signed [AVAIL_W-1:0] avail_clamp(input logic signed [LEN_S_W-1:0] value);
    if (value < 0) begin
      return '1;
    end else if (value > AVAIL_MAX) begin
      return AVAIL_W'(AVAIL_MAX);
    end
    return AVAIL_W'(value);
  endfunction

  // Count the commits of the last five clocks. A commit reaches the room five clocks after sent_q,
  // through the allowance term and the held-back total alike, and leaves this sum on that clock.
  assign wire_last = sent_q ? (LEN_W + 1)'(sent_len_q) + (LEN_W + 1)'(overhead) : '0;
  assign wire_recent = (LEN_W + 3)'(wire_last) + (LEN_W + 3)'(wire_hist_1) +
      (LEN_W + 3)'(wire_hist_2) + (LEN_W + 3)'(wire_hist_3) + (LEN_W + 3)'(wire_hist_4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wire_hist_1     <= '0;
      wire_hist_2     <= '0;
      wire_hist_3     <= '0;
      wire_hist_4     <= '0;
      avail_len       <= '0;
      avail_less_over <= '0;
      lead_margin     <= '0;
    end else begin
      wire_hist_1 <= wire_last;
      wire_hist_2 <= wire_hist_1;
      wire_hist_3 <= wire_hist_2;
      wire_hist_4 <= wire_hist_3;
      avail_len <= avail_clamp(avail_full);
      avail_less_over <= avail_clamp(avail_full_over);
      lead_margin <= lead_room_s - $signed(MARGIN_W'({wire_recent, 4'b0000}));
    end
  end

  assign lead_ok = (lead_margin > 0);

  // Room for a decision a clock later, less the frame of the latest decision, which the
  // registered room does not yet hold
  assign avail_len_ahead = sent_q ? avail_less_over - $signed(AVAIL_W'(sent_len_q)) : avail_len;

endmodule
