// Queue manager proof harness

module gt_queue_manager_formal
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    parameter int CHECK = 0,
    parameter int SCOPE = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic  [NUM_PIPES-1:0]                 in_enq_valid,
    input logic  [NUM_PIPES-1:0][    PORT_W-1:0] in_enq_port,
    input logic  [NUM_PIPES-1:0]                 in_enq_best_effort,
    input logic  [NUM_PIPES-1:0]                 in_enq_index,
    input desc_t [NUM_PIPES-1:0]                 in_enq_desc,
    input logic  [NUM_PORTS-1:0]                 in_deq_valid,
    input logic  [NUM_PORTS-1:0]                 in_deq_best_effort,
    input logic  [NUM_PORTS-1:0]                 in_deq_index,
    input deq_op_e [NUM_PORTS-1:0]               in_deq_op,
    input logic  [NUM_PORTS-1:0]                 in_flush_valid,
    input logic  [NUM_PORTS-1:0][     MAX_N-1:0] in_flush_mask,
    input logic  [NUM_PORTS-1:0]                 in_flush_demote,
    input logic  [NUM_PORTS-1:0][BE_CLASS_W-1:0] in_flush_class,
    input logic  [NUM_PORTS-1:0][BE_CLASS_W-1:0] in_demote_class,
    input logic  [NUM_PORTS-1:0]                 in_bank,
    input logic                                  in_move_grant,
    input logic                                  in_reclaim_ready
);

  localparam logic [1:0] TRACK_TAG = 2'd3;

  logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_frames;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_cells;
  logic [NUM_QUEUES-1:0][BYTES_W-1:0] queue_bytes;
  logic [NUM_PORTS-1:0]               peak_valid;
  logic [NUM_PORTS-1:0][CYCLE_W-1:0]  peak_cycle;
  logic [NUM_PORTS-1:0][COUNT_W-1:0]  peak_cells;
  logic [NUM_PORTS-1:0]               stale_drop_valid;
  logic [NUM_PORTS-1:0][  LEN_W-1:0]  stale_drop_bytes;
  logic                               list_drop_valid;
  logic [   PORT_W-1:0]               list_drop_port;
  drop_reason_e                       list_drop_reason;
  logic [  COUNT_W-1:0]               list_drop_frames;
  logic [  BYTES_W-1:0]               list_drop_bytes;
  logic                               demote_valid;
  logic [   PORT_W-1:0]               demote_port;
  logic [  COUNT_W-1:0]               demote_frames;
  logic [  BYTES_W-1:0]               demote_bytes;
  logic                               reclaim_valid;
  logic [   PORT_W-1:0]               reclaim_port;
  logic [    LEN_W-1:0]               reclaim_bytes;
  logic [  BLOCK_W:0]                 blocks_used;
  logic                               tail_overflow;
  logic                               block_overrun;
  logic                               ecc_single;
  logic                               ecc_double;
  logic                               fatal;

  logic                               ask_q;

  gt_enq_if enq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_queue_port_if port_if[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_acct_move_if acct_move (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_reclaim_if reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Enqueue into the queues in use
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_enq
    assign enq.valid[k] = in_enq_valid[k];
    assign enq.qid[k] = '{
            port: in_enq_port[k],
            best_effort: in_enq_best_effort[k],
            index: in_enq_index[k]
        };
    assign enq.desc[k] = in_enq_desc[k];
  end

  // Dequeue and flush the queues in use
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_if[p].deq_valid = in_deq_valid[p];
    assign port_if[p].deq_queue = {in_deq_best_effort[p], in_deq_index[p]};
    assign port_if[p].deq_op = in_deq_op[p];
    assign port_if[p].flush_valid = in_flush_valid[p];
    assign port_if[p].flush_mask = in_flush_mask[p];
    assign port_if[p].flush_demote = in_flush_demote[p];
    assign port_if[p].flush_class = in_flush_class[p];
  end

  // Settings: the stale list's class in both banks, no error injection
  always_comb begin
    cfg.port_cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_cfg[p][0].demote_class = in_demote_class[p];
      cfg.port_cfg[p][1].demote_class = in_demote_class[p];
    end
  end

  assign cfg.global_cfg = '0;
  assign cfg.swap_arm = '0;
  assign cfg.swap_bcount = '0;
  assign cfg.init_done = 1'b1;
  assign cfg.iface_enable = '0;
  assign cfg.iface_tag_mode = '0;
  assign cfg.inject_valid = 1'b0;
  assign cfg.inject_mem = MEM_BLOCK;
  assign cfg.inject_double = 1'b0;
  assign cycle.running = '1;
  assign cycle.boundary = '0;
  assign cycle.cycle_id = '0;
  assign cycle.bcount = '0;
  assign cycle.n = '0;
  assign cycle.bank = in_bank;

  // Follow the unit into and out of reset one clock after rst_n
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Answer each demotion on the next clock, as admission does
  // Admission takes rst_n directly, so it is never asked while the unit is in reset. This model
  // follows the unit's reset instead, so that the unit's unknown state before it asks nothing.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ask_q <= 1'b0;
    end else begin
      ask_q <= acct_move.req && !acct_move.to_reclaim;
    end
  end

  assign acct_move.grant = ask_q && in_move_grant;
  assign acct_move.deny = ask_q && !in_move_grant;
  assign reclaim.ready = in_reclaim_ready;

  gt_queue_manager u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq             (enq),
      .port_if         (port_if),
      .acct_move       (acct_move),
      .reclaim         (reclaim),
      .cycle           (cycle),
      .cfg             (cfg),
      .queue_frames    (queue_frames),
      .queue_cells     (queue_cells),
      .queue_bytes     (queue_bytes),
      .peak_valid      (peak_valid),
      .peak_cycle      (peak_cycle),
      .peak_cells      (peak_cells),
      .stale_drop_valid(stale_drop_valid),
      .stale_drop_bytes(stale_drop_bytes),
      .list_drop_valid (list_drop_valid),
      .list_drop_port  (list_drop_port),
      .list_drop_reason(list_drop_reason),
      .list_drop_frames(list_drop_frames),
      .list_drop_bytes (list_drop_bytes),
      .demote_valid    (demote_valid),
      .demote_port     (demote_port),
      .demote_frames   (demote_frames),
      .demote_bytes    (demote_bytes),
      .reclaim_valid   (reclaim_valid),
      .reclaim_port    (reclaim_port),
      .reclaim_bytes   (reclaim_bytes),
      .blocks_used     (blocks_used),
      .tail_overflow   (tail_overflow),
      .block_overrun   (block_overrun),
      .ecc_single      (ecc_single),
      .ecc_double      (ecc_double),
      .fatal           (fatal)
  );

