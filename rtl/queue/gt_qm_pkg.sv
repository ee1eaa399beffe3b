// Queue manager definitions

package gt_qm_pkg;
  import gt_pkg::*;

  // Descriptor blocks, SECDED on each 64-bit word of a block
  localparam int BLOCK_DESCS = 8;
  localparam int FILL_W = 4;

  // Write-back buffer and the free blocks in front of it, sized in the specification
  localparam int WB_DEPTH = 84;
  localparam int WB_PTR_W = $clog2(WB_DEPTH);
  localparam int WB_COUNT_W = $clog2(WB_DEPTH + 1);
  localparam int NUM_BLOCKS = BUF_CELLS / BLOCK_DESCS + 128 + WB_DEPTH;
  localparam int BLOCK_W = $clog2(NUM_BLOCKS);
  localparam int CHAIN_W = BLOCK_W + 1;
  localparam int BLOCK_DATA_W = BLOCK_DESCS * DESC_W + BLOCK_W;
  localparam int BLOCK_CHUNKS = (BLOCK_DATA_W + ECC_DATA_W - 1) / ECC_DATA_W;
  localparam int LAST_CHUNK_W = BLOCK_DATA_W - (BLOCK_CHUNKS - 1) * ECC_DATA_W;
  localparam int CHUNK_CODE_W = secded_code_w(ECC_DATA_W);
  localparam int LAST_CODE_W = secded_code_w(LAST_CHUNK_W);
  localparam int BLOCK_CODE_W = (BLOCK_CHUNKS - 1) * CHUNK_CODE_W + LAST_CODE_W;
  localparam int FREE_CODE_W = secded_code_w(BLOCK_W);

  // Lists: per port the 16 visible queues, a drop queue and a stale queue, then one slot per port
  localparam int DROP_INDEX = QUEUES_PER_PORT;
  localparam int STALE_INDEX = QUEUES_PER_PORT + 1;
  localparam int LISTS_PER_PORT = QUEUES_PER_PORT + 2;
  localparam int NUM_QUEUE_LISTS = NUM_PORTS * LISTS_PER_PORT;
  localparam int NUM_LISTS = NUM_QUEUE_LISTS + NUM_PORTS;
  localparam int LIST_W = $clog2(NUM_LISTS);

  // Blocks owned by lists after reset: list i owns block i
  localparam int OWNED_BLOCKS = NUM_LISTS;

  // Block takes a clock: four for the visible queues, one for the drop and stale queues
  localparam int FAST_TAKES = 4;
  localparam int NUM_TAKES = FAST_TAKES + 1;
  localparam int TAKE_W = $clog2(NUM_TAKES + 1);
  localparam int NUM_SLOW_LISTS = NUM_PORTS * (LISTS_PER_PORT - QUEUES_PER_PORT);

  // Fill of the active block from which a waiting block must leave on this clock
  localparam int FAST_URGENT_FILL = BLOCK_DESCS - NUM_PIPES + 1;
  localparam int SLOW_URGENT_FILL = BLOCK_DESCS;

  // Lanes into a list, in placement order: merge, admission, redirect
  localparam int MERGE_LANES = 4;
  localparam int MERGE_LANE0 = 0;
  localparam int ENQ_LANE0 = MERGE_LANES;
  localparam int REDIRECT_LANE = MERGE_LANES + NUM_PIPES;
  localparam int NUM_LANES = REDIRECT_LANE + 1;
  localparam int LANE_CNT_W = $clog2(NUM_LANES + 1);
  localparam int MAX_POP = MERGE_LANES;
  localparam int POP_W = $clog2(MAX_POP + 1);

  // Head fill at or below which a prefetch read of a visible queue goes first
  localparam int SHORT_HEAD = BLOCK_DESCS / 2;

  // Counts
  localparam int COUNT_W = CELL_CNT_W;
  localparam int BYTES_W = $clog2(BUF_CELLS * CELL_BYTES + 1);

  typedef desc_t [BLOCK_DESCS-1:0] block_t;

  // Whole state of a list, moved in one clock at a detach
  typedef struct packed {
    block_t             head;
    logic [FILL_W-1:0]  head_rd;
    logic [FILL_W-1:0]  head_cnt;
    block_t             next;
    logic               next_valid;
    logic [BLOCK_W-1:0] chain_head;
    logic [BLOCK_W-1:0] chain_tail;
    logic [CHAIN_W-1:0] chain_len;
    block_t [1:0]       tail;
    logic               active;
    logic [FILL_W-1:0]  active_cnt;
    logic               waiting;
    logic [COUNT_W-1:0] frames;
    logic [COUNT_W-1:0] cells;
    logic [BYTES_W-1:0] bytes;
  } list_state_t;

  // Return the list number of a queue of a port
  function automatic logic [LIST_W-1:0] list_of(input int port, input int index);
    return LIST_W'(port * LISTS_PER_PORT + index);
  endfunction

endpackage
