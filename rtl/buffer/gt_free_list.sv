// Free list of one cell group

module gt_free_list
  import gt_pkg::*;
#(
    parameter  int NUM_SRC   = 9,
    parameter  int OUT_DEPTH = 8,
    localparam int SRC_W     = $clog2(NUM_SRC),
    localparam int CODE_W    = secded_code_w(ROW_W),
    localparam int COUNT_W   = ROW_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Frees, at most one per source a clock
    input  logic [NUM_SRC-1:0]            push_valid,
    input  logic [NUM_SRC-1:0][ROW_W-1:0] push_row,
    output logic [NUM_SRC-1:0]            push_ready,

    // Refill of the owning write lane's pool
    output logic             pop_valid,
    output logic [ROW_W-1:0] pop_row,
    input  logic             pop_ready,

    // Error injection on the next RAM write
    output logic       ram_write,
    input  logic [1:0] inject_flip,

    output logic [COUNT_W-1:0] free_count,
    output logic               ecc_corrected,
    output logic               ecc_fatal
);

  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ALL_ROWS = COUNT_W'(GROUP_ROWS);
  localparam logic [SRC_W-1:0] LAST_SRC = SRC_W'(NUM_SRC - 1);
  localparam int PAD_SRC = 1 << SRC_W;

  // Rows never handed out yet
  logic [  COUNT_W-1:0]            fresh_left;
  logic [    ROW_W-1:0]            fresh_row;

  // RAM FIFO
  logic [    ROW_W-1:0]            ram_wr_ptr;
  logic [    ROW_W-1:0]            ram_rd_ptr;
  logic [  COUNT_W-1:0]            ram_count;
  logic [   CODE_W-1:0]            ram_wr_code;
  logic [   CODE_W-1:0]            ram_rd_code;
  logic                            ram_read;

  // Output buffer
  logic [    ROW_W-1:0]            out_row          [OUT_DEPTH];
  logic [OUT_PTR_W-1:0]            out_head;
  logic [OUT_PTR_W-1:0]            out_tail;
  logic [OUT_CNT_W-1:0]            out_count;
  logic [OUT_CNT_W-1:0]            out_room;

  // Refill in flight, landing next clock
  logic                            refill_pending;
  logic                            refill_fresh;
  logic [    ROW_W-1:0]            refill_fresh_row;
  logic                            refill_issue;
  logic                            issue_fresh;

  // Frees taken this clock
  // Padding entries are never granted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  PAD_SRC-1:0]            grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            grant_first;
  logic                            grant_second;
  logic [    SRC_W-1:0]            first_src;
  logic [    SRC_W-1:0]            second_src;
  logic [    SRC_W-1:0]            priority_src;
  logic                            direct_ok;
  logic                            direct_push;
  logic [    ROW_W-1:0]            direct_row;
  logic [    ROW_W-1:0]            ram_push_row;

  // Decoded refill
  logic [    ROW_W-1:0]            ram_row;
  logic                            ram_single;
  logic                            ram_double;
  logic                            land_valid;
  logic [    ROW_W-1:0]            land_row;

  logic                            pop_fire;

  // Requests padded to a power of two, so a rotated index never leaves the array
  logic [  PAD_SRC-1:0]            valid_pad;
  logic [  PAD_SRC-1:0][ROW_W-1:0] row_pad;
  logic [          1:0]            out_writes;

  assign pop_fire = pop_valid && pop_ready;

  // Judge buffer room from registered counts only, so a pop never reaches the grants
  // A free goes straight to the buffer ahead of a refill, so two frees fit in every clock.
  assign out_room = OUT_CNT_W'(OUT_DEPTH) - out_count - OUT_CNT_W'(refill_pending);
  assign direct_ok = (out_room != '0);
  assign issue_fresh = (fresh_left != '0);
  assign refill_issue = ((fresh_left != '0) || (ram_count != '0)) &&
      (out_room >= OUT_CNT_W'(1 + 32'(direct_push)));
  assign ram_read = refill_issue && !issue_fresh;

  assign valid_pad = PAD_SRC'(push_valid);
  assign row_pad = (PAD_SRC * ROW_W)'(push_row);

  // Pick up to two frees by rotating priority
  always_comb begin
    logic [SRC_W-1:0] index;
    grant_first  = 1'b0;
    grant_second = 1'b0;
    first_src    = '0;
    second_src   = '0;
    for (int k = 0; k < NUM_SRC; k++) begin
      index = (32'(priority_src) + k >= NUM_SRC) ? SRC_W'(32'(priority_src) + k - NUM_SRC) :
          SRC_W'(32'(priority_src) + k);
      if (valid_pad[index]) begin
        if (!grant_first) begin
          grant_first = 1'b1;
          first_src   = index;
        end else if (!grant_second) begin
          grant_second = 1'b1;
          second_src   = index;
        end
      end
    end
  end

  // Send the first free to the buffer when it has room, the other to the RAM
  always_comb begin
    grant = '0;
    direct_push = 1'b0;
    direct_row = row_pad[first_src];
    ram_write = 1'b0;
    ram_push_row = row_pad[first_src];
    if (grant_first) begin
      grant[first_src] = 1'b1;
      if (direct_ok) begin
        direct_push = 1'b1;
        if (grant_second) begin
          grant[second_src] = 1'b1;
          ram_write = 1'b1;
          ram_push_row = row_pad[second_src];
        end
      end else begin
        ram_write = 1'b1;
      end
    end
  end

  assign push_ready = grant[NUM_SRC-1:0];

  // Encode and inject
  gt_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc (
      .data(ram_push_row),
      .code(ram_wr_code)
  );

  gt_ram_1r1w #(
      .DEPTH(GROUP_ROWS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(ram_wr_ptr),
      .wr_data(ram_wr_code ^ CODE_W'(inject_flip)),
      .rd_en(ram_read),
      .rd_addr(ram_rd_ptr),
      .rd_data(ram_rd_code)
  );

  gt_secded_dec #(
      .DATA_W(ROW_W)
  ) u_dec (
      .code(ram_rd_code),
      .data(ram_row),
      .error_single(ram_single),
      .error_double(ram_double)
  );

  // Land the refill, dropping an entry that cannot be corrected
  assign land_valid = refill_pending && (refill_fresh || !ram_double);
  assign land_row = refill_fresh ? refill_fresh_row : ram_row;
  assign ecc_corrected = refill_pending && !refill_fresh && ram_single;
  assign ecc_fatal = refill_pending && !refill_fresh && ram_double;

  assign out_writes = 2'(land_valid) + 2'(direct_push);

  // Advance pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_left       <= ALL_ROWS;
      fresh_row        <= '0;
      ram_wr_ptr       <= '0;
      ram_rd_ptr       <= '0;
      ram_count        <= '0;
      out_head         <= '0;
      out_tail         <= '0;
      out_count        <= '0;
      refill_pending   <= 1'b0;
      refill_fresh     <= 1'b0;
      refill_fresh_row <= '0;
      priority_src     <= '0;
    end else begin
      if (refill_issue && issue_fresh) begin
        fresh_left <= fresh_left - 1'b1;
        fresh_row  <= fresh_row + 1'b1;
      end
      refill_pending   <= refill_issue;
      refill_fresh     <= issue_fresh;
      refill_fresh_row <= fresh_row;

      if (ram_write) begin
        ram_wr_ptr <= ram_wr_ptr + 1'b1;
      end
      if (ram_read) begin
        ram_rd_ptr <= ram_rd_ptr + 1'b1;
      end
      if (ram_write != ram_read) begin
        ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
      end

      if (pop_fire) begin
        out_head <= out_head + 1'b1;
      end
      out_tail  <= out_tail + OUT_PTR_W'(out_writes);
      out_count <= out_count + OUT_CNT_W'(out_writes) - OUT_CNT_W'(pop_fire);

      if (grant_first) begin
        priority_src <= (first_src == LAST_SRC) ? '0 : first_src + 1'b1;
      end
    end
  end

  // Fill the output buffer, the refill first
  always_ff @(posedge clk) begin
    if (land_valid) begin
      out_row[out_tail] <= land_row;
    end
    if (direct_push) begin
      out_row[out_tail+OUT_PTR_W'(land_valid)] <= direct_row;
    end
  end

  assign pop_valid = rst_n && (out_count != '0);
  assign pop_row = out_row[out_head];

  assign free_count = fresh_left + ram_count + COUNT_W'(refill_pending) + COUNT_W'(out_count);

endmodule
