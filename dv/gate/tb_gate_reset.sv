// Reset of the netlist from unknown state

`timescale 1ps / 1ps

module tb_gate_reset;

  localparam int CLOCK_PS = 2500;
  localparam int RESET_CLOCKS = 16;
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;

  logic clk;
  logic rst_n;
  int   checks;
  int   errors;
  int   watch_clocks;

  // Inputs held at idle values
  logic [3:0] s_tvalid;
  logic [3:0] s_tready;
  logic [3:0] m_tvalid;
  logic [3:0] m_tlast;
  logic [3:0] m_tready;
  logic awready, wready, bvalid, arready, rvalid, irq;
  logic [1:0] bresp, rresp;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PS / 2) clk = ~clk;
  end

`define GT_GATE_PIPE(i) \
      .s``i``_tvalid(s_tvalid[i]), \
      .s``i``_tready(s_tready[i]), \
      .s``i``_tdata('0), \
      .s``i``_tkeep('0), \
      .s``i``_tlast(1'b0), \
      .s``i``_tuser('0),
`define GT_GATE_PORT(p) \
      .m``p``_tvalid(m_tvalid[p]), \
      .m``p``_tready(m_tready[p]), \
      .m``p``_tdata(), \
      .m``p``_tkeep(), \
      .m``p``_tlast(m_tlast[p]), \
      .m``p``_tuser(),

  gt_tcqf_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      `GT_GATE_PIPE(0)
      `GT_GATE_PIPE(1)
      `GT_GATE_PIPE(2)
      `GT_GATE_PIPE(3)
      `GT_GATE_PORT(0)
      `GT_GATE_PORT(1)
      `GT_GATE_PORT(2)
      `GT_GATE_PORT(3)
      .ptp_ns        (64'd1_000_000_000),
      .ptp_frac      (16'd0),
      .ptp_step      (1'b0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(awready),
      .s_axil_awaddr ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_araddr ('0),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (),
      .s_axil_rresp  (rresp),
      .irq           (irq)
  );

`undef GT_GATE_PIPE
`undef GT_GATE_PORT

  assign s_tvalid = '0;
  assign m_tready = '1;

  // Check one control output, given in the low bits and padded with zeros
  task automatic expect_known(input string name, input logic [3:0] value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s is %b after reset", name, value);
    end
  endtask

  // Hold reset from unknown state, then watch every control output
  initial begin
    checks = 0;
    errors = 0;
    if (!$value$plusargs("WATCH_CLOCKS=%d", watch_clocks)) watch_clocks = 200;
    rst_n  = 1'b0;

    // Confirm the unknown start, which a simulator that starts at zero would hide
    #1;
    checks++;
    if (!$isunknown({s_tready, m_tvalid, awready, wready, bvalid, arready, rvalid, irq})) begin
      errors++;
      $display("ERROR: every control output is known before the first clock");
    end
    $display("progress: reset held for %0d clocks from unknown state", RESET_CLOCKS);
    repeat (RESET_CLOCKS) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("progress: reset released, watching control outputs for %0d clocks", watch_clocks);
    repeat (watch_clocks) begin
      @(negedge clk);
      expect_known("s*_tready", s_tready);
      expect_known("m*_tvalid", m_tvalid);
      expect_known("m*_tlast", m_tlast & m_tvalid);
      expect_known("s_axil_awready", {3'b0, awready});
      expect_known("s_axil_wready", {3'b0, wready});
      expect_known("s_axil_bvalid", {3'b0, bvalid});
      expect_known("s_axil_arready", {3'b0, arready});
      expect_known("s_axil_rvalid", {3'b0, rvalid});
      expect_known("irq", {3'b0, irq});
    end
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
