// Egress scheduler boundary ordering

module gt_egress_boundary
  import gt_pkg::*;
  import gt_egress_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           gt_timer_if.sched                     tmr,
           gt_queue_port_if.sched                queues,
           gt_cycle_if.sched                     cycle,
           gt_cfg_if.unit                        cfg,
           gt_depart_if.sched                    depart,
    input  logic                                 boundary_demote,
    input  logic                  [ CYCLE_W-1:0] next_id,
    input  logic                  [ MODEL_W-1:0] drain,
    input  logic                  [ MODEL_W-1:0] bound_u,
    input  logic                  [ MODEL_W-1:0] guard_wide,
    input  logic                  [ MODEL_W-1:0] bound_next,
    input  logic                  [ MODEL_W-1:0] limit_next,
    input  logic                  [ MODEL_W-1:0] step_u,
    output logic                  [        15:0] step_ns,
    output state_e                               state,
    output logic                                 accept,
    output logic                  [ CYCLE_W-1:0] cur_id,
    output logic                  [   TAG_W-1:0] cur_tag,
    output logic                  [     N_W-1:0] cur_n,
    output logic                                 cur_bank,
    output logic                  [         1:0] step_gen,
    output logic                                 orphan_start,
    output logic                  [SETTLE_W-1:0] settle
);

  localparam int REMAIN_STEP_NS = 8;
  localparam int STEP_BLOCK_CLOCKS = 4;
  localparam int STEP_BLOCK_W = $clog2(STEP_BLOCK_CLOCKS + 1);
  localparam int BOUNDARY_BLOCK_CLOCKS = 6;
  localparam int BOUNDARY_BLOCK_W = $clog2(BOUNDARY_BLOCK_CLOCKS + 1);
  localparam int CONVERT_CLOCKS = 4;

  // Sequence and cycle state
  logic [        BCOUNT_W-1:0] cur_bcount;
  logic                        orphan_flush;
  logic [           MAX_N-1:0] valid_ids;
  logic [           MAX_N-1:0] orphans;
  logic [           MAX_N-1:0] new_valid_ids;
  logic [        REMAIN_W-1:0] remain_last;
  logic                        remain_jump;
  logic                        orphan_valid;
  logic [           MAX_N-1:0] cycle_nonempty_q;
  logic [           MAX_N-1:0] orphan_mask;
  logic                        orphan_demote;
  logic [      BE_CLASS_W-1:0] orphan_class;
  logic                        step_forward;
  logic [    STEP_BLOCK_W-1:0] step_block;
  logic                        follow_now;
  logic [BOUNDARY_BLOCK_W-1:0] boundary_block;
  logic [         MODEL_W-1:0] release_elapsed;
  logic [           MODEL_W:0] elapsed_sum;
  logic [         MODEL_W-1:0] release_bound;
  logic [         MODEL_W-1:0] release_limit;
  logic                        announce;
  logic                        halt;
  logic [    CONVERT_CLOCKS:0] halt_q;
  logic                        keep_limits;
  logic [           MODEL_W:0] stop_decay;
  logic [           MODEL_W:0] kept_bound_less;
  logic [           MODEL_W:0] kept_limit_less;
  logic [         MODEL_W-1:0] kept_bound;
  logic [         MODEL_W-1:0] kept_limit;
  logic [         MODEL_W-1:0] bound_now;
  logic [         MODEL_W-1:0] limit_now;

  // Published cycle
  logic                        cycle_running;
  logic                        cycle_boundary;
  logic [         CYCLE_W-1:0] cycle_id_out;
  logic [        BCOUNT_W-1:0] cycle_bcount_out;
  logic [             N_W-1:0] cycle_n_out;
  logic                        cycle_bank_out;

  // Current cycle queue and orphaned cycle queues
  assign valid_ids = MAX_N'((9'd1 << cur_n) - 9'd1);
  assign new_valid_ids = MAX_N'((9'd1 << tmr.n) - 9'd1);
  assign orphans = cycle_nonempty_q & ~valid_ids;

  // Tag of the cycle in force
  assign cur_tag = cur_bcount[TAG_W-1:0];

  // Start an orphan flush between boundaries
  assign orphan_start = (state == ST_RUN) && (orphans != '0) && !tmr.boundary;

  // Wait for the limit to settle after the time left jumps (a boundary or a step taking effect)
  assign remain_jump = (tmr.remain_commit_ns > remain_last) ||
      ((remain_last - tmr.remain_commit_ns) > REMAIN_W'(REMAIN_STEP_NS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle      <= SETTLE_W'(SETTLE_CLOCKS);
      remain_last <= '0;
    end else begin
      remain_last <= tmr.remain_commit_ns;
      if (remain_jump || accept || step_forward) begin
        settle <= SETTLE_W'(SETTLE_CLOCKS);
      end else if (settle != '0) begin
        settle <= settle - 1'b1;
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

  // Close the departure check from a forward step until its time left has been converted
  assign step_forward = tmr.step && !tmr.step_delta_ns[TIME_W-1];

  // Pass the size of a forward step to the model for one clock, held at 65,535 ns, which is
  // longer than any cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_ns <= '0;
    end else if (step_forward) begin
      step_ns <= (|tmr.step_delta_ns[TIME_W-1:16]) ? '1 : tmr.step_delta_ns[15:0];
    end else begin
      step_ns <= '0;
    end
  end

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

  assign elapsed_sum = {1'b0, release_elapsed} + {1'b0, drain} + {1'b0, step_u};
  assign announce = tmr.ahead && tmr.running && !tmr.step;

  // Release early frames ahead of an announced boundary, until the limits follow it after the
  // take. A step closes the release, because the boundary may move.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depart.release_open <= 1'b0;
      depart.release_tag  <= '0;
      depart.bank_next    <= 1'b0;
      depart.bound_next   <= '0;
      depart.limit_next   <= '0;
      release_elapsed     <= '0;
      release_bound       <= '0;
      release_limit       <= '0;
    end else begin
      // Count the next cycle from the announcement, which is no later than its start, up to the
      // next announcement, with every forward step as time gone. The limits then stay safe for a
      // frame released ahead after the release closes, and the timer's next boundary, which
      // moves on at the take, is never used.
      if (announce) begin
        release_elapsed   <= '0;
        depart.bound_next <= bound_next;
        depart.limit_next <= limit_next;
      end else begin
        release_elapsed <= elapsed_sum[MODEL_W] ? '1 : elapsed_sum[MODEL_W-1:0];
        depart.bound_next <= (release_bound > release_elapsed) ?
            release_bound - release_elapsed : '0;
        depart.limit_next <= (release_limit > release_elapsed) ?
            release_limit - release_elapsed : '0;
      end
      if (tmr.step || !tmr.running) begin
        depart.release_open <= 1'b0;
      end else if (announce) begin
        depart.release_open <= 1'b1;
        depart.release_tag  <= cur_tag + 1'b1;
        depart.bank_next    <= tmr.ahead_bank;
        release_bound       <= bound_next;
        release_limit       <= limit_next;
      end else if (boundary_block == BOUNDARY_BLOCK_W'(1)) begin
        depart.release_open <= 1'b0;
      end
    end
  end

  // Keep the limits of a stopped port. The timer shows no time left while the port is stopped,
  // which would drop or abort the committed frames, so the limits go on from their last value
  // and fall by the drain and by every forward step, as the cycle runs on in node time. The stop
  // is delayed by the model's conversion to meet the time left it zeroed, and taken a clock
  // early and left a clock late, so that no zero of the stop reaches the limits.
  assign halt = !cfg.global_cfg.port_enable[PORT] || !tmr.running;
  assign keep_limits = |halt_q[CONVERT_CLOCKS:CONVERT_CLOCKS-2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_q     <= '1;
      stop_decay <= '0;
    end else begin
      halt_q     <= {halt_q[CONVERT_CLOCKS-1:0], halt};
      stop_decay <= {1'b0, drain} + {1'b0, step_u};
    end
  end

  assign kept_bound_less = {1'b0, kept_bound} - stop_decay;
  assign kept_limit_less = {1'b0, kept_limit} - stop_decay;

  // Pick the limits of this clock
  always_comb begin
    if (keep_limits) begin
      bound_now = kept_bound_less[MODEL_W] ? '0 : kept_bound_less[MODEL_W-1:0];
      limit_now = kept_limit_less[MODEL_W] ? '0 : kept_limit_less[MODEL_W-1:0];
    end else begin
      bound_now = bound_u;
      limit_now = (bound_u > guard_wide) ? bound_u - guard_wide : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_bound <= '0;
      kept_limit <= '0;
    end else begin
      kept_bound <= bound_now;
      kept_limit <= limit_now;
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
        depart.bound <= bound_now;
        depart.limit <= limit_now;
      end
    end
  end

endmodule
