// Header rewriter of one egress port

module gt_header_rewriter
  import gt_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic                    clk,
    input logic                    rst_n,
          gt_egress_if.rewriter    rd,
          gt_axis_if.src           mac,
          gt_depart_if.rewriter    depart,
          gt_cfg_if.unit           cfg,
          gt_port_stat_if.rewriter stat
);

  localparam int STAGES = 5;
  localparam int LAST = STAGES - 1;
  localparam int WINDOW_BEATS = 3;
  localparam int WINDOW_BYTES = WINDOW_BEATS * BEAT_BYTES;
  localparam int FIELD_POS_W = 8;
  localparam int FIELDS = 5;
  localparam int FIELD_LABEL = 0;
  localparam int FIELD_TOS_HIGH = 1;
  localparam int FIELD_TOS_LOW = 2;
  localparam int FIELD_SUM_HIGH = 3;
  localparam int FIELD_SUM_LOW = 4;
  localparam int SKID_DEPTH = 2;
  localparam int COUNT_W = $clog2(SKID_DEPTH + 1);

  // Beat in flight with the frame it belongs to
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              error;
    logic              first;
    logic [1:0]        index;
    egress_meta_t      meta;
    depart_log_t       entry;
  } beat_t;

  // Beat in the output buffer, with what the MAC side needs of its frame
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [KEEP_W-1:0]  keep;
    logic               last;
    logic               first;
    logic               abort_flag;
    logic               data_abort;
    logic               time_abort;
    logic [MODEL_W-1:0] wire_time;
    rewrite_e           rewrite;
    logic [LEN_W-1:0]   length;
    logic [1:0]         step_gen;
    logic               check;
    logic               ahead;
    logic [TAG_W-1:0]   tag;
  } out_beat_t;

  // Field positions and values for the frame at the patch stage
  typedef struct packed {
    logic [FIELDS-1:0]                  enable;
    logic [FIELDS-1:0][FIELD_POS_W-1:0] position;
    logic [FIELDS-1:0][7:0]             value;
    logic                               checksum;
    logic [15:0]                        sum_old;
    logic [15:0]                        word_old;
    logic [15:0]                        word_new;
  } patch_t;

  beat_t       [      STAGES-1:0]      stage;
  logic        [      STAGES-1:0]      stage_valid;
  logic                                advance;
  logic                                move_last;
  logic                                move_front;
  logic                                hold_entry;
  logic                                hold_early;
  logic                                check_hold_q;
  logic                                check_hold_q2;
  logic                                entered_q;
  logic        [       TAG_W-1:0]      tag_now_q;
  logic                                release_q;
  logic        [       TAG_W-1:0]      release_tag_q;
  logic                                bank_next_q;
  logic                                ahead_patch;
  logic                                ahead_enter;
  logic                                ahead_beat;
  logic                                ahead_passed;
  logic                                load_passed;
  logic                                take;
  logic                                in_frame;
  patch_t                              patch;
  patch_t                              patch_next;
  logic        [WINDOW_BYTES-1:0][7:0] window;
  logic        [      FIELDS-1:0][7:0] old_byte;
  logic        [             2:0]      new_tc;
  logic        [      DSCP_W-1:0]      new_dscp;
  logic        [            15:0]      checksum_new;
  logic        [      DATA_W-1:0]      patched;

  // Output buffer
  out_beat_t                           skid_in;
  // The head's check and tag were used when it was loaded
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t                           skid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  out_beat_t                           skid_spare;
  logic                                skid_push;
  logic                                skid_push_ready;
  logic                                skid_full;
  logic        [     COUNT_W-1:0]      skid_count;
  logic        [     COUNT_W-1:0]      skid_count_next;
  logic                                skid_valid_q;
  logic                                taken_valid_q;
  logic        [             1:0]      taken_frames_q;
  logic                                taken_drop_q;
  logic        [     MODEL_W-1:0]      taken_wire_q;
  logic        [       MODEL_W:0]      end_estimate;

  // Departure state
  logic                                out_drop;
  logic                                out_abort;
  logic                                out_time_abort;
  logic                                out_ahead;
  logic                                frame_drop;
  logic                                frame_ahead;
  logic                                frame_error;
  logic        [     MODEL_W-1:0]      backlog;
  logic        [       MODEL_W:0]      backlog_drained;
  logic        [     MODEL_W-1:0]      backlog_added;
  logic        [     MODEL_W-1:0]      added_sum;
  logic        [     MODEL_W-1:0]      added_carry;
  logic        [     MODEL_W-1:0]      taken_both;
  logic        [     MODEL_W-1:0]      backlog_next;
  logic        [     MODEL_W-1:0]      drain_q;
  logic signed [     MODEL_W+1:0]      room;
  logic        [     MODEL_W-1:0]      limit_q;
  logic        [     MODEL_W-1:0]      bound_q;
  logic        [     MODEL_W-1:0]      limit_next_q;
  logic        [     MODEL_W-1:0]      bound_next_q;
  logic signed [     MODEL_W+1:0]      room_next;
  out_beat_t                           load_beat;
  logic                                load_over;
  logic                                load_over_own;
  logic                                load_over_next;
  logic                                load_over_next_own;
  logic                                load_late;
  logic        [     MODEL_W-1:0]      untaken;
  logic        [     MODEL_W-1:0]      untaken_add;
  logic        [     MODEL_W-1:0]      untaken_less;
  logic        [     MODEL_W-1:0]      untaken_kept;
  logic                                enter_first;
  logic                                enter_late;
  logic                                mac_take;
  logic                                first_taken;

  // Advance the whole pipeline while the output buffer has room
  assign advance = (skid_count < COUNT_W'(SKID_DEPTH));

  // Early frames released ahead of their boundary
  assign ahead_patch = stage[2].entry.early && release_q && (stage[2].entry.tag == release_tag_q);
  assign ahead_enter = stage[LAST-1].entry.early && release_q &&
      (stage[LAST-1].entry.tag == release_tag_q);

  // Keep a frame whose first beat was released ahead on the next cycle's checks to its last beat,
  // because a step or the take can close the release while it is already on the wire
  assign ahead_beat = ahead_enter || (!stage[LAST-1].first && frame_ahead);

  // Note a boundary taken past the cycle of a released frame, a skip or a jump after a PTP step
  assign ahead_passed = (tag_now_q != stage[LAST-1].entry.tag) &&
      ((tag_now_q + 1'b1) != stage[LAST-1].entry.tag);

  // Hold a DetNet frame ahead of the last stage until the limits follow a forward PTP step or a
  // boundary, and for a clock after another first beat entered, so that the frames ahead are
  // all counted when it is checked. Only the stages in front stop, so the frame ahead still
  // leaves on consecutive clocks. A frame released ahead is checked against the next cycle and
  // passes, and an early frame whose release a step closed waits here for its boundary.
  assign hold_entry = stage_valid[LAST-1] && stage[LAST-1].first && stage[LAST-1].entry.check &&
      (entered_q || ((check_hold_q || check_hold_q2) && !ahead_enter) ||
       (stage[LAST-1].entry.early && !ahead_enter &&
        ((tag_now_q + 1'b1) == stage[LAST-1].entry.tag)));
  assign move_last = advance && !hold_entry;

  // Hold an early frame in the third stage until its boundary is announced or reported, so that
  // its marking is worked out from the bank of its own cycle. The tag is registered at the
  // input, which keeps rd.ready on registered state.
  assign hold_early = stage_valid[2] && stage[2].first && stage[2].entry.early && !ahead_patch &&
      ((tag_now_q + 1'b1) == stage[2].entry.tag);
  assign move_front = move_last && !hold_early;
  assign rd.ready = rst_n && move_front;
  assign take = rd.valid && rd.ready;
  assign depart.log_ready = take && !in_frame;

  // Track frame boundaries at the input and number the first beats
  logic [1:0] in_index;
  logic [1:0] in_index_next;
  depart_log_t in_entry;

  assign in_index_next = in_frame ? ((in_index == 2'd3) ? 2'd3 : in_index + 2'd1) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      in_index <= '0;
      in_entry <= '0;
    end else if (take) begin
      in_frame <= !rd.last;
      in_index <= in_index_next;
      if (!in_frame) begin
        in_entry <= depart.log_entry;
      end
    end
  end

  // Shift the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      check_hold_q  <= 1'b0;
      check_hold_q2 <= 1'b0;
      entered_q     <= 1'b0;
      tag_now_q     <= '0;
      release_q     <= 1'b0;
      release_tag_q <= '0;
      bank_next_q   <= 1'b0;
    end else begin
      tag_now_q     <= depart.tag_now;
      release_q     <= depart.release_open;
      release_tag_q <= depart.release_tag;
      bank_next_q   <= depart.bank_next;
      check_hold_q  <= depart.check_hold;
      check_hold_q2 <= check_hold_q;
      entered_q     <= enter_first;
      if (move_front) begin
        stage_valid <= {stage_valid[STAGES-2:0], take};
      end else if (move_last) begin
        stage_valid[LAST]   <= stage_valid[LAST-1];
        stage_valid[LAST-1] <= 1'b0;
      end else if (advance) begin
        stage_valid[LAST] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move_front) begin
      stage[0].data  <= rd.data;
      stage[0].keep  <= rd.keep;
      stage[0].last  <= rd.last;
      stage[0].error <= rd.error;
      stage[0].first <= !in_frame;
      stage[0].index <= in_index_next;
      stage[0].meta  <= rd.meta;
      stage[0].entry <= in_frame ? in_entry : depart.log_entry;
      for (int i = 1; i < LAST; i++) begin
        stage[i].data  <= stage[i-1].data;
        stage[i].keep  <= stage[i-1].keep;
        stage[i].last  <= stage[i-1].last;
        stage[i].error <= stage[i-1].error;
        stage[i].first <= stage[i-1].first;
        stage[i].index <= stage[i-1].index;
        stage[i].meta  <= stage[i-1].meta;
        stage[i].entry <= stage[i-1].entry;
      end
    end
    if (move_last) begin
      stage[LAST].data  <= patched;
      stage[LAST].keep  <= stage[LAST-1].keep;
      stage[LAST].last  <= stage[LAST-1].last;
      stage[LAST].error <= stage[LAST-1].error;
      stage[LAST].first <= stage[LAST-1].first;
      stage[LAST].index <= stage[LAST-1].index;
      stage[LAST].meta  <= stage[LAST-1].meta;
      stage[LAST].entry <= stage[LAST-1].entry;
    end
  end

  // Read the tag fields from the first three beats, first beat in stage 2
  assign window = {stage[0].data, stage[1].data, stage[2].data};

  always_comb begin
    logic [FIELD_POS_W-1:0] base;
    base = FIELD_POS_W'(stage[2].meta.tag_loc.offset);
    old_byte[FIELD_LABEL]    = window[base+FIELD_POS_W'(2)];
    old_byte[FIELD_TOS_HIGH] = window[base];
    old_byte[FIELD_TOS_LOW]  = window[base+FIELD_POS_W'(1)];
    old_byte[FIELD_SUM_HIGH] = window[base+FIELD_POS_W'(10)];
    old_byte[FIELD_SUM_LOW]  = window[base+FIELD_POS_W'(11)];
  end

  // Pick the new marking from the bank the frame was committed under
  always_comb begin
    logic bank;
    if (stage[2].meta.rewrite == REWRITE_CYCLE) begin
      bank = ahead_patch ? bank_next_q : depart.bank_now;
    end else begin
      bank = stage[2].entry.bank;
    end
    if (stage[2].meta.rewrite == REWRITE_DEMOTED) begin
      new_tc   = cfg.port_cfg[PORT][bank].demote_tc;
      new_dscp = cfg.port_cfg[PORT][bank].demote_dscp;
    end else begin
      new_tc   = stage[2].meta.cycle_id;
      new_dscp = cfg.port_cfg[PORT][bank].cycle_to_dscp[stage[2].meta.cycle_id];
    end
  end

  // Work out the patch of the frame
  always_comb begin
    logic [FIELD_POS_W-1:0] base;
    logic                   marked;
    base = FIELD_POS_W'(stage[2].meta.tag_loc.offset);
    marked = (stage[2].meta.rewrite == REWRITE_CYCLE) || (stage[2].meta.rewrite == REWRITE_DEMOTED);
    patch_next = '0;
    patch_next.position[FIELD_LABEL] = base + FIELD_POS_W'(2);
    patch_next.position[FIELD_TOS_HIGH] = base;
    patch_next.position[FIELD_TOS_LOW] = base + FIELD_POS_W'(1);
    patch_next.position[FIELD_SUM_HIGH] = base + FIELD_POS_W'(10);
    patch_next.position[FIELD_SUM_LOW] = base + FIELD_POS_W'(11);
    patch_next.sum_old = {old_byte[FIELD_SUM_HIGH], old_byte[FIELD_SUM_LOW]};
    patch_next.word_old = {old_byte[FIELD_TOS_HIGH], old_byte[FIELD_TOS_LOW]};
    patch_next.word_new = {old_byte[FIELD_TOS_HIGH], new_dscp, old_byte[FIELD_TOS_LOW][1:0]};
    if (marked) begin
      case (stage[2].meta.tag_loc.kind)
        TAG_MPLS: begin
          patch_next.enable[FIELD_LABEL] = 1'b1;
          patch_next.value[FIELD_LABEL] = {
            old_byte[FIELD_LABEL][7:4], new_tc, old_byte[FIELD_LABEL][0]
          };
        end
        TAG_IPV4: begin
          if (IP_EN) begin
            patch_next.enable[FIELD_TOS_LOW] = 1'b1;
            patch_next.value[FIELD_TOS_LOW] = {new_dscp, old_byte[FIELD_TOS_LOW][1:0]};
            patch_next.checksum = 1'b1;
            patch_next.enable[FIELD_SUM_HIGH] = 1'b1;
            patch_next.enable[FIELD_SUM_LOW] = 1'b1;
          end
        end
        TAG_IPV6: begin
          if (IP_EN) begin
            patch_next.enable[FIELD_TOS_HIGH] = 1'b1;
            patch_next.enable[FIELD_TOS_LOW]  = 1'b1;
            patch_next.value[FIELD_TOS_HIGH]  = {old_byte[FIELD_TOS_HIGH][7:4], new_dscp[5:2]};
            patch_next.value[FIELD_TOS_LOW]   = {new_dscp[1:0], old_byte[FIELD_TOS_LOW][5:0]};
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Hold the patch while the frame's first beats pass the patch stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patch <= '0;
    end else if (move_front && stage_valid[2] && stage[2].first) begin
      patch <= patch_next;
    end
  end

  // Update the IPv4 checksum: HC' = ~(~HC + ~m + m'), in ones' complement
  always_comb begin
    logic [15:0] sum_inv;
    logic [15:0] word_inv;
    logic [17:0] sum;
    logic [16:0] fold;
    sum_inv = ~patch.sum_old;
    word_inv = ~patch.word_old;
    sum = 18'(sum_inv) + 18'(word_inv) + 18'(patch.word_new);
    fold = 17'(sum[15:0]) + 17'(sum[17:16]);
    checksum_new = ~(fold[15:0] + 16'(fold[16]));
  end

  // Apply the patch to the beat entering the output stage
  always_comb begin
    logic [7:0] field_value;
    patched = stage[LAST-1].data;
    for (int f = 0; f < FIELDS; f++) begin
      if ((f == FIELD_SUM_HIGH) && patch.checksum) begin
        field_value = checksum_new[15:8];
      end else if ((f == FIELD_SUM_LOW) && patch.checksum) begin
        field_value = checksum_new[7:0];
      end else begin
        field_value = patch.value[f];
      end
      if (patch.enable[f] && (stage[LAST-1].index != 2'd3) &&
          (patch.position[f][FIELD_POS_W-1:6] == stage[LAST-1].index)) begin
        patched[8*patch.position[f][5:0]+:8] = field_value;
      end
    end
  end

  // Check DetNet frames once more as they reach the output stage
  assign end_estimate = stage[LAST-1].first ?
      (MODEL_W + 1)'(backlog) + (MODEL_W + 1)'(stage[LAST-1].entry.wire_time) :
      (MODEL_W + 1)'(backlog);
  assign enter_first = move_last && stage_valid[LAST-1] && stage[LAST-1].first;
  assign enter_late = stage[LAST-1].entry.check && (ahead_enter ?
      ($signed({2'b00, stage[LAST-1].entry.wire_time}) > room_next) :
      ((stage[LAST-1].entry.tag != depart.tag_now) ||
       (stage[LAST-1].entry.early && !depart.follow_now) ||
       ($signed({2'b00, stage[LAST-1].entry.wire_time}) > room)));

  // Register the limit at the input, and count the frames ahead that the MAC has not started
  assign untaken_add = (enter_first && !enter_late) ? stage[LAST-1].entry.wire_time : '0;
  assign untaken_kept = untaken + untaken_add;
  assign untaken_less = untaken_kept - skid_out.wire_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room    <= '0;
      drain_q <= '0;
      limit_q <= '0;
      bound_q <= '0;
      limit_next_q <= '0;
      bound_next_q <= '0;
      room_next <= '0;
      untaken <= '0;
    end else begin
      drain_q <= depart.drain;
      limit_q <= depart.limit;
      bound_q <= depart.bound;
      limit_next_q <= depart.limit_next;
      bound_next_q <= depart.bound_next;
      untaken <= first_taken ? untaken_less : untaken_kept;
      room <= $signed({2'b00, limit_q}) - $signed({2'b00, backlog}) - $signed({2'b00, untaken});
      room_next <= $signed({2'b00, limit_next_q}) - $signed({2'b00, backlog}) -
          $signed({2'b00, untaken});
    end
  end

  // Keep the drop and abort verdicts with the output beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_drop       <= 1'b0;
      out_abort      <= 1'b0;
      out_time_abort <= 1'b0;
      out_ahead      <= 1'b0;
      frame_drop     <= 1'b0;
      frame_ahead    <= 1'b0;
      frame_error    <= 1'b0;
    end else if (advance) begin
      if (stage_valid[LAST-1] && move_last) begin
        if (stage[LAST-1].first) begin
          out_drop    <= enter_late;
          frame_drop  <= enter_late;
          frame_ahead <= ahead_enter;
        end else begin
          out_drop <= frame_drop;
        end
        out_ahead <= ahead_beat;
        frame_error <= (stage[LAST-1].first ? 1'b0 : frame_error) || stage[LAST-1].error;
        out_time_abort <= stage[LAST-1].last && stage[LAST-1].entry.check && (ahead_beat ?
            (ahead_passed || (end_estimate > (MODEL_W + 1)'(bound_next_q))) :
            ((stage[LAST-1].entry.tag != depart.tag_now) ||
             (end_estimate > (MODEL_W + 1)'(depart.bound))));
        out_abort <= stage[LAST-1].last && ((stage[LAST-1].first ? 1'b0 : frame_error) ||
                                            stage[LAST-1].error);
      end else begin
        out_drop       <= 1'b0;
        out_abort      <= 1'b0;
        out_time_abort <= 1'b0;
        out_ahead      <= 1'b0;
      end
    end
  end

  // Hand beats to the MAC through a two-entry buffer, so MAC ready never reaches the pipeline
  assign skid_full = (skid_count == COUNT_W'(SKID_DEPTH));
  assign skid_push_ready = rst_n && !skid_full;
  assign skid_push = advance && stage_valid[LAST] && !out_drop && skid_push_ready;

  always_comb begin
    skid_in            = '0;
    skid_in.data       = stage[LAST].data;
    skid_in.keep       = stage[LAST].keep;
    skid_in.last       = stage[LAST].last;
    skid_in.first      = stage[LAST].first;
    skid_in.data_abort = stage[LAST].last && out_abort;
    skid_in.time_abort = stage[LAST].last && out_time_abort;
    skid_in.abort_flag = skid_in.data_abort || skid_in.time_abort;
    skid_in.wire_time  = stage[LAST].entry.wire_time;
    skid_in.rewrite    = stage[LAST].entry.rewrite;
    skid_in.length     = stage[LAST].entry.length;
    skid_in.step_gen   = stage[LAST].entry.step_gen;
    skid_in.check      = stage[LAST].entry.check;
    skid_in.ahead      = out_ahead;
    skid_in.tag        = stage[LAST].entry.tag;
  end

  // Count the beats held
  always_comb begin
    skid_count_next = skid_count;
    if (skid_push && !mac_take) begin
      skid_count_next = skid_count + 1'b1;
    end else if (mac_take && !skid_push) begin
      skid_count_next = skid_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_count   <= '0;
      skid_valid_q <= 1'b0;
    end else begin
      skid_count   <= skid_count_next;
      skid_valid_q <= (skid_count_next != '0);
    end
  end

  // Keep the head beat in the register that drives the MAC. The head reloads from the spare
  // only when the buffer is full, so the select is registered and MAC ready only enables it.
  always_ff @(posedge clk) begin
    if (mac_take || !skid_valid_q) begin
      skid_out <= load_beat;
      if (load_late) begin
        skid_out.time_abort <= 1'b1;
        skid_out.abort_flag <= 1'b1;
      end
    end
  end

  // Check a DetNet frame's last beat once more as it is loaded to be presented, because a MAC
  // that held the beats ahead may have let its boundary pass. The frame's own wire time is not
  // yet in the backlog for a one-beat frame, or for a two-beat frame whose first beat the MAC
  // takes on this clock.
  assign load_beat = skid_full ? skid_spare : skid_in;
  assign load_over = ({1'b0, backlog} > {1'b0, bound_q});
  assign load_over_own = (({1'b0, backlog} + {1'b0, load_beat.wire_time}) > {1'b0, bound_q});
  assign load_passed = (tag_now_q != load_beat.tag) && ((tag_now_q + 1'b1) != load_beat.tag);
  assign load_over_next = ({1'b0, backlog} > {1'b0, bound_next_q});
  assign load_over_next_own = (({1'b0, backlog} + {1'b0, load_beat.wire_time}) >
                               {1'b0, bound_next_q});
  assign load_late = load_beat.last && load_beat.check && (load_beat.ahead ?
      (load_passed || ((load_beat.first || first_taken) ? load_over_next_own : load_over_next)) :
      ((load_beat.tag != depart.tag_now) ||
       ((load_beat.first || first_taken) ? load_over_own : load_over)));

  // Park a beat behind the head. When the MAC takes the head on the same clock the spare copy
  // is simply not counted, which keeps MAC ready off this enable.
  always_ff @(posedge clk) begin
    if (skid_push && (skid_count == COUNT_W'(1))) begin
      skid_spare <= skid_in;
    end
  end

  // Drive the MAC stream
  assign mac.tvalid = rst_n && skid_valid_q;
  assign mac.tdata  = skid_out.data;
  assign mac.tkeep  = skid_out.keep;
  assign mac.tlast  = skid_out.last;
  always_comb begin
    mac.tuser    = '0;
    mac.tuser[0] = skid_out.abort_flag;
  end
  // Leave reset out of the handshake inside, because every register it steers is reset anyway
  assign mac_take = skid_valid_q && mac.tready;
  assign first_taken = mac_take && skid_out.first;

  // Form both drained sums first and pick one once the MAC handshake is known
  assign backlog_drained = {1'b0, backlog} - {1'b0, drain_q};
  assign added_sum = backlog ^ skid_out.wire_time ^ ~drain_q;
  assign added_carry = {
    (backlog[MODEL_W-2:0] & skid_out.wire_time[MODEL_W-2:0]) |
        (backlog[MODEL_W-2:0] & ~drain_q[MODEL_W-2:0]) |
        (skid_out.wire_time[MODEL_W-2:0] & ~drain_q[MODEL_W-2:0]),
    1'b1
  };
  assign backlog_added = added_sum + added_carry;
  always_comb begin
    if (backlog_drained[MODEL_W]) begin
      backlog_next = first_taken ? skid_out.wire_time : '0;
    end else begin
      backlog_next = first_taken ? backlog_added : backlog_drained[MODEL_W-1:0];
    end
  end

  assign taken_both = skid_out.wire_time + stage[LAST-1].entry.wire_time;

  // Follow what the MAC has taken but not yet sent, and return taken frames a clock later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog        <= '0;
      taken_valid_q  <= 1'b0;
      taken_wire_q   <= '0;
      taken_frames_q <= '0;
      taken_drop_q   <= 1'b0;
    end else begin
      backlog <= backlog_next;
      taken_valid_q <= first_taken || (enter_first && enter_late);
      taken_frames_q <= 2'(first_taken) + 2'(enter_first && enter_late);
      taken_drop_q <= enter_first && enter_late;
      if (enter_first && enter_late) begin
        taken_wire_q <= first_taken ? taken_both : stage[LAST-1].entry.wire_time;
      end else begin
        taken_wire_q <= first_taken ? skid_out.wire_time : '0;
      end
    end
  end

  assign depart.mac_backlog  = backlog;
  assign depart.taken_valid  = taken_valid_q;
  assign depart.taken_wire   = taken_wire_q;
  assign depart.taken_frames = taken_frames_q;
  assign depart.taken_drop   = taken_drop_q;

  // Report frames sent, dropped at departure and aborted by the time check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.sent_valid         <= 1'b0;
      stat.sent_kind          <= '0;
      stat.sent_bytes         <= '0;
      stat.depart_drop_valid  <= 1'b0;
      stat.depart_drop_reason <= DROP_NONE;
      stat.abort_valid        <= 1'b0;
      stat.abort_reason       <= DROP_NONE;
    end else begin
      stat.sent_valid <= mac_take && skid_out.last && !skid_out.data_abort && !skid_out.time_abort;
      stat.sent_kind <= (skid_out.rewrite == REWRITE_CYCLE) ? 2'd0 :
          ((skid_out.rewrite == REWRITE_DEMOTED) ? 2'd1 : 2'd2);
      stat.sent_bytes <= skid_out.length;
      stat.depart_drop_valid <= enter_first && enter_late;
      stat.depart_drop_reason <= (stage[LAST-1].entry.step_gen != depart.step_gen_now) ?
          DROP_PTP_STEP : DROP_BOUNDARY;
      stat.abort_valid <= mac_take && skid_out.last && skid_out.time_abort;
      stat.abort_reason <= (skid_out.step_gen != depart.step_gen_now) ?
          DROP_PTP_STEP : DROP_BOUNDARY;
    end
  end

endmodule
