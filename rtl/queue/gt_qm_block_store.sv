// Descriptor block RAM and free blocks

module gt_qm_block_store
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free block supply
    output logic               fresh_valid,
    output logic [BLOCK_W-1:0] fresh_block,
    input  logic               fresh_take,

    // Block write, the link is the block taken on the same clock
    input logic                 wr_valid,
    input logic   [BLOCK_W-1:0] wr_addr,
    input block_t               wr_block,

    // Block read, granted on this clock
    input logic               rd_valid,
    input logic [ LIST_W-1:0] rd_list,
    input logic [BLOCK_W-1:0] rd_addr,

    // Read result, three clocks after the grant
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

  // Write stage
  logic                    write_valid_q;
  logic [     BLOCK_W-1:0] write_addr_q;
  logic [BLOCK_DATA_W-1:0] write_data_q;
  logic [BLOCK_CODE_W-1:0] write_code;
  logic [BLOCK_CODE_W-1:0] write_flip;
  logic                    inject_armed_q;
  logic                    inject_double_q;

  // Read stages
  logic                    read1_valid_q;
  logic [      LIST_W-1:0] read1_list_q;
  logic [     BLOCK_W-1:0] read1_addr_q;
  logic                    read2_valid_q;
  logic [      LIST_W-1:0] read2_list_q;
  logic [     BLOCK_W-1:0] read2_addr_q;
  logic [BLOCK_CODE_W-1:0] read_code;
  logic [BLOCK_DATA_W-1:0] read_data;
  logic                    read_single;
  logic                    read_double;
  logic [BLOCK_CHUNKS-1:0] chunk_single;
  logic [BLOCK_CHUNKS-1:0] chunk_double;
  logic                    read3_valid_q;
  logic [      LIST_W-1:0] read3_list_q;
  logic [     BLOCK_W-1:0] read3_addr_q;
  logic [BLOCK_DATA_W-1:0] read3_data_q;
  logic                    read3_single_q;
  logic                    read3_double_q;

  // Free supply
  logic [       BLOCK_W:0] fresh_next_q;
  logic                    from_counter;
  logic [ FREE_CODE_W-1:0] free_push_code;
  logic                    free_pop_valid;
  logic [ FREE_CODE_W-1:0] free_pop_code;
  logic [     BLOCK_W-1:0] free_pop_block;
  logic                    free_single;
  logic                    free_double;
  logic [FIFO_COUNT_W-1:0] free_count;
  logic                    free_push_ready;

  // Capture a block to write on the next clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      write_addr_q <= wr_addr;
      write_data_q <= {fresh_block, wr_block};
    end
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
        .data(write_data_q[DATA_LO+:WIDTH]),
        .code(write_code[CODE_LO+:CODE_WIDTH])
    );
  end

  // Flip one or two bits of the next write when armed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_valid) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (write_valid_q) begin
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
      .wr_en(write_valid_q && rst_n),
      .wr_addr(write_addr_q),
      .wr_data(write_code ^ write_flip),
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
    end else begin
      read1_valid_q <= rd_valid;
      read2_valid_q <= read1_valid_q;
      read3_valid_q <= read2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    read1_list_q <= rd_list;
    read1_addr_q <= rd_addr;
    read2_list_q <= read1_list_q;
    read2_addr_q <= read1_addr_q;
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
        .code(read_code[CODE_LO+:CODE_WIDTH]),
        .data(read_data[DATA_LO+:WIDTH]),
        .error_single(chunk_single[c]),
        .error_double(chunk_double[c])
    );
  end
  assign read_single = |chunk_single;
  assign read_double = |chunk_double;

  always_ff @(posedge clk) begin
    read3_list_q   <= read2_list_q;
    read3_addr_q   <= read2_addr_q;
    read3_data_q   <= read_data;
    read3_single_q <= read_single;
    read3_double_q <= read_double;
  end

  assign done_valid = read3_valid_q;
  assign done_list = read3_list_q;
  assign done_block = read3_data_q[BLOCK_DESCS*DESC_W-1:0];
  assign done_next = read3_data_q[BLOCK_DATA_W-1-:BLOCK_W];
  assign done_bad = read3_double_q;

  // Hand out never-used blocks first, then freed ones
  assign from_counter = (fresh_next_q < LAST_FRESH);
  assign fresh_valid = from_counter || free_pop_valid;
  assign fresh_block = from_counter ? BLOCK_W'(fresh_next_q) : free_pop_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next_q <= FIRST_FRESH;
    end else if (fresh_take && from_counter) begin
      fresh_next_q <= fresh_next_q + 1'b1;
    end
  end

  // Return every prefetched block to the free FIFO, nothing moves in reset from a random start
  gt_secded_enc #(
      .DATA_W(BLOCK_W)
  ) u_free_enc (
      .data(read3_addr_q),
      .code(free_push_code)
  );

  gt_fifo #(
      .WIDTH(FREE_CODE_W),
      .DEPTH(NUM_BLOCKS)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read3_valid_q && rst_n),
      .push_ready(free_push_ready),
      .push_data(free_push_code),
      .pop_valid(free_pop_valid),
      .pop_ready(fresh_take && !from_counter),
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
  assign ecc_single = (read3_valid_q && read3_single_q) ||
      (fresh_take && !from_counter && free_single);
  assign ecc_double = (read3_valid_q && read3_double_q) ||
      (fresh_take && !from_counter && free_double);
  assign free_overrun = read3_valid_q && !free_push_ready;
  assign blocks_used = fresh_next_q - (BLOCK_W + 1)'(free_count);

endmodule
