// Read-modify-write pipeline with forwarding

module gt_rmw_pipe #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int STEAL_AFTER = 1023,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    // Requests
    input  logic              req_valid,
    output logic              req_ready,
    input  logic [ADDR_W-1:0] req_addr,
    // Read data, gt_pkg::RMW_LATENCY clocks after the request
    output logic              rsp_valid,
    output logic [ADDR_W-1:0] rsp_addr,
    output logic [ WIDTH-1:0] rsp_data,
    // Update, on the same clock as the read data
    input  logic              wr_valid,
    input  logic [ WIDTH-1:0] wr_data,
    // Table access
    input  logic              cfg_req,
    input  logic              cfg_we,
    input  logic [ADDR_W-1:0] cfg_addr,
    input  logic [ WIDTH-1:0] cfg_wdata,
    output logic              cfg_ack,
    output logic [ WIDTH-1:0] cfg_rdata
);

  localparam int WAIT_W = $clog2(STEAL_AFTER + 1) + 1;
  localparam logic [WAIT_W-1:0] STEAL_WAIT = WAIT_W'(STEAL_AFTER);

  // Table access state
  logic              cfg_busy;
  logic [WAIT_W-1:0] cfg_wait;
  logic              cfg_pending;
  logic              cfg_steal;
  logic              cfg_issue;

  // Stage 0
  logic              user_issue;
  logic              issue_valid;
  logic [ADDR_W-1:0] issue_addr;

  // Stage 1
  logic              s1_valid;
  logic              s1_user;
  logic [ADDR_W-1:0] s1_addr;
  logic              s1_forward;
  logic [ WIDTH-1:0] s1_forward_data;
  logic [ WIDTH-1:0] ram_rd_data;

  // Stage 2
  logic              s2_valid;
  logic              s2_user;
  logic [ADDR_W-1:0] s2_addr;
  logic [ WIDTH-1:0] s2_data;
  logic              s2_write;
  logic [ WIDTH-1:0] s2_write_data;

  // Give a table access a free slot, or steal one after STEAL_AFTER clocks of waiting
  assign cfg_pending = rst_n && cfg_req && !cfg_busy;
  assign cfg_steal   = cfg_pending && (cfg_wait == STEAL_WAIT);
  assign req_ready   = rst_n && !cfg_steal;
  assign user_issue  = req_valid && req_ready;
  assign cfg_issue   = cfg_pending && (!req_valid || cfg_steal);
  assign issue_valid = user_issue || cfg_issue;
  assign issue_addr  = cfg_issue ? cfg_addr : req_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_busy <= 1'b0;
      cfg_wait <= '0;
    end else begin
      if (cfg_issue) begin
        cfg_busy <= 1'b1;
      end else if (cfg_ack) begin
        cfg_busy <= 1'b0;
      end
      if (cfg_issue || !cfg_pending) begin
        cfg_wait <= '0;
      end else if (cfg_wait != STEAL_WAIT) begin
        cfg_wait <= cfg_wait + 1'b1;
      end
    end
  end

  // Read the table at stage 0, write it at stage 2
  gt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .wr_en(s2_write),
      .wr_addr(s2_addr),
      .wr_data(s2_write_data),
      .rd_en(issue_valid),
      .rd_addr(issue_addr),
      .rd_data(ram_rd_data)
  );

  // Advance the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_user    <= 1'b0;
      s1_forward <= 1'b0;
      s2_valid   <= 1'b0;
      s2_user    <= 1'b0;
    end else begin
      s1_valid   <= issue_valid;
      s1_user    <= user_issue;
      s1_forward <= s2_write && (s2_addr == issue_addr);
      s2_valid   <= s1_valid;
      s2_user    <= s1_user;
    end
  end

  // Carry the address and the write that the RAM read at stage 0 misses
  always_ff @(posedge clk) begin
    s1_addr <= issue_addr;
    s1_forward_data <= s2_write_data;
  end

  // Take the newest value: the write now at stage 2, the caught write, or the RAM word
  always_ff @(posedge clk) begin
    s2_addr <= s1_addr;
    if (s2_write && (s2_addr == s1_addr)) begin
      s2_data <= s2_write_data;
    end else if (s1_forward) begin
      s2_data <= s1_forward_data;
    end else begin
      s2_data <= ram_rd_data;
    end
  end

  // Write back the update or the table write, and hold both ports closed in reset
  assign s2_write = rst_n && s2_valid && (s2_user ? wr_valid : cfg_we);
  assign s2_write_data = s2_user ? wr_data : cfg_wdata;

  assign rsp_valid = rst_n && s2_valid && s2_user;
  assign rsp_addr = s2_addr;
  assign rsp_data = s2_data;
  assign cfg_ack = rst_n && s2_valid && !s2_user;
  assign cfg_rdata = s2_data;

endmodule
