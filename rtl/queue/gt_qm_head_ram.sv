// Head RAM of one port: cached blocks of its visible queues

module gt_qm_head_ram
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fills of the port's queues, short ones go into the cache
    input logic [QUEUES_PER_PORT-1:0]               fill_valid,
    input logic [QUEUES_PER_PORT-1:0]               fill_short,
    input logic [QUEUES_PER_PORT-1:0][SOURCE_W-1:0] fill_source,
    input logic [QUEUES_PER_PORT-1:0][  SLOT_W-1:0] fill_slot,

    // Code words of the sources that write the banks, one bank each
    input logic [HEAD_BANKS-1:0][BLOCK_CODE_W-1:0] push_code,

    // Block reads landing in the port's queues
    input logic [QUEUES_PER_PORT-1:0]             land_valid,
    input logic [QUEUES_PER_PORT-1:0][SLOT_W-1:0] land_slot,
    input logic [          GEN_W-1:0]             land_gen,
    input logic [   BLOCK_CODE_W-1:0]             land_code,

    // Dequeue of the port and the read requests of its queues
    input logic                                    deq_valid,
    input logic [         QIDX_W-1:0]              deq_queue,
    input logic [QUEUES_PER_PORT-1:0]              hr_req,
    input logic [QUEUES_PER_PORT-1:0][ SLOT_W-1:0] hr_slot,
    input logic [QUEUES_PER_PORT-1:0][INDEX_W-1:0] hr_index,
    input logic [QUEUES_PER_PORT-1:0][ BANK_W-1:0] hr_bank,
    input logic [QUEUES_PER_PORT-1:0][  GEN_W-1:0] gen,

    // Read result a clock after the read, corrected, with the read's tags
    output block_t               rd_data,
    output logic                 tag_valid,
    output logic   [ QIDX_W-1:0] tag_queue,
    output logic   [ SLOT_W-1:0] tag_slot,
    output logic   [INDEX_W-1:0] tag_index,
    output logic   [  GEN_W-1:0] tag_gen,

    // Error injection into the lowest bank written on this clock
    output logic wr_any,
    input  logic inject_take,
    input  logic inject_double,

    // Errors found by a read, a clock after the word comes out
    output logic ecc_single,
    output logic ecc_double
);

  logic [     HEAD_BANKS-1:0]                   wr_valid;
  logic [     HEAD_BANKS-1:0][ HEAD_ADDR_W-1:0] wr_addr;
  logic [     HEAD_BANKS-1:0][BLOCK_CODE_W-1:0] wr_data;
  logic [     HEAD_BANKS-1:0][BLOCK_CODE_W-1:0] wr_flip;
  logic                                         rd_valid;
  logic [    HEAD_ADDR_W-1:0]                   rd_addr;
  logic [         BANK_W-1:0]                   rd_bank;
  logic [     HEAD_BANKS-1:0][BLOCK_CODE_W-1:0] bank_data;
  logic [         BANK_W-1:0]                   bank_q;
  logic [     HEAD_BANKS-1:0]                   late_valid_q;
  logic [     HEAD_BANKS-1:0][ HEAD_ADDR_W-1:0] late_addr_q;
  logic [     HEAD_BANKS-1:0][BLOCK_CODE_W-1:0] late_data_q;
  logic [QUEUES_PER_PORT-1:0]                   late_hit;
  logic [   BLOCK_CODE_W-1:0]                   late_word;
  logic                                         bypass_q;
  logic [   BLOCK_CODE_W-1:0]                   bypass_data_q;
  // The queues take only the descriptors of a word, and the corrected word is not written on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   BLOCK_DATA_W-1:0]                   word_data;
  logic [   BLOCK_CODE_W-1:0]                   word_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         word_single;
  logic                                         word_double;
  logic [     HEAD_WORDS-1:0]                   reported_q;
  logic                                         report;

  // Write short queues' filled blocks, landing reads and short merges
  always_comb begin
    wr_valid = '0;
    wr_addr  = '0;
    wr_data  = push_code;
    for (int i = 0; i < QUEUES_PER_PORT; i++) begin
      if (fill_valid[i] && fill_short[i]) begin
        if (fill_source[i] < SOURCE_W'(NUM_PIPES)) begin
          wr_valid[BANK_W'(fill_source[i])] = 1'b1;
          wr_addr[BANK_W'(fill_source[i])]  = {QIDX_W'(i), fill_slot[i]};
        end else begin
          wr_valid[READ_BANK] = 1'b1;
          wr_addr[READ_BANK]  = {QIDX_W'(i), fill_slot[i]};
        end
      end
      // A read that lands after its queue moved to the slot must not write the new cache
      if (land_valid[i] && (land_gen == gen[i])) begin
        wr_valid[READ_BANK] = 1'b1;
        wr_addr[READ_BANK]  = {QIDX_W'(i), land_slot[i]};
        wr_data[READ_BANK]  = land_code;
      end
    end
  end

  assign wr_any = |wr_valid;

  // Flip code bits 0 and 1 of the lowest bank written when the injection is taken
  always_comb begin
    logic found;
    found   = 1'b0;
    wr_flip = '0;
    for (int b = 0; b < HEAD_BANKS; b++) begin
      if (inject_take && wr_valid[b] && !found) begin
        wr_flip[b][0] = 1'b1;
        wr_flip[b][1] = inject_double;
        found = 1'b1;
      end
    end
  end

  // Read for the dequeued queue, the only queue that can lack a cached head
  assign rd_valid = deq_valid && hr_req[deq_queue];
  assign rd_addr  = {deq_queue, hr_slot[deq_queue]};
  assign rd_bank  = hr_bank[deq_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else begin
      tag_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_queue <= rd_addr[HEAD_ADDR_W-1-:QIDX_W];
    tag_slot  <= rd_addr[SLOT_W-1:0];
    tag_index <= hr_index[rd_addr[HEAD_ADDR_W-1-:QIDX_W]];
    tag_gen   <= gen[rd_addr[HEAD_ADDR_W-1-:QIDX_W]];
  end

  // Write each word on the clock after its fill or landing. Its code word comes from the gather of
  // all lists and the encoder late in the clock, and the banks of the four ports lie apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid_q <= '0;
    end else begin
      late_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < HEAD_BANKS; b++) begin
      late_addr_q[b] <= wr_addr[b];
      late_data_q[b] <= wr_data[b] ^ wr_flip[b];
    end
  end

  for (genvar b = 0; b < HEAD_BANKS; b++) begin : g_bank
    gt_ram_1r1w #(
        .DEPTH(HEAD_WORDS),
        .WIDTH(BLOCK_CODE_W)
    ) u_bank (
        .clk(clk),
        .wr_en(late_valid_q[b] && rst_n),
        .wr_addr(late_addr_q[b]),
        .wr_data(late_data_q[b]),
        .rd_en(rd_valid && rst_n),
        .rd_addr(rd_addr),
        .rd_data(bank_data[b])
    );
  end

  // Take a word read on the clock of its write from that write, which the RAM read misses. Match
  // every queue's request ahead of the dequeue, which arrives late and only selects
  always_comb begin
    late_hit  = '0;
    late_word = '0;
    for (int i = 0; i < QUEUES_PER_PORT; i++) begin
      for (int b = 0; b < HEAD_BANKS; b++) begin
        if ((hr_bank[i] == BANK_W'(b)) && late_valid_q[b] &&
            (late_addr_q[b] == {QIDX_W'(i), hr_slot[i]})) begin
          late_hit[i] = 1'b1;
        end
      end
    end
    for (int b = 0; b < HEAD_BANKS; b++) begin
      if (rd_bank == BANK_W'(b)) begin
        late_word = late_word | late_data_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    bypass_q      <= late_hit[deq_queue];
    bypass_data_q <= late_word;
  end

  // Select the bank of the read and decode its word
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      bank_q <= rd_bank;
    end
  end

  gt_qm_block_dec u_dec (
      .code(bypass_q ? bypass_data_q : bank_data[bank_q]),
      .data(word_data),
      .code_fixed(word_fixed),
      .error_single(word_single),
      .error_double(word_double)
  );

  assign rd_data = block_t'(word_data[BLOCK_DESC_W-1:0]);

  // Report an error once for each written word: later reads of it still correct it but stay quiet
  assign report  = tag_valid && (word_single || word_double) && !reported_q[{tag_queue, tag_slot}];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported_q <= '0;
    end else begin
      if (report) begin
        reported_q[{tag_queue, tag_slot}] <= 1'b1;
      end
      for (int b = 0; b < HEAD_BANKS; b++) begin
        if (late_valid_q[b]) begin
          reported_q[late_addr_q[b]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_single <= 1'b0;
      ecc_double <= 1'b0;
    end else begin
      ecc_single <= report && word_single;
      ecc_double <= report && word_double;
    end
  end

endmodule
