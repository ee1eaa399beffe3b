// Top-level cover points

module gt_tb_cover (
    input logic clk,
    input logic rst_n,
    input logic s0_tvalid,
    input logic s0_tready,
    input logic [63:0] s0_tkeep,
    input logic s0_tlast,
    input logic [21:0] s0_tuser,
    input logic s1_tvalid,
    input logic s1_tready,
    input logic [63:0] s1_tkeep,
    input logic s1_tlast,
    input logic [21:0] s1_tuser,
    input logic s2_tvalid,
    input logic s2_tready,
    input logic [63:0] s2_tkeep,
    input logic s2_tlast,
    input logic [21:0] s2_tuser,
    input logic s3_tvalid,
    input logic s3_tready,
    input logic [63:0] s3_tkeep,
    input logic s3_tlast,
    input logic [21:0] s3_tuser,
    input logic m0_tvalid,
    input logic m0_tready,
    input logic m0_tlast,
    input logic [0:0] m0_tuser,
    input logic m1_tvalid,
    input logic m1_tready,
    input logic m1_tlast,
    input logic [0:0] m1_tuser,
    input logic m2_tvalid,
    input logic m2_tready,
    input logic m2_tlast,
    input logic [0:0] m2_tuser,
    input logic m3_tvalid,
    input logic m3_tready,
    input logic m3_tlast,
    input logic [0:0] m3_tuser,
    input logic [63:0] ptp_ns,
    input logic ptp_step,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [1:0] s_axil_rresp,
    input logic irq
);

  localparam int PIPES = 4;
  localparam int PORTS = 4;
  localparam logic [1:0] SLVERR = 2'b10;

  // Pipes and ports as arrays
  logic in_valid[PIPES];
  logic in_ready[PIPES];
  logic [63:0] in_keep[PIPES];
  logic in_last[PIPES];
  logic [21:0] in_user[PIPES];
  logic out_valid[PORTS];
  logic out_ready[PORTS];
  logic out_last[PORTS];
  logic out_abort[PORTS];

  assign in_valid = '{s0_tvalid, s1_tvalid, s2_tvalid, s3_tvalid};
  assign in_ready = '{s0_tready, s1_tready, s2_tready, s3_tready};
  assign in_keep = '{s0_tkeep, s1_tkeep, s2_tkeep, s3_tkeep};
  assign in_last = '{s0_tlast, s1_tlast, s2_tlast, s3_tlast};
  assign in_user = '{s0_tuser, s1_tuser, s2_tuser, s3_tuser};
  assign out_valid = '{m0_tvalid, m1_tvalid, m2_tvalid, m3_tvalid};
  assign out_ready = '{m0_tready, m1_tready, m2_tready, m3_tready};
  assign out_last = '{m0_tlast, m1_tlast, m2_tlast, m3_tlast};
  assign out_abort = '{m0_tuser[0], m1_tuser[0], m2_tuser[0], m3_tuser[0]};

  // Initialization seen since reset, from the first ingress ready
  logic opened;
  always_ff @(posedge clk) begin
    if (!rst_n) opened <= 1'b0;
    else if (s0_tready || s1_tready || s2_tready || s3_tready) opened <= 1'b1;
  end

  // Frames in progress and their lengths
  logic in_frame[PIPES];
  int unsigned in_bytes[PIPES];
  logic out_frame[PORTS];
  logic [PIPES-1:0] last_taken;

  always_ff @(posedge clk) begin
    for (int i = 0; i < PIPES; i++) begin
      if (!rst_n) begin
        in_frame[i] <= 1'b0;
        in_bytes[i] <= 0;
      end else if (in_valid[i] && in_ready[i]) begin
        in_frame[i] <= !in_last[i];
        in_bytes[i] <= in_last[i] ? 0 : in_bytes[i] + 64;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) out_frame[p] <= 1'b0;
      else if (out_valid[p] && out_ready[p]) out_frame[p] <= !out_last[p];
    end
  end

  always_comb
    for (int i = 0; i < PIPES; i++) last_taken[i] = rst_n && in_valid[i] && in_ready[i] && in_last[i];

  // Ingress frames by pipe, class and length
  covergroup ingress_frame_cg with function sample (int pipe, logic [3:0] frame_class);
    cp_pipe: coverpoint pipe {bins pipe[] = {[0 : PIPES - 1]};}
    cp_class: coverpoint frame_class {
      bins best_effort = {[0 : 7]};
      bins transit = {8};
      bins pe = {9};
      bins bad = {[10 : 15]};
    }
    pipe_x_class: cross cp_pipe, cp_class;
  endgroup

  covergroup ingress_length_cg with function sample (int unsigned bytes);
    cp_bytes: coverpoint bytes {
      bins runt = {[1 : 59]};
      bins one_beat = {[60 : 64]};
      bins standard = {[65 : 1518]};
      bins jumbo = {[1519 : 9211]};
      bins largest = {9212};
      bins giant = {[9213 : $]};
    }
  endgroup

  ingress_frame_cg ingress_frames = new();
  ingress_length_cg ingress_lengths = new();

  // Sample each frame on its first and last beats
  always @(posedge clk) begin
    for (int i = 0; i < PIPES; i++) begin
      if (rst_n && in_valid[i] && in_ready[i]) begin
        if (!in_frame[i]) ingress_frames.sample(i, in_user[i][21:18]);
        if (in_last[i]) ingress_lengths.sample(in_bytes[i] + 32'($countones(in_keep[i])));
      end
    end
  end

  // Ingress handshakes
  for (genvar i = 0; i < PIPES; i++) begin : g_pipe
    c_ingress_stall :
    cover property (@(posedge clk) disable iff (!rst_n) opened && in_valid[i] && !in_ready[i]);
    c_ingress_pause :
    cover property (@(posedge clk) disable iff (!rst_n) in_frame[i] && !in_valid[i]);
    c_reset_mid_frame :
    cover property (@(posedge clk) in_frame[i] && !rst_n);
  end

  c_four_last_beats :
  cover property (@(posedge clk) last_taken == '1);

  // Egress handshakes and aborts
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    c_egress_stall :
    cover property (@(posedge clk) disable iff (!rst_n) !out_frame[p] && out_valid[p] && !out_ready[p]);
    c_egress_abort :
    cover property (@(posedge clk) disable iff (!rst_n) out_valid[p] && out_ready[p] && out_last[p] && out_abort[p]);
    c_egress_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n)
        out_valid[p] && out_ready[p] && out_last[p] ##1 out_valid[p] && out_ready[p]);
    c_reset_mid_egress :
    cover property (@(posedge clk) out_frame[p] && !rst_n);
  end

  // Control port
  logic write_open;
  logic read_open;
  logic first_clock;

  always_ff @(posedge clk) begin
    first_clock <= !rst_n;
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) write_open <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) read_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
    end
  end

  c_axil_write_and_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_wvalid && s_axil_arvalid && s_axil_awready && s_axil_arready);
  c_axil_data_before_address :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_axil_partial_strobes :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && s_axil_wready && s_axil_wstrb != 4'hF);
  c_axil_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bready && s_axil_bresp == SLVERR);
  c_axil_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && s_axil_rready && s_axil_rresp == SLVERR);
  c_axil_write_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  c_axil_read_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);
  c_axil_first_clock :
  cover property (@(posedge clk) rst_n && first_clock && (s_axil_awvalid || s_axil_arvalid));
  c_reset_access_open :
  cover property (@(posedge clk) !rst_n && (write_open || read_open));

  // Interrupt and node time
  c_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);
  c_irq_fall :
  cover property (@(posedge clk) disable iff (!rst_n) irq ##1 !irq);

  logic [63:0] ptp_before;
  always_ff @(posedge clk) ptp_before <= ptp_ns;

  c_ptp_step_forward :
  cover property (@(posedge clk) disable iff (!rst_n) ptp_step && ptp_ns > ptp_before + 64'd3);
  c_ptp_step_back :
  cover property (@(posedge clk) disable iff (!rst_n) ptp_step && ptp_ns < ptp_before);

endmodule

bind gt_tcqf_top gt_tb_cover cover_points (.*);
