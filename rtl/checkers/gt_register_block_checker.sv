// Register block checks

module gt_register_block_checker
  import gt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_STRB_W-1:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp,
    input logic                   irq,
    input logic [           11:0] irq_status,
    input logic [           11:0] irq_mask,
    input logic [            3:0] error_status,
    input logic [            3:0] error_mask,
    input logic                   init_done,
    input logic                   counter_req,
    input logic                   counter_ack,
    input logic [AXIL_ADDR_W-1:2] counter_addr,
    input logic                   flow_req,
    input logic [  NUM_PIPES-1:0] flow_reqs,
    input logic [  NUM_PIPES-1:0] flow_acks,
    input logic [           15:0] flow_addr
);

  // A flow table access waits for a table slot, which the regulator grants within 2,050 clocks
  localparam int FLOW_WAIT_MAX = 2050;

  logic [11:0] flow_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !flow_req || (flow_acks != '0)) begin
      flow_wait <= '0;
    end else begin
      flow_wait <= flow_wait + 1'b1;
    end
  end

  // Requests taken and not yet answered
  logic [1:0] writes_addr;
  logic [1:0] writes_data;
  logic [1:0] reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_addr <= '0;
      writes_data <= '0;
      reads       <= '0;
    end else begin
      writes_addr <= writes_addr + 2'(awvalid && awready) - 2'(bvalid && bready);
      writes_data <= writes_data + 2'(wvalid && wready) - 2'(bvalid && bready);
      reads       <= reads + 2'(arvalid && arready) - 2'(rvalid && rready);
    end
  end

  // Ready low in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready)
  else $error("AXI4-Lite ready high in reset");

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bvalid && !rvalid)
  else $error("AXI4-Lite response valid in reset");

  // Manager rules
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("write address changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else $error("write data changed before it was taken");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("read address changed before it was taken");

  // Subordinate rules
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("write response changed before it was taken");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("read data changed before it was taken");

  a_b_has_write :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> (writes_addr == 2'd1) && (writes_data == 2'd1))
  else $error("write response without a whole write");

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> (reads == 2'd1))
  else $error("read data without a read");

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (writes_addr <= 2'd1) && (writes_data <= 2'd1)
      && (reads <= 2'd1))
  else $error("more than one access of a kind held");

  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq}
  ))
  else $error("AXI4-Lite control unknown");

  // Interrupt follows the unmasked bits of both status registers one clock later
  logic irq_cause;

  assign irq_cause = |(irq_status & ~irq_mask) || |(error_status & ~error_mask);

  a_irq_high :
  assert property (@(posedge clk) disable iff (!rst_n) irq_cause |=> irq)
  else $error("interrupt low a clock after an unmasked status bit");

  a_irq_low :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_cause |=> !irq)
  else $error("interrupt high a clock after every status bit was clear or masked");

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else $error("interrupt high after a reset clock");

  // Counter reads
  a_counter_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) counter_req && !counter_ack |=> counter_req && $stable(
      counter_addr
  ))
  else $error("counter read dropped before its acknowledge");

  a_counter_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) counter_ack |-> counter_req)
  else $error("counter acknowledge without a read");

  // Flow table accesses
  a_flow_one_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      flow_reqs
  ) && (flow_req == (flow_reqs != '0)))
  else $error("flow table access sent to more than one pipe");

  a_flow_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) flow_req && ((flow_acks & flow_reqs) == '0) |=>
      flow_req && $stable(
      {flow_reqs, flow_addr}
  ))
  else $error("flow table access dropped before its acknowledge");

  a_flow_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (flow_acks & ~flow_reqs) == '0)
  else $error("flow table acknowledge from a pipe without an access");

  a_flow_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flow_wait <= 12'(FLOW_WAIT_MAX))
  else $error("flow table access waited past its bound");

  a_flow_waits_init :
  assert property (@(posedge clk) disable iff (!rst_n) flow_req |-> init_done)
  else $error("flow table access sent before initialization ended");

endmodule

bind gt_register_block gt_register_block_checker u_register_block_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .awvalid     (s_axil_awvalid),
    .awready     (s_axil_awready),
    .awaddr      (s_axil_awaddr),
    .wvalid      (s_axil_wvalid),
    .wready      (s_axil_wready),
    .wdata       (s_axil_wdata),
    .wstrb       (s_axil_wstrb),
    .bvalid      (s_axil_bvalid),
    .bready      (s_axil_bready),
    .bresp       (s_axil_bresp),
    .arvalid     (s_axil_arvalid),
    .arready     (s_axil_arready),
    .araddr      (s_axil_araddr),
    .rvalid      (s_axil_rvalid),
    .rready      (s_axil_rready),
    .rdata       (s_axil_rdata),
    .rresp       (s_axil_rresp),
    .irq         (irq),
    .irq_status  (irq_status),
    .irq_mask    (irq_mask),
    .error_status(error_status),
    .error_mask  (error_mask),
    .counter_req (counters.req),
    .counter_ack (counters.ack),
    .counter_addr(counters.addr),
    .init_done   (cfg.init_done),
    .flow_req    (u_tables.flow_req),
    .flow_reqs   ({flow_table[3].req, flow_table[2].req, flow_table[1].req, flow_table[0].req}),
    .flow_acks   (u_tables.flow_acks),
    .flow_addr   (flow_table[0].addr)
);
