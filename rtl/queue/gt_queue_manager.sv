// Queue manager

module gt_queue_manager
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gt_enq_if.queue        enq,
    gt_queue_port_if.queue port_if  [NUM_PORTS],
    gt_acct_move_if.queue  acct_move,
    gt_reclaim_if.queue    reclaim,
    gt_cycle_if.user       cycle,
    gt_cfg_if.unit         cfg,

    // Queue counts
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_frames,
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_cells,
    output logic [NUM_QUEUES-1:0][BYTES_W-1:0] queue_bytes,

    // Peak cells of a cycle queue, reported at its detach
    output logic [NUM_PORTS-1:0]              peak_valid,
    output logic [NUM_PORTS-1:0][CYCLE_W-1:0] peak_cycle,
    output logic [NUM_PORTS-1:0][COUNT_W-1:0] peak_cells,

    // Drop, demotion and reclaim events
    output logic         [NUM_PORTS-1:0]            stale_drop_valid,
    output logic         [NUM_PORTS-1:0][LEN_W-1:0] stale_drop_bytes,
    output logic                                    list_drop_valid,
    output logic         [   PORT_W-1:0]            list_drop_port,
    output drop_reason_e                            list_drop_reason,
    output logic         [  COUNT_W-1:0]            list_drop_frames,
    output logic         [  BYTES_W-1:0]            list_drop_bytes,
    output logic                                    demote_valid,
    output logic         [   PORT_W-1:0]            demote_port,
    output logic         [  COUNT_W-1:0]            demote_frames,
    output logic         [  BYTES_W-1:0]            demote_bytes,
    output logic                                    reclaim_valid,
    output logic         [   PORT_W-1:0]            reclaim_port,
    output logic         [    LEN_W-1:0]            reclaim_bytes,

    // Health
    output logic [BLOCK_W:0] blocks_used,
    output logic             tail_overflow,
    output logic             block_overrun,
    output logic             ecc_single,
    output logic             ecc_double,
    output logic             fatal
);

  localparam int QUEUE_INDEX_W = $clog2(NUM_QUEUES);
  localparam int DETACH_TAKE = NUM_TAKES - 1;

  // Unit reset
  // Keep every copy, so that synthesis does not join the equal registers into one net again.
  (* keep *) logic                                unit_rst_n;
  (* keep *) logic [NUM_PORTS-1:0]                queue_rst_n;
  (* keep *) logic [NUM_PORTS-1:0]                head_rst_n;
  (* keep *) logic                                store_rst_n;
  (* keep *) logic                                wb_rst_n;
  (* keep *) logic                                detach_rst_n;

  // Lanes into the lists
  logic      [NUM_QUEUE_LISTS-1:0][NUM_LANES-1:0] lane_valid;
  desc_t     [NUM_QUEUE_LISTS-1:0][NUM_LANES-1:0] lane_desc;

  // Fills and detaches of the lists
  logic      [NUM_QUEUE_LISTS-1:0]                fill_valid;
  logic      [NUM_QUEUE_LISTS-1:0][LANE_CNT_W-1:0] fill_lane;
  logic      [NUM_QUEUE_LISTS-1:0][NUM_SOURCES-1:0] fill_from;
  logic      [NUM_QUEUE_LISTS-1:0][  BLOCK_W-1:0] fill_block;
  block_t    [NUM_QUEUE_LISTS-1:0]                fill_data;
  // Drop and stale lists never fill a head RAM
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_QUEUE_LISTS-1:0][ SOURCE_W-1:0] fill_source;
  logic      [NUM_QUEUE_LISTS-1:0]                fill_short;
  logic      [NUM_QUEUE_LISTS-1:0][   SLOT_W-1:0] fill_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_QUEUE_LISTS-1:0][  BLOCK_W-1:0] fresh_for;
  logic      [NUM_QUEUE_LISTS-1:0]                detach;
  detached_t [NUM_QUEUE_LISTS-1:0]                list_state;
  block_t    [NUM_QUEUE_LISTS-1:0]                tail_data;

  // Visible queues
  desc_t     [     NUM_QUEUES-1:0]                head;
  logic      [     NUM_QUEUES-1:0]                head_valid;
  logic      [     NUM_QUEUES-1:0]                pop;
  logic      [     NUM_QUEUES-1:0]                hr_req;
  logic      [     NUM_QUEUES-1:0][   SLOT_W-1:0] hr_slot;
  logic      [     NUM_QUEUES-1:0][  INDEX_W-1:0] hr_index;
  logic      [     NUM_QUEUES-1:0][   BANK_W-1:0] hr_bank;
  logic      [     NUM_QUEUES-1:0]                hr_valid;
  logic      [     NUM_QUEUES-1:0][    GEN_W-1:0] gen;
  logic      [     NUM_QUEUES-1:0]                rd_want;
  logic      [     NUM_QUEUES-1:0][PROMISE_W-1:0] rd_promise;
  logic      [     NUM_QUEUES-1:0]                rd_grant;
  logic      [     NUM_QUEUES-1:0][  BLOCK_W-1:0] fetch_block;
  logic      [     NUM_QUEUES-1:0]                land_valid;
  logic      [     NUM_QUEUES-1:0][   SLOT_W-1:0] land_slot;
  logic      [     NUM_QUEUES-1:0]                free_valid;
  logic      [     NUM_QUEUES-1:0][  BLOCK_W-1:0] free_block;
  counts_t   [     NUM_QUEUES-1:0]                count_base;
  count_step_t [   NUM_QUEUES-1:0]                count_step;
  logic      [NUM_QUEUE_LISTS-1:0][  COUNT_W-1:0] list_frames;
  logic      [NUM_QUEUE_LISTS-1:0][  COUNT_W-1:0] list_cells;
  logic      [NUM_QUEUE_LISTS-1:0][  BYTES_W-1:0] list_bytes;

  // Drop lists and reclaim
  desc_t     [      NUM_PORTS-1:0]                drop_head;
  logic      [      NUM_PORTS-1:0]                drop_head_valid;
  logic      [      NUM_PORTS-1:0]                drop_chain;
  logic      [      NUM_PORTS-1:0][  BLOCK_W-1:0] drop_block;
  logic      [      NUM_PORTS-1:0][  INDEX_W-1:0] drop_index;
  logic      [      NUM_PORTS-1:0]                drop_take;
  logic      [      NUM_PORTS-1:0]                drop_pop;
  logic      [      NUM_PORTS-1:0]                drop_pop_tail;
  desc_t     [      NUM_PORTS-1:0]                drop_pop_desc;
  logic      [      NUM_PORTS-1:0]                reclaim_read_req;
  logic      [      NUM_PORTS-1:0][  BLOCK_W-1:0] reclaim_read_block;

  // Registered requests, the enqueue flags and queue numbers watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      NUM_PIPES-1:0]                enq_valid_q;
  qid_t      [      NUM_PIPES-1:0]                enq_qid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t     [      NUM_PIPES-1:0]                enq_desc_q;
  logic      [     NUM_QUEUES-1:0][  NUM_PIPES-1:0] enq_hit_q;
  logic      [      NUM_PORTS-1:0]                deq_valid_q;
  logic      [      NUM_PORTS-1:0][   QIDX_W-1:0] deq_queue_q;
  deq_op_e   [      NUM_PORTS-1:0]                deq_op_q;

  // Dequeue results
  logic      [      NUM_PORTS-1:0]                deq_fire;
  desc_t     [      NUM_PORTS-1:0]                deq_desc;
  logic      [      NUM_PORTS-1:0]                redirect_valid;
  logic      [      NUM_PORTS-1:0]                redirect_stale;
  logic      [      NUM_PORTS-1:0][  COUNT_W-1:0] drop_new;

  // Slots and merges
  logic      [      NUM_PORTS-1:0]                flush_valid;
  logic      [      NUM_PORTS-1:0][    MAX_N-1:0] flush_mask;
  logic      [      NUM_PORTS-1:0]                flush_demote;
  logic      [      NUM_PORTS-1:0][BE_CLASS_W-1:0] flush_class;
  logic      [      NUM_PORTS-1:0]                flush_done;
  logic      [      NUM_PORTS-1:0][BE_CLASS_W-1:0] stale_class;
  logic                                           detach_push;
  logic      [      NUM_PORTS-1:0]                merge_read_req;
  logic      [      NUM_PORTS-1:0][  BLOCK_W-1:0] merge_read_block;
  logic                                           merge_free;
  // The merge grant is watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      NUM_PORTS-1:0]                merge_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  // The broadcast merge target and lanes are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         LIST_W-1:0]                merge_target;
  desc_t     [    MERGE_LANES-1:0]                merge_desc;
  logic      [    MERGE_LANES-1:0]                merge_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_QUEUE_LISTS-1:0][MERGE_LANES-1:0] merge_lane_valid;
  desc_t     [      NUM_PORTS-1:0][MERGE_LANES-1:0] merge_lane_desc;
  // Slot state is watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      NUM_PORTS-1:0]                slot_busy;
  logic      [      NUM_PORTS-1:0][  COUNT_W-1:0] slot_frames;
  /* verilator lint_on UNUSEDSIGNAL */

  // Block store
  logic      [    NUM_SOURCES-1:0]                push_valid;
  logic      [    NUM_SOURCES-1:0][  BLOCK_W-1:0] push_block;
  block_t    [    NUM_SOURCES-1:0]                push_data;
  // Redirect fills never go into a head RAM
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] push_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      NUM_TAKES-1:0]                take_valid;
  logic      [      NUM_TAKES-1:0][  BLOCK_W-1:0] fresh_block;
  logic      [     WB_COUNT_W-1:0]                unsent;
  logic      [    NUM_RETURNS-1:0]                return_valid;
  logic      [    NUM_RETURNS-1:0][  BLOCK_W-1:0] return_block;
  logic      [ RETURN_COUNT_W-1:0]                return_count;
  logic                                           store_overflow;
  logic                                           store_single;
  logic                                           store_double;
  logic                                           free_overrun;

  // Block reads
  logic      [    NUM_READERS-1:0]                reader_req;
  logic      [    NUM_READERS-1:0]                reader_grant;
  logic                                           grant_valid;
  logic                                           grant_queue;
  logic      [  QUEUE_INDEX_W-1:0]                grant_index;
  logic                                           issue_valid;
  logic      [        BLOCK_W-1:0]                issue_block;
  logic      [  QUEUE_INDEX_W-1:0]                land_index;
  logic      [          GEN_W-1:0]                land_gen;
  // Reads are followed by their own tags, the store's valid is watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           done_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        BLOCK_W-1:0]                done_block;
  block_t                                         done_data;
  logic      [        BLOCK_W-1:0]                done_link;
  logic      [   BLOCK_CODE_W-1:0]                done_code;
  // An uncorrectable word is reported through ecc_double and fatal
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           done_bad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           land_queue;
  logic      [      NUM_PORTS-1:0]                land_next;
  logic                                           push_few;
  logic      [    NUM_READERS-1:0]                land_reader;

  // Head RAMs
  block_t    [      NUM_PORTS-1:0]                head_rd_data;
  logic      [      NUM_PORTS-1:0]                head_wr_any;
  logic      [      NUM_PORTS-1:0]                head_inject_take;
  logic      [      NUM_PORTS-1:0]                head_single;
  logic      [      NUM_PORTS-1:0]                head_double;
  logic                                           head_inject_double;
  logic                                           inject_block;
  logic                                           inject_writeback;
  logic      [      NUM_PORTS-1:0]                head_tag_valid_q;
  logic      [      NUM_PORTS-1:0][   QIDX_W-1:0] head_tag_queue_q;
  logic      [      NUM_PORTS-1:0][   SLOT_W-1:0] head_tag_slot_q;
  logic      [      NUM_PORTS-1:0][  INDEX_W-1:0] head_tag_index_q;
  logic      [      NUM_PORTS-1:0][    GEN_W-1:0] head_tag_gen_q;

  // Register the reset at the unit boundary
  // Every block of the unit is reset and gated by these copies, so no logic cone, RAM enable or
  // output starts at the rst_n port. The unit enters and leaves reset one clock after rst_n. Each
  // port's queues and head RAM, the block store, the write-back and the detach have their own
  // copy to keep the fan-out of each one within its block.
  always_ff @(posedge clk) begin
    unit_rst_n   <= rst_n;
    queue_rst_n  <= {NUM_PORTS{rst_n}};
    head_rst_n   <= {NUM_PORTS{rst_n}};
    store_rst_n  <= rst_n;
    wb_rst_n     <= rst_n;
    detach_rst_n <= rst_n;
  end

  // Register enqueue requests
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      enq_valid_q <= '0;
    end else begin
      enq_valid_q <= enq.valid;
    end
  end

  always_ff @(posedge clk) begin
    enq_qid_q  <= enq.qid;
    enq_desc_q <= enq.desc;
  end

  // Decode each lane's queue before the register, so that placement starts from a flop
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_enq_hit
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        enq_hit_q[q] <= '0;
      end else begin
        for (int k = 0; k < NUM_PIPES; k++) begin
          enq_hit_q[q][k] <= enq.valid[k] && (enq.qid[k] == QID_W'(q));
        end
      end
    end
  end

  // Take the dequeues straight from the schedulers, which register them
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deq
    localparam int Q0 = p * QUEUES_PER_PORT;
    assign deq_valid_q[p] = port_if[p].deq_valid;
    assign deq_queue_q[p] = port_if[p].deq_queue;
    assign deq_op_q[p] = port_if[p].deq_op;
    assign deq_fire[p] = deq_valid_q[p] && head_valid[Q0+int'(deq_queue_q[p])];
    assign deq_desc[p] = head[Q0+int'(deq_queue_q[p])];
    assign redirect_valid[p] = deq_fire[p] && (deq_op_q[p] != DEQ_SEND);
    assign redirect_stale[p] = (deq_op_q[p] == DEQ_DEMOTE);
    assign drop_new[p] = (deq_fire[p] && (deq_op_q[p] == DEQ_DROP)) ?
        COUNT_W'(deq_desc[p].cells) : '0;

    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_pop
      assign pop[Q0+i] = deq_valid_q[p] && (deq_queue_q[p] == QIDX_W'(i)) && head_valid[Q0+i];
    end

    // Report a dropped head a clock late, its queue select would otherwise reach the port
    always_ff @(posedge clk) begin
      if (!queue_rst_n[p]) begin
        stale_drop_valid[p] <= 1'b0;
      end else begin
        stale_drop_valid[p] <= deq_fire[p] && (deq_op_q[p] == DEQ_DROP);
      end
    end

    always_ff @(posedge clk) begin
      stale_drop_bytes[p] <= deq_desc[p].length;
    end
  end

  // Route lanes to every list
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_route_port
    for (genvar i = 0; i < LISTS_PER_PORT; i++) begin : g_route_list
      localparam int L = p * LISTS_PER_PORT + i;
      // Only visible queues take enqueues, the other lists name queue 0 unread
      localparam int Q = (i < QUEUES_PER_PORT) ? p * QUEUES_PER_PORT + i : 0;

      always_comb begin
        lane_valid[L] = '0;
        lane_desc[L]  = '0;

        // Merge lanes reach best-effort queues and the drop list
        if ((i >= NUM_BE_CLASSES) && (i <= DROP_INDEX)) begin
          for (int j = 0; j < MERGE_LANES; j++) begin
            lane_valid[L][MERGE_LANE0+j] = merge_lane_valid[L][j];
            lane_desc[L][MERGE_LANE0+j]  = merge_lane_desc[p][j];
          end
        end

        // Admission lanes reach the visible queues
        if (i < QUEUES_PER_PORT) begin
          for (int k = 0; k < NUM_PIPES; k++) begin
            lane_valid[L][ENQ_LANE0+k] = enq_hit_q[Q][k];
            lane_desc[L][ENQ_LANE0+k]  = enq_desc_q[k];
          end
        end

        // Redirected heads reach the drop and stale lists
        if (i == DROP_INDEX) begin
          lane_valid[L][REDIRECT_LANE] = redirect_valid[p] && !redirect_stale[p];
          lane_desc[L][REDIRECT_LANE]  = deq_desc[p];
        end
        if (i == STALE_INDEX) begin
          lane_valid[L][REDIRECT_LANE] = redirect_valid[p] && redirect_stale[p];
          lane_desc[L][REDIRECT_LANE]  = deq_desc[p];
        end
      end

      // Name the append source of a fill by the lane that completed the block
      always_comb begin
        if (fill_lane[L] < LANE_CNT_W'(ENQ_LANE0)) begin
          fill_source[L] = SOURCE_W'(SRC_SLOT);
        end else if (fill_lane[L] < LANE_CNT_W'(REDIRECT_LANE)) begin
          fill_source[L] = fill_lane[L] - LANE_CNT_W'(ENQ_LANE0);
        end else begin
          fill_source[L] = SOURCE_W'(SRC_REDIRECT0 + p);
        end
      end

      // Name the source once more one-hot, so that the gather and the fresh block select on
      // compares of the lane alone
      always_comb begin
        fill_from[L] = '0;
        fill_from[L][SRC_SLOT] = (fill_lane[L] < LANE_CNT_W'(ENQ_LANE0));
        for (int k = 0; k < NUM_PIPES; k++) begin
          fill_from[L][k] = (fill_lane[L] == LANE_CNT_W'(ENQ_LANE0 + k));
        end
        fill_from[L][SRC_REDIRECT0+p] = (fill_lane[L] >= LANE_CNT_W'(REDIRECT_LANE));
      end

      // Hand each list the fresh block of its fill, or of its detach
      always_comb begin
        fresh_for[L] = '0;
        if (detach[L]) begin
          fresh_for[L] = fresh_block[DETACH_TAKE];
        end else begin
          for (int s = 0; s < NUM_SOURCES; s++) begin
            if (fill_from[L][s]) begin
              fresh_for[L] = fresh_for[L] | fresh_block[s];
            end
          end
        end
      end
    end
  end

  // Visible queues
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_queue
      localparam int L = p * LISTS_PER_PORT + i;
      localparam int Q = p * QUEUES_PER_PORT + i;

      assign hr_valid[Q] = head_tag_valid_q[p] && (head_tag_queue_q[p] == QIDX_W'(i));
      assign land_valid[Q] = land_queue && (land_index == QUEUE_INDEX_W'(Q));

      gt_qm_queue u_queue (
          .clk(clk),
          .rst_n(queue_rst_n[p]),
          .reset_block(BLOCK_W'(L)),
          .lane_valid(lane_valid[L]),
          .lane_desc(lane_desc[L]),
          .fill_valid(fill_valid[L]),
          .fill_lane(fill_lane[L]),
          .fill_block(fill_block[L]),
          .fill_data(fill_data[L]),
          .fill_short(fill_short[L]),
          .fill_slot(fill_slot[L]),
          .fresh_block(fresh_for[L]),
          .detach(detach[L]),
          .detached(list_state[L]),
          .tail_data(tail_data[L]),
          .pop(pop[Q]),
          .head(head[Q]),
          .head_valid(head_valid[Q]),
          .hr_req(hr_req[Q]),
          .hr_slot(hr_slot[Q]),
          .hr_index(hr_index[Q]),
          .hr_bank(hr_bank[Q]),
          .hr_valid(hr_valid[Q]),
          .hr_slot_in(head_tag_slot_q[p]),
          .hr_index_in(head_tag_index_q[p]),
          .hr_gen_in(head_tag_gen_q[p]),
          .hr_word(head_rd_data[p]),
          .gen(gen[Q]),
          .rd_want(rd_want[Q]),
          .rd_promise(rd_promise[Q]),
          .rd_grant(rd_grant[Q]),
          .fetch_block(fetch_block[Q]),
          .land_valid(land_valid[Q]),
          .land_gen(land_gen),
          .land_data(done_data),
          .land_link(done_link),
          .land_block(done_block),
          .land_slot(land_slot[Q]),
          .free_valid(free_valid[Q]),
          .free_block(free_block[Q]),
          .count_base(count_base[Q]),
          .count_step(count_step[Q])
      );

      // Add the registered change again here for the ports. The queue's own sum serves its detach
      // and its next count, and this one is timed against the ports as a whole, not against the
      // share of the clock that the queue, built once for every place, is given
      assign {list_frames[L], list_cells[L], list_bytes[L]} =
          apply_step(count_base[Q], count_step[Q]);

      assign port_if[p].head[i] = head[Q];
      assign port_if[p].nonempty[i] = head_valid[Q];
      assign queue_frames[Q] = list_frames[L];
      assign queue_cells[Q] = list_cells[L];
      assign queue_bytes[Q] = list_bytes[L];
    end
    assign port_if[p].flush_done = flush_done[p];
  end

  // Drop and stale lists
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_internal
    for (genvar i = DROP_INDEX; i <= STALE_INDEX; i++) begin : g_list
      localparam int L = p * LISTS_PER_PORT + i;
      localparam bit DROP = (i == DROP_INDEX);
      // Only reclaim reads the drop list's head and chain, a stale list's go unread
      /* verilator lint_off UNUSEDSIGNAL */
      desc_t              list_head;
      logic               list_head_valid;
      logic               list_chain;
      logic [BLOCK_W-1:0] list_block;
      logic [INDEX_W-1:0] list_index;
      /* verilator lint_on UNUSEDSIGNAL */

      gt_qm_list u_list (
          .clk(clk),
          .rst_n(queue_rst_n[p]),
          .reset_block(BLOCK_W'(L)),
          .lane_valid(lane_valid[L]),
          .lane_desc(lane_desc[L]),
          .fill_valid(fill_valid[L]),
          .fill_lane(fill_lane[L]),
          .fill_block(fill_block[L]),
          .fill_data(fill_data[L]),
          .fresh_block(fresh_for[L]),
          .detach(detach[L]),
          .detached(list_state[L]),
          .tail_data(tail_data[L]),
          .head(list_head),
          .head_valid(list_head_valid),
          .chain_any(list_chain),
          .read_block(list_block),
          .read_index(list_index),
          .stage_take(DROP && drop_take[p]),
          .stage_link(done_link),
          .pop(DROP && drop_pop[p]),
          .pop_tail(drop_pop_tail[p]),
          .pop_desc(drop_pop_desc[p]),
          .frames(list_frames[L]),
          .cells(list_cells[L]),
          .bytes(list_bytes[L])
      );

      assign fill_short[L] = 1'b0;
      assign fill_slot[L] = '0;

      if (DROP) begin : g_drop
        assign drop_head[p] = list_head;
        assign drop_head_valid[p] = list_head_valid;
        assign drop_chain[p] = list_chain;
        assign drop_block[p] = list_block;
        assign drop_index[p] = list_index;
      end
    end
  end

  // Gather each source's fill from the lists it can reach, and the detach's tail block on the slot
  // source
  always_comb begin
    push_valid = '0;
    push_block = '0;
    push_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < LISTS_PER_PORT; i++) begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (((i < QUEUES_PER_PORT) && (s < NUM_PIPES)) ||
              ((i >= NUM_BE_CLASSES) && (i <= DROP_INDEX) && (s == SRC_SLOT)) ||
              ((i >= DROP_INDEX) && (s == SRC_REDIRECT0 + p))) begin
            if (fill_valid[p*LISTS_PER_PORT+i] &&
                fill_from[p*LISTS_PER_PORT+i][s]) begin
              push_valid[s] = 1'b1;
              push_block[s] = push_block[s] | fill_block[p*LISTS_PER_PORT+i];
              push_data[s]  = push_data[s] | fill_data[p*LISTS_PER_PORT+i];
            end
          end
        end
      end
    end
    take_valid = {detach_push, push_valid};
    for (int l = 0; l < NUM_QUEUE_LISTS; l++) begin
      if (detach[l]) begin
        push_valid[SRC_SLOT] = 1'b1;
        push_block[SRC_SLOT] = list_state[l].last_block;
        push_data[SRC_SLOT]  = tail_data[l];
      end
    end
  end

  // Tell merges whether this clock pushes more than one block
  assign push_few = ((push_valid & (push_valid - 1'b1)) == '0);

  // Cache blocks in each port's head RAM
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head_ram
    localparam int Q0 = p * QUEUES_PER_PORT;
    localparam int L0 = p * LISTS_PER_PORT;

    gt_qm_head_ram u_head_ram (
        .clk(clk),
        .rst_n(head_rst_n[p]),
        .fill_valid(fill_valid[L0+:QUEUES_PER_PORT]),
        .fill_short(fill_short[L0+:QUEUES_PER_PORT]),
        .fill_source(fill_source[L0+:QUEUES_PER_PORT]),
        .fill_slot(fill_slot[L0+:QUEUES_PER_PORT]),
        .push_code(push_code[HEAD_BANKS-1:0]),
        .land_valid(land_valid[Q0+:QUEUES_PER_PORT]),
        .land_slot(land_slot[Q0+:QUEUES_PER_PORT]),
        .land_gen(land_gen),
        .land_code(done_code),
        .deq_valid(deq_valid_q[p]),
        .deq_queue(deq_queue_q[p]),
        .hr_req(hr_req[Q0+:QUEUES_PER_PORT]),
        .hr_slot(hr_slot[Q0+:QUEUES_PER_PORT]),
        .hr_index(hr_index[Q0+:QUEUES_PER_PORT]),
        .hr_bank(hr_bank[Q0+:QUEUES_PER_PORT]),
        .gen(gen[Q0+:QUEUES_PER_PORT]),
        .rd_data(head_rd_data[p]),
        .tag_valid(head_tag_valid_q[p]),
        .tag_queue(head_tag_queue_q[p]),
        .tag_slot(head_tag_slot_q[p]),
        .tag_index(head_tag_index_q[p]),
        .tag_gen(head_tag_gen_q[p]),
        .wr_any(head_wr_any[p]),
        .inject_take(head_inject_take[p]),
        .inject_double(head_inject_double),
        .ecc_single(head_single[p]),
        .ecc_double(head_double[p])
    );
  end

  // Grant one block read a clock, each port on its own turn
  assign reader_req[NUM_PORTS-1:0] = reclaim_read_req &
      {NUM_PORTS{return_count <= RETURN_COUNT_W'(RETURN_LOW)}};
  assign reader_req[NUM_READERS-1:NUM_PORTS] = merge_read_req &
      {NUM_PORTS{return_count <= RETURN_COUNT_W'(RETURN_LOW)}};

  gt_qm_read_arbiter u_read_arbiter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .want(rd_want),
      .promise(rd_promise),
      .reader_req(reader_req),
      .queue_grant(rd_grant),
      .reader_grant(reader_grant),
      .grant_valid(grant_valid),
      .grant_queue(grant_queue),
      .grant_index(grant_index)
  );

  // Issue the granted read and follow it to its landing
  gt_qm_read_track u_read_track (
      .clk(clk),
      .rst_n(unit_rst_n),
      .grant_valid(grant_valid),
      .grant_queue(grant_queue),
      .grant_index(grant_index),
      .gen(gen),
      .fetch_block(fetch_block),
      .reclaim_read_block(reclaim_read_block),
      .merge_read_block(merge_read_block),
      .issue_valid(issue_valid),
      .issue_block(issue_block),
      .land_queue(land_queue),
      .land_index(land_index),
      .land_gen(land_gen),
      .land_next(land_next),
      .land_reader(land_reader)
  );

  // Hand drop list heads to the buffer manager
  gt_qm_reclaim u_reclaim (
      .clk(clk),
      .rst_n(unit_rst_n),
      .tail_head(drop_head),
      .tail_valid(drop_head_valid),
      .chain_any(drop_chain),
      .list_block(drop_block),
      .list_index(drop_index),
      .stage_take(drop_take),
      .pop(drop_pop),
      .pop_tail(drop_pop_tail),
      .pop_desc(drop_pop_desc),
      .read_req(reclaim_read_req),
      .read_block(reclaim_read_block),
      .read_grant(reader_grant[NUM_PORTS-1:0]),
      .land_valid(land_reader[NUM_PORTS-1:0]),
      .land_data(done_data),
      .reclaim(reclaim),
      .reclaim_valid(reclaim_valid),
      .reclaim_port(reclaim_port),
      .reclaim_bytes(reclaim_bytes)
  );

  // Detach lists into slots, move their accounts and merge them
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot_in
    assign flush_valid[p]  = port_if[p].flush_valid;
    assign flush_mask[p]   = port_if[p].flush_mask;
    assign flush_demote[p] = port_if[p].flush_demote;
    assign flush_class[p]  = port_if[p].flush_class;
    assign stale_class[p]  = cfg.port_cfg[p][cycle.bank[p]].demote_class;
  end

  gt_qm_detach u_detach (
      .clk(clk),
      .rst_n(detach_rst_n),
      .flush_valid(flush_valid),
      .flush_mask(flush_mask),
      .flush_demote(flush_demote),
      .flush_class(flush_class),
      .flush_done(flush_done),
      .stale_class(stale_class),
      .list_state(list_state),
      .unsent(unsent),
      .push_few(push_few),
      .land_next(land_next),
      .detach(detach),
      .detach_push(detach_push),
      .read_req(merge_read_req),
      .read_block(merge_read_block),
      .read_grant(reader_grant[NUM_READERS-1:NUM_PORTS]),
      .land_valid(land_reader[NUM_READERS-1:NUM_PORTS]),
      .land_data(done_data),
      .land_block(done_block),
      .land_link(done_link),
      .land_free(merge_free),
      .merge_grant(merge_grant),
      .merge_target(merge_target),
      .merge_valid(merge_valid),
      .merge_desc(merge_desc),
      .merge_lane_valid(merge_lane_valid),
      .merge_lane_desc(merge_lane_desc),
      .slot_busy(slot_busy),
      .slot_frames(slot_frames),
      .drop_new(drop_new),
      .acct_move(acct_move),
      .peak_valid(peak_valid),
      .peak_cycle(peak_cycle),
      .peak_cells(peak_cells),
      .list_drop_valid(list_drop_valid),
      .list_drop_port(list_drop_port),
      .list_drop_reason(list_drop_reason),
      .list_drop_frames(list_drop_frames),
      .list_drop_bytes(list_drop_bytes),
      .demote_valid(demote_valid),
      .demote_port(demote_port),
      .demote_frames(demote_frames),
      .demote_bytes(demote_bytes)
  );

  // Return finished blocks: one a port from its dequeue of the clock before, which the queue
  // registers, and a staged block. A port dequeues one queue a clock, so its frees are one-hot
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_return
    localparam int Q0 = p * QUEUES_PER_PORT;
    always_comb begin
      return_valid[p] = 1'b0;
      return_block[p] = '0;
      for (int i = 0; i < QUEUES_PER_PORT; i++) begin
        if (free_valid[Q0+i]) begin
          return_valid[p] = 1'b1;
          return_block[p] = return_block[p] | free_block[Q0+i];
        end
      end
    end
  end
  assign return_valid[NUM_PORTS] = (|land_reader[NUM_PORTS-1:0]) || merge_free;
  assign return_block[NUM_PORTS] = done_block;

  gt_qm_block_store u_store (
      .clk(clk),
      .rst_n(store_rst_n),
      .wb_rst_n(wb_rst_n),
      .push_valid(push_valid),
      .push_block(push_block),
      .push_data(push_data),
      .push_code(push_code),
      .take_valid(take_valid),
      .fresh_block(fresh_block),
      .unsent(unsent),
      .return_valid(return_valid),
      .return_block(return_block),
      .return_count(return_count),
      .rd_valid(issue_valid),
      .rd_block(issue_block),
      .done_valid(done_valid),
      .done_block(done_block),
      .done_data(done_data),
      .done_link(done_link),
      .done_code(done_code),
      .done_bad(done_bad),
      .inject_block(inject_block),
      .inject_writeback(inject_writeback),
      .inject_double(cfg.inject_double),
      .blocks_used(blocks_used),
      .overflow(store_overflow),
      .ecc_single(store_single),
      .ecc_double(store_double),
      .free_overrun(free_overrun)
  );

  // Report errors and inject them
  gt_qm_errors u_errors (
      .clk(clk),
      .rst_n(unit_rst_n),
      .inject_valid(cfg.inject_valid),
      .inject_mem(cfg.inject_mem),
      .inject_double(cfg.inject_double),
      .inject_block(inject_block),
      .inject_writeback(inject_writeback),
      .head_wr_any(head_wr_any),
      .head_inject_take(head_inject_take),
      .head_inject_double(head_inject_double),
      .store_single(store_single),
      .store_double(store_double),
      .head_single(head_single),
      .head_double(head_double),
      .store_overflow(store_overflow),
      .free_overrun(free_overrun),
      .tail_overflow(tail_overflow),
      .block_overrun(block_overrun),
      .ecc_single(ecc_single),
      .ecc_double(ecc_double),
      .fatal(fatal)
  );

endmodule
