// Visible queue proof harness

module gt_qm_queue_formal
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    parameter int MEM_BLOCKS = 16,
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
    input logic                                     detach_req,
    input logic [$clog2(MEM_BLOCKS)-1:0]            fresh_pick,
    input logic                                     grant_any
);

  // CHECK picks the properties: 1 counts and a head whenever the queue holds frames, with reads
  // granted on the port's turn; 2 order and places, with reads granted at any time; 3 the covers
  localparam int MEM_W = $clog2(MEM_BLOCKS);
  localparam int LATENCY = 4;

  logic   [NUM_LANES-1:0]                  lane_valid;
  desc_t  [NUM_LANES-1:0]                  lane_desc;
  logic                                    fill_valid;
  // The lane picks a head RAM bank, which the harness's head RAM does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [LANE_CNT_W-1:0]                 fill_lane;
  logic   [   BANK_W-1:0]                  hr_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  BLOCK_W-1:0]                  fill_block;
  block_t                                  fill_data;
  logic                                    fill_short;
  logic   [   SLOT_W-1:0]                  fill_slot;
  logic                                    detach;
  detached_t                               detached;
  block_t                                  tail_data;
  logic                                    pop;
  desc_t                                   head;
  logic                                    head_valid;
  logic                                    hr_req;
  logic   [   SLOT_W-1:0]                  hr_slot;
  logic   [  INDEX_W-1:0]                  hr_index;
  logic                                    hr_valid_q;
  logic   [   SLOT_W-1:0]                  hr_slot_q;
  logic   [  INDEX_W-1:0]                  hr_index_q;
  logic   [    GEN_W-1:0]                  hr_gen_q;
  block_t                                  hr_word_q;
  logic   [    GEN_W-1:0]                  gen;
  logic                                    rd_want;
  // The promised count orders queues of a port, and a lone queue needs no order
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [PROMISE_W-1:0]                  rd_promise;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    rd_grant;
  logic   [  BLOCK_W-1:0]                  fetch_block;
  logic   [   SLOT_W-1:0]                  land_slot;
  logic                                    free_valid;
  logic   [  BLOCK_W-1:0]                  free_block;
  counts_t                                 count_base;
  count_step_t                             count_step;
  logic   [  COUNT_W-1:0]                  frames;
  // Cells and bytes follow the frame count and are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  counts_t                                 counts;
  /* verilator lint_on UNUSEDSIGNAL */

  // Memories of the harness: block RAM with links, the queue's four head RAM slots
  block_t [MEM_BLOCKS-1:0]                 mem_q;
  logic   [MEM_BLOCKS-1:0][BLOCK_W-1:0]    link_q;
  logic   [MEM_BLOCKS-1:0]                 used_q;
  block_t [HEAD_SLOTS-1:0]                 head_ram_q;

  // Block reads in flight
  logic   [   LATENCY-1:0]                 read_valid_q;
  logic   [   LATENCY-1:0][    GEN_W-1:0]  read_gen_q;
  logic   [   LATENCY-1:0][    MEM_W-1:0]  read_addr_q;
  logic   [           1:0]                 turn_q;
  logic                                    deq_q;

  gt_qm_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .reset_block('0),
      .lane_valid(lane_valid),
      .lane_desc(lane_desc),
      .fill_valid(fill_valid),
      .fill_lane(fill_lane),
      .fill_block(fill_block),
      .fill_data(fill_data),
      .fill_short(fill_short),
      .fill_slot(fill_slot),
      .fresh_block(BLOCK_W'(fresh_pick)),
      .detach(detach),
      .detached(detached),
      .tail_data(tail_data),
      .pop(pop),
      .head(head),
      .head_valid(head_valid),
      .hr_req(hr_req),
      .hr_slot(hr_slot),
      .hr_index(hr_index),
      .hr_bank(hr_bank),
      .hr_valid(hr_valid_q),
      .hr_slot_in(hr_slot_q),
      .hr_index_in(hr_index_q),
      .hr_gen_in(hr_gen_q),
      .hr_word(hr_word_q),
      .gen(gen),
      .rd_want(rd_want),
      .rd_promise(rd_promise),
      .rd_grant(rd_grant),
      .fetch_block(fetch_block),
      .land_valid(read_valid_q[LATENCY-1]),
      .land_gen(read_gen_q[LATENCY-1]),
      .land_data(mem_q[read_addr_q[LATENCY-1]]),
      .land_link(link_q[read_addr_q[LATENCY-1]]),
      .land_block(BLOCK_W'(read_addr_q[LATENCY-1])),
      .land_slot(land_slot),
      .free_valid(free_valid),
      .free_block(free_block),
      .count_base(count_base),
      .count_step(count_step)
  );

  // Count as the queue manager's ports do
  assign counts = apply_step(count_base, count_step);
  assign frames = counts.frames;

  // Enqueue on the first lanes, tagged
  always_comb begin
    lane_valid = '0;
    lane_desc  = '0;
    for (int k = 0; k < ENQ_LANES; k++) begin
      lane_valid[ENQ_LANE0+k] = enq_valid[k];
      lane_desc[ENQ_LANE0+k].head_cell = enq_tag[k];
    end
  end

  // Dequeue a held head, never on a detach; detach a queue that holds frames
  assign detach = detach_req && (frames != '0) && !deq;
  assign pop = deq && head_valid;

  // Grant reads on the port's turn for the head proof, at any time for the order proof
  assign rd_grant = rd_want && ((CHECK == 1) ? (turn_q == '0) : grant_any);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
      deq_q <= 1'b0;
      read_valid_q <= '0;
      hr_valid_q <= 1'b0;
      used_q <= MEM_BLOCKS'(1);
    end else begin
      turn_q <= turn_q + 1'b1;
      deq_q <= deq;
      read_valid_q <= {read_valid_q[LATENCY-2:0], rd_grant};
      hr_valid_q <= hr_req;
      if (fill_valid || detach) begin
        used_q[fresh_pick] <= 1'b1;
      end
      if (free_valid) begin
        used_q[MEM_W'(free_block)] <= 1'b0;
      end
    end
  end

  // Read the fetch block on the clock after the grant, as the queue manager does
  always_ff @(posedge clk) begin
    read_gen_q <= {read_gen_q[LATENCY-2:0], gen};
    read_addr_q[0] <= '0;
    for (int s = 1; s < LATENCY; s++) begin
      read_addr_q[s] <= read_addr_q[s-1];
    end
    read_addr_q[1] <= MEM_W'(fetch_block);
    hr_slot_q <= hr_slot;
    hr_index_q <= hr_index;
    hr_gen_q <= gen;
    hr_word_q <= head_ram_q[hr_slot];
    if (fill_valid) begin
      mem_q[MEM_W'(fill_block)]  <= fill_data;
      link_q[MEM_W'(fill_block)] <= BLOCK_W'(fresh_pick);
    end
    if (detach) begin
      mem_q[MEM_W'(detached.last_block)] <= tail_data;
    end
    if (fill_valid && fill_short) begin
      head_ram_q[fill_slot] <= fill_data;
    end
    if (read_valid_q[LATENCY-1] && (read_gen_q[LATENCY-1] == gen)) begin
      head_ram_q[land_slot] <= mem_q[read_addr_q[LATENCY-1]];
    end
  end

`ifdef FORMAL
  localparam logic [1:0] LOC_NONE = 2'd0;
  localparam logic [1:0] LOC_QUEUE = 2'd1;
  localparam logic [1:0] LOC_GONE = 2'd2;

  logic                            started = 1'b0;
  logic [COUNT_W-1:0]              ghost_q;
  logic [COUNT_W-1:0]              base;
  logic [COUNT_W-1:0]              enq_count;
  logic [TRACKED-1:0][        1:0] loc_q;
  logic [TRACKED-1:0][COUNT_W-1:0] pos_q;
  logic [TRACKED-1:0]              seen_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The scheduler dequeues at most every second clock, and only a queue that shows a head
  always_comb begin
    if (rst_n) begin
      assume (!(deq && deq_q));
      assume (!deq || head_valid);
    end
  end

  // A detached queue takes fewer enqueues on the clock of its move than a block holds, as the
  // four lanes into a cycle queue of eight-descriptor blocks do at full size, and is moved again
  // only after its slot has been emptied, which takes longer than a block read
  logic [LATENCY-1:0] moved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved_q <= '0;
    end else begin
      moved_q <= {moved_q[LATENCY-2:0], detach};
    end
  end

  always_comb begin
    if (rst_n && detach) begin
      assume (enq_count < COUNT_W'(BLOCK_DESCS));
      assume (moved_q == '0);
    end
  end

  // Fresh blocks are free ones, and the harness's store keeps one in reserve
  always_comb begin
    if (rst_n && (fill_valid || detach)) assume (!used_q[fresh_pick]);
    if (rst_n) assume ($countones(used_q) < MEM_BLOCKS - 1);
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

  // Count the queue's descriptors from its requests
  always_comb begin
    enq_count = '0;
    for (int k = 0; k < ENQ_LANES; k++) begin
      if (enq_valid[k]) enq_count = enq_count + 1'b1;
    end
    base = detach ? '0 : ghost_q - COUNT_W'(pop);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_q <= '0;
    end else begin
      ghost_q <= base + enq_count;
    end
  end

  // Follow each tracked descriptor by its place in the queue
  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    localparam logic [TAG_W-1:0] TAG = TAG_W'(t + 1);
    logic [1:0] loc_next;
    logic [COUNT_W-1:0] pos_next;
    logic [COUNT_W-1:0] ahead;
    logic entered;

    always_comb begin
      loc_next = loc_q[t];
      pos_next = pos_q[t];
      entered = 1'b0;
      ahead = '0;
      for (int k = 0; k < ENQ_LANES; k++) begin
        if (enq_valid[k] && (enq_tag[k] == TAG) && !entered) begin
          entered  = 1'b1;
          loc_next = LOC_QUEUE;
          pos_next = base + ahead;
        end
        if (enq_valid[k]) ahead = ahead + 1'b1;
      end
      if (loc_q[t] == LOC_QUEUE) begin
        if (detach) begin
          loc_next = LOC_GONE;
        end else if (pop && (pos_q[t] == '0)) begin
          loc_next = LOC_GONE;
        end else begin
          pos_next = pos_q[t] - COUNT_W'(pop);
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

    // A dequeue gives the tracked descriptor exactly at its place and nowhere else
    always_comb begin
      if (rst_n && (CHECK != 1) && pop) begin
        assert ((head.head_cell == TAG) == ((loc_q[t] == LOC_QUEUE) && (pos_q[t] == '0)));
      end
      if (rst_n && (CHECK != 1) && (loc_q[t] == LOC_QUEUE)) assert (pos_q[t] < ghost_q);
    end
  end

  // The queue counts what it was given, and shows a head whenever it holds frames
  always_comb begin
    if (rst_n && (CHECK != 2)) begin
      assert (frames == ghost_q);
    end
    if (rst_n && (CHECK == 1)) begin
      assert (head_valid == (ghost_q != '0));
    end
  end

  // Reach a block in the chain read back into the cache, a detach with a read in flight, and a
  // dequeue of a descriptor that came back through the block RAM
  logic landed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed_q <= 1'b0;
    end else if (read_valid_q[LATENCY-1] && (read_gen_q[LATENCY-1] == gen)) begin
      landed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && (CHECK == 3)) begin
      cover (read_valid_q[LATENCY-1] && (read_gen_q[LATENCY-1] == gen));
      cover (detach && (read_valid_q != '0));
      cover (landed_q && pop && (head.head_cell == TAG_W'(1)));
    end
  end
`endif

endmodule
