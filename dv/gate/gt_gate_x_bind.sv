// Unknown-value watch bound into the top level

bind gt_tcqf_top gt_gate_x_watch u_gate_x_watch (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_tready({s3_tready, s2_tready, s1_tready, s0_tready}),
    .m_tvalid({m3_tvalid, m2_tvalid, m1_tvalid, m0_tvalid}),
    .m_tlast ({m3_tlast, m2_tlast, m1_tlast, m0_tlast}),
    .m_tkeep ({m3_tkeep, m2_tkeep, m1_tkeep, m0_tkeep}),
    .m_tuser ({m3_tuser, m2_tuser, m1_tuser, m0_tuser}),
    .awready (s_axil_awready),
    .wready  (s_axil_wready),
    .bvalid  (s_axil_bvalid),
    .bresp   (s_axil_bresp),
    .arready (s_axil_arready),
    .rvalid  (s_axil_rvalid),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp),
    .irq     (irq)
);
