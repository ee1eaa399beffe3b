// Block code of the write-back buffer checker

module gt_qm_block_code_checker
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [SRC_REDIRECT0-1:0]                   push_valid,
    input logic   [  NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] push_code,
    input logic   [  NUM_SOURCES-1:0][     BLOCK_W-1:0] fresh_block,
    input block_t [  NUM_SOURCES-1:0]                   push_data,
    input logic   [  NUM_SOURCES-1:0]                   late_valid_q,
    input logic   [     WB_DEPTH-1:0]                   hit_mark,
    input logic   [  NUM_SOURCES-1:0][  WB_INDEX_W-1:0] late_entry_q
);

  logic [            NUM_SOURCES-1:0]                   code_bad;
  logic [            NUM_SOURCES-1:0][BLOCK_DATA_W-1:0] code_data;
  logic [NUM_SOURCES-1:SRC_REDIRECT0][BLOCK_DATA_W-1:0] data_q;

  // Decode every code word as it is written
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    // Only the check of the written word is needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BLOCK_CODE_W-1:0] fixed;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    single;
    logic                    double;

    gt_qm_block_dec u_dec (
        .code(push_code[s]),
        .data(code_data[s]),
        .code_fixed(fixed),
        .error_single(single),
        .error_double(double)
    );
    assign code_bad[s] = single || double;

    // A fill is written as a valid code word of its descriptors and link
    if (s < SRC_REDIRECT0) begin : g_now
      a_fill_code :
      assert property (@(posedge clk) disable iff (!rst_n) push_valid[s] |->
                       !code_bad[s] && (code_data[s] == {fresh_block[s], push_data[s]}))
      else $error("source %0d: fill written with a code word that is not its block", s);
    end else begin : g_late
      always_ff @(posedge clk) begin
        data_q[s] <= {fresh_block[s], push_data[s]};
      end

      a_redirect_code :
      assert property (@(posedge clk) disable iff (!rst_n) late_valid_q[s] |->
                       !code_bad[s] && (code_data[s] == data_q[s]))
      else $error("redirect source %0d: late code word is not its block", s);
    end

    // A block read cannot reach an entry before its row is written
    a_late_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n) late_valid_q[s] |->
                     !hit_mark[late_entry_q[s]])
    else $error("source %0d: block read hit an entry in its late write", s);
  end

endmodule

bind gt_qm_block_store gt_qm_block_code_checker u_block_code_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid[SRC_REDIRECT0-1:0]),
    .push_code(push_code),
    .fresh_block(fresh_block[NUM_SOURCES-1:0]),
    .push_data(push_data),
    .late_valid_q(u_wb_ram.late_valid_q),
    .hit_mark(hit_mark),
    .late_entry_q(u_wb_ram.late_entry_q)
);
