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
    output logic [COUNT_W-1:0] free_count_next,
    output logic               ecc_corrected,
    output logic               ecc_fatal
);

  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ALL_ROWS = COUNT_W'(GROUP_ROWS);
  localparam logic [SRC_W-1:0] LAST_SRC = SRC_W'(NUM_SRC - 1);
  localparam int PAD_SRC = 1 << SRC_W;
  localparam int HALF_DEPTH = GROUP_ROWS / 2;
  localparam int HALF_W = ROW_W - 1;

  // Rows never handed out yet
  logic [  COUNT_W-1:0]             fresh_left;
  logic [    ROW_W-1:0]             fresh_row;

  // RAM FIFO in two halves, so two frees can be written on one clock
  logic [          1:0][HALF_W-1:0] half_wr_ptr;
  logic [          1:0][HALF_W-1:0] half_rd_ptr;
  logic [          1:0][  HALF_W:0] half_count;
  logic [          1:0]             half_write;
  logic [          1:0]             half_read;
  logic [          1:0][ ROW_W-1:0] half_push_row;
  logic [          1:0][CODE_W-1:0] half_wr_code;
  logic [          1:0][CODE_W-1:0] half_rd_code;
  logic [          1:0][       1:0] half_flip;
  logic                             read_half;
  logic                             refill_half;
  logic [   CODE_W-1:0]             ram_rd_code;
  logic [  COUNT_W-1:0]             ram_count;
  logic                             ram_read;

  // Output buffer
  logic [    ROW_W-1:0]             out_row             [OUT_DEPTH];
  logic [OUT_PTR_W-1:0]             out_head;
  logic [OUT_PTR_W-1:0]             out_tail;
  logic [OUT_CNT_W-1:0]             out_count;
  logic [OUT_CNT_W-1:0]             out_room;

  // Refill in flight, landing next clock
  logic                             refill_pending;
  logic                             refill_fresh;
  logic [    ROW_W-1:0]             refill_fresh_row;
  logic                             refill_issue;
  logic                             issue_fresh;

  // Frees taken this clock
  // Padding entries are never granted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  PAD_SRC-1:0]             grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             grant_first;
  logic                             grant_second;
  logic [    SRC_W-1:0]             first_src;
  logic [    SRC_W-1:0]             second_src;
  logic [    SRC_W-1:0]             priority_src;
  logic                             direct_ok;
  logic                             direct_push;
  logic [    ROW_W-1:0]             direct_row;

  // Decoded refill
  logic [    ROW_W-1:0]             ram_row;
  logic                             ram_single;
  logic                             ram_double;
  logic                             land_valid;
  logic [    ROW_W-1:0]             land_row;

  logic                             pop_fire;
  logic                             lost_q;

  // Counts a clock ahead
  logic [  COUNT_W-1:0]             fresh_left_next;
  logic [          1:0][  HALF_W:0] half_count_next;
  logic                             refill_pending_next;
  logic [OUT_CNT_W-1:0]             out_count_next;
  logic                             lost_next;

  // Requests padded to a power of two, so a rotated index never leaves the array
  logic [  PAD_SRC-1:0]             valid_pad;
  logic [  PAD_SRC-1:0][ ROW_W-1:0] row_pad;
  logic [          1:0]             out_writes;

  assign pop_fire = pop_valid && pop_ready;

  // Judge buffer room from registered counts only, so a pop never reaches the grants
  // A free goes straight to the buffer ahead of a refill, so two frees fit in every clock.
  assign out_room = OUT_CNT_W'(OUT_DEPTH) - out_count - OUT_CNT_W'(refill_pending);
  assign direct_ok = (out_room != '0);
  assign issue_fresh = (fresh_left != '0);
  assign refill_issue = ((fresh_left != '0) || (ram_count != '0)) &&
      (out_room >= OUT_CNT_W'(1 + 32'(direct_push)));
  assign ram_read = refill_issue && !issue_fresh;
  assign ram_count = COUNT_W'(half_count[0]) + COUNT_W'(half_count[1]);

  // Read the fuller half, which keeps the halves within one entry of each other
  assign read_half = (half_count[1] > half_count[0]);
  assign half_read = ram_read ? (read_half ? 2'b10 : 2'b01) : 2'b00;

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

  // Send the first free to the buffer when it has room and the rest to the RAM halves
  // A single RAM write goes to the emptier half, so neither half outgrows GROUP_ROWS / 2.
  always_comb begin
    logic emptier;
    grant         = '0;
    direct_push   = 1'b0;
    direct_row    = row_pad[first_src];
    half_write    = '0;
    half_push_row = {row_pad[second_src], row_pad[first_src]};
    emptier       = (half_count[1] < half_count[0]);
    if (grant_first) begin
      grant[first_src] = 1'b1;
      if (grant_second) begin
        grant[second_src] = 1'b1;
      end
      if (direct_ok) begin
        direct_push = 1'b1;
        if (grant_second) begin
          half_write[emptier]    = 1'b1;
          half_push_row[emptier] = row_pad[second_src];
        end
      end else if (grant_second) begin
        half_write = 2'b11;
      end else begin
        half_write[emptier]    = 1'b1;
        half_push_row[emptier] = row_pad[first_src];
      end
    end
  end

  assign push_ready = grant[NUM_SRC-1:0];
  assign ram_write = |half_write;
  assign half_flip[0] = half_write[0] ? inject_flip : '0;
  assign half_flip[1] = half_write[0] ? '0 : inject_flip;

  // Encode, inject and store each half
  for (genvar h = 0; h < 2; h++) begin : g_half
    gt_secded_enc #(
        .DATA_W(ROW_W)
    ) u_enc (
        .data(half_push_row[h]),
        .code(half_wr_code[h])
    );

    gt_ram_1r1w #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk(clk),
        .wr_en(half_write[h]),
        .wr_addr(half_wr_ptr[h]),
        .wr_data(half_wr_code[h] ^ CODE_W'(half_flip[h])),
        .rd_en(half_read[h]),
        .rd_addr(half_rd_ptr[h]),
        .rd_data(half_rd_code[h])
    );
  end

  assign ram_rd_code = half_rd_code[refill_half];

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

  // Work out the counts of the next clock
  // The unit registers its free count from these, so its output starts at a register.
  always_comb begin
    if (!rst_n) begin
      fresh_left_next     = ALL_ROWS;
      half_count_next     = '0;
      refill_pending_next = 1'b0;
      out_count_next      = '0;
    end else begin
      fresh_left_next = fresh_left;
      if (refill_issue && issue_fresh) begin
        fresh_left_next = fresh_left - 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        half_count_next[h] = half_count[h] + (HALF_W + 1)'(half_write[h]) -
            (HALF_W + 1)'(half_read[h]);
      end
      refill_pending_next = refill_issue;
      out_count_next = out_count + OUT_CNT_W'(out_writes) - OUT_CNT_W'(pop_fire);
    end
  end

  // Advance pointers and counts
  always_ff @(posedge clk) begin
    fresh_left     <= fresh_left_next;
    half_count     <= half_count_next;
    refill_pending <= refill_pending_next;
    out_count      <= out_count_next;
    if (!rst_n) begin
      fresh_row        <= '0;
      half_wr_ptr      <= '0;
      half_rd_ptr      <= '0;
      refill_half      <= 1'b0;
      out_head         <= '0;
      out_tail         <= '0;
      refill_fresh     <= 1'b0;
      refill_fresh_row <= '0;
      priority_src     <= '0;
    end else begin
      if (refill_issue && issue_fresh) begin
        fresh_row <= fresh_row + 1'b1;
      end
      refill_fresh     <= issue_fresh;
      refill_fresh_row <= fresh_row;

      for (int h = 0; h < 2; h++) begin
        if (half_write[h]) begin
          half_wr_ptr[h] <= half_wr_ptr[h] + 1'b1;
        end
        if (half_read[h]) begin
          half_rd_ptr[h] <= half_rd_ptr[h] + 1'b1;
        end
      end
      refill_half <= read_half;

      if (pop_fire) begin
        out_head <= out_head + 1'b1;
      end
      out_tail <= out_tail + OUT_PTR_W'(out_writes);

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
  assign pop_row   = out_row[out_head];

  // Count a dropped entry for one more clock, so its fatal pulse leads the change of the count
  always_comb begin
    if (!rst_n) begin
      lost_next = 1'b0;
    end else begin
      lost_next = ecc_fatal;
    end
  end

  always_ff @(posedge clk) begin
    lost_q <= lost_next;
  end

  assign free_count = fresh_left + ram_count + COUNT_W'(refill_pending) + COUNT_W'(out_count) +
      COUNT_W'(lost_q);
  assign free_count_next = fresh_left_next + COUNT_W'(half_count_next[0]) +
      COUNT_W'(half_count_next[1]) + COUNT_W'(refill_pending_next) + COUNT_W'(out_count_next) +
      COUNT_W'(lost_next);

endmodule
