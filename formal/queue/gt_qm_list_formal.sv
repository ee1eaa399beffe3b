// Queue and detach slot proof harness

module gt_qm_list_formal
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    parameter int MEM_BLOCKS = 4,
    parameter int ENQ_LANES  = 2,
    parameter int CHECK      = 0,
    parameter int TRACKED    = 2,
    parameter int TAG_W      = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [         ENQ_LANES-1:0]            enq_valid,
    input logic [         ENQ_LANES-1:0][TAG_W-1:0] enq_tag,
    input logic                                     deq,
    input logic                                     take_any,
    input logic [$clog2(MEM_BLOCKS)-1:0]            fresh_pick,
    input logic                                     grant_pick,
    input logic                                     detach_req,
    input logic                                     merge_req,
    input logic [             POP_W-1:0]            merge_pick
);

  // CHECK picks the properties: 1 counts and losses, 2 order and places, 0 both, 3 both with the
  // reach covers
  localparam int MEM_W = $clog2(MEM_BLOCKS);
  localparam int QUEUE = 0;
  localparam int SLOT = 1;
  localparam int READ_STAGES = 2;

  // List wiring, the queue first and its detach slot second
  logic        [            1:0][ NUM_LANES-1:0] lane_valid;
  desc_t       [            1:0][ NUM_LANES-1:0] lane_desc;
  logic        [            1:0][     POP_W-1:0] pop_count;
  desc_t       [            1:0][   MAX_POP-1:0] head_desc;
  logic        [            1:0][    FILL_W-1:0] head_avail;
  logic        [            1:0]                 wr_take;
  logic        [            1:0]                 wr_give;
  logic        [            1:0][   BLOCK_W-1:0] wr_addr;
  block_t      [            1:0]                 wr_block;
  logic        [            1:0]                 waiting;
  logic        [            1:0]                 urgent;
  logic        [            1:0][    FILL_W-1:0] active_cnt;
  logic        [            1:0]                 rd_hold;
  logic        [            1:0]                 rd_req;
  logic        [            1:0][   BLOCK_W-1:0] rd_addr;
  logic        [            1:0]                 rd_grant;
  logic        [            1:0]                 rd_done;
  logic        [            1:0]                 rd_busy;
  logic        [            1:0]                 detach;
  logic        [            1:0][   BLOCK_W-1:0] spare_block;
  logic        [            1:0]                 load;
  list_state_t [            1:0]                 load_state;
  list_state_t [            1:0]                 state;
  logic        [            1:0][LANE_CNT_W-1:0] lost;
  logic        [            1:0][   BLOCK_W-1:0] fresh_block;

  // Block store of a few blocks: contents, links and use
  block_t      [ MEM_BLOCKS-1:0]                 mem_block_q;
  logic        [ MEM_BLOCKS-1:0][   BLOCK_W-1:0] mem_link_q;
  logic        [ MEM_BLOCKS-1:0]                 used_q;
  logic        [READ_STAGES-1:0]                 read_valid_q;
  logic        [READ_STAGES-1:0]                 read_list_q;
  logic        [READ_STAGES-1:0][     MEM_W-1:0] read_addr_q;
  logic        [      MEM_W-1:0]                 done_addr;
  logic                                          done_valid;
  logic                                          done_list;

  // Requests of this clock
  logic                                          do_detach;
  logic                                          do_deq;
  logic        [      POP_W-1:0]                 merge_count;
  logic        [      POP_W-1:0]                 merge_room;

  for (genvar l = 0; l < 2; l++) begin : g_list
    gt_qm_list #(
        .RESET_BLOCK(BLOCK_W'(l)),
        .URGENT_FILL(FAST_URGENT_FILL)
    ) u_list (
        .clk(clk),
        .rst_n(rst_n),
        .lane_valid(lane_valid[l]),
        .lane_desc(lane_desc[l]),
        .pop_count(pop_count[l]),
        .head_desc(head_desc[l]),
        .head_avail(head_avail[l]),
        .wr_take(wr_take[l]),
        .fresh_block(fresh_block[l]),
        .wr_give(wr_give[l]),
        .wr_addr(wr_addr[l]),
        .wr_block(wr_block[l]),
        .waiting(waiting[l]),
        .urgent(urgent[l]),
        .active_cnt(active_cnt[l]),
        .rd_hold(rd_hold[l]),
        .rd_req(rd_req[l]),
        .rd_addr(rd_addr[l]),
        .rd_grant(rd_grant[l]),
        .rd_done(rd_done[l]),
        .rd_bad(1'b0),
        .rd_block(mem_block_q[done_addr]),
        .rd_next(mem_link_q[done_addr]),
        .rd_busy(rd_busy[l]),
        .detach(detach[l]),
        .spare_block(spare_block[l]),
        .load(load[l]),
        .load_state(load_state[l]),
        .state(state[l]),
        .lost(lost[l])
    );
  end

  // Detach the queue into the empty slot when it has no read in flight
  assign do_detach = detach_req && (state[SLOT].frames == '0) && !rd_busy[SLOT] &&
      (state[SLOT].chain_len == '0) && !rd_busy[QUEUE];
  assign detach = {1'b0, do_detach};
  assign load = {do_detach, 1'b0};
  assign load_state = {state[QUEUE], state[QUEUE]};
  assign spare_block = {BLOCK_W'(0), state[SLOT].chain_tail};
  assign rd_hold = {1'b0, detach_req};

  // Merge the slot into the queue as the queue manager does, within the active block's room
  always_comb begin
    merge_room = POP_W'(BLOCK_DESCS) - POP_W'(active_cnt[QUEUE]);
    if (merge_room > POP_W'(MERGE_LANES)) merge_room = POP_W'(MERGE_LANES);
    if (merge_room > POP_W'(head_avail[SLOT])) merge_room = POP_W'(head_avail[SLOT]);
    if (merge_room > merge_pick) merge_room = merge_pick;
    merge_count = (merge_req && !waiting[QUEUE] && !do_detach) ? merge_room : '0;
  end

  // Dequeue the queue one at a time, never on its detach
  assign do_deq = deq && (head_avail[QUEUE] != '0) && !do_detach;
  assign pop_count = {merge_count, POP_W'(do_deq)};

  always_comb begin
    lane_valid = '0;
    lane_desc  = '0;
    for (int j = 0; j < MERGE_LANES; j++) begin
      lane_valid[QUEUE][MERGE_LANE0+j] = POP_W'(j) < merge_count;
      lane_desc[QUEUE][MERGE_LANE0+j]  = head_desc[SLOT][j];
    end
    for (int k = 0; k < ENQ_LANES; k++) begin
      lane_valid[QUEUE][ENQ_LANE0+k] = enq_valid[k];
      lane_desc[QUEUE][ENQ_LANE0+k].head_cell = enq_tag[k];
    end
  end

  // Take the queue's waiting block, always when urgent, linked to a free block
  assign wr_take = {1'b0, waiting[QUEUE] && (urgent[QUEUE] || take_any) && !do_detach};
  assign fresh_block = {BLOCK_W'(0), BLOCK_W'(fresh_pick)};

  // Grant one read a clock
  assign rd_grant[QUEUE] = rd_req[QUEUE] && !(rd_req[SLOT] && grant_pick);
  assign rd_grant[SLOT] = rd_req[SLOT] && !rd_grant[QUEUE];

  // Return the block three clocks after the grant and free it
  assign done_valid = read_valid_q[READ_STAGES-1];
  assign done_list = read_list_q[READ_STAGES-1];
  assign done_addr = read_addr_q[READ_STAGES-1];
  assign rd_done = {done_valid && done_list, done_valid && !done_list};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      used_q <= MEM_BLOCKS'(3);
    end else begin
      read_valid_q <= {read_valid_q[READ_STAGES-2:0], |rd_grant};
      if (wr_give[QUEUE]) begin
        used_q[fresh_pick] <= 1'b1;
      end
      if (done_valid) begin
        used_q[done_addr] <= 1'b0;
      end
    end
    read_list_q <= {read_list_q[READ_STAGES-2:0], rd_grant[SLOT]};
    read_addr_q <= {
      read_addr_q[READ_STAGES-2:0], rd_grant[SLOT] ? MEM_W'(rd_addr[SLOT]) : MEM_W'(rd_addr[QUEUE])
    };
    if (wr_give[QUEUE]) begin
      mem_block_q[MEM_W'(wr_addr[QUEUE])] <= wr_block[QUEUE];
      mem_link_q[MEM_W'(wr_addr[QUEUE])]  <= fresh_block[QUEUE];
    end
  end

`ifdef FORMAL
  localparam logic [1:0] LOC_NONE = 2'd0;
  localparam logic [1:0] LOC_QUEUE = 2'd1;
  localparam logic [1:0] LOC_SLOT = 2'd2;
  localparam logic [1:0] LOC_GONE = 2'd3;

  logic                            started = 1'b0;
  logic [COUNT_W-1:0]              ghost_queue_q;
  logic [COUNT_W-1:0]              ghost_slot_q;
  logic [COUNT_W-1:0]              queue_base;
  logic [  POP_W-1:0]              enq_count;
  logic [TRACKED-1:0][        1:0] loc_q;
  logic [TRACKED-1:0][COUNT_W-1:0] pos_q;
  logic [TRACKED-1:0]              seen_q;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Each tracked descriptor enters once on one lane, every other descriptor carries tag zero
  always_comb begin
    for (int t = 0; t < TRACKED; t++) begin
      for (int k = 0; k < ENQ_LANES; k++) begin
        assume (enq_tag[k] <= TAG_W'(TRACKED));
        if (enq_valid[k] && (enq_tag[k] == TAG_W'(t + 1))) begin
          assume (!seen_q[t]);
          for (int m = 0; m < k; m++) begin
            assume (!(enq_valid[m] && (enq_tag[m] == TAG_W'(t + 1))));
          end
        end
      end
    end
  end

  // Hand out free blocks only, and keep every block address inside the store
  always_comb begin
    if (wr_give[QUEUE]) assume (!used_q[fresh_pick]);
  end

  // Count descriptors of each list from the requests
  always_comb begin
    enq_count = '0;
    for (int k = 0; k < ENQ_LANES; k++) begin
      if (enq_valid[k]) enq_count = enq_count + 1'b1;
    end
    queue_base = do_detach ? '0 : ghost_queue_q - COUNT_W'(pop_count[QUEUE]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_queue_q <= '0;
      ghost_slot_q  <= '0;
    end else begin
      ghost_queue_q <= queue_base + COUNT_W'(merge_count) + COUNT_W'(enq_count);
      ghost_slot_q  <= do_detach ? ghost_queue_q : ghost_slot_q - COUNT_W'(merge_count);
    end
  end

  // Follow each tracked descriptor by its place in its list
  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    localparam logic [TAG_W-1:0] TAG = TAG_W'(t + 1);
    logic [1:0] loc_next;
    logic [COUNT_W-1:0] pos_next;
    logic [COUNT_W-1:0] lanes_before;
    logic entered;

    always_comb begin
      loc_next = loc_q[t];
      pos_next = pos_q[t];
      entered = 1'b0;
      lanes_before = COUNT_W'(merge_count);
      for (int k = 0; k < ENQ_LANES; k++) begin
        if (enq_valid[k] && (enq_tag[k] == TAG) && !entered) begin
          entered  = 1'b1;
          loc_next = LOC_QUEUE;
          pos_next = queue_base + lanes_before;
        end
        if (enq_valid[k]) lanes_before = lanes_before + 1'b1;
      end
      if (loc_q[t] == LOC_QUEUE) begin
        if (do_detach) begin
          loc_next = LOC_SLOT;
        end else if (COUNT_W'(pop_count[QUEUE]) > pos_q[t]) begin
          loc_next = LOC_GONE;
        end else begin
          pos_next = pos_q[t] - COUNT_W'(pop_count[QUEUE]);
        end
      end
      if (loc_q[t] == LOC_SLOT) begin
        if (COUNT_W'(merge_count) > pos_q[t]) begin
          loc_next = LOC_QUEUE;
          pos_next = queue_base + pos_q[t];
        end else begin
          pos_next = pos_q[t] - COUNT_W'(merge_count);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        loc_q[t]  <= LOC_NONE;
        pos_q[t]  <= '0;
        seen_q[t] <= 1'b0;
      end else begin
        loc_q[t]  <= loc_next;
        pos_q[t]  <= pos_next;
        seen_q[t] <= seen_q[t] || entered;
      end
    end

    // Every pop of either list gives the tracked descriptor exactly at its place and nowhere else
    always_comb begin
      if (rst_n && (CHECK != 1)) begin
        for (int i = 0; i < MAX_POP; i++) begin
          if (POP_W'(i) < pop_count[QUEUE]) begin
            assert ((head_desc[QUEUE][i].head_cell == TAG) ==
                    ((loc_q[t] == LOC_QUEUE) && (pos_q[t] == COUNT_W'(i))));
          end
          if (POP_W'(i) < pop_count[SLOT]) begin
            assert ((head_desc[SLOT][i].head_cell == TAG) ==
                    ((loc_q[t] == LOC_SLOT) && (pos_q[t] == COUNT_W'(i))));
          end
        end
      end
    end

    // A held descriptor is counted by its list
    always_comb begin
      if (rst_n && (CHECK != 1) && (loc_q[t] == LOC_QUEUE)) assert (pos_q[t] < ghost_queue_q);
      if (rst_n && (CHECK != 1) && (loc_q[t] == LOC_SLOT)) assert (pos_q[t] < ghost_slot_q);
    end
  end

  // Two tracked descriptors in one list never share a place
  always_comb begin
    if (rst_n && (CHECK != 1) && (TRACKED > 1) && (loc_q[0] == loc_q[TRACKED-1]) &&
        ((loc_q[0] == LOC_QUEUE) || (loc_q[0] == LOC_SLOT))) begin
      assert (pos_q[0] != pos_q[TRACKED-1]);
    end
  end

  // Reach a detach, a merge back into the queue, a block write and a read-back of either list
  always_comb begin
    if (rst_n && (CHECK == 3)) begin
      cover (do_detach && (ghost_queue_q != '0));
      cover ((merge_count != '0) && (loc_q[0] == LOC_SLOT));
      cover (wr_give[QUEUE]);
      cover (done_valid && !done_list);
      cover (done_valid && done_list);
    end
  end

  // Nothing is lost and the counts agree
  always_comb begin
    if (rst_n && (CHECK != 2)) begin
      assert (lost == '0);
      assert (state[QUEUE].frames == ghost_queue_q);
      assert (state[SLOT].frames == ghost_slot_q);
    end
  end
`endif

endmodule
