// Descriptor block RAM, write-back buffer and free blocks

module gt_qm_block_store
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Taken blocks, packed from take 0, each linked to the free block of its take
    input  logic   [ NUM_TAKES-1:0]              take_valid,
    input  logic   [ NUM_TAKES-1:0][BLOCK_W-1:0] take_addr,
    input  block_t [ NUM_TAKES-1:0]              take_block,
    output logic   [ NUM_TAKES-1:0][BLOCK_W-1:0] fresh_block,
    output logic   [    TAKE_W-1:0]              take_room,
    output logic   [WB_COUNT_W-1:0]              wb_count,

    // Block read, granted on this clock
    input logic               rd_valid,
    input logic [ LIST_W-1:0] rd_list,
    input logic [BLOCK_W-1:0] rd_addr,

    // Read result, four clocks after the grant
    output logic                 done_valid,
    output logic   [ LIST_W-1:0] done_list,
    output block_t               done_block,
    output logic   [BLOCK_W-1:0] done_next,
    output logic                 done_bad,

    // Error injection and status
    input  logic             inject_valid,
    input  logic             inject_double,
    output logic [BLOCK_W:0] blocks_used,
    output logic             ecc_single,
    output logic             ecc_double,
    output logic             free_overrun
);

  localparam logic [BLOCK_W:0] LAST_FRESH = (BLOCK_W + 1)'(NUM_BLOCKS);
  localparam logic [BLOCK_W:0] FIRST_FRESH = (BLOCK_W + 1)'(OWNED_BLOCKS);
  localparam int FIFO_COUNT_W = $clog2(NUM_BLOCKS + 1);
  localparam int COUNTER_FILLS = 4;

  // Write-back buffer
  logic [     WB_DEPTH-1:0]                   wb_valid_q;
  logic [     WB_DEPTH-1:0][     BLOCK_W-1:0] wb_addr_q;
  logic [     WB_DEPTH-1:0][BLOCK_DATA_W-1:0] wb_data_q;
  logic [     WB_PTR_W-1:0]                   wb_push_ptr_q;
  logic [     WB_PTR_W-1:0]                   wb_pop_ptr_q;
  logic [   WB_COUNT_W-1:0]                   wb_count_q;
  logic [   WB_COUNT_W-1:0]                   wb_pending_q;
  logic [    NUM_TAKES-1:0][    WB_PTR_W-1:0] push_index;
  logic [       TAKE_W-1:0]                   push_count;
  logic                                       pop_fire;
  logic [     WB_DEPTH-1:0]                   retire;
  logic [      BLOCK_W-1:0]                   pop_addr;
  logic [ BLOCK_DATA_W-1:0]                   pop_data;

  // Write stages
  logic                                       write1_valid_q;
  logic [      BLOCK_W-1:0]                   write1_addr_q;
  logic [ BLOCK_DATA_W-1:0]                   write1_data_q;
  logic [     WB_PTR_W-1:0]                   write1_index_q;
  logic [ BLOCK_CODE_W-1:0]                   write_code;
  logic                                       write2_valid_q;
  logic [      BLOCK_W-1:0]                   write2_addr_q;
  logic [ BLOCK_CODE_W-1:0]                   write2_code_q;
  logic [     WB_PTR_W-1:0]                   write2_index_q;
  logic [ BLOCK_CODE_W-1:0]                   write_flip;
  logic                                       inject_armed_q;
  logic                                       inject_double_q;

  // Read stages
  logic                                       read1_valid_q;
  logic [       LIST_W-1:0]                   read1_list_q;
  logic [      BLOCK_W-1:0]                   read1_addr_q;
  logic                                       read2_valid_q;
  logic [       LIST_W-1:0]                   read2_list_q;
  logic [      BLOCK_W-1:0]                   read2_addr_q;
  logic                                       bypass_hit;
  logic [ BLOCK_DATA_W-1:0]                   bypass_data;
  logic                                       bypass_hit_q;
  logic [ BLOCK_DATA_W-1:0]                   bypass_data_q;
  logic [ BLOCK_CODE_W-1:0]                   read_code;
  logic [ BLOCK_DATA_W-1:0]                   read_data;
  logic                                       read_single;
  logic                                       read_double;
  logic [ BLOCK_CHUNKS-1:0]                   chunk_single;
  logic [ BLOCK_CHUNKS-1:0]                   chunk_double;
  logic                                       read3_valid_q;
  logic [       LIST_W-1:0]                   read3_list_q;
  logic [      BLOCK_W-1:0]                   read3_addr_q;
  logic [ BLOCK_CODE_W-1:0]                   read3_code_q;
  logic                                       read3_hit_q;
  logic [ BLOCK_DATA_W-1:0]                   read3_bypass_q;
  logic                                       read4_valid_q;
  logic [       LIST_W-1:0]                   read4_list_q;
  logic [      BLOCK_W-1:0]                   read4_addr_q;
  logic [ BLOCK_DATA_W-1:0]                   read4_data_q;
  logic                                       read4_single_q;
  logic                                       read4_double_q;

  // Free supply
  logic [     WB_DEPTH-1:0][     BLOCK_W-1:0] free_buf_q;
  logic [     WB_PTR_W-1:0]                   free_head_q;
  logic [     WB_PTR_W-1:0]                   free_tail_q;
  logic [   WB_COUNT_W-1:0]                   free_count_q;
  logic [   WB_COUNT_W-1:0]                   free_space;
  logic [       TAKE_W-1:0]                   fill_count;
  logic [COUNTER_FILLS-1:0][     BLOCK_W-1:0] fill_block;
  logic [        BLOCK_W:0]                   fresh_next_q;
  logic                                       from_counter;
  logic [  FREE_CODE_W-1:0]                   free_push_code;
  logic                                       free_pop_valid;
  logic                                       free_pop_ready;
  logic [  FREE_CODE_W-1:0]                   free_pop_code;
  logic [      BLOCK_W-1:0]                   free_pop_block;
  logic                                       free_single;
  logic                                       free_double;
  logic [ FIFO_COUNT_W-1:0]                   free_count;
  logic                                       free_push_ready;

  // Step a ring pointer of the write-back buffer or the free buffer
  function automatic logic [WB_PTR_W-1:0] ring_add(input logic [WB_PTR_W-1:0] ptr, input int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= WB_DEPTH) begin
      sum = sum - WB_DEPTH;
    end
    return WB_PTR_W'(sum);
  endfunction

  // Grant takes up to the room in both buffers
  always_comb begin
    logic [WB_COUNT_W-1:0] limit;
    limit = WB_COUNT_W'(WB_DEPTH) - wb_count_q;
    if (free_count_q < limit) begin
      limit = free_count_q;
    end
    take_room = (limit > WB_COUNT_W'(NUM_TAKES)) ? TAKE_W'(NUM_TAKES) : TAKE_W'(limit);
  end
  assign wb_count = wb_pending_q;

  // Place taken blocks at the push pointer, in take order
  always_comb begin
    push_count = '0;
    for (int k = 0; k < NUM_TAKES; k++) begin
      push_index[k]  = ring_add(wb_push_ptr_q, k);
      fresh_block[k] = '0;
      for (int e = 0; e < WB_DEPTH; e++) begin
        if (ring_add(free_head_q, k) == WB_PTR_W'(e)) begin
          fresh_block[k] = free_buf_q[e];
        end
      end
      if (take_valid[k]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < WB_DEPTH; e++) begin : g_wb_entry
    logic                    push;
    logic [     BLOCK_W-1:0] addr;
    logic [BLOCK_DATA_W-1:0] data;

    always_comb begin
      push = 1'b0;
      addr = take_addr[0];
      data = {fresh_block[0], take_block[0]};
      for (int k = 0; k < NUM_TAKES; k++) begin
        if (take_valid[k] && (push_index[k] == WB_PTR_W'(e))) begin
          push = 1'b1;
          addr = take_addr[k];
          data = {fresh_block[k], take_block[k]};
        end
      end
    end

    assign retire[e] = write2_valid_q && (write2_index_q == WB_PTR_W'(e));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wb_valid_q[e] <= 1'b0;
      end else if (push) begin
        wb_valid_q[e] <= 1'b1;
      end else if (retire[e]) begin
        wb_valid_q[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        wb_addr_q[e] <= addr;
        wb_data_q[e] <= data;
      end
    end
  end

  // Send the oldest block towards the RAM, it stays visible to reads until written
  assign pop_fire = (wb_pending_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_push_ptr_q <= '0;
      wb_pop_ptr_q  <= '0;
      wb_count_q    <= '0;
      wb_pending_q  <= '0;
    end else begin
      wb_push_ptr_q <= ring_add(wb_push_ptr_q, int'(push_count));
      if (pop_fire) begin
        wb_pop_ptr_q <= ring_add(wb_pop_ptr_q, 1);
      end
      wb_count_q   <= wb_count_q + WB_COUNT_W'(push_count) - WB_COUNT_W'(write2_valid_q);
      wb_pending_q <= wb_pending_q + WB_COUNT_W'(push_count) - WB_COUNT_W'(pop_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write1_valid_q <= 1'b0;
      write2_valid_q <= 1'b0;
    end else begin
      write1_valid_q <= pop_fire;
      write2_valid_q <= write1_valid_q;
    end
  end

  // Select the oldest entry by comparison, so no index passes the end of the buffer
  always_comb begin
    pop_addr = '0;
    pop_data = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (wb_pop_ptr_q == WB_PTR_W'(e)) begin
        pop_addr = wb_addr_q[e];
        pop_data = wb_data_q[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    write1_addr_q  <= pop_addr;
    write1_data_q  <= pop_data;
    write1_index_q <= wb_pop_ptr_q;
  end

  // Encode each word of the block
  for (genvar c = 0; c < BLOCK_CHUNKS; c++) begin : g_enc
    localparam int DATA_LO = c * ECC_DATA_W;
    localparam int CODE_LO = c * CHUNK_CODE_W;
    localparam int WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CHUNK_W : ECC_DATA_W;
    localparam int CODE_WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CODE_W : CHUNK_CODE_W;
    gt_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .data(write1_data_q[DATA_LO+:WIDTH]),
        .code(write_code[CODE_LO+:CODE_WIDTH])
    );
  end

  // Register the coded block once more, it fans out to every row of macros
  always_ff @(posedge clk) begin
    write2_addr_q  <= write1_addr_q;
    write2_code_q  <= write_code;
    write2_index_q <= write1_index_q;
  end

  // Flip one or two bits of the next write when armed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_valid) begin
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
      .wr_addr(write2_addr_q),
      .wr_data(write2_code_q ^ write_flip),
      .rd_en(read1_valid_q && rst_n),
      .rd_addr(read1_addr_q),
      .rd_data(read_code)
  );

  // Track reads through the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
      read3_valid_q <= 1'b0;
      read4_valid_q <= 1'b0;
    end else begin
      read1_valid_q <= rd_valid;
      read2_valid_q <= read1_valid_q;
      read3_valid_q <= read2_valid_q;
      read4_valid_q <= read3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    read1_list_q <= rd_list;
    read1_addr_q <= rd_addr;
    read2_list_q <= read1_list_q;
    read2_addr_q <= read1_addr_q;
  end

  // Take a block that is not written yet from the write-back buffer, on the clock the RAM is read
  always_comb begin
    bypass_hit  = 1'b0;
    bypass_data = '0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (wb_valid_q[e] && (wb_addr_q[e] == read1_addr_q)) begin
        bypass_hit  = 1'b1;
        bypass_data = bypass_data | wb_data_q[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    bypass_hit_q  <= bypass_hit;
    bypass_data_q <= bypass_data;
  end

  // Register the RAM word before decoding it, the macro rows' output mux takes the rest of the clock
  always_ff @(posedge clk) begin
    read3_list_q   <= read2_list_q;
    read3_addr_q   <= read2_addr_q;
    read3_code_q   <= read_code;
    read3_hit_q    <= bypass_hit_q;
    read3_bypass_q <= bypass_data_q;
  end

  // Decode each word of the block
  for (genvar c = 0; c < BLOCK_CHUNKS; c++) begin : g_dec
    localparam int DATA_LO = c * ECC_DATA_W;
    localparam int CODE_LO = c * CHUNK_CODE_W;
    localparam int WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CHUNK_W : ECC_DATA_W;
    localparam int CODE_WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CODE_W : CHUNK_CODE_W;
    gt_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .code(read3_code_q[CODE_LO+:CODE_WIDTH]),
        .data(read_data[DATA_LO+:WIDTH]),
        .error_single(chunk_single[c]),
        .error_double(chunk_double[c])
    );
  end
  assign read_single = |chunk_single;
  assign read_double = |chunk_double;

  always_ff @(posedge clk) begin
    read4_list_q   <= read3_list_q;
    read4_addr_q   <= read3_addr_q;
    read4_data_q   <= read3_hit_q ? read3_bypass_q : read_data;
    read4_single_q <= !read3_hit_q && read_single;
    read4_double_q <= !read3_hit_q && read_double;
  end

  assign done_valid = read4_valid_q;
  assign done_list = read4_list_q;
  assign done_block = read4_data_q[BLOCK_DESCS*DESC_W-1:0];
  assign done_next = read4_data_q[BLOCK_DATA_W-1-:BLOCK_W];
  assign done_bad = read4_double_q;

  // Fill the free buffer from never-used blocks first, then from the free FIFO
  assign from_counter = (fresh_next_q < LAST_FRESH);
  assign free_space = WB_COUNT_W'(WB_DEPTH) - free_count_q;

  always_comb begin
    fill_count = '0;
    for (int k = 0; k < COUNTER_FILLS; k++) begin
      fill_block[k] = BLOCK_W'(fresh_next_q + (BLOCK_W + 1)'(k));
      if (from_counter && (fresh_next_q + (BLOCK_W + 1)'(k) < LAST_FRESH) &&
          (WB_COUNT_W'(k) < free_space)) begin
        fill_count = fill_count + 1'b1;
      end
    end
    if (!from_counter && free_pop_valid && (free_space != '0)) begin
      fill_count = TAKE_W'(1);
    end
  end
  assign free_pop_ready = !from_counter && (free_space != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next_q <= FIRST_FRESH;
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= '0;
    end else begin
      if (from_counter) begin
        fresh_next_q <= fresh_next_q + (BLOCK_W + 1)'(fill_count);
      end
      free_head_q  <= ring_add(free_head_q, int'(push_count));
      free_tail_q  <= ring_add(free_tail_q, int'(fill_count));
      free_count_q <= free_count_q + WB_COUNT_W'(fill_count) - WB_COUNT_W'(push_count);
    end
  end

  for (genvar e = 0; e < WB_DEPTH; e++) begin : g_free_entry
    always_ff @(posedge clk) begin
      for (int k = 0; k < COUNTER_FILLS; k++) begin
        if ((TAKE_W'(k) < fill_count) && (ring_add(free_tail_q, k) == WB_PTR_W'(e))) begin
          free_buf_q[e] <= from_counter ? fill_block[k] : free_pop_block;
        end
      end
    end
  end

  // Return every prefetched block to the free FIFO, nothing moves in reset from a random start
  gt_secded_enc #(
      .DATA_W(BLOCK_W)
  ) u_free_enc (
      .data(read4_addr_q),
      .code(free_push_code)
  );

  gt_fifo #(
      .WIDTH(FREE_CODE_W),
      .DEPTH(NUM_BLOCKS)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read4_valid_q && rst_n),
      .push_ready(free_push_ready),
      .push_data(free_push_code),
      .pop_valid(free_pop_valid),
      .pop_ready(free_pop_ready),
      .pop_data(free_pop_code),
      .count(free_count)
  );

  gt_secded_dec #(
      .DATA_W(BLOCK_W)
  ) u_free_dec (
      .code(free_pop_code),
      .data(free_pop_block),
      .error_single(free_single),
      .error_double(free_double)
  );

  // Report errors and use
  assign ecc_single = (read4_valid_q && read4_single_q) ||
      (free_pop_valid && free_pop_ready && free_single);
  assign ecc_double = (read4_valid_q && read4_double_q) ||
      (free_pop_valid && free_pop_ready && free_double);
  assign free_overrun = read4_valid_q && !free_push_ready;
  // Register the use count, its three-way difference would otherwise reach the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_used <= FIRST_FRESH;
    end else begin
      blocks_used <= fresh_next_q - (BLOCK_W + 1)'(free_count) - (BLOCK_W + 1)'(free_count_q);
    end
  end

endmodule
