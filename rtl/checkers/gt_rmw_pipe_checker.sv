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
    input logic [ADDR_W-1:0] req_addr,
    input logic              rsp_valid,
    input logic [ADDR_W-1:0] rsp_addr,
    input logic [ WIDTH-1:0] rsp_data,
    input logic              wr_valid,
    input logic [ WIDTH-1:0] wr_data,
    input logic              cfg_req,
    input logic              cfg_we,
    input logic [ADDR_W-1:0] cfg_addr,
    input logic [ WIDTH-1:0] cfg_wdata,
    input logic              cfg_ack,
    input logic [ WIDTH-1:0] cfg_rdata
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

  // Slots, latency and latest value against a shadow table, also proved formally
  localparam int ENTRIES = 2 ** ADDR_W;

  logic               user_take;
  logic               cfg_take;
  logic               cfg_taken;
  logic [        1:0] slot_user;
  logic [        1:0] slot_cfg;
  logic [ ADDR_W-1:0] slot_addr    [      2];
  int                 cfg_wait;
  logic [ENTRIES-1:0] shadow_known;
  logic [  WIDTH-1:0] shadow_value [ENTRIES];
  logic [  WIDTH-1:0] shadow_rsp;
  logic [  WIDTH-1:0] shadow_cfg;

  // Take a table access on a clock without a request or on a stolen one
  assign user_take = req_valid && req_ready;
  assign cfg_take  = cfg_req && !cfg_taken && (!req_valid || !req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_user <= '0;
      slot_cfg  <= '0;
      cfg_taken <= 1'b0;
      cfg_wait  <= 0;
    end else begin
      slot_user    <= {slot_user[0], user_take};
      slot_cfg     <= {slot_cfg[0], cfg_take};
      slot_addr[0] <= cfg_take ? cfg_addr : req_addr;
      slot_addr[1] <= slot_addr[0];
      if (cfg_take) begin
        cfg_taken <= 1'b1;
      end else if (cfg_ack) begin
        cfg_taken <= 1'b0;
      end
      cfg_wait <= (cfg_req && !cfg_taken && !cfg_take) ? cfg_wait + 1 : 0;
    end
  end

  // Record every write in slot order, and forget the table on reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (rsp_valid && wr_valid) begin
      shadow_known[slot_addr[1]] <= 1'b1;
      shadow_value[slot_addr[1]] <= wr_data;
    end else if (cfg_ack && cfg_we) begin
      shadow_known[slot_addr[1]] <= 1'b1;
      shadow_value[slot_addr[1]] <= cfg_wdata;
    end
  end

  assign shadow_rsp = shadow_value[slot_addr[1]];
  assign shadow_cfg = shadow_value[slot_addr[1]];

  a_rsp_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rsp_valid == slot_user[1])
  else $error("read data not two clocks after its request");

  a_rsp_addr :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rsp_valid |-> rsp_addr == slot_addr[1])
  else $error("read data for address %0d, request was for %0d", rsp_addr, slot_addr[1]);

  a_rsp_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rsp_valid && shadow_known[slot_addr[1]] |-> rsp_data === shadow_rsp)
  else $error("address %0d reads %h, last written %h", rsp_addr, rsp_data, shadow_rsp);

  a_cfg_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cfg_ack == slot_cfg[1])
  else $error("table access not acknowledged two clocks after its slot");

  a_cfg_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cfg_ack && !cfg_we && shadow_known[slot_addr[1]] |-> cfg_rdata === shadow_cfg)
  else $error("table read of %0d gives %h, last written %h", slot_addr[1], cfg_rdata, shadow_cfg);

  a_slot_lost_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !req_ready |-> cfg_take)
  else $error("request slot dropped without a table access");

  a_access_served :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cfg_wait <= STEAL_AFTER)
  else $error("table access waited %0d clocks", cfg_wait);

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
    .req_addr (req_addr),
    .rsp_valid(rsp_valid),
    .rsp_addr (rsp_addr),
    .rsp_data (rsp_data),
    .wr_valid (wr_valid),
    .wr_data  (wr_data),
    .cfg_req  (cfg_req),
    .cfg_we   (cfg_we),
    .cfg_addr (cfg_addr),
    .cfg_wdata(cfg_wdata),
    .cfg_ack  (cfg_ack),
    .cfg_rdata(cfg_rdata)
);
