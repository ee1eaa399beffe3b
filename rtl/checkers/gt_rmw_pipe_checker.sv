// Read-modify-write pipeline checks

module gt_rmw_pipe_checker #(
    parameter int ADDR_W = 10,
    parameter int WIDTH = 64,
    parameter int STEAL_AFTER = 1023
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic              req_ready,
    input logic              rsp_valid,
    input logic              wr_valid,
    input logic              cfg_req,
    input logic              cfg_we,
    input logic [ADDR_W-1:0] cfg_addr,
    input logic [ WIDTH-1:0] cfg_wdata,
    input logic              cfg_ack
);

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_valid, cfg_req}))
  else $error("request valid unknown");

  a_update_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> rsp_valid)
  else $error("update without read data");

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> cfg_req)
  else $error("table access acknowledged without a request");

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req && !cfg_ack |=> cfg_req && $stable(
      {cfg_we, cfg_addr, cfg_wdata}
  ))
  else $error("table access changed before its acknowledge");

  // A stolen slot is followed by at least STEAL_AFTER clocks with the request port ready
  if (STEAL_AFTER > 0) begin : g_steal
    a_steal_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) !req_ready |=> req_ready [* STEAL_AFTER])
    else $error("request slot stolen too often");
  end

endmodule

bind gt_rmw_pipe gt_rmw_pipe_checker #(
    .ADDR_W     (ADDR_W),
    .WIDTH      (WIDTH),
    .STEAL_AFTER(STEAL_AFTER)
) u_rmw_pipe_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .rsp_valid(rsp_valid),
    .wr_valid (wr_valid),
    .cfg_req  (cfg_req),
    .cfg_we   (cfg_we),
    .cfg_addr (cfg_addr),
    .cfg_wdata(cfg_wdata),
    .cfg_ack  (cfg_ack)
);
