// Top-level checks

module gt_tcqf_top_checker
  import gt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic [NUM_PIPES-1:0] s_tready,
    input logic [NUM_PIPES-1:0] lane_tvalid,
    input logic [NUM_PIPES-1:0] lane_tready
);

  // Ingress closed in reset and until initialization ends
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_tready == '0)
  else $error("ingress tready high in reset");

  a_tready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> s_tready == '0)
  else $error("ingress tready high before initialization ended");

  a_no_beat_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (lane_tvalid & lane_tready) == '0)
  else $error("ingress beat taken inside the subsystem before initialization ended");

endmodule

bind gt_tcqf_top gt_tcqf_top_checker u_tcqf_top_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (cfg.init_done),
    .s_tready   ({s3_tready, s2_tready, s1_tready, s0_tready}),
    .lane_tvalid({ingress[3].tvalid, ingress[2].tvalid, ingress[1].tvalid, ingress[0].tvalid}),
    .lane_tready({ingress[3].tready, ingress[2].tready, ingress[1].tready, ingress[0].tready})
);
