// Descriptor block RAM, write-back buffer and free blocks

module gt_qm_block_store
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic wb_rst_n,

    // Filled blocks of this clock, one per append source, each linked to its source's fresh block
    input  logic   [NUM_SOURCES-1:0]                   push_valid,
    input  logic   [NUM_SOURCES-1:0][     BLOCK_W-1:0] push_block,
    input  block_t [NUM_SOURCES-1:0]                   push_data,
    output logic   [NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] push_code,

    // Fresh blocks: one per source for a fill, the last for a detach
    input  logic [NUM_TAKES-1:0]              take_valid,
    output logic [NUM_TAKES-1:0][BLOCK_W-1:0] fresh_block,
    output logic [ WB_COUNT_W-1:0]            unsent,

    // Finished blocks returned to the free supply
    input  logic [   NUM_RETURNS-1:0]              return_valid,
    input  logic [   NUM_RETURNS-1:0][BLOCK_W-1:0] return_block,
    output logic [RETURN_COUNT_W-1:0]              return_count,

    // Block read, its block number given the clock after the grant
    input logic               rd_valid,
    input logic [BLOCK_W-1:0] rd_block,

    // Read result, three clocks after the block number
    output logic                      done_valid,
    output logic   [     BLOCK_W-1:0] done_block,
    output block_t                    done_data,
    output logic   [     BLOCK_W-1:0] done_link,
    output logic   [BLOCK_CODE_W-1:0] done_code,
    output logic                      done_bad,

    // Error injection into the block RAM or the write-back RAMs, and status
    input  logic             inject_block,
    input  logic             inject_writeback,
    input  logic             inject_double,
    output logic [BLOCK_W:0] blocks_used,
    output logic             overflow,
    output logic             ecc_single,
    output logic             ecc_double,
    output logic             free_overrun
);

  localparam logic [BLOCK_W:0] LAST_FRESH = (BLOCK_W + 1)'(NUM_BLOCKS);
  localparam logic [BLOCK_W:0] FIRST_FRESH = (BLOCK_W + 1)'(OWNED_BLOCKS);
  localparam int FIFO_COUNT_W = $clog2(NUM_BLOCKS + 1);
  localparam int COUNTER_FILLS = 4;
  localparam int FILL_CNT_W = $clog2(COUNTER_FILLS + 1);
  localparam int RANK_W = $clog2(NUM_SOURCES);

  // Write-back entries
  logic        [    WB_DEPTH-1:0]                   live_q;
  logic        [    WB_DEPTH-1:0]                   sent_q;
  logic        [    WB_DEPTH-1:0][     BLOCK_W-1:0] entry_block_q;
  logic        [    WB_DEPTH-1:0][    SOURCE_W-1:0] entry_source_q;
  logic        [    WB_DEPTH-1:0][  WB_INDEX_W-1:0] ring_q;
  logic        [  WB_INDEX_W-1:0]                   ring_head_q;
  logic        [  WB_INDEX_W-1:0]                   ring_tail_q;
  logic        [  WB_COUNT_W-1:0]                   ring_count_q;
  logic        [  WB_COUNT_W-1:0]                   unsent_q;
  logic        [ NUM_SOURCES-1:0][  WB_INDEX_W-1:0] push_entry;
  logic        [ NUM_SOURCES-1:0][  WB_INDEX_W-1:0] entry_next;
  logic        [ NUM_SOURCES-1:0][    WB_DEPTH-1:0] entry_hot;
  logic        [ NUM_SOURCES-1:0][      RANK_W-1:0] push_rank;
  logic        [ NUM_SOURCES-1:0]                   ranked_valid;
  logic        [ NUM_SOURCES-1:0][     BLOCK_W-1:0] ranked_block;
  logic        [ NUM_SOURCES-1:0][    SOURCE_W-1:0] ranked_source;
  logic        [   NUM_TAKES-1:0][     BLOCK_W-1:0] fresh_next;
  logic        [  WB_COUNT_W-1:0]                   push_count;
  logic        [    WB_DEPTH-1:0]                   push_mark;
  logic        [    WB_DEPTH-1:0][     BLOCK_W-1:0] push_mark_block;
  logic        [    WB_DEPTH-1:0][    SOURCE_W-1:0] push_mark_source;

  // Retire, write and read stages
  logic        [    WB_DEPTH-1:0]                   unsent_mark;
  logic        [    WB_DEPTH-1:0]                   hit_mark;
  logic                                             hit_any;
  logic        [    WB_DEPTH-1:0]                   retire_mark;
  logic                                             retire_any;
  logic        [  WB_INDEX_W-1:0]                   retire_entry;
  logic                                             write1_valid_q;
  logic        [  WB_INDEX_W-1:0]                   write1_entry_q;
  logic        [     BLOCK_W-1:0]                   write1_block_q;
  logic        [BLOCK_CODE_W-1:0]                   write1_code;
  // The sent word is passed on as its corrected code word
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [BLOCK_DATA_W-1:0]                   write1_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [BLOCK_CODE_W-1:0]                   write1_fixed;
  logic                                             write1_single;
  logic                                             write1_double;
  logic                                             wb_single_q;
  logic                                             wb_double_q;
  logic                                             write2_valid_q;
  logic        [  WB_INDEX_W-1:0]                   write2_entry_q;
  logic        [     BLOCK_W-1:0]                   write2_block_q;
  logic        [BLOCK_CODE_W-1:0]                   write2_code_q;
  logic        [BLOCK_CODE_W-1:0]                   write_flip;
  logic                                             inject_armed_q;
  logic                                             inject_double_q;
  logic        [SRC_REDIRECT0-1:0][FREE_COUNT_W-1:0] fresh_pick;

  logic                                             kill;
  logic        [  WB_INDEX_W-1:0]                   kill_entry;

  logic                                             read2_valid_q;
  logic        [     BLOCK_W-1:0]                   read2_block_q;
  logic                                             read2_decode_q;
  logic                                             read2_write_q;
  logic        [BLOCK_CODE_W-1:0]                   read2_decode_code_q;
  logic        [BLOCK_CODE_W-1:0]                   read2_write_code_q;
  logic        [BLOCK_CODE_W-1:0]                   ram_code;
  logic                                             read3_valid_q;
  logic        [     BLOCK_W-1:0]                   read3_block_q;
  logic                                             read3_wb_q;
  logic        [BLOCK_CODE_W-1:0]                   read3_code_q;
  // The corrected word carries the data bits, which are taken from it after the register
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [BLOCK_DATA_W-1:0]                   read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [BLOCK_CODE_W-1:0]                   read_fixed;
  logic                                             read_single;
  logic                                             read_double;
  logic                                             read4_valid_q;
  logic        [     BLOCK_W-1:0]                   read4_block_q;
  logic        [BLOCK_CODE_W-1:0]                   read4_code_q;
  logic        [BLOCK_DATA_W-1:0]                   read4_data;
  logic                                             read4_single_q;
  logic                                             read4_double_q;

  // Free supply
  logic        [  FREE_DEPTH-1:0][     BLOCK_W-1:0] free_buf_q;
  logic        [  FREE_PTR_W-1:0]                   free_head_q;
  logic        [  FREE_PTR_W-1:0]                   free_tail_q;
  logic        [FREE_COUNT_W-1:0]                   free_count_q;
  logic        [FREE_COUNT_W-1:0]                   take_count;
  logic        [  FILL_CNT_W-1:0]                   fill_count;
  logic        [       BLOCK_W:0]                   fresh_next_q;
  logic                                             from_counter;
  logic        [FREE_COUNT_W-1:0]                   free_space;
  logic        [ FREE_CODE_W-1:0]                   free_push_code;
  logic                                             free_pop_valid;
  logic                                             free_pop_ready;
  logic        [ FREE_CODE_W-1:0]                   free_pop_code;
  logic        [     BLOCK_W-1:0]                   free_pop_block;
  logic                                             free_single;
  logic                                             free_double;
  logic        [FIFO_COUNT_W-1:0]                   fifo_count;
  logic                                             fifo_push_ready;
  logic        [RETURN_DEPTH-1:0][     BLOCK_W-1:0] return_q;
  logic        [RETURN_PTR_W-1:0]                   return_head_q;
  logic        [RETURN_PTR_W-1:0]                   return_tail_q;
  logic        [RETURN_COUNT_W-1:0]                 return_count_q;
  logic        [RETURN_COUNT_W-1:0]                 return_adds;
  logic                                             return_out;
  logic        [     BLOCK_W-1:0]                   return_head_block;
  logic                                             lost_q;

  // Step a ring pointer by less than the ring's size
  function automatic logic [WB_INDEX_W-1:0] wb_add(input logic [WB_INDEX_W-1:0] ptr,
                                                   input logic [WB_INDEX_W-1:0] step);
    logic [WB_INDEX_W:0] sum;
    sum = (WB_INDEX_W + 1)'(ptr) + (WB_INDEX_W + 1)'(step);
    if (sum >= (WB_INDEX_W + 1)'(WB_DEPTH)) begin
      sum = sum - (WB_INDEX_W + 1)'(WB_DEPTH);
    end
    return WB_INDEX_W'(sum);
  endfunction

  function automatic logic [FREE_PTR_W-1:0] free_add(input logic [FREE_PTR_W-1:0] ptr,
                                                     input logic [FREE_PTR_W-1:0] step);
    logic [FREE_PTR_W:0] sum;
    sum = (FREE_PTR_W + 1)'(ptr) + (FREE_PTR_W + 1)'(step);
    if (sum >= (FREE_PTR_W + 1)'(FREE_DEPTH)) begin
      sum = sum - (FREE_PTR_W + 1)'(FREE_DEPTH);
    end
    return FREE_PTR_W'(sum);
  endfunction

  function automatic logic [RETURN_PTR_W-1:0] return_add(input logic [RETURN_PTR_W-1:0] ptr,
                                                         input logic [RETURN_PTR_W-1:0] step);
    logic [RETURN_PTR_W:0] sum;
    sum = (RETURN_PTR_W + 1)'(ptr) + (RETURN_PTR_W + 1)'(step);
    if (sum >= (RETURN_PTR_W + 1)'(RETURN_DEPTH)) begin
      sum = sum - (RETURN_PTR_W + 1)'(RETURN_DEPTH);
    end
    return RETURN_PTR_W'(sum);
  endfunction

  // Read the next entries and fresh blocks from the registered ring heads, then hand them out in
  // source order, so a fill only selects among a few
  always_comb begin
    for (int j = 0; j < NUM_SOURCES; j++) begin
      entry_next[j] = ring_q[wb_add(ring_head_q, WB_INDEX_W'(j))];
    end
    for (int j = 0; j < NUM_TAKES; j++) begin
      fresh_next[j] = free_buf_q[free_add(free_head_q, FREE_PTR_W'(j))];
    end
  end

  always_comb begin
    logic [WB_COUNT_W-1:0] count;
    logic [FREE_COUNT_W-1:0] taken;
    count = '0;
    taken = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      push_entry[s] = entry_next[count];
      push_rank[s]  = RANK_W'($countones(push_valid & ((NUM_SOURCES'(1) << s) - 1'b1)));
      if (push_valid[s]) begin
        count = count + 1'b1;
      end
    end
    push_count = count;
    for (int k = 0; k < NUM_TAKES; k++) begin
      fresh_block[k] = fresh_next[taken];
      if (k < SRC_REDIRECT0) begin
        fresh_pick[k] = taken;
      end
      if (take_valid[k]) begin
        taken = taken + 1'b1;
      end
    end
    take_count = taken;
  end

  // Encode each fill once, with its link
  gt_qm_fill_code u_fill_code (
      .clk(clk),
      .fresh_next(fresh_next),
      .fresh_pick(fresh_pick),
      .fresh_block(fresh_block[NUM_SOURCES-1:0]),
      .push_data(push_data),
      .push_code(push_code)
  );

  // Mark each fill's entry from the next entries decoded off the registered ring, so that the
  // late fill flags only select. The fills are first lined up by rank, the j-th fill taking the
  // j-th next entry, and ranks and entries are distinct, so every select is an OR
  always_comb begin
    for (int j = 0; j < NUM_SOURCES; j++) begin
      for (int e = 0; e < WB_DEPTH; e++) begin
        entry_hot[j][e] = (entry_next[j] == WB_INDEX_W'(e));
      end
    end
  end

  always_comb begin
    ranked_valid = '0;
    ranked_block = '0;
    ranked_source = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int j = 0; j <= s; j++) begin
        if (push_valid[s] && (push_rank[s] == RANK_W'(j))) begin
          ranked_valid[j] = 1'b1;
          ranked_block[j] = ranked_block[j] | push_block[s];
          ranked_source[j] = ranked_source[j] | SOURCE_W'(s);
        end
      end
    end
  end

  always_comb begin
    push_mark = '0;
    push_mark_block = '0;
    push_mark_source = '0;
    for (int j = 0; j < NUM_SOURCES; j++) begin
      for (int e = 0; e < WB_DEPTH; e++) begin
        if (ranked_valid[j] && entry_hot[j][e]) begin
          push_mark[e] = 1'b1;
          push_mark_block[e] = push_mark_block[e] | ranked_block[j];
          push_mark_source[e] = push_mark_source[e] | ranked_source[j];
        end
      end
    end
  end

  // Report a fill that found no entry or no fresh block, the clock after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= (push_count > ring_count_q) || (take_count > free_count_q);
    end
  end
  assign overflow = lost_q;

  // Keep each fill's code word until its entry is sent
  gt_qm_wb_ram u_wb_ram (
      .clk(clk),
      .rst_n(wb_rst_n),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .push_code(push_code),
      .inject_writeback(inject_writeback),
      .inject_double(inject_double),
      .rd_valid(retire_any),
      .rd_entry(retire_entry),
      .rd_source(entry_source_q[retire_entry]),
      .rd_code(write1_code)
  );

  // Match the entries against the registered read block, a clock after the RAM read. The block
  // number comes late from the queue select, so on its own clock it only meets the write stages
  assign unsent_mark = live_q & ~sent_q;
  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      hit_mark[e] = read2_valid_q && unsent_mark[e] && (entry_block_q[e] == read2_block_q);
    end
  end
  assign hit_any = |hit_mark;

  // Send the hit entry, or else the lowest unsent one. An unsent block number is held by one
  // entry only (the checker asserts it), so the hit needs no priority, and the send stays one-hot
  // from the compare to the entry flags
  assign retire_mark = hit_any ? hit_mark : (unsent_mark & (~unsent_mark + 1'b1));
  assign retire_any = |unsent_mark;
  always_comb begin
    retire_entry = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (retire_mark[e]) begin
        retire_entry = retire_entry | WB_INDEX_W'(e);
      end
    end
  end

  // Retire an unsent entry whose block was freed and may be reused. A freed block in the write
  // stages is written before its number can come back from the free FIFO, so those writes stay
  assign return_head_block = return_q[return_head_q];
  always_comb begin
    kill = 1'b0;
    kill_entry = '0;
    for (int e = WB_DEPTH - 1; e >= 0; e--) begin
      if (return_out && live_q[e] && !sent_q[e] && (entry_block_q[e] == return_head_block) &&
          !retire_mark[e]) begin
        kill = 1'b1;
        kill_entry = WB_INDEX_W'(e);
      end
    end
  end

  for (genvar e = 0; e < WB_DEPTH; e++) begin : g_entry
    logic send;
    logic done;
    assign send = retire_mark[e];
    assign done = (write2_valid_q && (write2_entry_q == WB_INDEX_W'(e))) ||
        (kill && (kill_entry == WB_INDEX_W'(e)));

    always_ff @(posedge clk) begin
      if (!wb_rst_n) begin
        live_q[e] <= 1'b0;
        sent_q[e] <= 1'b0;
      end else if (push_mark[e]) begin
        live_q[e] <= 1'b1;
        sent_q[e] <= 1'b0;
      end else if (done) begin
        live_q[e] <= 1'b0;
      end else if (send) begin
        sent_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_mark[e]) begin
        entry_block_q[e]  <= push_mark_block[e];
        entry_source_q[e] <= push_mark_source[e];
      end
    end
  end

  // Keep the free entry numbers in a ring, returned when written or retired unwritten
  always_ff @(posedge clk) begin
    logic [WB_INDEX_W-1:0] tail;
    logic [1:0] back;
    if (!rst_n) begin
      for (int e = 0; e < WB_DEPTH; e++) begin
        ring_q[e] <= WB_INDEX_W'(e);
      end
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      ring_count_q <= WB_COUNT_W'(WB_DEPTH);
      unsent_q     <= '0;
    end else begin
      tail = ring_tail_q;
      back = '0;
      if (write2_valid_q) begin
        ring_q[tail] <= write2_entry_q;
        tail = wb_add(tail, WB_INDEX_W'(1));
        back = back + 1'b1;
      end
      if (kill) begin
        ring_q[tail] <= kill_entry;
        tail = wb_add(tail, WB_INDEX_W'(1));
        back = back + 1'b1;
      end
      ring_tail_q  <= tail;
      ring_head_q  <= wb_add(ring_head_q, push_count);
      ring_count_q <= ring_count_q + WB_COUNT_W'(back) - push_count;
      unsent_q     <= unsent_q + push_count - WB_COUNT_W'(retire_any) - WB_COUNT_W'(kill);
    end
  end
  assign unsent = unsent_q;

  // Write the sent block: its RAM word comes out a clock later and is decoded, then written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write1_valid_q <= 1'b0;
      write2_valid_q <= 1'b0;
    end else begin
      write1_valid_q <= retire_any;
      write2_valid_q <= write1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    write1_entry_q <= retire_entry;
    write1_block_q <= entry_block_q[retire_entry];
  end
  gt_qm_block_dec u_write_dec (
      .code(write1_code),
      .data(write1_data),
      .code_fixed(write1_fixed),
      .error_single(write1_single),
      .error_double(write1_double)
  );

  always_ff @(posedge clk) begin
    write2_entry_q <= write1_entry_q;
    write2_block_q <= write1_block_q;
    write2_code_q  <= write1_fixed;
  end

  // Report the sent entry's errors a clock after its decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_single_q <= 1'b0;
      wb_double_q <= 1'b0;
    end else begin
      wb_single_q <= write1_valid_q && write1_single;
      wb_double_q <= write1_valid_q && write1_double;
    end
  end

  // Flip one or two bits of the next write when armed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_block) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (write2_valid_q) begin
      inject_armed_q <= 1'b0;
    end
  end

  always_comb begin
    write_flip = '0;
    if (inject_armed_q) begin
      write_flip[0] = 1'b1;
      write_flip[1] = inject_double_q;
    end
  end

  gt_ram_1r1w #(
      .DEPTH(NUM_BLOCKS),
      .WIDTH(BLOCK_CODE_W)
  ) u_block_ram (
      .clk(clk),
      .wr_en(write2_valid_q && rst_n),
      .wr_addr(write2_block_q),
      .wr_data(write2_code_q ^ write_flip),
      .rd_en(rd_valid && rst_n),
      .rd_addr(rd_block),
      .rd_data(ram_code)
  );

  // Track the read: RAM, a block in one of the two write stages, or a hit entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read2_valid_q <= 1'b0;
      read3_valid_q <= 1'b0;
      read4_valid_q <= 1'b0;
    end else begin
      read2_valid_q <= rd_valid;
      read3_valid_q <= read2_valid_q;
      read4_valid_q <= read3_valid_q;
    end
  end

  // Forward the corrected word of the decode stage, or the word of the write stage
  always_ff @(posedge clk) begin
    read2_block_q <= rd_block;
    read2_decode_q <= write1_valid_q && (write1_block_q == rd_block);
    read2_write_q <= write2_valid_q && (write2_block_q == rd_block);
    read2_decode_code_q <= write1_fixed;
    read2_write_code_q <= write2_code_q;
  end

  // Register the RAM word before decoding it, the macro rows' output mux takes the rest of the clock
  always_ff @(posedge clk) begin
    logic write1_hit;
    write1_hit = write1_valid_q && (write1_block_q == read2_block_q);
    read3_block_q <= read2_block_q;
    read3_wb_q <= hit_any;
    if (write1_hit) begin
      read3_code_q <= write1_fixed;
    end else if (read2_decode_q) begin
      read3_code_q <= read2_decode_code_q;
    end else if (read2_write_q) begin
      read3_code_q <= read2_write_code_q;
    end else begin
      read3_code_q <= ram_code;
    end
  end

  gt_qm_block_dec u_read_dec (
      .code(read3_code_q),
      .data(read_data),
      .code_fixed(read_fixed),
      .error_single(read_single),
      .error_double(read_double)
  );

  // Keep the corrected code word, a hit entry's one already decoded and reported when it was sent
  always_ff @(posedge clk) begin
    read4_block_q  <= read3_block_q;
    read4_code_q   <= read3_wb_q ? write1_fixed : read_fixed;
    read4_single_q <= !read3_wb_q && read_single;
    read4_double_q <= !read3_wb_q && read_double;
  end

  // Take the data bits out of the corrected code word
  for (genvar c = 0; c < BLOCK_CHUNKS; c++) begin : g_unpack
    localparam int DATA_LO = c * ECC_DATA_W;
    localparam int CODE_LO = c * CHUNK_CODE_W;
    localparam int WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CHUNK_W : ECC_DATA_W;
    assign read4_data[DATA_LO+:WIDTH] = read4_code_q[CODE_LO+:WIDTH];
  end

  assign done_valid = read4_valid_q;
  assign done_block = read4_block_q;
  assign done_data  = read4_data[BLOCK_DESC_W-1:0];
  assign done_link  = read4_data[BLOCK_DATA_W-1-:BLOCK_W];
  assign done_code  = read4_code_q;
  assign done_bad   = read4_double_q;

  // Take freed blocks into the return queue, and pass one a clock on to the free FIFO
  always_comb begin
    return_adds = '0;
    for (int r = 0; r < NUM_RETURNS; r++) begin
      if (return_valid[r]) begin
        return_adds = return_adds + 1'b1;
      end
    end
  end
  assign return_out = (return_count_q != '0) && fifo_push_ready;

  always_ff @(posedge clk) begin
    logic [RETURN_PTR_W-1:0] tail;
    if (!rst_n) begin
      return_head_q  <= '0;
      return_tail_q  <= '0;
      return_count_q <= '0;
    end else begin
      tail = return_tail_q;
      for (int r = 0; r < NUM_RETURNS; r++) begin
        if (return_valid[r]) begin
          return_q[tail] <= return_block[r];
          tail = return_add(tail, RETURN_PTR_W'(1));
        end
      end
      return_tail_q  <= tail;
      return_head_q  <= return_out ? return_add(return_head_q, RETURN_PTR_W'(1)) : return_head_q;
      return_count_q <= return_count_q + return_adds - RETURN_COUNT_W'(return_out);
    end
  end
  assign return_count = return_count_q;

  gt_secded_enc #(
      .DATA_W(BLOCK_W)
  ) u_free_enc (
      .data(return_head_block),
      .code(free_push_code)
  );

  gt_fifo #(
      .WIDTH(FREE_CODE_W),
      .DEPTH(NUM_BLOCKS)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(return_count_q != '0),
      .push_ready(fifo_push_ready),
      .push_data(free_push_code),
      .pop_valid(free_pop_valid),
      .pop_ready(free_pop_ready),
      .pop_data(free_pop_code),
      .count(fifo_count)
  );

  gt_secded_dec #(
      .DATA_W(BLOCK_W)
  ) u_free_dec (
      .code(free_pop_code),
      .data(free_pop_block),
      .error_single(free_single),
      .error_double(free_double)
  );

  // Fill the free buffer from never-used blocks first, then from the free FIFO
  assign from_counter = (fresh_next_q < LAST_FRESH);
  assign free_space = FREE_COUNT_W'(FREE_DEPTH) - free_count_q;

  always_comb begin
    fill_count = '0;
    for (int k = 0; k < COUNTER_FILLS; k++) begin
      if (from_counter && (fresh_next_q + (BLOCK_W + 1)'(k) < LAST_FRESH) &&
          (FREE_COUNT_W'(k) < free_space)) begin
        fill_count = fill_count + 1'b1;
      end
    end
    if (!from_counter && free_pop_valid && (free_space != '0)) begin
      fill_count = FILL_CNT_W'(1);
    end
  end
  assign free_pop_ready = !from_counter && (free_space != '0);

  always_ff @(posedge clk) begin
    logic [FREE_PTR_W-1:0] tail;
    if (!rst_n) begin
      fresh_next_q <= FIRST_FRESH;
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= '0;
    end else begin
      tail = free_tail_q;
      for (int k = 0; k < COUNTER_FILLS; k++) begin
        if (FILL_CNT_W'(k) < fill_count) begin
          free_buf_q[tail] <= from_counter ? BLOCK_W'(fresh_next_q + (BLOCK_W + 1)'(k)) :
              free_pop_block;
          tail = free_add(tail, FREE_PTR_W'(1));
        end
      end
      if (from_counter) begin
        fresh_next_q <= fresh_next_q + (BLOCK_W + 1)'(fill_count);
      end
      free_tail_q  <= tail;
      free_head_q  <= free_add(free_head_q, take_count);
      free_count_q <= free_count_q + FREE_COUNT_W'(fill_count) - take_count;
    end
  end

  // Report errors and use
  assign ecc_single = (read4_valid_q && read4_single_q) || wb_single_q ||
      (free_pop_valid && free_pop_ready && free_single);
  assign ecc_double = (read4_valid_q && read4_double_q) || wb_double_q ||
      (free_pop_valid && free_pop_ready && free_double);
  // Report an overrun a clock late, its sum would otherwise reach the port from a dequeue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_overrun <= 1'b0;
    end else begin
      free_overrun <= ((RETURN_COUNT_W + 1)'(return_count_q) + (RETURN_COUNT_W + 1)'(return_adds)) >
          (RETURN_COUNT_W + 1)'(RETURN_DEPTH);
    end
  end

  // Register the use count, its three-way difference would otherwise reach the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_used <= FIRST_FRESH;
    end else begin
      blocks_used <= fresh_next_q - (BLOCK_W + 1)'(fifo_count) - (BLOCK_W + 1)'(free_count_q);
    end
  end

endmodule