`ifdef FORMAL
  logic                 started = 1'b0;
  logic [NUM_PORTS-1:0] deq_last_q;
  logic [NUM_PORTS-1:0] flushing_q;
  logic [NUM_PORTS-1:0][MAX_N-1:0] masked_q;
  logic                 tag_seen_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Check from the unit's first clock out of reset
  logic unit_live;

  assign unit_live = started && unit_rst_n;

  // Queues alone: no flush and no demotion, so no list is detached or merged
  localparam int SCOPE_QUEUES = 1;

  if (SCOPE == SCOPE_QUEUES) begin : g_queues
    always_comb begin
      assume (in_flush_valid == '0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        assume (in_deq_op[p] != DEQ_DEMOTE);
      end
    end
  end

  // Hold reset on the first clock only
  always_comb begin
    assume (rst_n == started);
  end

  // Follow each port's flush and dequeue rate, and the followed descriptor's one enqueue
  always_ff @(posedge clk) begin
    if (!unit_live) begin
      deq_last_q <= '0;
      tag_seen_q <= 1'b0;
    end else begin
      deq_last_q <= in_deq_valid;
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (in_enq_valid[k] && (in_enq_desc[k].head_cell == TRACK_TAG)) begin
          tag_seen_q <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flush
    always_ff @(posedge clk) begin
      if (!unit_live) begin
        flushing_q[p] <= 1'b0;
        masked_q[p]   <= '0;
      end else if (in_flush_valid[p]) begin
        flushing_q[p] <= 1'b1;
        masked_q[p]   <= in_flush_mask[p];
      end else if (port_if[p].flush_done) begin
        flushing_q[p] <= 1'b0;
        masked_q[p]   <= '0;
      end
    end
  end

  // Keep the scheduler's rules: a dequeue every second clock at most, of a queue that shows a
  // head, drops and demotions of cycle queues only, no dequeue of a queue being flushed, and one
  // flush at a time
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rules
    always_comb begin
      if (unit_live) begin
        if (in_deq_valid[p]) begin
          assume (!deq_last_q[p]);
          assume (port_if[p].nonempty[port_if[p].deq_queue]);
          if (in_deq_best_effort[p]) assume (in_deq_op[p] == DEQ_SEND);
          if (flushing_q[p] && !port_if[p].flush_done && !in_deq_best_effort[p]) begin
            assume (!masked_q[p][in_deq_index[p]]);
          end
        end
        assume (in_deq_op[p] <= DEQ_DEMOTE);
        if (in_flush_valid[p]) assume (!flushing_q[p] || port_if[p].flush_done);
      end
    end
  end

  // Enqueue fewer descriptors into one queue on a clock than a block holds, as the four lanes
  // into blocks of eight descriptors do at full size, so that a list fills one block a clock
  always_comb begin
    if (unit_live) begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        for (int m = 0; m < k; m++) begin
          if (in_enq_valid[k] && in_enq_valid[m]) assume (enq.qid[k] != enq.qid[m]);
        end
      end
    end
  end

  // Hold no more frames than the buffer has cells, since every frame holds one
  logic [COUNT_W+1:0] held_q;
  logic [COUNT_W+1:0] held_next;

  always_comb begin
    held_next = held_q;
    for (int k = 0; k < NUM_PIPES; k++) begin
      held_next = held_next + (COUNT_W + 2)'(in_enq_valid[k]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.deq_fire[p] && (u_dut.deq_op_q[p] == DEQ_SEND)) begin
        held_next = held_next - 1'b1;
      end
    end
    if (reclaim.valid && reclaim.ready) begin
      held_next = held_next - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_live) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  always_comb begin
    if (unit_live) assume (held_next <= (COUNT_W + 2)'(BUF_CELLS));
  end

  // Give the followed descriptor its own tag, on one enqueue of the whole trace
  always_comb begin
    if (unit_live) begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (in_enq_valid[k] && (in_enq_desc[k].head_cell == TRACK_TAG)) begin
          assume (!tag_seen_q);
          for (int m = 0; m < k; m++) begin
            assume (!(in_enq_valid[m] && (in_enq_desc[m].head_cell == TRACK_TAG)));
          end
        end
      end
    end
  end

  // Reach the followed descriptor sent and reclaimed, and blocks written back and freed, with the
  // queues alone. With every operation, reach a detach, a slot's block read back, and a merge.
  logic tracked_sent;

  always_comb begin
    tracked_sent = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.deq_fire[p] && (u_dut.deq_op_q[p] == DEQ_SEND) &&
          (u_dut.deq_desc[p].head_cell == TRACK_TAG)) begin
        tracked_sent = 1'b1;
      end
    end
  end

  if ((CHECK == 2) && (SCOPE == SCOPE_QUEUES)) begin : g_reach_queues
    always_comb begin
      if (unit_live) begin
        cover (tracked_sent);
        cover (reclaim.valid && reclaim.ready && (reclaim.desc.head_cell == TRACK_TAG));
        cover (u_dut.push_valid != '0);
        cover (u_dut.return_valid != '0);
      end
    end
  end

  if ((CHECK == 2) && (SCOPE != SCOPE_QUEUES)) begin : g_reach_slots
    always_comb begin
      if (unit_live) begin
        cover (u_dut.detach != '0);
        cover (u_dut.land_reader[NUM_READERS-1:NUM_PORTS] != '0);
        cover (u_dut.merge_valid != '0);
      end
    end
  end
`endif

