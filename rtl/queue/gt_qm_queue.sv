// Visible queue of the queue manager

module gt_qm_queue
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
    output logic                fill_short,
    output logic [  SLOT_W-1:0] fill_slot,
    input  logic [ BLOCK_W-1:0] fresh_block,

    // Detach into the port's slot
    input  logic                  detach,
    output detached_t             detached,
    output block_t                tail_data,

    // Head descriptors and dequeue
    input  logic  pop,
    output desc_t head,
    output logic  head_valid,

    // Head RAM read of a cached block
    output logic               hr_req,
    output logic [ SLOT_W-1:0] hr_slot,
    output logic [INDEX_W-1:0] hr_index,
    output logic [ BANK_W-1:0] hr_bank,
    input  logic               hr_valid,
    input  logic [ SLOT_W-1:0] hr_slot_in,
    input  logic [INDEX_W-1:0] hr_index_in,
    input  logic [  GEN_W-1:0] hr_gen_in,
    input  block_t             hr_word,
    output logic [  GEN_W-1:0] gen,

    // Block reads
    output logic                 rd_want,
    output logic [PROMISE_W-1:0] rd_promise,
    input  logic                 rd_grant,
    output logic [  BLOCK_W-1:0] fetch_block,
    input  logic                 land_valid,
    input  logic [    GEN_W-1:0] land_gen,
    input  block_t               land_data,
    input  logic [  BLOCK_W-1:0] land_link,
    input  logic [  BLOCK_W-1:0] land_block,
    output logic [   SLOT_W-1:0] land_slot,

    // Block finished by a dequeue, the clock after it
    output logic               free_valid,
    output logic [BLOCK_W-1:0] free_block,

    // Counts before this clock's registered change, and the change
    output counts_t     count_base,
    output count_step_t count_step
);

  localparam logic [FILL_W-1:0] FULL = FILL_W'(BLOCK_DESCS);

  typedef struct packed {
    block_t                                tail;
    logic [FILL_W-1:0]                     tail_fill;
    logic [BLOCK_W-1:0]                    tail_block;
    logic [INDEX_W-1:0]                    read_index;
    counts_t                               counted;
    count_step_t                           step;
    desc_t [NUM_HEAD-1:0]                  head;
    logic [HEAD_N_W-1:0]                   head_n;
    logic [SLOT_W-1:0]                     first;
    logic [OCC_W-1:0]                      occ;
    logic [HEAD_SLOTS-1:0]                 slot_valid;
    logic [HEAD_SLOTS-1:0][BANK_W-1:0]     slot_bank;
    logic [HEAD_SLOTS-1:0][BLOCK_W-1:0]    slot_block;
    logic [SLOT_W-1:0]                     land_ptr;
    logic [INFLIGHT_W-1:0]                 inflight;
    logic [CHAIN_W-1:0]                    uncached;
    logic [BLOCK_W-1:0]                    fetch;
    logic [GEN_W-1:0]                      gen;
  } queue_state_t;

  queue_state_t st;
  queue_state_t nx;

  // Placement
  placement_t                                   placement;
  desc_t       [2*BLOCK_DESCS-1:0]              view;
  logic                                         short_fill;
  logic        [         SLOT_W-1:0]            short_slot;
  logic                                         landed;
  logic        [         SLOT_W-1:0]            landed_slot;
  logic                                         take_pop;
  logic                                         finished;
  logic                                         finished_q;

  // Counts of this clock
  counts_t                                      counts;

  // Head loading
  logic                                         target_tail;
  logic                                         target_slot;
  logic        [         SLOT_W-1:0]            target_ring;
  logic        [        INDEX_W-1:0]            target_index;
  block_t                                       source_data;
  logic                                         source_valid;
  logic        [      POS_SUM_W-1:0]            tail_index;
  logic        [       NUM_HEAD-1:0]            next_ok;
  desc_t       [       NUM_HEAD-1:0]            next_desc;
  desc_t       [       NUM_HEAD-1:0]            head_keep;
  desc_t       [       NUM_HEAD-1:0]            head_moved;
  desc_t       [       NUM_HEAD-1:0]            head_pop;
  logic        [       HEAD_N_W-1:0]            head_n_keep;
  logic        [       HEAD_N_W-1:0]            head_n_pop;

  // Registered-state view of the next head position, for the head RAM read
  logic        [        FILL_W:0]               reg_offset;
  logic                                         reg_slot;
  logic                                         reg_tail;
  logic        [         SLOT_W-1:0]            reg_ring;
  logic        [        INDEX_W-1:0]            reg_index;
  logic                                         reg_match;

  // Find the slot and index of the next head position in a state, from its cache fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void locate(input queue_state_t s, input logic [FILL_W:0] off,
                                 output logic is_slot, output logic is_tail,
                                 output logic [SLOT_W-1:0] ring, output logic [INDEX_W-1:0] index);
    is_slot = 1'b0;
    is_tail = 1'b0;
    ring = s.first;
    index = off[INDEX_W-1:0];
    if (s.occ == '0) begin
      is_tail = (s.inflight == '0) && (s.uncached == '0) && (off < (FILL_W + 1)'(BLOCK_DESCS));
    end else if (off < (FILL_W + 1)'(BLOCK_DESCS)) begin
      is_slot = 1'b1;
    end else if (s.occ >= OCC_W'(2)) begin
      is_slot = 1'b1;
      ring = s.first + 1'b1;
    end else begin
      is_tail = (s.inflight == '0) && (s.uncached == '0);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Append the next descriptors after the heads held, as far as they are wanted and found in order
  function automatic void load_heads(input desc_t [NUM_HEAD-1:0] head_in,
                                     input logic [HEAD_N_W-1:0] n_in,
                                     input logic [NUM_HEAD-1:0] ok,
                                     input desc_t [NUM_HEAD-1:0] next,
                                     output desc_t [NUM_HEAD-1:0] head_out,
                                     output logic [HEAD_N_W-1:0] n_out);
    logic [HEAD_N_W-1:0] want;
    logic [HEAD_N_W-1:0] loaded;
    head_out = head_in;
    want = HEAD_N_W'(NUM_HEAD) - n_in;
    loaded = '0;
    for (int m = 0; m < NUM_HEAD; m++) begin
      if ((HEAD_N_W'(m) < want) && ok[m] && (loaded == HEAD_N_W'(m))) begin
        head_out[n_in+HEAD_N_W'(m)] = next[m];
        loaded = loaded + 1'b1;
      end
    end
    n_out = n_in + loaded;
  endfunction

  // Next state
  always_comb begin
    nx = st;
    short_fill = 1'b0;
    short_slot = '0;
    landed = 1'b0;
    landed_slot = st.land_ptr;
    target_tail = 1'b0;
    target_slot = 1'b0;
    target_ring = '0;
    target_index = '0;
    source_data = '0;
    source_valid = 1'b0;
    tail_index = '0;
    next_ok = '0;
    next_desc = '0;

    // Restart empty at a detach, the old contents go to the slot
    take_pop = pop && !detach;
    if (detach) begin
      nx.tail_fill = '0;
      nx.read_index = '0;
      nx.occ = '0;
      nx.slot_valid = '0;
      nx.inflight = '0;
      nx.uncached = '0;
      nx.gen = st.gen + 1'b1;
    end

    // Take a landing block read into its reserved slot
    if (land_valid && !detach && (land_gen == st.gen)) begin
      landed = 1'b1;
      nx.slot_valid[st.land_ptr] = 1'b1;
      nx.slot_bank[st.land_ptr] = BANK_W'(READ_BANK);
      nx.slot_block[st.land_ptr] = land_block;
      nx.land_ptr = st.land_ptr + 1'b1;
      nx.inflight = nx.inflight - 1'b1;
      nx.fetch = land_link;
    end

    // Reserve the slot of a granted read
    if (rd_grant && !detach) begin
      if (nx.inflight == '0) begin
        nx.land_ptr = nx.first + SLOT_W'(nx.occ);
      end
      nx.occ = nx.occ + 1'b1;
      nx.inflight = nx.inflight + 1'b1;
      nx.uncached = nx.uncached - 1'b1;
    end

    // Advance the read position past the dequeued head, and free its block when it was the
    // block's last
    finished = take_pop && (st.occ != '0) && (st.read_index == INDEX_W'(BLOCK_DESCS - 1));
    if (take_pop) begin
      nx.read_index = st.read_index + 1'b1;
    end
    if (finished) begin
      nx.slot_valid[st.first] = 1'b0;
      nx.first = st.first + 1'b1;
      nx.occ = nx.occ - 1'b1;
    end

    // Append the lanes
    placement = place_lanes(nx.tail, nx.tail_fill, lane_valid, lane_desc);
    view = {placement.high, placement.low};
    nx.tail = placement.filled ? placement.high : placement.low;
    nx.tail_fill = placement.fill;

    // Hand a filled tail block on, to the cache as well while the queue is short
    if (placement.filled) begin
      // Decide from the registered cache, so no dequeue reaches the fill; a block freed by this
      // clock's dequeue leaves the ring position of the next slot unchanged
      if ((st.uncached == '0) && (st.occ < OCC_W'(HEAD_SLOTS)) && !detach) begin
        short_fill = 1'b1;
        short_slot = st.first + SLOT_W'(st.occ);
        nx.slot_valid[short_slot] = 1'b1;
        nx.slot_bank[short_slot] = ((placement.last_lane >= LANE_CNT_W'(ENQ_LANE0)) &&
                                    (placement.last_lane < LANE_CNT_W'(REDIRECT_LANE))) ?
            BANK_W'(placement.last_lane - LANE_CNT_W'(ENQ_LANE0)) : BANK_W'(READ_BANK);
        nx.slot_block[short_slot] = st.tail_block;
        nx.occ = nx.occ + 1'b1;
      end else begin
        if ((nx.uncached == '0) && (nx.inflight == '0)) begin
          nx.fetch = st.tail_block;
        end
        nx.uncached = nx.uncached + 1'b1;
      end
    end

    // Register this clock's change of the counts, to be added on the next clock, so that neither
    // the sums of the lanes nor the dequeue, which arrives late, meet the counts' carry chains
    nx.counted = detach ? '0 : counts;
    nx.step.add_frames = placement.placed;
    nx.step.add_cells = placement.add_cells;
    nx.step.add_bytes = placement.add_bytes;
    nx.step.take = take_pop;
    nx.step.take_cells = take_pop ? st.head[0].cells : '0;
    nx.step.take_bytes = take_pop ? st.head[0].length : '0;

    // Find the next head descriptors in the block that holds them, from the registered state: a
    // dequeue leaves the next position unchanged, and after a detach it is the first lane
    if (detach) begin
      target_tail = 1'b1;
      target_slot = 1'b0;
      tail_index = '0;
    end else begin
      target_tail = reg_tail;
      target_slot = reg_slot;
      target_ring = reg_ring;
      target_index = reg_index;
      tail_index = (st.occ == '0) ? reg_offset : reg_offset - (FILL_W + 1)'(BLOCK_DESCS);
    end
    if (target_slot && landed && (target_ring == landed_slot)) begin
      source_valid = 1'b1;
      source_data = land_data;
    end else if (target_slot && short_fill && (target_ring == short_slot)) begin
      source_valid = 1'b1;
      source_data = placement.low;
    end else if (target_slot && reg_match && st.slot_valid[target_ring]) begin
      source_valid = 1'b1;
      source_data = hr_word;
    end
    for (int m = 0; m < NUM_HEAD; m++) begin
      if (target_tail && (tail_index + POS_SUM_W'(m) < placement.end_pos)) begin
        next_ok[m] = 1'b1;
        next_desc[m] = view[tail_index+POS_SUM_W'(m)];
      end else if (source_valid && ((FILL_W)'(target_index) + FILL_W'(m) < FULL)) begin
        next_ok[m] = 1'b1;
        next_desc[m] = source_data[target_index+INDEX_W'(m)];
      end
    end

    // Load the heads both ways, the dequeue moves the second head up first
    head_moved = st.head;
    head_moved[0] = st.head[1];
    load_heads(st.head, detach ? '0 : st.head_n, next_ok, next_desc, head_keep, head_n_keep);
    load_heads(head_moved, st.head_n - 1'b1, next_ok, next_desc, head_pop, head_n_pop);
    nx.head = take_pop ? head_pop : head_keep;
    nx.head_n = take_pop ? head_n_pop : head_n_keep;
  end

  // Ask the head RAM for the next head position from the registered state, which a dequeue
  // leaves unchanged
  always_comb begin
    reg_offset = (FILL_W + 1)'(st.read_index) + (FILL_W + 1)'(st.head_n);
    locate(st, reg_offset, reg_slot, reg_tail, reg_ring, reg_index);
    reg_match = hr_valid && (hr_gen_in == st.gen) && (hr_slot_in == reg_ring) &&
        (hr_index_in == reg_index);
  end

  // Ask without the dequeue: the head RAM reads only for the dequeued queue, which has room for
  // a head once its dequeue is counted, and the dequeue arrives late from the port
  assign hr_req = !detach && reg_slot && st.slot_valid[reg_ring] && !reg_match;
  assign hr_slot = reg_ring;
  assign hr_index = reg_index;
  assign hr_bank = st.slot_bank[reg_ring];

  // Register the queue, descriptor storage keeps its value in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.tail_fill <= '0;
      st.tail_block <= reset_block;
      st.read_index <= '0;
      st.counted <= '0;
      st.step <= '0;
      st.head_n <= '0;
      st.first <= '0;
      st.occ <= '0;
      st.slot_valid <= '0;
      st.land_ptr <= '0;
      st.inflight <= '0;
      st.uncached <= '0;
      st.gen <= '0;
    end else begin
      st.tail_fill <= nx.tail_fill;
      st.tail_block <= (detach || placement.filled) ? fresh_block : nx.tail_block;
      st.read_index <= nx.read_index;
      st.counted <= nx.counted;
      st.step <= nx.step;
      st.head_n <= nx.head_n;
      st.first <= nx.first;
      st.occ <= nx.occ;
      st.slot_valid <= nx.slot_valid;
      st.land_ptr <= nx.land_ptr;
      st.inflight <= nx.inflight;
      st.uncached <= nx.uncached;
      st.gen <= nx.gen;
    end
  end

  // Free the finished block a clock later, off the dequeue's path. Its slot keeps the block on
  // that clock, because landings and short fills of the dequeue's clock go to other slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_q <= 1'b0;
    end else begin
      finished_q <= finished;
    end
  end

  always_ff @(posedge clk) begin
    st.tail <= nx.tail;
    st.head <= nx.head;
    st.slot_bank <= nx.slot_bank;
    st.slot_block <= nx.slot_block;
    st.fetch <= nx.fetch;
  end

  // Outputs
  assign fill_valid = placement.filled;
  assign fill_lane = placement.last_lane;
  assign fill_block = st.tail_block;
  assign fill_data = placement.low;
  assign fill_short = short_fill;
  assign fill_slot = short_slot;

  always_comb begin
    detached.read_block = st.tail_block;
    if ((st.occ != '0) && st.slot_valid[st.first]) begin
      detached.read_block = st.slot_block[st.first];
    end else if ((st.occ != '0) || (st.uncached != '0)) begin
      detached.read_block = st.fetch;
    end
    detached.read_index = st.read_index;
    detached.last_block = st.tail_block;
    detached.last_fill = st.tail_fill;
    detached.frames = counts.frames;
    detached.cells = counts.cells;
    detached.bytes = counts.bytes;
  end
  assign tail_data = st.tail;

  assign head = st.head[0];
  assign head_valid = (st.head_n != '0);
  assign gen = st.gen;

  assign rd_want = (st.uncached != '0) && (st.occ < OCC_W'(HEAD_SLOTS));
  assign rd_promise = (st.occ == '0) ? '0 :
      PROMISE_W'(int'(st.occ) * BLOCK_DESCS) - PROMISE_W'(st.read_index);
  assign fetch_block = st.fetch;
  assign land_slot = st.land_ptr;

  assign free_valid = finished_q;
  assign free_block = st.slot_block[st.first-1'b1];

  assign counts = apply_step(st.counted, st.step);
  assign count_base = st.counted;
  assign count_step = st.step;

endmodule
