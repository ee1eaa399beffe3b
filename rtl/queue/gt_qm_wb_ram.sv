// Write-back data RAMs

module gt_qm_wb_ram
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Code words of this clock's fills, each at the row of its entry in its source's RAM
    input logic [NUM_SOURCES-1:0]                   push_valid,
    input logic [NUM_SOURCES-1:0][  WB_INDEX_W-1:0] push_entry,
    input logic [NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] push_code,

    // Error injection into the next fill written
    input logic inject_writeback,
    input logic inject_double,

    // Entry sent towards the block RAM, its code word a clock later
    input  logic                    rd_valid,
    input  logic [  WB_INDEX_W-1:0] rd_entry,
    input  logic [    SOURCE_W-1:0] rd_source,
    output logic [BLOCK_CODE_W-1:0] rd_code
);

  logic                                       inject_q;
  logic                                       inject_double_q;
  logic [  NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] flip;
  logic [  NUM_SOURCES-1:0]                   write;
  logic [  NUM_SOURCES-1:0][  WB_INDEX_W-1:0] write_entry;
  logic [  NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] write_code;
  logic [  NUM_SOURCES-1:0]                   late_valid_q;
  logic [  NUM_SOURCES-1:0][  WB_INDEX_W-1:0] late_entry_q;
  logic [  NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] late_flip_q;
  logic [SRC_REDIRECT0-1:0][BLOCK_CODE_W-1:0] late_code_q;
  logic [  NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] ram_code;
  logic [     SOURCE_W-1:0]                   source_q;
  logic                                       bypass;
  logic [ BLOCK_CODE_W-1:0]                   bypass_code;
  logic                                       bypass_q;
  logic [ BLOCK_CODE_W-1:0]                   bypass_code_q;

  // Flip code bits 0 and 1 of the lowest source that pushes, once armed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_q        <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_writeback) begin
      inject_q        <= 1'b1;
      inject_double_q <= inject_double;
    end else if (|push_valid) begin
      inject_q <= 1'b0;
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    flip  = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (inject_q && push_valid[s] && !found) begin
        flip[s][0] = 1'b1;
        flip[s][1] = inject_double_q;
        found = 1'b1;
      end
    end
  end

  // Write every code word on the clock after its push. The fills' words come from the gather of
  // all lists and the encoder, which leaves no time for the wires to the RAMs in the push clock,
  // and a redirect fill's word is only coded on that next clock
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        late_valid_q[s] <= 1'b0;
      end else begin
        late_valid_q[s] <= push_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      late_entry_q[s] <= push_entry[s];
      late_flip_q[s]  <= flip[s];
    end

    if (s < SRC_REDIRECT0) begin : g_fill
      // Load on every clock: an enable would put the late fill flag on every bit
      always_ff @(posedge clk) begin
        late_code_q[s] <= push_code[s];
      end

      assign write_code[s] = late_code_q[s] ^ late_flip_q[s];
    end else begin : g_redirect
      assign write_code[s] = push_code[s] ^ late_flip_q[s];
    end

    assign write[s] = late_valid_q[s];
    assign write_entry[s] = late_entry_q[s];

    gt_ram_1r1w #(
        .DEPTH(WB_DEPTH),
        .WIDTH(BLOCK_CODE_W)
    ) u_ram (
        .clk(clk),
        .wr_en(write[s] && rst_n),
        .wr_addr(write_entry[s]),
        .wr_data(write_code[s]),
        .rd_en(rd_valid && rst_n),
        .rd_addr(rd_entry),
        .rd_data(ram_code[s])
    );
  end

  // Take an entry sent on the clock of its write from that write, which the RAM read of the same
  // clock misses
  always_comb begin
    bypass = 1'b0;
    bypass_code = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (rd_valid && late_valid_q[s] && (late_entry_q[s] == rd_entry)) begin
        bypass = 1'b1;
        bypass_code = bypass_code | write_code[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    source_q      <= rd_source;
    bypass_q      <= bypass;
    bypass_code_q <= bypass_code;
  end

  assign rd_code = bypass_q ? bypass_code_q : ram_code[source_q];

endmodule
