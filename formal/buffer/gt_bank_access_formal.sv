// Buffer manager bank access proof harness

module gt_bank_access_formal
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [NUM_PIPES-1:0]             in_valid,
    input logic     [NUM_PIPES-1:0][DATA_W-1:0] in_data,
    input logic     [NUM_PIPES-1:0][KEEP_W-1:0] in_keep,
    input logic     [NUM_PIPES-1:0]             in_last,
    input in_user_t [NUM_PIPES-1:0]             in_user,

    input logic [NUM_PIPES-1:0] verdict_valid,
    input logic [NUM_PIPES-1:0] release_frame,
    input qid_t [NUM_PIPES-1:0] verdict_queue,

    input logic    [NUM_PORTS-1:0] commit_valid,
    input commit_t [NUM_PORTS-1:0] commit_in,
    input logic    [NUM_PORTS-1:0] out_ready,

    input logic               reclaim_valid,
    input desc_t              reclaim_desc,
    input logic  [PORT_W-1:0] reclaim_port,

    input logic     inject_valid,
    input mem_sel_e inject_mem,
    input logic     inject_double
);

  logic                 init_done;
  logic [         11:0] ecc_corrected;
  logic [NUM_PORTS-1:0] ecc_uncorrectable;
  logic [          7:0] ecc_fatal;

  gt_axis_if ingress[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_store_if store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cell_event_if cells (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_commit_if commit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_egress_if egress[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_reclaim_if reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Drive every input of the unit from the harness inputs
  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_ingress
    assign ingress[w].tvalid = in_valid[w];
    assign ingress[w].tdata  = in_data[w];
    assign ingress[w].tkeep  = in_keep[w];
    assign ingress[w].tlast  = in_last[w];
    assign ingress[w].tuser  = in_user[w];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egress
    assign egress[p].ready = out_ready[p];
  end

  assign store.verdict_valid = verdict_valid;
  assign store.release_frame = release_frame;
  assign store.verdict_queue = verdict_queue;
  assign commit.valid = commit_valid;
  assign commit.commit = commit_in;
  assign reclaim.valid = reclaim_valid;
  assign reclaim.desc = reclaim_desc;
  assign reclaim.port = reclaim_port;
  assign cfg.port_cfg = '0;
  assign cfg.global_cfg = '0;
  assign cfg.swap_arm = '0;
  assign cfg.swap_bcount = '0;
  assign cfg.init_done = init_done;
  assign cfg.iface_enable = '0;
  assign cfg.iface_tag_mode = '0;
  assign cfg.inject_valid = inject_valid;
  assign cfg.inject_mem = inject_mem;
  assign cfg.inject_double = inject_double;

  gt_buffer_manager u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingress          (ingress),
      .store            (store),
      .cells            (cells),
      .commit           (commit),
      .egress           (egress),
      .reclaim          (reclaim),
      .cfg              (cfg),
      .init_done        (init_done),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_fatal        (ecc_fatal)
  );

`ifdef FORMAL
  logic [1:0] reset_count = '0;
  logic started;
  logic unit_rst_n;
  logic [3:0] count;
  logic [GROUP_W-1:0] window;
  logic [POS_W-1:0] position;
  logic [NUM_PIPES-1:0] lane_write;
  logic [NUM_PORTS-1:0][BEATS_PER_CELL-1:0] lane_read;
  logic [NUM_PORTS-1:0] lane_link;

  // Hold reset for the first two clocks, so that every lane has settled into reset
  always_ff @(posedge clk) begin
    if (!started) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  assign started = (reset_count == 2'd2);

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Follow the unit into and out of reset one clock after rst_n
  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Count clocks from reset as the rotation of the specification does
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end

  assign window   = count[3:2];
  assign position = count[1:0];

  // Gather the accesses each lane asks for, and check that every lane counts the same rotation
  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_write_lane
    assign lane_write[w] = u_dut.g_write[w].u_lane.write_valid;

    always_comb begin
      if (started && unit_rst_n) begin
        assert (u_dut.g_write[w].u_lane.phase == count);
      end
    end
  end

  for (genvar r = 0; r < NUM_PORTS; r++) begin : g_read_lane
    assign lane_read[r] = u_dut.g_read[r].u_lane.read_valid;
    assign lane_link[r] = u_dut.g_read[r].u_lane.link_read_valid;

    always_comb begin
      if (started && unit_rst_n) begin
        assert (u_dut.g_read[r].u_lane.phase == count);
      end
    end
  end

  // Route every lane's access to the group it owns, write at the position of the clock only, read
  // any other position, and give the link port to one reader
  always_comb begin
    if (started && unit_rst_n) begin
      assert (u_dut.write_pos == position);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        assert (u_dut.bank_write_valid[g] == lane_write[GROUP_W'(g)-window]);
        assert (u_dut.bank_read_valid[g] == lane_read[GROUP_W'(g)-window-GROUP_W'(2)]);
        assert (!u_dut.bank_read_valid[g][position]);
        assert (u_dut.reader_link[g] == lane_link[GROUP_W'(g)-window-GROUP_W'(2)]);
        assert (u_dut.walk_link_valid[g] == u_dut.u_walker.link_read_valid[g]);
        assert (!(u_dut.reader_link[g] && u_dut.walk_link_valid[g]));
      end
    end
  end

  // Reach a clock that takes every bank, and one on which the walker and a read lane read links
  always_comb begin
    if (started && unit_rst_n) begin
      cover ((u_dut.bank_write_valid == '1) && ($countones(u_dut.bank_read_valid) == 12));
      cover ((u_dut.reader_link != '0) && (u_dut.walk_link_valid != '0));
    end
  end
`endif

endmodule
