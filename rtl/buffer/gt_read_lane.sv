// Read lane of one egress port

module gt_read_lane
  import gt_pkg::*;
#(
    parameter int LANE        = 0,
    parameter int NUM_CTX     = 16,
    parameter int RING_CELLS  = 8,
    parameter int YOUNG_CELLS = 4,
    parameter int FREE_DEPTH  = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] phase,
    input logic       init_done,

    // Commits from the scheduler
    input  logic    commit_valid,
    input  commit_t commit_in,
    output logic    commit_ready,

    // Bank reads in the owned group, data one clock later
    output logic [BEATS_PER_CELL-1:0]                   read_valid,
    output logic [BEATS_PER_CELL-1:0][       ROW_W-1:0] read_row,
    input  logic [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] read_code,

    // Link reads in the owned group, decoded link one clock later
    output logic              link_read_valid,
    output logic [ ROW_W-1:0] link_read_row,
    input  logic [CELL_W-1:0] link_read_cell,
    input  logic              link_read_fatal,

    // Discarded frames, handed to the reclaim walker
    output logic  discard_valid,
    output desc_t discard_desc,
    output acct_t discard_acct,
    input  logic  discard_ready,

    // Freed cells
    output logic               free_valid,
    output logic  [CELL_W-1:0] free_cell,
    output acct_t              free_acct,
    input  logic               free_ready,

    gt_egress_if.buffer egress,

    output logic ecc_corrected,
    output logic ecc_uncorrectable
);

  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int CTX_CNT_W = $clog2(NUM_CTX + 1);
  localparam int SLOT_W = $clog2(RING_CELLS);
  localparam int ROB_DEPTH = NUM_CTX * RING_CELLS;
  localparam int ROB_W = $clog2(ROB_DEPTH);
  localparam int COMMIT_W = $bits(commit_t);
  localparam int DISCARD_W = $bits(desc_t) + $bits(acct_t);
  localparam int DISCARD_DEPTH = 4;
  localparam logic [GROUP_W-1:0] LANE_GROUP = GROUP_W'(LANE + 2);

  // Clocks from a bank read to its beat landing in the reorder buffer
  localparam int LAND_CLOCKS = 4;

  typedef struct packed {
    logic                      valid;
    logic                      garbage;
    logic                      link_req;
    logic                      link_ok;
    logic                      link_bad;
    logic                      fetch_done;
    logic                      sent;
    logic [CELL_W-1:0]         cell_id;
    logic [CELL_W-1:0]         next_cell;
    logic [FRAME_CELLS_W-1:0]  index;
    logic [FRAME_CELLS_W-1:0]  cells;
    logic [POS_W-1:0]          start_pos;
    logic [POS_W-1:0]          first_beats_m1;
    logic [BEATS_PER_CELL-1:0] need;
    logic [BEAT_CNT_W-1:0]     rest;
    logic [BEAT_CNT_W-1:0]     beats;
    logic [BEAT_CNT_W-1:0]     arrived;
    logic [LEN_W-1:0]          length;
    acct_t                     acct;
    egress_meta_t              meta;
  } context_t;

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    acct_t             acct;
  } free_entry_t;

  context_t ctx[NUM_CTX];
  context_t ctx_next[NUM_CTX];
  logic [BEATS_PER_CELL-1:0] slot_arrived[NUM_CTX][RING_CELLS];

  logic [CTX_W-1:0] head;
  logic [CTX_W-1:0] out_ctx;
  logic [CTX_W-1:0] tail;
  logic [CTX_CNT_W-1:0] ctx_count;

  logic [GROUP_W-1:0] owned_group;
  logic [POS_W-1:0] write_pos;

  // Commit queue
  logic commit_pop_valid;
  logic commit_pop;
  logic [COMMIT_W-1:0] commit_pop_data;
  logic commit_fifo_ready;
  commit_t commit_head;
  logic allocate;
  logic retire;

  // Arbitration results
  logic [NUM_CTX-1:0] ring_ok;
  logic [BEATS_PER_CELL-1:0] read_grant;
  logic [BEATS_PER_CELL-1:0][CTX_W-1:0] read_ctx;
  logic link_grant;
  logic [CTX_W-1:0] link_ctx;
  logic [BEATS_PER_CELL-1:0][NUM_CTX-1:0] read_request;
  logic [NUM_CTX-1:0] link_request;
  logic [NUM_CTX-1:0] advance_request;
  logic link_issue_valid;
  logic [CTX_W-1:0] link_issue_ctx;
  logic [ROW_W-1:0] link_issue_row;
  logic [GROUP_W-1:0] owned_group_next;
  logic advance;
  logic [CTX_W-1:0] advance_ctx;

  // Read pipeline
  logic [BEATS_PER_CELL-1:0] read_q_valid;
  logic [BEATS_PER_CELL-1:0][CTX_W-1:0] read_q_ctx;
  logic [BEATS_PER_CELL-1:0][SLOT_W-1:0] read_q_slot;
  logic [BEATS_PER_CELL-1:0] code_q_valid;
  logic [BEATS_PER_CELL-1:0][CTX_W-1:0] code_q_ctx;
  logic [BEATS_PER_CELL-1:0][SLOT_W-1:0] code_q_slot;
  logic [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] code_q;
  logic link_q_valid;
  logic [CTX_W-1:0] link_q_ctx;
  logic [BEATS_PER_CELL-1:0][DATA_W-1:0] decoded_data;
  logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] lane_single;
  logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] lane_double;
  logic [BEATS_PER_CELL-1:0] store_valid;
  logic [BEATS_PER_CELL-1:0][ROB_W-1:0] store_addr;
  logic [BEATS_PER_CELL-1:0][DATA_W-1:0] store_data;
  logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] store_corrected;
  logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] store_double;
  logic [BEATS_PER_CELL-1:0] store_garbage;
  logic [BEATS_PER_CELL-1:0][CTX_W-1:0] store_ctx;
  logic [BEATS_PER_CELL-1:0][SLOT_W-1:0] store_slot;

  // Output of the frame being sent
  logic out_started;
  logic [FRAME_CELLS_W-1:0] out_cell;
  logic [POS_W-1:0] out_step;
  logic [BEAT_CNT_W-1:0] out_beat;
  logic [SLOT_W-1:0] out_slot;
  logic [POS_W-1:0] out_pos;
  logic out_available;
  logic issue_valid;
  logic issue_ready;
  logic issue_fire;
  logic issue_last;
  logic [5:0] issue_tail;
  logic [NUM_CTX-1:0] landed_q;
  logic start_now;
  logic cell_end;

  // Frees
  logic free_room;
  logic free_stage_valid;
  free_entry_t free_push_entry;
  logic [$clog2(FREE_DEPTH + 1)-1:0] free_fill;

  // The free queue always has room for the staged cell, and the commit queue's fill is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_push_ready;
  logic [1:0] commit_fill;
  logic [$clog2(DISCARD_DEPTH + 1)-1:0] discard_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic discard_push;
  logic discard_push_ready;
  logic [DISCARD_W-1:0] discard_pop_data;
  logic [$bits(free_entry_t)-1:0] free_pop_data;
  free_entry_t free_pop_entry;

  assign owned_group = LANE_GROUP + phase[3:2];
  assign owned_group_next = LANE_GROUP + GROUP_W'((phase + 1'b1) >> 2);
  assign write_pos = phase[POS_W-1:0];

  // Positions of a cell holding beats from first to first + count - 1
  function automatic logic [BEATS_PER_CELL-1:0] position_mask(input logic [POS_W-1:0] first,
                                                              input logic [2:0] count);
    logic [BEATS_PER_CELL-1:0] mask;
    mask = BEATS_PER_CELL'((5'b1 << count) - 1'b1);
    return mask << first;
  endfunction

  function automatic logic [BEAT_CNT_W-1:0] beats_of(input logic [LEN_W-1:0] length);
    return BEAT_CNT_W'((32'(length) + BEAT_BYTES - 1) / BEAT_BYTES);
  endfunction

  // Queue commits
  gt_fifo #(
      .WIDTH(COMMIT_W),
      .DEPTH(2)
  ) u_commit_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(commit_valid && init_done),
      .push_ready(commit_fifo_ready),
      .push_data(COMMIT_W'(commit_in)),
      .pop_valid(commit_pop_valid),
      .pop_ready(commit_pop),
      .pop_data(commit_pop_data),
      .count(commit_fill)
  );

  assign commit_ready = commit_fifo_ready && init_done;
  assign commit_head = commit_t'(commit_pop_data);
  assign allocate = commit_pop_valid && !commit_head.discard && (ctx_count < CTX_CNT_W'(NUM_CTX));
  assign discard_push = commit_pop_valid && commit_head.discard && discard_push_ready;
  assign commit_pop = allocate || discard_push;

  // Park discarded frames for the reclaim walker, so the frames committed behind them are fetched
  // without waiting for it
  gt_fifo #(
      .WIDTH(DISCARD_W),
      .DEPTH(DISCARD_DEPTH)
  ) u_discard_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(discard_push),
      .push_ready(discard_push_ready),
      .push_data({commit_head.desc, commit_head.acct}),
      .pop_valid(discard_valid),
      .pop_ready(discard_ready),
      .pop_data(discard_pop_data),
      .count(discard_fill)
  );

  assign {discard_desc, discard_acct} = discard_pop_data;

  // Limit how far a frame reads ahead of its output
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (CTX_W'(c) == out_ctx) begin
        ring_ok[c] = (ctx[c].index - out_cell) < FRAME_CELLS_W'(RING_CELLS);
      end else begin
        ring_ok[c] = ctx[c].index < FRAME_CELLS_W'(YOUNG_CELLS);
      end
    end
  end

  // Return the oldest requester, counting from the oldest context
  function automatic logic [CTX_W:0] pick_oldest(input logic [NUM_CTX-1:0] request,
                                                 input logic [CTX_W-1:0] oldest);
    logic [NUM_CTX-1:0] rotated;
    logic [CTX_W:0] picked;
    rotated = (request >> oldest) | (request << (NUM_CTX - 32'(oldest)));
    picked  = '0;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      if (rotated[k]) begin
        picked = {1'b1, oldest + CTX_W'(k)};
      end
    end
    return picked;
  endfunction

  // Collect each context's requests without selecting through the age order
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic in_owned;
      in_owned = ctx[c].valid && (ctx[c].cell_id[CELL_W-1-:GROUP_W] == owned_group);
      for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
        read_request[pos][c] = in_owned && ctx[c].need[pos] && ring_ok[c] &&
            (POS_W'(pos) != write_pos);
      end
      link_request[c] = ctx[c].valid && !ctx[c].garbage && !ctx[c].link_req &&
          (ctx[c].index != ctx[c].cells - 1'b1) &&
          (ctx[c].cell_id[CELL_W-1-:GROUP_W] == owned_group_next);
      advance_request[c] = ctx[c].valid && !ctx[c].fetch_done && (ctx[c].need == '0) &&
          ((ctx[c].index == ctx[c].cells - 1'b1) || ctx[c].link_ok || ctx[c].garbage);
    end
  end

  // Give each readable position to the oldest frame that needs it
  always_comb begin
    for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
      {read_grant[pos], read_ctx[pos]} = pick_oldest(read_request[pos], head);
    end
  end

  for (genvar pos = 0; pos < BEATS_PER_CELL; pos++) begin : g_read
    assign read_valid[pos] = read_grant[pos];
    assign read_row[pos]   = ctx[read_ctx[pos]].cell_id[ROW_W-1:0];
  end

  // Pick the link read of next clock for the oldest frame that needs one in that group
  // The pick is registered so the port sees no arbitration. A frame waiting for its link cannot
  // move to another cell meanwhile.
  assign {link_grant, link_ctx} = pick_oldest(link_request, head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_issue_valid <= 1'b0;
    end else begin
      link_issue_valid <= link_grant;
    end
  end

  always_ff @(posedge clk) begin
    link_issue_ctx <= link_ctx;
    link_issue_row <= ctx[link_ctx].cell_id[ROW_W-1:0];
  end

  assign link_read_valid = link_issue_valid;
  assign link_read_row   = link_issue_row;

  // Move the oldest frame whose cell is done to its next cell
  always_comb begin
    logic [CTX_W:0] picked;
    picked = pick_oldest(advance_request, head);
    advance = picked[CTX_W] && free_room;
    advance_ctx = picked[CTX_W-1:0];
  end

  // Free the cell left behind, unless it came from a broken chain
  // Stage the freed cell for a clock before its queue, counting it against the queue's room
  assign free_room = (32'(free_fill) + 32'(free_stage_valid)) < FREE_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_stage_valid <= 1'b0;
    end else begin
      free_stage_valid <= advance && !ctx[advance_ctx].garbage;
    end
  end

  always_ff @(posedge clk) begin
    free_push_entry <= '{cell_id: ctx[advance_ctx].cell_id, acct: ctx[advance_ctx].acct};
  end

  gt_fifo #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(free_stage_valid),
      .push_ready(free_push_ready),
      .push_data(free_push_entry),
      .pop_valid(free_valid),
      .pop_ready(free_ready),
      .pop_data(free_pop_data),
      .count(free_fill)
  );

  assign free_pop_entry = free_entry_t'(free_pop_data);
  assign free_cell = free_pop_entry.cell_id;
  assign free_acct = free_pop_entry.acct;

  // Correct the beats read two clocks ago
  // The bank data is registered once after the group mux, so the decoder has a clock of its own.
  for (genvar pos = 0; pos < BEATS_PER_CELL; pos++) begin : g_decode
    for (genvar lane = 0; lane < DATA_LANES; lane++) begin : g_lane
      gt_secded_dec #(
          .DATA_W(ECC_DATA_W)
      ) u_dec (
          .code(code_q[pos][lane*ECC_CODE_W+:ECC_CODE_W]),
          .data(decoded_data[pos][lane*ECC_DATA_W+:ECC_DATA_W]),
          .error_single(lane_single[pos][lane]),
          .error_double(lane_double[pos][lane])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q_valid <= '0;
      code_q_valid <= '0;
      link_q_valid <= 1'b0;
      store_valid  <= '0;
    end else begin
      read_q_valid <= read_grant;
      code_q_valid <= read_q_valid;
      link_q_valid <= link_issue_valid;
      store_valid  <= code_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
      read_q_ctx[pos]      <= read_ctx[pos];
      read_q_slot[pos]     <= SLOT_W'(ctx[read_ctx[pos]].index);
      code_q_ctx[pos]      <= read_q_ctx[pos];
      code_q_slot[pos]     <= read_q_slot[pos];
      code_q[pos]          <= read_code[pos];
      store_ctx[pos]       <= code_q_ctx[pos];
      store_slot[pos]      <= code_q_slot[pos];
      store_data[pos]      <= decoded_data[pos];
      store_corrected[pos] <= lane_single[pos];
      store_double[pos]    <= lane_double[pos];
      store_garbage[pos]   <= ctx[code_q_ctx[pos]].garbage;
    end
    link_q_ctx <= link_issue_ctx;
  end

  for (genvar pos = 0; pos < BEATS_PER_CELL; pos++) begin : g_store_addr
    assign store_addr[pos] = {store_ctx[pos], store_slot[pos]};
  end

  // Pick the next beat of the frame being sent
  assign out_slot = SLOT_W'(out_cell);
  assign out_pos = ((out_cell == '0) ? ctx[out_ctx].start_pos : '0) + out_step;
  assign out_available = slot_arrived[out_ctx][out_slot][out_pos];
  // A frame whose beats have all landed starts at once, any other one clock after its start rule
  assign issue_valid = ctx[out_ctx].valid && !ctx[out_ctx].sent &&
      (out_started || landed_q[out_ctx]) &&
      out_available;
  assign issue_fire = issue_valid && issue_ready;
  assign issue_last = (out_beat == ctx[out_ctx].beats - 1'b1);
  assign cell_end = issue_last ||
      ((out_cell == '0) ? (out_step == ctx[out_ctx].first_beats_m1) : (out_step == POS_W'(3)));
  assign issue_tail = issue_last ? ctx[out_ctx].length[5:0] : '0;

  // Start a frame once the beats ahead of its current cell cover the wait for that cell
  // The frame being sent has every read and link first, so its current cell lands at most
  // LAND_CLOCKS + 1 clocks after its window starts, and each later cell four clocks after the one
  // before. Only a position equal to the write position of the window's last clock waits a full
  // rotation.
  always_comb begin
    logic [GROUP_W-1:0] distance;
    logic [4:0] wait_clocks;
    logic [BEAT_CNT_W-1:0] ahead;
    logic [BEAT_CNT_W-1:0] ready_beats;
    logic cells_ahead_in;
    distance = ctx[out_ctx].cell_id[CELL_W-1-:GROUP_W] - owned_group;
    if (distance != '0) begin
      wait_clocks = 5'({distance, 2'b00}) - 5'(write_pos) + 5'(LAND_CLOCKS + 1);
    end else if (write_pos == 2'd3 && ctx[out_ctx].need[3]) begin
      wait_clocks = 5'(WINDOW_CLOCKS * NUM_GROUPS + LAND_CLOCKS + 1);
    end else begin
      wait_clocks = 5'(LAND_CLOCKS + 1);
    end
    if (ctx[out_ctx].index == '0) begin
      ahead = '0;
    end else begin
      ahead = BEAT_CNT_W'(ctx[out_ctx].first_beats_m1) + 1'b1 +
          ((BEAT_CNT_W'(ctx[out_ctx].index) - 1'b1) << 2);
    end
    ready_beats = ahead - out_beat;
    cells_ahead_in = (ctx[out_ctx].arrived >= ahead);
    // Beats of the last cell are read at most LAND_CLOCKS clocks before they land
    start_now = ctx[out_ctx].valid && !ctx[out_ctx].sent &&
        ((ctx[out_ctx].fetch_done && (ctx[out_ctx].arrived == ctx[out_ctx].beats)) ||
         (cells_ahead_in && ctx[out_ctx].fetch_done && (ready_beats >= BEAT_CNT_W'(LAND_CLOCKS))) ||
         (cells_ahead_in && (32'(ready_beats) >= 32'(wait_clocks))));
  end

  assign retire = ctx[head].valid && ctx[head].fetch_done && ctx[head].sent;

  gt_read_reorder #(
      .ROB_DEPTH(ROB_DEPTH)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .store_valid(store_valid),
      .store_addr(store_addr),
      .store_data(store_data),
      .store_corrected(store_corrected),
      .store_double(store_double),
      .store_garbage(store_garbage),
      .issue_ready(issue_ready),
      .issue_valid(issue_valid),
      .issue_pos(out_pos),
      .issue_addr({out_ctx, out_slot}),
      .issue_tail(issue_tail),
      .issue_last(issue_last),
      .issue_meta(ctx[out_ctx].meta),
      .egress(egress),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable)
  );

  // Step every context
  always_comb begin
    context_t next;
    logic [2:0] cell_beats;
    for (int c = 0; c < NUM_CTX; c++) begin
      next = ctx[c];
      cell_beats = '0;

      for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
        if (read_grant[pos] && read_ctx[pos] == CTX_W'(c)) begin
          next.need[pos] = 1'b0;
        end
        if (store_valid[pos] && store_ctx[pos] == CTX_W'(c)) begin
          next.arrived = next.arrived + 1'b1;
        end
      end

      if (link_grant && link_ctx == CTX_W'(c)) begin
        next.link_req = 1'b1;
      end
      if (link_q_valid && link_q_ctx == CTX_W'(c)) begin
        next.link_ok   = 1'b1;
        next.link_bad  = link_read_fatal;
        next.next_cell = link_read_cell;
      end

      if (advance && advance_ctx == CTX_W'(c)) begin
        if (ctx[c].index == ctx[c].cells - 1'b1) begin
          next.fetch_done = 1'b1;
        end else begin
          // A broken chain is not followed, the frame runs on through dummy rows
          if (ctx[c].garbage || ctx[c].link_bad) begin
            next.cell_id = {ctx[c].cell_id[CELL_W-1-:GROUP_W] + 1'b1, ctx[c].cell_id[ROW_W-1:0]};
          end else begin
            next.cell_id = ctx[c].next_cell;
          end
          next.garbage  = ctx[c].garbage || ctx[c].link_bad;
          next.index    = ctx[c].index + 1'b1;
          cell_beats    = (ctx[c].rest >= BEAT_CNT_W'(BEATS_PER_CELL)) ? 3'd4 : 3'(ctx[c].rest);
          next.need     = position_mask('0, cell_beats);
          next.rest     = ctx[c].rest - BEAT_CNT_W'(cell_beats);
          next.link_req = 1'b0;
          next.link_ok  = 1'b0;
          next.link_bad = 1'b0;
        end
      end

      if (issue_fire && issue_last && out_ctx == CTX_W'(c)) begin
        next.sent = 1'b1;
      end

      if (retire && head == CTX_W'(c)) begin
        next.valid = 1'b0;
      end

      if (allocate && tail == CTX_W'(c)) begin
        next.valid = 1'b1;
        next.garbage = 1'b0;
        next.link_req = 1'b0;
        next.link_ok = 1'b0;
        next.link_bad = 1'b0;
        next.fetch_done = 1'b0;
        next.sent = 1'b0;
        next.cell_id = commit_head.desc.head_cell;
        next.next_cell = '0;
        next.index = '0;
        next.cells = commit_head.desc.cells;
        next.start_pos = commit_head.desc.start_pos;
        next.first_beats_m1 = commit_head.desc.first_beats_m1;
        next.beats = beats_of(commit_head.desc.length);
        next.rest =
            beats_of(commit_head.desc.length) - BEAT_CNT_W'(commit_head.desc.first_beats_m1) - 1'b1;
        next.need =
            position_mask(commit_head.desc.start_pos, 3'(commit_head.desc.first_beats_m1) + 1'b1);
        next.arrived = '0;
        next.length = commit_head.desc.length;
        next.acct = commit_head.acct;
        next.meta = '{
            tag_loc: commit_head.desc.tag_loc,
            cycle_id: commit_head.cycle_id,
            rewrite: commit_head.rewrite
        };
      end

      ctx_next[c] = next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx[c] <= '0;
      end
      head      <= '0;
      tail      <= '0;
      ctx_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx[c] <= ctx_next[c];
      end
      if (retire) begin
        head <= head + 1'b1;
      end
      if (allocate) begin
        tail <= tail + 1'b1;
      end
      ctx_count <= ctx_count + CTX_CNT_W'(allocate) - CTX_CNT_W'(retire);
    end
  end

  // Record which beats of each cell have landed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int s = 0; s < RING_CELLS; s++) begin
          slot_arrived[c][s] <= '0;
        end
      end
    end else begin
      for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
        if (store_valid[pos]) begin
          slot_arrived[store_ctx[pos]][store_slot[pos]][pos] <= 1'b1;
        end
      end
      if (issue_fire && cell_end) begin
        slot_arrived[out_ctx][out_slot] <= '0;
      end
      if (allocate) begin
        for (int s = 0; s < RING_CELLS; s++) begin
          slot_arrived[tail][s] <= '0;
        end
      end
    end
  end

  // Note frames whose beats have all landed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        landed_q[c] <= ctx[c].valid && ctx[c].fetch_done && (ctx[c].arrived == ctx[c].beats);
      end
    end
  end

  // Step the output, moving to the next frame with its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_ctx     <= '0;
      out_started <= 1'b0;
      out_cell    <= '0;
      out_step    <= '0;
      out_beat    <= '0;
    end else if (issue_fire && issue_last) begin
      out_ctx     <= out_ctx + 1'b1;
      out_started <= 1'b0;
      out_cell    <= '0;
      out_step    <= '0;
      out_beat    <= '0;
    end else begin
      if (start_now) begin
        out_started <= 1'b1;
      end
      if (issue_fire) begin
        out_beat <= out_beat + 1'b1;
        if (cell_end) begin
          out_step <= '0;
          out_cell <= out_cell + 1'b1;
        end else begin
          out_step <= out_step + 1'b1;
        end
      end
    end
  end

endmodule
