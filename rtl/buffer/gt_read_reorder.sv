// Reorder buffer and egress stage of one read lane

module gt_read_reorder
  import gt_pkg::*;
#(
    parameter  int ROB_DEPTH = 64,
    localparam int ROB_W     = $clog2(ROB_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Corrected beats from the banks, one per position
    input logic [BEATS_PER_CELL-1:0]                 store_valid,
    input logic [BEATS_PER_CELL-1:0][     ROB_W-1:0] store_addr,
    input logic [BEATS_PER_CELL-1:0][    DATA_W-1:0] store_data,
    input logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] store_corrected,
    input logic [BEATS_PER_CELL-1:0][DATA_LANES-1:0] store_double,
    input logic [BEATS_PER_CELL-1:0]                 store_garbage,

    // Beats to send, in order
    output logic                     issue_ready,
    input  logic                     issue_valid,
    input  logic         [POS_W-1:0] issue_pos,
    input  logic         [ROB_W-1:0] issue_addr,
    input  logic         [      5:0] issue_tail,
    input  logic                     issue_last,
    input  egress_meta_t             issue_meta,

    gt_egress_if.buffer egress,

    output logic ecc_corrected,
    output logic ecc_uncorrectable
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int ROB_WORD_W = DATA_W + 2 * DATA_LANES + 1;
  localparam int CORRECTED_AT = DATA_W;
  localparam int DOUBLE_AT = DATA_W + DATA_LANES;
  localparam int GARBAGE_AT = DATA_W + 2 * DATA_LANES;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              error;
    logic              corrected;
    logic              uncorrectable;
    egress_meta_t      meta;
  } out_beat_t;

  logic         [BEATS_PER_CELL-1:0][ROB_WORD_W-1:0] rob_rd_word;
  logic         [BEATS_PER_CELL-1:0]                 rob_rd_en;

  // Issued beat, landing next clock
  logic                                              land_valid;
  logic         [         POS_W-1:0]                 land_pos;
  logic         [               5:0]                 land_tail;
  logic         [        KEEP_W-1:0]                 land_keep;
  logic                                              land_last;
  egress_meta_t                                      land_meta;
  out_beat_t                                         land_beat;

  out_beat_t                                         fifo_beat   [FIFO_DEPTH];
  logic         [    FIFO_PTR_W-1:0]                 fifo_head;
  logic         [    FIFO_PTR_W-1:0]                 fifo_tail;
  logic         [    FIFO_CNT_W-1:0]                 fifo_count;
  logic                                              pop;
  logic                                              fifo_pop;
  logic                                              out_valid;
  out_beat_t                                         out_beat;

  // One bank per beat position, so the three reads of a clock land without conflict
  for (genvar pos = 0; pos < BEATS_PER_CELL; pos++) begin : g_bank
    assign rob_rd_en[pos] = issue_valid && issue_ready && (issue_pos == POS_W'(pos));

    gt_ram_1r1w #(
        .DEPTH(ROB_DEPTH),
        .WIDTH(ROB_WORD_W)
    ) u_rob (
        .clk(clk),
        .wr_en(store_valid[pos]),
        .wr_addr(store_addr[pos]),
        .wr_data({store_garbage[pos], store_double[pos], store_corrected[pos], store_data[pos]}),
        .rd_en(rob_rd_en[pos]),
        .rd_addr(issue_addr),
        .rd_data(rob_rd_word[pos])
    );
  end

  // Issue only while the FIFO has room for the beat in flight
  assign issue_ready = rst_n && ((fifo_count + FIFO_CNT_W'(land_valid)) < FIFO_CNT_W'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= issue_valid && issue_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && issue_ready) begin
      land_pos  <= issue_pos;
      land_tail <= issue_tail;
      land_last <= issue_last;
      land_meta <= issue_meta;
    end
  end

  // Keep all bytes but the tail of a last beat whose length is not a multiple of 64
  assign land_keep = (land_tail == '0) ? '1 : KEEP_W'((65'b1 << land_tail) - 1'b1);

  assign land_beat = '{
          data: rob_rd_word[land_pos][DATA_W-1:0],
          keep: land_keep,
          last: land_last,
          error:
          rob_rd_word[land_pos][GARBAGE_AT]
          || (
          |rob_rd_word[land_pos][DOUBLE_AT+:DATA_LANES]
          ),
          corrected: |rob_rd_word[land_pos][CORRECTED_AT+:DATA_LANES],
          uncorrectable: |rob_rd_word[land_pos][DOUBLE_AT+:DATA_LANES],
          meta: land_meta
      };

  // Hold beats for the rewriter
  assign pop = egress.valid && egress.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head  <= '0;
      fifo_tail  <= '0;
      fifo_count <= '0;
    end else begin
      if (land_valid) begin
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head <= fifo_head + 1'b1;
      end
      fifo_count <= fifo_count + FIFO_CNT_W'(land_valid) - FIFO_CNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) begin
      fifo_beat[fifo_tail] <= land_beat;
    end
  end

  // Present each beat from a register of its own
  assign fifo_pop = (fifo_count != '0) && (!out_valid || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (fifo_pop) begin
      out_valid <= 1'b1;
    end else if (pop) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      out_beat <= fifo_beat[fifo_head];
    end
  end

  assign egress.valid = rst_n && out_valid;
  assign egress.data = out_beat.data;
  assign egress.keep = out_beat.keep;
  assign egress.last = out_beat.last;
  assign egress.error = out_beat.error;
  assign egress.meta = out_beat.meta;

  // Count errors as the beats leave
  assign ecc_corrected = pop && out_beat.corrected && !out_beat.uncorrectable;
  assign ecc_uncorrectable = pop && out_beat.uncorrectable;

endmodule
