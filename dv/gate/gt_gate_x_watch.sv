// Unknown-value watch on the top-level outputs

`timescale 1ps / 1ps

module gt_gate_x_watch
  import gt_pkg::*;
#(
    parameter int REPORT_LIMIT = 20
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_PIPES-1:0]                  s_tready,
    input logic [NUM_PORTS-1:0]                  m_tvalid,
    input logic [NUM_PORTS-1:0]                  m_tlast,
    input logic [NUM_PORTS-1:0][KEEP_W-1:0]      m_tkeep,
    input logic [NUM_PORTS-1:0][OUT_USER_W-1:0]  m_tuser,
    input logic                                  awready,
    input logic                                  wready,
    input logic                                  bvalid,
    input logic [1:0]                            bresp,
    input logic                                  arready,
    input logic                                  rvalid,
    input logic [AXIL_DATA_W-1:0]                rdata,
    input logic [1:0]                            rresp,
    input logic                                  irq
);

  int    reset_clocks;
  longint watched;
  int    unknowns;
  string first_unknown;

  // Confirm the run starts from unknown state, which a zero start would hide
  initial begin
    reset_clocks = 0;
    watched = 0;
    unknowns = 0;
    first_unknown = "";
    #1;
    if (!$isunknown({s_tready, m_tvalid, awready, wready, bvalid, arready, rvalid, irq})) begin
      $error("x watch: every control output is known before the first clock");
    end else begin
      $display("x watch: control outputs unknown before the first clock, as expected");
    end
  end

  // Count reset clocks, since outputs are known from the second
  always @(posedge clk) begin
    if (!rst_n && reset_clocks < 2) reset_clocks++;
  end

  // Note one unknown output and stop listing after a few
  function automatic void report(input string name, input int index);
    unknowns++;
    if (first_unknown == "") first_unknown = $sformatf("%s[%0d] at %0t", name, index, $time);
    if (unknowns <= REPORT_LIMIT) begin
      $error("x watch: %s[%0d] is unknown after %0d clocks", name, index, watched);
    end
  endfunction

  // Check every control output each clock, and a port's beat fields while it is valid
  always @(negedge clk) begin
    if (reset_clocks >= 2) begin
      watched++;
      for (int i = 0; i < NUM_PIPES; i++) begin
        if ($isunknown(s_tready[i])) report("s_tready", i);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ($isunknown(m_tvalid[p])) report("m_tvalid", p);
        else if (m_tvalid[p] && $isunknown({m_tlast[p], m_tkeep[p], m_tuser[p]})) report("m_beat", p);
      end
      if ($isunknown({awready, wready, bvalid, arready, rvalid, irq})) report("s_axil_control", 0);
      if (bvalid === 1'b1 && $isunknown(bresp)) report("s_axil_bresp", 0);
      if (rvalid === 1'b1 && $isunknown({rdata, rresp})) report("s_axil_rdata", 0);
    end
  end

  final begin
    if (unknowns == 0) begin
      $display("x watch: %0d clocks watched, no unknown output", watched);
    end else begin
      $display("x watch: %0d clocks watched, %0d unknown outputs, the first %s", watched, unknowns,
               first_unknown);
    end
  end

endmodule
