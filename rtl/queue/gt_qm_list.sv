// Descriptor list of one queue or detach slot

module gt_qm_list
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    parameter logic [BLOCK_W-1:0] RESET_BLOCK = '0,
    parameter int URGENT_FILL = FAST_URGENT_FILL
) (
    input logic clk,
    input logic rst_n,

    // Descriptors to append, in placement order
    input logic  [NUM_LANES-1:0] lane_valid,
    input desc_t [NUM_LANES-1:0] lane_desc,

    // Head block
    input  logic  [  POP_W-1:0] pop_count,
    output desc_t [MAX_POP-1:0] head_desc,
    output logic  [ FILL_W-1:0] head_avail,

    // Block write
    input  logic                 wr_take,
    input  logic   [BLOCK_W-1:0] fresh_block,
    output logic                 wr_give,
    output logic   [BLOCK_W-1:0] wr_addr,
    output block_t               wr_block,
    output logic                 waiting,
    output logic                 urgent,
    output logic   [ FILL_W-1:0] active_cnt,

    // Prefetch read
    input  logic                 rd_hold,
    output logic                 rd_req,
    output logic   [BLOCK_W-1:0] rd_addr,
    input  logic                 rd_grant,
    input  logic                 rd_done,
    input  logic                 rd_bad,
    input  block_t               rd_block,
    input  logic   [BLOCK_W-1:0] rd_next,
    output logic                 rd_busy,

    // Detach into a slot, or load a detached list
    input  logic                      detach,
    input  logic        [BLOCK_W-1:0] spare_block,
    input  logic                      load,
    input  list_state_t               load_state,
    output list_state_t               state,

    output logic [LANE_CNT_W-1:0] lost
);

  localparam int VPOS_W = 5;
  localparam int ENTRY_W = $clog2(BLOCK_DESCS);
  localparam logic [VPOS_W-1:0] ACTIVE_BASE = VPOS_W'(BLOCK_DESCS);
  localparam logic [VPOS_W-1:0] OTHER_BASE = VPOS_W'(2 * BLOCK_DESCS);
  localparam logic [VPOS_W-1:0] END_BASE = VPOS_W'(3 * BLOCK_DESCS);
  localparam logic [FILL_W-1:0] FULL = FILL_W'(BLOCK_DESCS);

  list_state_t                              st;
  list_state_t                              nx;
  list_state_t                              final_state;
  list_state_t                              start;
  logic                                     busy_q;
  logic                                     busy_nx;
  logic                                     head_empty;
  logic                                     append_head;
  logic        [    VPOS_W-1:0]             base;
  logic        [    VPOS_W-1:0]             end_pos;
  logic        [ NUM_LANES-1:0][VPOS_W-1:0] lane_pos;
  logic        [ NUM_LANES-1:0]             lane_placed;
  logic        [    FILL_W-1:0]             active_fill;
  logic        [    FILL_W-1:0]             other_fill;
  logic        [   COUNT_W-1:0]             pop_cells;
  logic        [   BYTES_W-1:0]             pop_bytes;
  logic        [   COUNT_W-1:0]             add_frames;
  logic        [   COUNT_W-1:0]             add_cells;
  logic        [   BYTES_W-1:0]             add_bytes;
  logic        [LANE_CNT_W-1:0]             lost_cnt;
  logic                                     give;
  logic                                     other_free;
  logic                                     park;

  // Show the head block
  for (genvar i = 0; i < MAX_POP; i++) begin : g_head
    logic [ENTRY_W-1:0] index;
    assign index = st.head_rd[ENTRY_W-1:0] + ENTRY_W'(i);
    assign head_desc[i] = st.head[index];
  end
  assign head_avail = st.head_cnt - st.head_rd;

  // Sum what the pop removes
  always_comb begin
    pop_cells = '0;
    pop_bytes = '0;
    for (int i = 0; i < MAX_POP; i++) begin
      if (POP_W'(i) < pop_count) begin
        pop_cells = pop_cells + COUNT_W'(head_desc[i].cells);
        pop_bytes = pop_bytes + BYTES_W'(head_desc[i].length);
      end
    end
  end

  // Start this clock from an empty list at a detach, the old contents go to the slot
  always_comb begin
    start = st;
    if (detach) begin
      start.head_rd = '0;
      start.head_cnt = '0;
      start.next_valid = 1'b0;
      start.chain_head = spare_block;
      start.chain_tail = spare_block;
      start.chain_len = '0;
      start.active_cnt = '0;
      start.waiting = 1'b0;
      start.frames = '0;
      start.cells = '0;
      start.bytes = '0;
    end
  end

  // Next state
  always_comb begin
    nx = start;
    busy_nx = busy_q;
    give = 1'b0;
    park = 1'b0;
    lane_pos = '0;
    lane_placed = '0;
    add_frames = '0;
    add_cells = '0;
    add_bytes = '0;
    lost_cnt = '0;

    // Take a prefetched block, or cut the chain after an uncorrectable error
    if (rd_done) begin
      busy_nx = 1'b0;
      if (rd_bad) begin
        nx.chain_len  = '0;
        nx.chain_head = nx.chain_tail;
      end else begin
        nx.next       = rd_block;
        nx.next_valid = 1'b1;
        nx.chain_head = rd_next;
      end
    end

    // Remove popped descriptors
    nx.head_rd = start.head_rd + FILL_W'(pop_count);
    nx.frames  = nx.frames - COUNT_W'(pop_count);
    nx.cells   = nx.cells - pop_cells;
    nx.bytes   = nx.bytes - pop_bytes;
    head_empty = (nx.head_rd == nx.head_cnt);
    if (head_empty) begin
      nx.head_rd  = '0;
      nx.head_cnt = '0;
    end

    // Hand the waiting block to the write-back buffer when taken; if the head then runs empty the
    // block is read back rather than moved
    give = wr_take && start.waiting;
    if (give) begin
      nx.waiting = 1'b0;
      nx.chain_len = nx.chain_len + 1'b1;
      nx.chain_tail = fresh_block;
    end

    // Place lanes after the last descriptor, in the head block while nothing follows it. Only an
    // urgent list can reach its other tail block while its block waits, and an urgent list is
    // always taken, so placement does not wait for the take
    other_free = !start.waiting || (start.active_cnt >= FILL_W'(URGENT_FILL));
    append_head = !start.next_valid && (start.chain_len == '0) && !busy_q && !start.waiting &&
        (start.active_cnt == '0);
    base = append_head ? VPOS_W'(nx.head_cnt) : ACTIVE_BASE + VPOS_W'(nx.active_cnt);
    end_pos = base;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (lane_valid[k]) begin
        lane_pos[k] = end_pos;
        lane_placed[k] = (end_pos < OTHER_BASE) || ((end_pos < END_BASE) && other_free);
        end_pos = end_pos + 1'b1;
      end
    end

    // Write placed descriptors
    for (int k = 0; k < NUM_LANES; k++) begin
      if (lane_placed[k]) begin
        if (lane_pos[k] < ACTIVE_BASE) begin
          nx.head[lane_pos[k][ENTRY_W-1:0]] = lane_desc[k];
        end else if (lane_pos[k] < OTHER_BASE) begin
          nx.tail[nx.active][lane_pos[k][ENTRY_W-1:0]] = lane_desc[k];
        end else begin
          nx.tail[!nx.active][lane_pos[k][ENTRY_W-1:0]] = lane_desc[k];
        end
        add_frames = add_frames + 1'b1;
        add_cells  = add_cells + COUNT_W'(lane_desc[k].cells);
        add_bytes  = add_bytes + BYTES_W'(lane_desc[k].length);
      end else if (lane_valid[k]) begin
        lost_cnt = lost_cnt + 1'b1;
      end
    end
    nx.frames = nx.frames + add_frames;
    nx.cells  = nx.cells + add_cells;
    nx.bytes  = nx.bytes + add_bytes;

    // Update fills, a full active block becomes the waiting block
    if (append_head) begin
      nx.head_cnt = (end_pos > ACTIVE_BASE) ? FULL : FILL_W'(end_pos);
    end
    if (end_pos <= ACTIVE_BASE) begin
      active_fill = '0;
    end else if (end_pos >= OTHER_BASE) begin
      active_fill = FULL;
    end else begin
      active_fill = FILL_W'(end_pos - ACTIVE_BASE);
    end
    if (end_pos <= OTHER_BASE) begin
      other_fill = '0;
    end else if (end_pos >= END_BASE) begin
      other_fill = FULL;
    end else begin
      other_fill = FILL_W'(end_pos - OTHER_BASE);
    end
    if (nx.waiting) begin
      nx.active_cnt = active_fill;
    end else if (active_fill == FULL) begin
      nx.waiting = 1'b1;
      nx.active = !nx.active;
      nx.active_cnt = other_fill;
    end else begin
      nx.active_cnt = active_fill;
    end

    // Refill an empty head block in list order
    if (nx.head_rd == nx.head_cnt) begin
      if (nx.next_valid) begin
        nx.head = nx.next;
        nx.head_rd = '0;
        nx.head_cnt = FULL;
        nx.next_valid = 1'b0;
      end else if ((nx.chain_len == '0) && !busy_nx) begin
        if (nx.waiting) begin
          nx.head = nx.tail[!nx.active];
          nx.head_rd = '0;
          nx.head_cnt = FULL;
          nx.waiting = 1'b0;
        end else if (nx.active_cnt != '0) begin
          nx.head = nx.tail[nx.active];
          nx.head_rd = '0;
          nx.head_cnt = nx.active_cnt;
          nx.active_cnt = '0;
        end
      end
    end

    // Keep a full active block waiting
    if (!nx.waiting && (nx.active_cnt == FULL)) begin
      nx.waiting = 1'b1;
      nx.active = !nx.active;
      nx.active_cnt = '0;
    end

    // Park a waiting block in the empty next block while no block of the list is in the RAM. A
    // block given away with nothing behind the head would have to be read back, and the head
    // could run empty meanwhile
    park = nx.waiting && !nx.next_valid && (nx.chain_len == '0) && !busy_nx;
    if (park) begin
      nx.next = nx.tail[!nx.active];
      nx.next_valid = 1'b1;
      nx.waiting = 1'b0;
    end

    // Count a granted read last, it only moves the chain count
    if (rd_grant) begin
      nx.chain_len = nx.chain_len - 1'b1;
      busy_nx = 1'b1;
    end
  end

  // Take a detached list
  always_comb begin
    final_state = nx;
    if (load) begin
      final_state = load_state;
    end
  end

  // Register the list, descriptor storage keeps its value in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.head_rd <= '0;
      st.head_cnt <= '0;
      st.next_valid <= 1'b0;
      st.chain_head <= RESET_BLOCK;
      st.chain_tail <= RESET_BLOCK;
      st.chain_len <= '0;
      st.active <= 1'b0;
      st.active_cnt <= '0;
      st.waiting <= 1'b0;
      st.frames <= '0;
      st.cells <= '0;
      st.bytes <= '0;
      busy_q <= 1'b0;
    end else begin
      st <= final_state;
      busy_q <= busy_nx;
    end
  end

  assign state = st;
  assign wr_give = give;
  assign wr_addr = st.chain_tail;
  assign wr_block = st.tail[!st.active];
  assign waiting = st.waiting;
  assign urgent = st.waiting && (st.active_cnt >= FILL_W'(URGENT_FILL));
  assign active_cnt = st.active_cnt;
  assign rd_req = !st.next_valid && (st.chain_len != '0) && !busy_q && !rd_hold;
  assign rd_addr = st.chain_head;
  assign rd_busy = busy_q;
  assign lost = lost_cnt;

endmodule
