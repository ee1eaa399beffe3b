// Drop or stale list of one port

module gt_qm_list
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tail block owned after reset
    input logic [BLOCK_W-1:0] reset_block,

    // Descriptors to append, in placement order
    input logic  [NUM_LANES-1:0] lane_valid,
    input desc_t [NUM_LANES-1:0] lane_desc,

    // Tail block fill
    output logic                fill_valid,
    output logic [LANE_CNT_W-1:0] fill_lane,
    output logic [ BLOCK_W-1:0] fill_block,
    output block_t              fill_data,
    input  logic [ BLOCK_W-1:0] fresh_block,

    // Detach into the port's slot
    input  logic      detach,
    output detached_t detached,
    output block_t    tail_data,

    // Oldest descriptor while it is in the tail block, and chain blocks for the reclaim stage
    output desc_t              head,
    output logic               head_valid,
    output logic               chain_any,
    output logic [BLOCK_W-1:0] read_block,
    output logic [INDEX_W-1:0] read_index,
    input  logic               stage_take,
    input  logic [BLOCK_W-1:0] stage_link,

    // Descriptor taken by reclaim, from the tail block or from the stage; only its cells and
    // length are counted
    input logic  pop,
    input logic  pop_tail,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t pop_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Counts
    output logic [COUNT_W-1:0] frames,
    output logic [COUNT_W-1:0] cells,
    output logic [BYTES_W-1:0] bytes
);

  typedef struct packed {
    block_t             tail;
    logic [FILL_W-1:0]  tail_fill;
    logic [BLOCK_W-1:0] tail_block;
    logic [BLOCK_W-1:0] read_block;
    logic [INDEX_W-1:0] read_index;
    logic [CHAIN_W-1:0] chain;
    logic [COUNT_W-1:0] frames;
    logic [COUNT_W-1:0] cells;
    logic [BYTES_W-1:0] bytes;
  } list_state_t;

  list_state_t                           st;
  list_state_t                           nx;
  logic        [        NUM_LANES-1:0]   early_valid;
  // The fill is worked out after the redirected head, so that of the early lanes is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  placement_t                            early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  late;
  desc_t                                 late_desc;
  logic                                  late_last;
  desc_t       [2*BLOCK_DESCS-1:0]       view;
  logic        [        POS_SUM_W-1:0]   end_pos;
  logic                                  filled;
  logic        [       LANE_CNT_W-1:0]   last_lane;

  // Next state
  always_comb begin
    nx = st;

    // Restart empty at a detach, the old contents go to the slot
    if (detach) begin
      nx.tail_fill = '0;
      nx.read_index = '0;
      nx.chain = '0;
      nx.frames = '0;
      nx.cells = '0;
      nx.bytes = '0;
    end

    // Move past a chain block that reclaim has staged
    if (stage_take && !detach) begin
      nx.read_block = stage_link;
      nx.read_index = '0;
      nx.chain = nx.chain - 1'b1;
    end

    // Remove a reclaimed descriptor
    if (pop && !detach) begin
      nx.frames = nx.frames - 1'b1;
      nx.cells = nx.cells - COUNT_W'(pop_desc.cells);
      nx.bytes = nx.bytes - BYTES_W'(pop_desc.length);
      if (pop_tail) begin
        nx.read_index = nx.read_index + 1'b1;
      end
    end

    // Place the merge lanes, then the redirected head at the position they leave. The head comes
    // from the port's dequeue late in the clock, so it only selects at the end of each step
    early_valid = lane_valid;
    early_valid[REDIRECT_LANE] = 1'b0;
    early = place_lanes(nx.tail, nx.tail_fill, early_valid, lane_desc);
    late = lane_valid[REDIRECT_LANE];
    late_desc = lane_desc[REDIRECT_LANE];
    view = {early.high, early.low};
    for (int j = 0; j < 2 * BLOCK_DESCS; j++) begin
      if (late && (early.end_pos == POS_SUM_W'(j))) begin
        view[j] = late_desc;
      end
    end
    end_pos = early.end_pos + POS_SUM_W'(late);
    late_last = late && (early.end_pos == POS_SUM_W'(BLOCK_DESCS - 1));
    filled = early.filled || late_last;
    last_lane = late_last ? LANE_CNT_W'(REDIRECT_LANE) : early.last_lane;

    // Count the placed lanes
    nx.frames = nx.frames + COUNT_W'(early.placed);
    nx.cells = nx.cells + early.add_cells;
    nx.bytes = nx.bytes + early.add_bytes;
    if (late) begin
      nx.frames = nx.frames + 1'b1;
      nx.cells = nx.cells + COUNT_W'(late_desc.cells);
      nx.bytes = nx.bytes + BYTES_W'(late_desc.length);
    end

    // Hand a filled tail block to the write-back buffer, it joins the chain
    if (filled) begin
      nx.tail = view[2*BLOCK_DESCS-1:BLOCK_DESCS];
      nx.tail_fill = FILL_W'(end_pos - POS_SUM_W'(BLOCK_DESCS));
      nx.chain = nx.chain + 1'b1;
    end else begin
      nx.tail = view[BLOCK_DESCS-1:0];
      nx.tail_fill = FILL_W'(end_pos);
    end
  end

  // Register the list, descriptor storage keeps its value in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.tail_fill <= '0;
      st.tail_block <= reset_block;
      st.read_block <= reset_block;
      st.read_index <= '0;
      st.chain <= '0;
      st.frames <= '0;
      st.cells <= '0;
      st.bytes <= '0;
    end else begin
      st.tail_fill <= nx.tail_fill;
      st.tail_block <= (detach || filled) ? fresh_block : nx.tail_block;
      st.read_block <= detach ? fresh_block : nx.read_block;
      st.read_index <= nx.read_index;
      st.chain <= nx.chain;
      st.frames <= nx.frames;
      st.cells <= nx.cells;
      st.bytes <= nx.bytes;
    end
  end

  always_ff @(posedge clk) begin
    st.tail <= nx.tail;
  end

  // Outputs
  assign fill_valid = filled;
  assign fill_lane = last_lane;
  assign fill_block = st.tail_block;
  assign fill_data = view[BLOCK_DESCS-1:0];

  assign detached.read_block = st.read_block;
  assign detached.read_index = st.read_index;
  assign detached.last_block = st.tail_block;
  assign detached.last_fill = st.tail_fill;
  assign detached.frames = st.frames;
  assign detached.cells = st.cells;
  assign detached.bytes = st.bytes;
  assign tail_data = st.tail;

  assign head = st.tail[st.read_index];
  assign head_valid = (st.chain == '0) && (FILL_W'(st.read_index) < st.tail_fill);
  assign chain_any = (st.chain != '0);
  assign read_block = st.read_block;
  assign read_index = st.read_index;

  assign frames = st.frames;
  assign cells = st.cells;
  assign bytes = st.bytes;

endmodule
