// Egress scheduler commit path

module gt_egress_commit
  import gt_pkg::*;
  import gt_egress_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           gt_queue_port_if.sched                    queues,
           gt_commit_if.sched                        commit_lane,
           gt_depart_if.sched                        depart,
           gt_port_stat_if.sched                     stat,
    input  state_e                                   state,
    input  logic                                     accept,
    input  logic                  [     CYCLE_W-1:0] cur_id,
    input  logic                  [       TAG_W-1:0] cur_tag,
    input  logic                                     cur_bank,
    input  logic                  [             1:0] step_gen,
    input  logic                  [    SETTLE_W-1:0] settle,
    input  logic                  [     CYCLE_W-1:0] next_id,
    input  logic                                     early_fire,
    input  logic                                     sent_q,
    input  logic                  [      QIDX_W-1:0] sent_queue_q,
    input  logic                  [       LEN_W-1:0] sent_len_q,
    input  logic                                     stale_drop_q,
    input  logic                  [             7:0] overhead,
    input  logic                  [     MODEL_W-1:0] allow_u,
    input  logic                                     owner_set,
    output logic                                     early_open,
    output logic                                     early_room,
    output logic                  [             1:0] early_gap,
    output logic                                     sent_early_q,
    output logic                  [     MODEL_W-1:0] held_wire,
    output logic                                     rebase,
    output logic                                     owner_clear,
    output logic                  [COMMIT_CNT_W-1:0] commit_count,
    output logic                                     commit_push_ready,
    output logic                  [   LOG_CNT_W-1:0] log_count,
    output logic                                     log_push_ready,
    output logic                                     pop_valid,
    output logic                                     pop_discard,
    output logic                                     discard_drop_q,
    output logic                  [     MODEL_W-1:0] discard_wire_q
);

  localparam int SEQ_W = 8;

  // Commit buffer entry: the commit and what the log needs
  typedef struct packed {
    commit_t            commit;
    logic [MODEL_W-1:0] wire_time;
    logic [1:0]         step_gen;
    logic               bank;
    logic               early;
  } pending_t;

  // Early commits towards the next boundary
  logic        [CYCLE_W-1:0] sent_id_q;

  // Owner of the allowance term, by its place in the commit log
  logic                      owner_valid;
  logic        [  SEQ_W-1:0] owner_index;
  logic        [  SEQ_W-1:0] owner_distance;
  logic        [  SEQ_W-1:0] log_pushes;
  logic        [  SEQ_W-1:0] frames_taken;

  // Commit buffer and log
  pending_t                  push_entry;
  logic                      push_valid;
  pending_t                  pop_entry;
  logic                      pop_ready;
  depart_log_t               log_push_entry;
  logic                      log_push_valid;
  logic                      discard_step_q;

  // Hold early commits until their boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_open   <= 1'b0;
      held_wire    <= '0;
      early_room   <= 1'b0;
      sent_early_q <= 1'b0;
      sent_id_q    <= '0;
      rebase       <= 1'b0;
      early_gap    <= '0;
    end else begin
      sent_early_q <= early_fire;
      // Space early decisions so that each sees the wire time of the one before
      if (early_fire) begin
        early_gap <= 2'd2;
      end else if (early_gap != '0) begin
        early_gap <= early_gap - 1'b1;
      end
      sent_id_q <= early_fire ? next_id : cur_id;
      if (accept || (state == ST_STOP)) begin
        early_open <= 1'b0;
        held_wire  <= '0;
      end else begin
        if (early_fire) begin
          early_open <= 1'b1;
        end
        if (sent_q && sent_early_q) begin
          held_wire <= held_wire + MODEL_W'({(LEN_W + 1)'(sent_len_q) + (LEN_W + 1)'(overhead),
                                             4'b0000});
        end
      end
      early_room <= (held_wire < allow_u);
      // Keep the model behind the held frames whatever a PTP step does to the time left
      rebase <= early_open && !accept && (settle == '0);
    end
  end

  // Follow the owner of the allowance term by its place in the commit log. An owner set while
  // commits wait in the buffer takes the place of the newest, which a discard ahead of it only
  // moves later, so the term is never cleared early.
  assign owner_distance = frames_taken - owner_index - 1'b1;
  assign owner_clear = owner_valid && !owner_distance[SEQ_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid  <= 1'b0;
      owner_index  <= '0;
      log_pushes   <= '0;
      frames_taken <= '0;
    end else begin
      log_pushes   <= log_pushes + SEQ_W'(log_push_valid);
      frames_taken <= frames_taken + SEQ_W'(depart.taken_frames);
      if (owner_set) begin
        owner_valid <= 1'b1;
        owner_index <= log_pushes + SEQ_W'(commit_count) + SEQ_W'(sent_q) - 1'b1;
      end else if (owner_clear) begin
        owner_valid <= 1'b0;
      end
    end
  end

  // Build the commit from the head, which holds until the second clock after the dequeue
  always_comb begin
    desc_t head_sent;
    head_sent = queues.head[sent_queue_q];
    push_entry = '0;
    push_entry.commit.desc = head_sent;
    push_entry.commit.cycle_id = sent_id_q;
    push_entry.commit.acct.port = PORT_W'(PORT);
    if (!sent_queue_q[QIDX_W-1]) begin
      push_entry.commit.acct.kind = ACCT_RESERVE;
      push_entry.commit.rewrite   = REWRITE_CYCLE;
    end else begin
      push_entry.commit.acct.kind = ACCT_SHARED;
      push_entry.commit.acct.cls  = sent_queue_q[BE_CLASS_W-1:0];
      push_entry.commit.rewrite   = head_sent.detnet ? REWRITE_DEMOTED : REWRITE_NONE;
    end
    push_entry.wire_time = MODEL_W'({
      (LEN_W + 1)'(head_sent.length) + (LEN_W + 1)'(overhead), 4'b0000
    });
    push_entry.step_gen = step_gen;
    push_entry.bank = cur_bank;
    push_entry.early = sent_early_q;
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
      (pop_entry.commit.desc.tag != cur_tag) &&
      !(pop_entry.early && (pop_entry.commit.desc.tag == (cur_tag + 1'b1)));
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
    log_push_entry.early     = pop_entry.early;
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

endmodule
