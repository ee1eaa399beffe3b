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
    counts_t            counted;
    count_step_t        step;
  } list_state_t;

  list_state_t                             st;
  list_state_t                             nx;
  logic                                    held_valid_q;
  desc_t                                   held_q;
  logic                                    held;
  block_t                                  held_tail;
  logic        [           FILL_W-1:0]     held_fill;
  logic        [        NUM_LANES-1:0]     place_valid;
  // A list loads no heads from its placements, so the end position is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  placement_t                              placement;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       LANE_CNT_W-1:0]     last_lane;
  counts_t                                 stepped;
  counts_t                                 counts;

  // Next state
  always_comb begin
    nx = st;

    // Restart empty at a detach, the old contents and a held head go to the slot
    nx.counted = detach ? '0 : counts;
    nx.step = '0;
    if (detach) begin
      nx.tail_fill = '0;
      nx.read_index = '0;
      nx.chain = '0;
    end

    // Move past a chain block that reclaim has staged
    if (stage_take && !detach) begin
      nx.read_block = stage_link;
      nx.read_index = '0;
      nx.chain = nx.chain - 1'b1;
    end

    // Remove a reclaimed descriptor
    if (pop && !detach) begin
      nx.step.take = 1'b1;
      nx.step.take_cells = pop_desc.cells;
      nx.step.take_bytes = pop_desc.length;
      if (pop_tail) begin
        nx.read_index = nx.read_index + 1'b1;
      end
    end

    // Write the head redirected on the clock before, then place this clock's merge lanes after
    // it. This clock's redirected head waits in its register
    held = held_valid_q && !detach;
    held_tail = nx.tail;
    held_fill = nx.tail_fill;
    if (held) begin
      held_tail[st.tail_fill[INDEX_W-1:0]] = held_q;
      held_fill = st.tail_fill + 1'b1;
    end
    place_valid = lane_valid;
    place_valid[REDIRECT_LANE] = 1'b0;
    placement = place_lanes(held_tail, held_fill, place_valid, lane_desc);
    last_lane = (held && (st.tail_fill == FILL_W'(BLOCK_DESCS - 1))) ?
        LANE_CNT_W'(REDIRECT_LANE) : placement.last_lane;

    // Register this clock's placements, to be counted from the next clock on
    nx.step.add_frames = placement.placed;
    nx.step.add_cells = placement.add_cells;
    nx.step.add_bytes = placement.add_bytes;

    // Hand a filled tail block to the write-back buffer, it joins the chain
    nx.tail = placement.filled ? placement.high : placement.low;
    nx.tail_fill = placement.fill;
    if (placement.filled) begin
      nx.chain = nx.chain + 1'b1;
    end
  end

  // Hold a redirected head for a clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= lane_valid[REDIRECT_LANE];
    end
  end

  always_ff @(posedge clk) begin
    held_q <= lane_desc[REDIRECT_LANE];
  end

  // Register the list, descriptor storage keeps its value in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.tail_fill <= '0;
      st.tail_block <= reset_block;
      st.read_block <= reset_block;
      st.read_index <= '0;
      st.chain <= '0;
      st.counted <= '0;
      st.step <= '0;
    end else begin
      st.tail_fill <= nx.tail_fill;
      st.tail_block <= (detach || placement.filled) ? fresh_block : nx.tail_block;
      st.read_block <= detach ? fresh_block : nx.read_block;
      st.read_index <= nx.read_index;
      st.chain <= nx.chain;
      st.counted <= nx.counted;
      st.step <= nx.step;
    end
  end

  always_ff @(posedge clk) begin
    st.tail <= nx.tail;
  end

  // Outputs
  assign fill_valid = placement.filled;
  assign fill_lane = last_lane;
  assign fill_block = st.tail_block;
  assign fill_data = placement.low;

  // Count the registered placements and a held head
  always_comb begin
    stepped = apply_step(st.counted, st.step);
    counts = stepped;
    if (held_valid_q) begin
      counts.frames = stepped.frames + 1'b1;
      counts.cells = stepped.cells + COUNT_W'(held_q.cells);
      counts.bytes = stepped.bytes + BYTES_W'(held_q.length);
    end
  end

  // Hand a detach the tail block with the held head written
  always_comb begin
    tail_data = st.tail;
    if (held_valid_q) begin
      tail_data[st.tail_fill[INDEX_W-1:0]] = held_q;
    end
  end

  assign detached.read_block = st.read_block;
  assign detached.read_index = st.read_index;
  assign detached.last_block = st.tail_block;
  assign detached.last_fill = st.tail_fill + FILL_W'(held_valid_q);
  assign detached.frames = counts.frames;
  assign detached.cells = counts.cells;
  assign detached.bytes = counts.bytes;

  assign head = st.tail[st.read_index];
  assign head_valid = (st.chain == '0) && (FILL_W'(st.read_index) < st.tail_fill);
  assign chain_any = (st.chain != '0);
  assign read_block = st.read_block;
  assign read_index = st.read_index;

  assign frames = counts.frames;
  assign cells = counts.cells;
  assign bytes = counts.bytes;

endmodule
