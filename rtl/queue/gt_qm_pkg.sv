// Queue manager definitions

package gt_qm_pkg;
  import gt_pkg::*;

  // Descriptor blocks, SECDED on each 64-bit word of a block
  localparam int BLOCK_DESCS = 8;
  localparam int INDEX_W = $clog2(BLOCK_DESCS);
  localparam int FILL_W = INDEX_W + 1;
  localparam int NUM_BLOCKS = BUF_CELLS / BLOCK_DESCS + 288;
  localparam int BLOCK_W = $clog2(NUM_BLOCKS);
  localparam int CHAIN_W = BLOCK_W + 1;
  localparam int BLOCK_DESC_W = BLOCK_DESCS * DESC_W;
  localparam int BLOCK_DATA_W = BLOCK_DESC_W + BLOCK_W;
  localparam int BLOCK_CHUNKS = (BLOCK_DATA_W + ECC_DATA_W - 1) / ECC_DATA_W;
  localparam int LAST_CHUNK_W = BLOCK_DATA_W - (BLOCK_CHUNKS - 1) * ECC_DATA_W;
  localparam int CHUNK_CODE_W = secded_code_w(ECC_DATA_W);
  localparam int LAST_CODE_W = secded_code_w(LAST_CHUNK_W);
  localparam int BLOCK_CODE_W = (BLOCK_CHUNKS - 1) * CHUNK_CODE_W + LAST_CODE_W;
  localparam int FREE_CODE_W = secded_code_w(BLOCK_W);

  // Lists: per port the 16 visible queues, a drop list and a stale list, then one slot per port
  localparam int DROP_INDEX = QUEUES_PER_PORT;
  localparam int STALE_INDEX = QUEUES_PER_PORT + 1;
  localparam int LISTS_PER_PORT = QUEUES_PER_PORT + 2;
  localparam int NUM_QUEUE_LISTS = NUM_PORTS * LISTS_PER_PORT;
  localparam int NUM_LISTS = NUM_QUEUE_LISTS + NUM_PORTS;
  localparam int LIST_W = $clog2(NUM_LISTS);

  // Blocks owned by lists after reset: list i fills block i
  localparam int OWNED_BLOCKS = NUM_QUEUE_LISTS;

  // Lanes into a list, in placement order: merge, admission, redirect
  localparam int MERGE_LANES = 4;
  localparam int MERGE_LANE0 = 0;
  localparam int ENQ_LANE0 = MERGE_LANES;
  localparam int REDIRECT_LANE = MERGE_LANES + NUM_PIPES;
  localparam int NUM_LANES = REDIRECT_LANE + 1;
  localparam int LANE_CNT_W = $clog2(NUM_LANES + 1);
  localparam int POS_SUM_W = $clog2(2 * BLOCK_DESCS + NUM_LANES);

  // Append sources, one write-back RAM each: enqueue lanes, slot operation, redirects
  localparam int SRC_SLOT = NUM_PIPES;
  localparam int SRC_REDIRECT0 = NUM_PIPES + 1;
  localparam int NUM_SOURCES = SRC_REDIRECT0 + NUM_PORTS;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);
  localparam int NUM_TAKES = NUM_SOURCES + 1;

  // Write-back buffer, sized in the specification
  localparam int WB_DEPTH = 68;
  localparam int WB_INDEX_W = $clog2(WB_DEPTH);
  localparam int WB_COUNT_W = $clog2(WB_DEPTH + 1);
  localparam int UNSENT_LIMIT = 1;

  // Free supply
  localparam int FREE_DEPTH = 78;
  localparam int FREE_PTR_W = $clog2(FREE_DEPTH);
  localparam int FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam int RETURN_DEPTH = 52;
  localparam int RETURN_PTR_W = $clog2(RETURN_DEPTH);
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int RETURN_LOW = 8;
  localparam int NUM_RETURNS = NUM_PORTS + 1;

  // Head RAM: per port, banks for enqueue lanes 0 to 3 and one for reads and merges
  localparam int HEAD_SLOTS = 4;
  localparam int SLOT_W = $clog2(HEAD_SLOTS);
  localparam int OCC_W = $clog2(HEAD_SLOTS + 1);
  localparam int HEAD_BANKS = NUM_PIPES + 1;
  localparam int READ_BANK = NUM_PIPES;
  localparam int BANK_W = $clog2(HEAD_BANKS);
  localparam int HEAD_WORDS = QUEUES_PER_PORT * HEAD_SLOTS;
  localparam int HEAD_ADDR_W = $clog2(HEAD_WORDS);
  localparam int NUM_HEAD = 2;
  localparam int HEAD_N_W = $clog2(NUM_HEAD + 1);
  localparam int GEN_W = 2;
  localparam int INFLIGHT_W = 2;
  localparam int PROMISE_W = $clog2(BLOCK_DESCS * (HEAD_SLOTS + 1) + 1);

  // Readers of the block RAM beside the visible queues
  localparam int NUM_READERS = 2 * NUM_PORTS;

  // Counts
  localparam int COUNT_W = CELL_CNT_W;
  localparam int BYTES_W = $clog2(BUF_CELLS * CELL_BYTES + 1);

  typedef desc_t [BLOCK_DESCS-1:0] block_t;

  // A list handed to its port's slot at a detach
  typedef struct packed {
    logic [BLOCK_W-1:0] read_block;
    logic [INDEX_W-1:0] read_index;
    logic [BLOCK_W-1:0] last_block;
    logic [FILL_W-1:0]  last_fill;
    logic [COUNT_W-1:0] frames;
    logic [COUNT_W-1:0] cells;
    logic [BYTES_W-1:0] bytes;
  } detached_t;

  // Where a block read goes
  typedef enum logic [1:0] {
    READ_QUEUE   = 2'd0,
    READ_RECLAIM = 2'd1,
    READ_MERGE   = 2'd2
  } read_kind_e;

  // Sums of one clock's placements
  localparam int LANE_CELLS_W = FRAME_CELLS_W + $clog2(NUM_LANES);
  localparam int LANE_BYTES_W = LEN_W + $clog2(NUM_LANES);

  // Tail block after one clock's placements
  typedef struct packed {
    block_t                             low;
    block_t                             high;
    logic [POS_SUM_W-1:0]               end_pos;
    logic                               filled;
    logic [FILL_W-1:0]                  fill;
    logic [LANE_CNT_W-1:0]              placed;
    logic [LANE_CNT_W-1:0]              last_lane;
    logic [LANE_CELLS_W-1:0]            add_cells;
    logic [LANE_BYTES_W-1:0]            add_bytes;
  } placement_t;

  // Place lanes after the last descriptor of a tail block, each position taking the lane whose
  // place it is. The first eight positions are the tail block before a fill, the next eight the
  // block that a fill starts
  function automatic placement_t place_lanes(input block_t tail, input logic [FILL_W-1:0] fill,
                                             input logic [NUM_LANES-1:0] lane_valid,
                                             input desc_t [NUM_LANES-1:0] lane_desc);
    placement_t                                out;
    desc_t      [2*BLOCK_DESCS-1:0]            view;
    logic       [    NUM_LANES-1:0][LANE_CNT_W-1:0] ahead;
    logic       [    NUM_LANES-1:0][POS_SUM_W-1:0] lane_pos;
    logic       [   LANE_CNT_W-1:0]            count;
    logic       [    POS_SUM_W-1:0]            end_pos;
    out = '0;
    view = '0;

    // Count the valid lanes ahead of each lane on its own, and add the tail fill once to each
    // count, so that neither the fill nor the first lanes ripple through the counts of all lanes
    for (int k = 0; k < NUM_LANES; k++) begin
      ahead[k] = LANE_CNT_W'($countones(lane_valid & ((NUM_LANES'(1) << k) - 1'b1)));
      if (lane_valid[k]) begin
        out.add_cells = out.add_cells + LANE_CELLS_W'(lane_desc[k].cells);
        out.add_bytes = out.add_bytes + LANE_BYTES_W'(lane_desc[k].length);
      end
    end
    count = LANE_CNT_W'($countones(lane_valid));
    for (int k = 0; k < NUM_LANES; k++) begin
      lane_pos[k] = POS_SUM_W'(fill) + POS_SUM_W'(ahead[k]);
    end
    end_pos = POS_SUM_W'(fill) + POS_SUM_W'(count);
    out.placed = count;

    // Fill each position from the old tail or its lane
    for (int j = 0; j < 2 * BLOCK_DESCS; j++) begin
      view[j] = (j < BLOCK_DESCS) ? tail[j%BLOCK_DESCS] : '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (lane_valid[k] && (lane_pos[k] == POS_SUM_W'(j))) begin
          view[j] = lane_desc[k];
        end
      end
    end

    // Name the lane that completes the block, by its count against the room left
    for (int k = 0; k < NUM_LANES; k++) begin
      if (lane_valid[k] &&
          (POS_SUM_W'(ahead[k]) == POS_SUM_W'(BLOCK_DESCS - 1) - POS_SUM_W'(fill))) begin
        out.last_lane = LANE_CNT_W'(k);
      end
    end

    out.low = view[BLOCK_DESCS-1:0];
    out.high = view[2*BLOCK_DESCS-1:BLOCK_DESCS];
    out.end_pos = end_pos;
    out.filled = (end_pos >= POS_SUM_W'(BLOCK_DESCS));
    out.fill = out.filled ? FILL_W'(end_pos - POS_SUM_W'(BLOCK_DESCS)) : FILL_W'(end_pos);
    return out;
  endfunction

  // Counts of a list
  typedef struct packed {
    logic [COUNT_W-1:0] frames;
    logic [COUNT_W-1:0] cells;
    logic [BYTES_W-1:0] bytes;
  } counts_t;

  // Change of the counts on one clock: the descriptors placed and the one taken
  typedef struct packed {
    logic [LANE_CNT_W-1:0]    add_frames;
    logic [LANE_CELLS_W-1:0]  add_cells;
    logic [LANE_BYTES_W-1:0]  add_bytes;
    logic                     take;
    logic [FRAME_CELLS_W-1:0] take_cells;
    logic [LEN_W-1:0]         take_bytes;
  } count_step_t;

  // Apply a registered change to the counts before it
  function automatic counts_t apply_step(input counts_t base, input count_step_t step);
    counts_t out;
    out.frames = base.frames + COUNT_W'(step.add_frames) - COUNT_W'(step.take);
    out.cells = base.cells + COUNT_W'(step.add_cells) - COUNT_W'(step.take_cells);
    out.bytes = base.bytes + BYTES_W'(step.add_bytes) - BYTES_W'(step.take_bytes);
    return out;
  endfunction

  // Return the list number of a queue of a port
  function automatic logic [LIST_W-1:0] list_of(input int port, input int index);
    return LIST_W'(port * LISTS_PER_PORT + index);
  endfunction

endpackage
