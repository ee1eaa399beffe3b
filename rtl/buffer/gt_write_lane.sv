// Write lane of one ingress pipe

module gt_write_lane
  import gt_pkg::*;
#(
    parameter  int LANE        = 0,
    parameter  int POOL_DEPTH  = 8,
    parameter  int LIST_DEPTH  = 64,
    parameter  int FRAME_DEPTH = 32,
    localparam int POOL_CNT_W  = $clog2(POOL_DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] phase,
    input logic       init_done,

    gt_axis_if.dst ingress,

    // Stored frames and verdicts
    output logic    frame_valid,
    output wframe_t frame,
    input  logic    verdict_valid,
    input  logic    release_frame,

    // Pool refill from the free list of the owned group
    output logic             refill_ready,
    input  logic             refill_valid,
    input  logic [ROW_W-1:0] refill_row,

    // Bank and link writes into the owned group
    output logic                    write_valid,
    output logic [       ROW_W-1:0] write_row,
    output logic [BEAT_STORE_W-1:0] write_code,
    output logic                    link_valid,
    output logic [      CELL_W-1:0] link_cell,

    // Cells of refused frames
    output logic               release_valid,
    output logic  [CELL_W-1:0] release_cell,
    output acct_t              release_acct,
    input  logic               release_ready,

    output logic                                  alloc_cell,
    output logic [NUM_GROUPS-1:0][POOL_CNT_W-1:0] pool_count
);

  localparam int STAGE_DEPTH = 8;
  localparam int STAGE_W = $clog2(STAGE_DEPTH);
  localparam int MIN_OFFSET = 2;
  localparam int MAX_OFFSET = 8;
  localparam int POOL_PTR_W = $clog2(POOL_DEPTH);
  localparam int LIST_PTR_W = $clog2(LIST_DEPTH);
  localparam int LIST_CNT_W = $clog2(LIST_DEPTH + 1);
  localparam int FRAME_PTR_W = $clog2(FRAME_DEPTH);
  localparam int FRAME_CNT_W = $clog2(FRAME_DEPTH + 1);
  localparam logic [GROUP_W-1:0] LANE_GROUP = GROUP_W'(LANE);
  localparam logic [FRAME_CELLS_W-1:0] CELL_LIMIT = FRAME_CELLS_W'(MAX_FRAME_CELLS);

  typedef struct packed {
    logic [FRAME_CELLS_W-1:0] cells;
    logic [PORT_W-1:0]        port;
    logic [BE_CLASS_W-1:0]    cls;
  } frame_entry_t;

  // Only the port and class of tuser are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  in_user_t user;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot planner state
  logic [3:0] backlog;
  logic [3:0] next_slot;
  logic in_frame;
  logic overflow;
  logic [GROUP_W-1:0] cur_group;
  logic [ROW_W-1:0] cur_row;
  logic head_open;
  wframe_t record;
  logic [PORT_W-1:0] frame_port;
  logic [BE_CLASS_W-1:0] frame_cls;
  logic ready_q;

  // Pools, one per group
  logic [NUM_GROUPS-1:0][POOL_DEPTH-1:0][ROW_W-1:0] pool_row;
  logic [NUM_GROUPS-1:0][POOL_PTR_W-1:0] pool_head;
  logic [NUM_GROUPS-1:0][POOL_PTR_W-1:0] pool_tail;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] pool_first;
  logic [NUM_GROUPS-1:0] pool_pop;
  logic [NUM_GROUPS-1:0] pool_push;
  logic [NUM_GROUPS-1:0][POOL_CNT_W-1:0] pool_count_next;

  // This clock's plan
  logic fire;
  logic first_beat;
  logic in_time;
  logic [3:0] offset;
  logic [3:0] slot;
  logic [GROUP_W-1:0] slot_group;
  logic [GROUP_W-1:0] owned_group;
  logic new_cell;
  logic take_cell;
  logic drop_beat;
  logic [GROUP_W-1:0] take_group;
  logic [ROW_W-1:0] take_row;
  logic [ROW_W-1:0] beat_row;
  logic want_link;
  logic [GROUP_W-1:0] link_group;

  // Next planner state
  logic [3:0] backlog_next;
  logic [3:0] next_slot_next;
  logic in_frame_next;
  logic overflow_next;
  logic [GROUP_W-1:0] cur_group_next;
  wframe_t record_next;
  logic ready_next;

  // Plan stage and staging ring
  logic plan_valid;
  logic [STAGE_W-1:0] plan_index;
  logic [ROW_W-1:0] plan_row;
  logic [DATA_W-1:0] plan_data;
  logic plan_link;
  logic [CELL_W-1:0] plan_link_cell;
  logic [BEAT_STORE_W-1:0] plan_code;
  logic [STAGE_DEPTH-1:0] stage_valid;
  logic [STAGE_DEPTH-1:0] stage_link;
  logic [ROW_W-1:0] stage_row[STAGE_DEPTH];
  logic [BEAT_STORE_W-1:0] stage_rd_code;
  logic [STAGE_W-1:0] read_index;
  logic bypass_q;
  logic [BEAT_STORE_W-1:0] bypass_code_q;
  logic [CELL_W-1:0] stage_link_cell[STAGE_DEPTH];
  logic [STAGE_W-1:0] write_index;

  // Stored-frame record
  logic record_done;
  wframe_t record_done_value;

  // Cell list and frame list
  logic [CELL_W-1:0] list_cell[LIST_DEPTH];
  logic [LIST_PTR_W-1:0] list_wr_ptr;
  logic [LIST_PTR_W-1:0] list_rd_ptr;
  logic [LIST_CNT_W-1:0] list_count;
  logic [LIST_CNT_W-1:0] list_count_next;
  logic list_push;
  logic [FRAME_CELLS_W:0] list_pop_count;
  frame_entry_t frame_entry[FRAME_DEPTH];
  logic [FRAME_PTR_W-1:0] frame_wr_ptr;
  logic [FRAME_PTR_W-1:0] frame_rd_ptr;
  logic [FRAME_CNT_W-1:0] frame_count;
  logic [FRAME_CNT_W-1:0] frame_count_next;
  logic frame_push;
  logic [1:0] frame_pop;
  logic [FRAME_DEPTH-1:0] verdict_release;
  logic [FRAME_PTR_W-1:0] verdict_wr_ptr;
  logic [FRAME_CNT_W-1:0] verdict_count;
  logic releasing;
  logic [FRAME_CELLS_W-1:0] release_left;
  logic release_start;
  logic release_active;
  logic [FRAME_CELLS_W-1:0] release_remaining;
  frame_entry_t head_frame;
  logic [FRAME_CELLS_W-1:0] second_cells;
  logic head_decided;
  logic second_accepted;

  assign user = in_user_t'(ingress.tuser);
  assign owned_group = LANE_GROUP + phase[3:2];
  assign ingress.tready = rst_n && ready_q;
  assign fire = ingress.tvalid && ready_q;

  // Read the pools
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pool_first
    assign pool_first[g] = pool_row[g][pool_head[g]];
  end

  // Plan the slot of this clock's beat
  always_comb begin
    first_beat = !in_frame;
    in_time = (backlog >= 4'(MIN_OFFSET));
    if (first_beat) begin
      offset = in_time ? backlog : 4'(MIN_OFFSET);
    end else if (in_time) begin
      offset = backlog;
    end else begin
      // A late beat waits for its own slot to come round, so pauses never change the layout
      offset = next_slot - phase - 4'(MIN_OFFSET) + 4'(MIN_OFFSET);
    end
    slot = phase + offset;
    slot_group = LANE_GROUP + slot[3:2];
    new_cell = first_beat || (slot[1:0] == '0);
    drop_beat = overflow || (!first_beat && new_cell && (record.cells == CELL_LIMIT));
    take_cell = fire && new_cell && !drop_beat;
    take_group = first_beat ? slot_group : cur_group + 1'b1;
    take_row = pool_first[take_group];
    beat_row = new_cell ? take_row : cur_row;
    link_group = take_group + 1'b1;
    want_link = take_cell && !ingress.tlast;
  end

  // Take and refill pool cells
  always_comb begin
    pool_pop  = '0;
    pool_push = '0;
    if (take_cell) begin
      pool_pop[take_group] = 1'b1;
    end
    if (refill_valid && refill_ready) begin
      pool_push[owned_group] = 1'b1;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pool_count
    assign pool_count_next[g] = pool_count[g] - POOL_CNT_W'(pool_pop[g]) + POOL_CNT_W'(pool_push[g]);
  end

  assign refill_ready = rst_n && (pool_count[owned_group] < POOL_CNT_W'(POOL_DEPTH));

  // Compute the next planner state
  always_comb begin
    backlog_next   = (backlog == '0) ? '0 : backlog - 1'b1;
    next_slot_next = next_slot;
    in_frame_next  = in_frame;
    overflow_next  = overflow;
    cur_group_next = cur_group;
    record_next    = record;
    if (fire) begin
      in_frame_next = !ingress.tlast;
      overflow_next = drop_beat && !ingress.tlast;
      if (!drop_beat) begin
        backlog_next   = offset;
        next_slot_next = slot + 1'b1;
      end
      if (first_beat) begin
        record_next.head_cell      = {take_group, take_row};
        record_next.start_pos      = slot[1:0];
        record_next.first_beats_m1 = '0;
        record_next.cells          = FRAME_CELLS_W'(1);
        cur_group_next             = take_group;
      end else if (take_cell) begin
        record_next.cells = record.cells + 1'b1;
        cur_group_next    = take_group;
      end else if (!drop_beat && head_open) begin
        record_next.first_beats_m1 = record.first_beats_m1 + 1'b1;
      end
    end
  end

  // Decide whether any next beat could be placed
  always_comb begin
    logic [3:0] phase_next;
    logic [3:0] first_offset;
    logic [GROUP_W-1:0] first_group;
    logic [3:0] late_wrap;
    logic [4:0] late_offset;
    logic [4:0] cont_offset;
    logic [GROUP_W-1:0] cont_group;
    logic room;
    logic cells_ok;
    phase_next = phase + 1'b1;
    first_offset = (backlog_next >= 4'(MIN_OFFSET)) ? backlog_next : 4'(MIN_OFFSET);
    first_group = LANE_GROUP + GROUP_W'((phase_next + first_offset) >> 2);
    late_wrap = next_slot_next - phase_next - 4'(MIN_OFFSET);
    late_offset = 5'(late_wrap) + 5'(MIN_OFFSET);
    cont_offset = (backlog_next >= 4'(MIN_OFFSET)) ? {1'b0, backlog_next} : late_offset;
    cont_group = cur_group_next + 2'd2;
    room = (list_count_next < LIST_CNT_W'(LIST_DEPTH)) &&
        (frame_count_next < FRAME_CNT_W'(FRAME_DEPTH));
    if (!in_frame_next) begin
      cells_ok = (pool_count_next[first_group] != '0) && (pool_count_next[first_group+1'b1] != '0);
    end else if (overflow_next) begin
      cells_ok = 1'b1;
    end else if (next_slot_next[1:0] == '0) begin
      cells_ok = (cont_offset <= 5'(MAX_OFFSET)) && (pool_count_next[cont_group] != '0);
    end else begin
      cells_ok = (cont_offset <= 5'(MAX_OFFSET));
    end
    ready_next = init_done && room && cells_ok;
  end

  // Hold planner state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog    <= '0;
      next_slot  <= '0;
      in_frame   <= 1'b0;
      overflow   <= 1'b0;
      cur_group  <= '0;
      cur_row    <= '0;
      head_open  <= 1'b0;
      record     <= '0;
      frame_port <= '0;
      frame_cls  <= '0;
      ready_q    <= 1'b0;
      alloc_cell <= 1'b0;
    end else begin
      backlog    <= backlog_next;
      next_slot  <= next_slot_next;
      in_frame   <= in_frame_next;
      overflow   <= overflow_next;
      cur_group  <= cur_group_next;
      record     <= record_next;
      ready_q    <= ready_next;
      alloc_cell <= take_cell;
      if (take_cell) begin
        cur_row <= take_row;
      end
      if (fire) begin
        head_open <= first_beat ? (slot[1:0] != 2'd3) : (head_open && !new_cell && slot[1:0] != 2'd3);
      end
      if (fire && first_beat) begin
        frame_port <= user.port;
        frame_cls  <= user.cls[BE_CLASS_W-1:0];
      end
    end
  end

  // Keep the pools
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_head  <= '0;
      pool_tail  <= '0;
      pool_count <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (pool_pop[g]) begin
          pool_head[g] <= pool_head[g] + 1'b1;
        end
        if (pool_push[g]) begin
          pool_tail[g] <= pool_tail[g] + 1'b1;
        end
      end
      pool_count <= pool_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_valid && refill_ready) begin
      pool_row[owned_group][pool_tail[owned_group]] <= refill_row;
    end
  end

  // Register the plan
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
    end else begin
      plan_valid <= fire && !drop_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      plan_index     <= slot[STAGE_W-1:0];
      plan_row       <= beat_row;
      plan_data      <= ingress.tdata;
      plan_link      <= want_link;
      plan_link_cell <= {link_group, pool_first[link_group]};
    end
  end

  // Encode the beat into the staging ring
  for (genvar lane = 0; lane < DATA_LANES; lane++) begin : g_encode
    gt_secded_enc #(
        .DATA_W(ECC_DATA_W)
    ) u_enc (
        .data(plan_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .code(plan_code[lane*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  assign write_index = phase[STAGE_W-1:0];
  assign read_index  = write_index + 1'b1;

  // Hold staged beats in a RAM, read one clock ahead of their slot
  gt_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(BEAT_STORE_W)
  ) u_stage (
      .clk(clk),
      .wr_en(plan_valid),
      .wr_addr(plan_index),
      .wr_data(plan_code),
      .rd_en(rst_n),
      .rd_addr(read_index),
      .rd_data(stage_rd_code)
  );

  // A beat staged on the clock its entry is read skips the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= plan_valid && (plan_index == read_index);
    end
  end

  always_ff @(posedge clk) begin
    bypass_code_q <= plan_code;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      if (stage_valid[write_index]) begin
        stage_valid[write_index] <= 1'b0;
      end
      if (plan_valid) begin
        stage_valid[plan_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid) begin
      stage_row[plan_index]       <= plan_row;
      stage_link[plan_index]      <= plan_link;
      stage_link_cell[plan_index] <= plan_link_cell;
    end
  end

  // Write the beat whose slot is this clock
  assign write_valid = stage_valid[write_index];
  assign write_row   = stage_row[write_index];
  assign write_code  = bypass_q ? bypass_code_q : stage_rd_code;
  assign link_valid  = stage_valid[write_index] && stage_link[write_index];
  assign link_cell   = stage_link_cell[write_index];

  // Report the stored frame two clocks after its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_done <= 1'b0;
      frame_valid <= 1'b0;
    end else begin
      record_done <= fire && ingress.tlast;
      frame_valid <= record_done;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && ingress.tlast) begin
      record_done_value <= record_next;
    end
    if (record_done) begin
      frame <= record_done_value;
    end
  end

  // Keep every cell of undecided frames
  assign list_push = take_cell;
  assign frame_push = fire && ingress.tlast;
  assign head_frame = frame_entry[frame_rd_ptr];
  assign second_cells = frame_entry[frame_rd_ptr+1'b1].cells;
  assign head_decided = (frame_count != '0) && (verdict_count != '0);
  assign second_accepted = (frame_count >= FRAME_CNT_W'(2)) && (verdict_count >= FRAME_CNT_W'(2)) &&
      !verdict_release[frame_rd_ptr+1'b1];

  // Release a refused frame from the clock its verdict is at the head
  assign release_start = !releasing && head_decided && verdict_release[frame_rd_ptr];
  assign release_active = releasing || release_start;
  assign release_remaining = releasing ? release_left : head_frame.cells;

  // Retire up to two accepted frames a clock, so the list catches up after a slow release
  always_comb begin
    list_pop_count = '0;
    frame_pop = '0;
    if (release_active) begin
      if (release_ready) begin
        list_pop_count = (FRAME_CELLS_W + 1)'(1);
        frame_pop = 2'(release_remaining == FRAME_CELLS_W'(1));
      end
    end else if (head_decided) begin
      if (second_accepted) begin
        list_pop_count = (FRAME_CELLS_W + 1)'(head_frame.cells) +
            (FRAME_CELLS_W + 1)'(second_cells);
        frame_pop = 2'd2;
      end else begin
        list_pop_count = (FRAME_CELLS_W + 1)'(head_frame.cells);
        frame_pop = 2'd1;
      end
    end
  end

  assign list_count_next  = list_count + LIST_CNT_W'(list_push) - list_pop_count;
  assign frame_count_next = frame_count + FRAME_CNT_W'(frame_push) - FRAME_CNT_W'(frame_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_wr_ptr    <= '0;
      list_rd_ptr    <= '0;
      list_count     <= '0;
      frame_wr_ptr   <= '0;
      frame_rd_ptr   <= '0;
      frame_count    <= '0;
      verdict_wr_ptr <= '0;
      verdict_count  <= '0;
      releasing      <= 1'b0;
      release_left   <= '0;
    end else begin
      if (list_push) begin
        list_wr_ptr <= list_wr_ptr + 1'b1;
      end
      list_rd_ptr <= list_rd_ptr + LIST_PTR_W'(list_pop_count);
      list_count  <= list_count_next;
      if (frame_push) begin
        frame_wr_ptr <= frame_wr_ptr + 1'b1;
      end
      frame_rd_ptr <= frame_rd_ptr + FRAME_PTR_W'(frame_pop);
      frame_count  <= frame_count_next;
      if (verdict_valid) begin
        verdict_wr_ptr <= verdict_wr_ptr + 1'b1;
      end
      verdict_count <= verdict_count + FRAME_CNT_W'(verdict_valid) - FRAME_CNT_W'(frame_pop);

      // Step a release
      if (release_active) begin
        if (release_ready) begin
          release_left <= release_remaining - 1'b1;
          releasing    <= (release_remaining != FRAME_CELLS_W'(1));
        end else begin
          release_left <= release_remaining;
          releasing    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_push) begin
      list_cell[list_wr_ptr] <= {take_group, take_row};
    end
    if (frame_push) begin
      frame_entry[frame_wr_ptr] <= '{
          cells: record_next.cells,
          port: frame_port_now(),
          cls: frame_cls_now()
      };
    end
    if (verdict_valid) begin
      verdict_release[verdict_wr_ptr] <= release_frame;
    end
  end

  // Sideband of the frame, taken from tuser on its first beat
  function automatic logic [PORT_W-1:0] frame_port_now();
    return first_beat ? user.port : frame_port;
  endfunction

  function automatic logic [BE_CLASS_W-1:0] frame_cls_now();
    return first_beat ? user.cls[BE_CLASS_W-1:0] : frame_cls;
  endfunction

  assign release_valid = release_active;
  assign release_cell  = list_cell[list_rd_ptr];
  assign release_acct  = '{kind: ACCT_INFLIGHT, port: head_frame.port, cls: head_frame.cls};

endmodule
