// Egress scheduler checks

module gt_egress_scheduler_checker
  import gt_pkg::*;
  import gt_egress_pkg::*;
#(
    parameter int DEF_W = QUANTUM_W + 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic       [                2:0]                state,
    input logic                                            accept,
    input logic                                            deq_valid,
    input logic       [         QIDX_W-1:0]                deq_queue,
    input deq_op_e                                         deq_op,
    input logic       [        CYCLE_W-1:0]                cur_id,
    input logic                                            flush_valid,
    input logic                                            flush_done,
    input logic                                            cycle_boundary,
    input logic                                            sent_q,
    input logic       [         QIDX_W-1:0]                sent_queue_q,
    input logic       [        MODEL_W-1:0]                busy,
    input logic       [        MODEL_W-1:0]                bound_u,
    input logic       [        MODEL_W-1:0]                guard_u,
    input logic       [        MODEL_W-1:0]                drain,
    input logic                                            commit_valid,
    input logic                                            commit_ready,
    input commit_t                                         commit_data,
    input logic                                            log_push_valid,
    input logic                                            log_push_ready,
    input logic                                            push_valid,
    input logic                                            commit_push_ready,
    input logic                                            step_forward,
    input logic                                            check_hold,
    input logic       [          TAG_W-1:0]                deq_head_tag,
    input logic       [          TAG_W-1:0]                cur_tag,
    input logic                                            deq_early,
    input logic                                            early_open,
    input logic       [        CYCLE_W-1:0]                next_id,
    input logic                                            sent_early_q,
    input logic                                            commit_early,
    input logic       [        MODEL_W-1:0]                held_wire,
    input logic       [        MODEL_W-1:0]                allow_u,
    input logic                                            stop_keep,
    input logic                                            limits_closed,
    input logic       [        MODEL_W-1:0]                depart_bound,
    input logic       [        MODEL_W-1:0]                step_u,
    input logic                                            be_turn,
    input logic       [     BE_CLASS_W-1:0]                be_pointer,
    input logic       [ NUM_BE_CLASSES-1:0]                be_passed,
    input logic                                            be_decide,
    input be_action_e                                      be_action_q,
    input logic       [     BE_CLASS_W-1:0]                be_class_q,
    input logic                                            be_drained_check,
    input logic       [     BE_CLASS_W-1:0]                be_drained_class,
    input logic       [QUEUES_PER_PORT-1:0]                be_nonempty,
    input logic       [ NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] be_quantum,
    input logic       [ NUM_BE_CLASSES-1:0][    DEF_W-1:0] be_view,
    input logic       [ NUM_BE_CLASSES-1:0][    DEF_W-1:0] be_deficit_plus
);

  localparam int FIT_W = MODEL_W + 2;
  localparam int FIT_AGE = 7;
  localparam int COMMIT_SLOTS = 4;
  localparam int REACH_CLOCKS = 2;
  localparam int AGE_W = 16;
  localparam int MAX_WIRE = ((1 << LEN_W) + 255) * 16;

  // One decision every two clocks
  a_decision_rate :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid)
  else $error("dequeues on consecutive clocks");

  // Dequeues only while the cycle is served
  a_deq_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> (state == ST_RUN) && !accept)
  else $error("dequeue outside service");

  // Cycle queues are served only as the current queue
  a_deq_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_queue[QIDX_W-1] && !deq_early |-> (deq_queue[CYCLE_W-1:0] == cur_id))
  else $error("cycle queue %0d served in cycle %0d", deq_queue, cur_id);

  a_be_send_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && deq_queue[QIDX_W-1] |-> (deq_op == DEQ_SEND))
  else $error("best-effort queue dequeued with a drop or demote");

  // The flush goes out with the boundary, never with a dequeue
  a_flush_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> flush_valid && !deq_valid)
  else $error("flush not issued on the clock the boundary was taken");
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !deq_valid)
  else $error("flush issued with a dequeue on the same clock");

  // Publish only after the flush is done
  a_publish_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_boundary |-> $past(flush_done))
  else $error("cycle published before the flush was done");

  a_no_deq_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> !deq_valid ##1 (!deq_valid throughout (flush_done [->1])))
  else $error("dequeue between flush and flush done");

  // A DetNet commit ends by its boundary less the guard. The allowance term two clocks after
  // sent_q, with the drain of those two clocks added back, is the commit's end counted from
  // sent_q (S + W), and bound_u five clocks before sent_q is the decision's R.
  logic [FIT_AGE-1:0][MODEL_W-1:0] bound_hist;
  logic [FIT_AGE-1:0][MODEL_W-1:0] guard_hist;
  logic [        1:0][MODEL_W-1:0] drain_hist;
  logic [  FIT_W-1:0]              fit_end;
  logic [  FIT_W-1:0]              fit_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_hist <= '0;
      guard_hist <= '0;
      drain_hist <= '0;
    end else begin
      bound_hist <= {bound_hist[FIT_AGE-2:0], bound_u};
      guard_hist <= {guard_hist[FIT_AGE-2:0], guard_u};
      drain_hist <= {drain_hist[0], drain};
    end
  end

  assign fit_end = FIT_W'(busy) + FIT_W'(drain_hist[0]) + FIT_W'(drain_hist[1]) +
      FIT_W'(guard_hist[FIT_AGE-1]);
  assign fit_bound = FIT_W'(bound_hist[FIT_AGE-1]);

  a_detnet_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_q && !sent_queue_q[QIDX_W-1] && !sent_early_q |-> ##2 (fit_end <= fit_bound))
  else
    $error(
        "DetNet commit ends %0d past boundary less guard", $sampled(fit_end) - $sampled(fit_bound)
    );

  // A forward PTP step pauses decisions and closes the departure limits at once
  a_step_pause :
  assert property (@(posedge clk) disable iff (!rst_n) step_forward |=> !deq_valid [* 8])
  else $error("decision within 8 clocks of a forward PTP step");
  a_step_hold :
  assert property (@(posedge clk) disable iff (!rst_n) step_forward |=> check_hold [* 5])
  else $error("departure limits not closed after a forward PTP step");

  // Commit handshake
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_data.desc
  ) && $stable(
      commit_data.rewrite
  ) && $stable(
      commit_data.acct
  ) && $stable(
      commit_data.cycle_id
  ))
  else $error("commit changed before it was taken");

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n) log_push_valid |-> log_push_ready)
  else $error("commit log overflow");

  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> commit_push_ready)
  else $error("commit buffer overflow");

  // A DetNet frame leaves its cycle queue only in that queue's cycle, with a current tag
  a_detnet_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_queue[QIDX_W-1] && (deq_op == DEQ_SEND) |->
      (deq_early ? ((deq_queue[CYCLE_W-1:0] == next_id) && (deq_head_tag == cur_tag + 1'b1)) :
                   ((deq_queue[CYCLE_W-1:0] == cur_id) && (deq_head_tag == cur_tag))))
  else
    $error(
        "DetNet frame of queue %0d with tag %0d sent in cycle %0d, tag %0d",
        deq_queue,
        deq_head_tag,
        cur_id,
        cur_tag
    );

  a_commit_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && (commit_data.rewrite == REWRITE_CYCLE) && !commit_data.discard |->
      (commit_data.desc.tag == cur_tag) ||
      (commit_early && (commit_data.desc.tag == cur_tag + 1'b1)))
  else $error("DetNet commit with tag %0d handed on in tag %0d", commit_data.desc.tag, cur_tag);

  // Once a frame is committed early, only the next cycle queue is served until the boundary,
  // and the early frames of one window reach past the allowance by one frame at most
  a_early_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && early_open |-> deq_early && (deq_op == DEQ_SEND) &&
      (deq_queue == {1'b0, next_id}))
  else $error("queue %0d dequeued while early frames are held", deq_queue);
  a_early_budget :
  assert property (@(posedge clk) disable iff (!rst_n) held_wire <= allow_u + MODEL_W'(MAX_WIRE))
  else $error("early frames hold %0d against an allowance of %0d", held_wire, allow_u);
  c_early :
  cover property (@(posedge clk) disable iff (!rst_n) deq_valid && deq_early);

  // Follow the age of every commit in the buffer, and the clocks the read lane held it back
  logic [COMMIT_SLOTS-1:0][AGE_W-1:0] slot_age;
  logic [COMMIT_SLOTS-1:0][AGE_W-1:0] slot_stalls;
  int slot_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= 0;
      slot_age <= '0;
      slot_stalls <= '0;
    end else begin
      logic [COMMIT_SLOTS-1:0][AGE_W-1:0] age;
      logic [COMMIT_SLOTS-1:0][AGE_W-1:0] stalls;
      int count;
      age = slot_age;
      stalls = slot_stalls;
      count = slot_count;
      for (int i = 0; i < COMMIT_SLOTS; i++) begin
        age[i] = age[i] + 1'b1;
        if (commit_valid && !commit_ready) stalls[i] = stalls[i] + 1'b1;
      end
      if (commit_valid && commit_ready && (count > 0)) begin
        for (int i = 0; i < COMMIT_SLOTS - 1; i++) begin
          age[i] = age[i+1];
          stalls[i] = stalls[i+1];
        end
        count--;
      end
      if (push_valid && (count < COMMIT_SLOTS)) begin
        age[count] = '0;
        stalls[count] = '0;
        count++;
      end
      slot_age <= age;
      slot_stalls <= stalls;
      slot_count <= count;
    end
  end

  // A commit reaches its read lane within two clocks of its push, plus the clocks held back
  a_commit_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_count > 0) |-> commit_valid && (slot_age[0] <= slot_stalls[0] + AGE_W'(REACH_CLOCKS)))
  else $error("commit waited %0d clocks, %0d of them held back", slot_age[0], slot_stalls[0]);

  a_commit_behind :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (slot_count <= 2))
  else $error("commit pushed behind %0d others", slot_count);

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n) deq_valid && (deq_op != DEQ_SEND));

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_ready && commit_data.discard);

  // Stopped after running, for the restart cover. The scheduler passes
  // through its flush states on the way back, so the cover waits for the
  // next run rather than the next clock.
  logic has_run;
  logic stopped_after_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_run           <= 1'b0;
      stopped_after_run <= 1'b0;
    end else begin
      if (state == ST_RUN) begin
        has_run           <= 1'b1;
        stopped_after_run <= 1'b0;
      end else if (has_run && (state == ST_STOP)) begin
        stopped_after_run <= 1'b1;
      end
    end
  end

  c_stop :
  cover property (@(posedge clk) disable iff (!rst_n) stopped_after_run && (state == ST_RUN));

  // A stopped port keeps its departure limits, lowered by the drain and by forward steps only
  logic               kept_now;
  logic               kept_before;
  logic [MODEL_W-1:0] bound_before;
  logic [  MODEL_W:0] decay_now;
  logic [  MODEL_W:0] decay_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_now     <= 1'b0;
      kept_before  <= 1'b0;
      bound_before <= '0;
      decay_now    <= '0;
      decay_before <= '0;
    end else begin
      kept_now     <= stop_keep && !limits_closed;
      kept_before  <= kept_now;
      bound_before <= depart_bound;
      decay_now    <= {1'b0, drain} + {1'b0, step_u};
      decay_before <= decay_now;
    end
  end

  a_stop_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_now && kept_before |-> (depart_bound <= bound_before) &&
      ((MODEL_W + 1)'(depart_bound) + decay_before >= (MODEL_W + 1)'(bound_before)))
  else
    $error(
        "departure limit fell from %0d to %0d while the port is stopped", bound_before, depart_bound
    );
  c_stop_limits :
  cover property (@(posedge clk) disable iff (!rst_n)
      stop_keep && (state == ST_STOP) && (depart_bound != '0));

  // Keep the turn off a class passed over, whose credit the look-ahead of the turn would miss
  a_turn_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) be_turn |-> !be_passed[be_pointer])
  else $error("class %0d holds the turn and was passed over", be_pointer);

  // Match the look-ahead's deficit plus quantum with the one the decision meets. The class of the
  // latest decision is judged on the decision clock, a drained class is empty, and a class not
  // passed over takes a new quantum a clock late.
  logic [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] be_quantum_q;
  logic [NUM_BE_CLASSES-1:0]                be_view_kept;

  always_ff @(posedge clk) begin
    be_quantum_q <= be_quantum;
  end

  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      be_view_kept[c] = !((be_action_q != BE_NONE) && (be_class_q == BE_CLASS_W'(c))) &&
          (be_passed[c] || !((be_drained_check && (be_drained_class == BE_CLASS_W'(c)) &&
          !be_nonempty[NUM_BE_CLASSES+c]) || (be_quantum[c] != be_quantum_q[c])));
    end
  end

  for (genvar c = 0; c < NUM_BE_CLASSES; c++) begin : g_view
    a_la_view :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_view_kept[c] |=> !be_decide || (be_deficit_plus[c] == $past(
        be_view[c]
    )))
    else
      $error(
          "class %0d judged ahead against %0d, meets %0d", c, $past(be_view[c]), be_deficit_plus[c]
      );
  end

endmodule

bind gt_egress_scheduler gt_egress_scheduler_checker #(
    .DEF_W(DEF_W)
) u_gt_egress_scheduler_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state),
    .accept           (accept),
    .deq_valid        (deq_fire),
    .deq_queue        (deq_queue),
    .deq_op           (deq_op),
    .cur_id           (cur_id),
    .flush_valid      (queues.flush_valid),
    .flush_done       (queues.flush_done),
    .cycle_boundary   (u_boundary.cycle_boundary),
    .sent_q           (sent_q),
    .sent_queue_q     (sent_queue_q),
    .busy             (u_model.busy),
    .bound_u          (bound_u),
    .guard_u          (u_model.guard_u),
    .drain            (drain),
    .commit_valid     (commit_lane.valid[PORT]),
    .commit_ready     (commit_lane.ready[PORT]),
    .commit_data      (commit_lane.commit[PORT]),
    .log_push_valid   (u_commit.log_push_valid),
    .log_push_ready   (log_push_ready),
    .push_valid       (u_commit.push_valid),
    .commit_push_ready(commit_push_ready),
    .step_forward     (u_boundary.step_forward),
    .check_hold       (depart.check_hold),
    .deq_head_tag     (queues.head[deq_queue].tag),
    .cur_tag          (cur_tag),
    .deq_early        (early_fire),
    .early_open       (early_open),
    .next_id          (next_id),
    .sent_early_q     (sent_early_q),
    .commit_early     (u_commit.pop_entry.early),
    .held_wire        (held_wire),
    .allow_u          (allow_u),
    .stop_keep        (u_boundary.keep_limits),
    .limits_closed    (u_boundary.step_forward || (u_boundary.step_block != '0)),
    .depart_bound     (depart.bound),
    .step_u           (step_u),
    .be_turn          (u_dwrr.turn),
    .be_pointer       (u_dwrr.pointer),
    .be_passed        (u_dwrr.passed_q),
    .be_decide        (decide),
    .be_action_q      (u_dwrr.be_action_q),
    .be_class_q       (u_dwrr.be_class_q),
    .be_drained_check (u_dwrr.drained_check),
    .be_drained_class (u_dwrr.drained_class),
    .be_nonempty      (queues.nonempty),
    .be_quantum       (quantum),
    .be_view          (u_dwrr.ahead_deficit_plus),
    .be_deficit_plus  (u_dwrr.deficit_plus)
);