endmodule

// Bind the unit's checker for two ports, following only the tagged descriptor
bind gt_queue_manager gt_queue_manager_checker #(
    .TRACK_MASK ('{head_cell: 2'd3, cells: 1'b0, length: 1'b0}),
    .TRACK_MATCH('{head_cell: 2'd3, cells: 1'b0, length: 1'b0})
) u_queue_manager_checker (
    .clk(clk),
    .unit_rst_n(unit_rst_n),
    .deq_valid({port_if[1].deq_valid, port_if[0].deq_valid}),
    .deq_queue({port_if[1].deq_queue, port_if[0].deq_queue}),
    .deq_op({port_if[1].deq_op, port_if[0].deq_op}),
    .flush_valid({port_if[1].flush_valid, port_if[0].flush_valid}),
    .flush_mask({port_if[1].flush_mask, port_if[0].flush_mask}),
    .flush_done({port_if[1].flush_done, port_if[0].flush_done}),
    .peak_valid(peak_valid),
    .peak_cycle(peak_cycle),
    .move_req(acct_move.req),
    .move_to_reclaim(acct_move.to_reclaim),
    .move_from_shared(acct_move.from_shared),
    .move_grant(acct_move.grant),
    .move_deny(acct_move.deny),
    .reclaim_valid(reclaim.valid),
    .reclaim_ready(reclaim.ready),
    .reclaim_desc(reclaim.desc),
    .reclaim_port(reclaim.port),
    .enq_valid_q(enq_valid_q),
    .deq_valid_q(deq_valid_q),
    .deq_fire(deq_fire),
    .deq_op_q(deq_op_q),
    .enq_qid_q(enq_qid_q),
    .deq_queue_q(deq_queue_q),
    .nonempty({port_if[1].nonempty, port_if[0].nonempty}),
    .fatal(fatal),
    .lane_valid(lane_valid),
    .lane_desc(lane_desc),
    .list_frames(list_frames),
    .detach(detach),
    .pop(pop),
    .head(head),
    .drop_pop(drop_pop),
    .drop_pop_desc(drop_pop_desc),
    .slot_frames(slot_frames),
    .merge_grant(merge_grant),
    .merge_target(merge_target),
    .merge_valid(merge_valid),
    .merge_desc(merge_desc),
    .blocks_used(blocks_used),
    .tail_overflow(tail_overflow),
    .free_overrun(free_overrun),
    .unsent(unsent),
    .wb_free(u_store.ring_count_q),
    .wb_hit(u_store.hit_mark),
    .return_count(return_count)
);
