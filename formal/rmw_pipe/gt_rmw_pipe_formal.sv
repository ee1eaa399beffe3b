// Read-modify-write pipeline proof harness

module gt_rmw_pipe_formal #(
    parameter  int DEPTH       = 4,
    parameter  int WIDTH       = 2,
    parameter  int STEAL_AFTER = 2,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic [ADDR_W-1:0] req_addr,
    input logic              wr_valid,
    input logic [ WIDTH-1:0] wr_data,
    input logic              cfg_req,
    input logic              cfg_we,
    input logic [ADDR_W-1:0] cfg_addr,
    input logic [ WIDTH-1:0] cfg_wdata
);

  logic              req_ready;
  logic              rsp_valid;
  logic [ADDR_W-1:0] rsp_addr;
  logic [ WIDTH-1:0] rsp_data;
  logic              cfg_ack;
  logic [ WIDTH-1:0] cfg_rdata;

  gt_rmw_pipe #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .STEAL_AFTER(STEAL_AFTER)
  ) u_dut (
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

`ifdef FORMAL
  localparam int WAIT_W = $clog2(STEAL_AFTER + 2);

  logic              started = 1'b0;
  logic [ADDR_W-1:0] watch_addr;
  logic              past_rst_n;
  logic              past_cfg_waiting;
  logic              past_cfg_we;
  logic [ADDR_W-1:0] past_cfg_addr;
  logic [ WIDTH-1:0] past_cfg_wdata;

  // Expected slots, two deep
  logic              user_take;
  logic              cfg_take;
  logic              cfg_taken;
  logic [       1:0] slot_user;
  logic [       1:0] slot_cfg;
  logic [ADDR_W-1:0] slot_addr           [2];
  logic [WAIT_W-1:0] cfg_wait;

  // Last value written to the watched entry
  logic              shadow_valid = 1'b0;
  logic [ WIDTH-1:0] shadow_value;

  // Start in reset and watch one entry chosen once
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_addr <= watch_addr;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Update only with read data, and hold a table access until it is acknowledged
  always_ff @(posedge clk) begin
    past_rst_n       <= rst_n;
    past_cfg_waiting <= cfg_req && !cfg_ack;
    past_cfg_we      <= cfg_we;
    past_cfg_addr    <= cfg_addr;
    past_cfg_wdata   <= cfg_wdata;
  end

  always_comb begin
    if (wr_valid) begin
      assume (rsp_valid);
    end
    if (started && past_cfg_waiting && past_rst_n && rst_n) begin
      assume (cfg_req && cfg_we == past_cfg_we && cfg_addr == past_cfg_addr &&
              cfg_wdata == past_cfg_wdata);
    end
  end

  // Take a table access on a clock without a request or on a stolen one
  assign user_take = rst_n && req_valid && req_ready;
  assign cfg_take  = rst_n && cfg_req && !cfg_taken && (!req_valid || !req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_user <= '0;
      slot_cfg  <= '0;
      cfg_taken <= 1'b0;
      cfg_wait  <= '0;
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
      if (cfg_req && !cfg_taken && !cfg_take) begin
        cfg_wait <= cfg_wait + 1'b1;
      end else begin
        cfg_wait <= '0;
      end
    end
  end

  // Follow every write of the watched entry in slot order
  always_ff @(posedge clk) begin
    if (rst_n && rsp_valid && wr_valid && slot_addr[1] == watch_addr) begin
      shadow_valid <= 1'b1;
      shadow_value <= wr_data;
    end else if (rst_n && cfg_ack && cfg_we && slot_addr[1] == watch_addr) begin
      shadow_valid <= 1'b1;
      shadow_value <= cfg_wdata;
    end
  end

  // Closed in reset
  always_comb begin
    if (!rst_n) begin
      assert (!req_ready && !rsp_valid && !cfg_ack);
    end
  end

  // Answer every slot two clocks later, in order, with its address
  always_comb begin
    if (rst_n && started) begin
      assert (rsp_valid == slot_user[1]);
      assert (cfg_ack == slot_cfg[1]);
      if (rsp_valid) begin
        assert (rsp_addr == slot_addr[1]);
      end
    end
  end

  // Present the last value written to the watched entry
  always_comb begin
    if (rst_n && shadow_valid && rsp_valid && slot_addr[1] == watch_addr) begin
      assert (rsp_data == shadow_value);
    end
    if (rst_n && shadow_valid && cfg_ack && !cfg_we && slot_addr[1] == watch_addr) begin
      assert (cfg_rdata == shadow_value);
    end
  end

  // Drop a request slot only to a table access, and serve that access within STEAL_AFTER clocks
  always_comb begin
    if (rst_n && started) begin
      if (!req_ready) begin
        assert (cfg_take);
      end
      assert (32'(cfg_wait) <= STEAL_AFTER);
    end
  end

  // Follow a stolen slot with STEAL_AFTER ready clocks
  logic [WAIT_W-1:0] since_steal;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_steal <= WAIT_W'(STEAL_AFTER);
    end else if (!req_ready) begin
      since_steal <= '0;
    end else if (32'(since_steal) < STEAL_AFTER) begin
      since_steal <= since_steal + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && started && 32'(since_steal) < STEAL_AFTER) begin
      assert (req_ready);
    end
  end
`endif

endmodule
