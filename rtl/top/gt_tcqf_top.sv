// Goji-TCQF top level

module gt_tcqf_top
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress pipe 0
    input  logic                 s0_tvalid,
    output logic                 s0_tready,
    input  logic [   DATA_W-1:0] s0_tdata,
    input  logic [   KEEP_W-1:0] s0_tkeep,
    input  logic                 s0_tlast,
    input  logic [IN_USER_W-1:0] s0_tuser,

    // Ingress pipe 1
    input  logic                 s1_tvalid,
    output logic                 s1_tready,
    input  logic [   DATA_W-1:0] s1_tdata,
    input  logic [   KEEP_W-1:0] s1_tkeep,
    input  logic                 s1_tlast,
    input  logic [IN_USER_W-1:0] s1_tuser,

    // Ingress pipe 2
    input  logic                 s2_tvalid,
    output logic                 s2_tready,
    input  logic [   DATA_W-1:0] s2_tdata,
    input  logic [   KEEP_W-1:0] s2_tkeep,
    input  logic                 s2_tlast,
    input  logic [IN_USER_W-1:0] s2_tuser,

    // Ingress pipe 3
    input  logic                 s3_tvalid,
    output logic                 s3_tready,
    input  logic [   DATA_W-1:0] s3_tdata,
    input  logic [   KEEP_W-1:0] s3_tkeep,
    input  logic                 s3_tlast,
    input  logic [IN_USER_W-1:0] s3_tuser,

    // Egress port 0
    output logic                  m0_tvalid,
    input  logic                  m0_tready,
    output logic [    DATA_W-1:0] m0_tdata,
    output logic [    KEEP_W-1:0] m0_tkeep,
    output logic                  m0_tlast,
    output logic [OUT_USER_W-1:0] m0_tuser,

    // Egress port 1
    output logic                  m1_tvalid,
    input  logic                  m1_tready,
    output logic [    DATA_W-1:0] m1_tdata,
    output logic [    KEEP_W-1:0] m1_tkeep,
    output logic                  m1_tlast,
    output logic [OUT_USER_W-1:0] m1_tuser,

    // Egress port 2
    output logic                  m2_tvalid,
    input  logic                  m2_tready,
    output logic [    DATA_W-1:0] m2_tdata,
    output logic [    KEEP_W-1:0] m2_tkeep,
    output logic                  m2_tlast,
    output logic [OUT_USER_W-1:0] m2_tuser,

    // Egress port 3
    output logic                  m3_tvalid,
    input  logic                  m3_tready,
    output logic [    DATA_W-1:0] m3_tdata,
    output logic [    KEEP_W-1:0] m3_tkeep,
    output logic                  m3_tlast,
    output logic [OUT_USER_W-1:0] m3_tuser,

    // Node time
    input logic [TIME_W-1:0] ptp_ns,
    input logic [FRAC_W-1:0] ptp_frac,
    input logic              ptp_step,

    // Control
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   irq
);

  localparam int BLOCKS_W = gt_qm_pkg::BLOCK_W + 1;

  // Unit boundaries
  gt_axis_if ingress[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_axis_if #(
      .USER_W(OUT_USER_W)
  ) mac[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_parse_if parse[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_decision_if decisions[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_table_if iface_table[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_table_if flow_table[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_decision_if pe_decision[NUM_PIPES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic [NUM_PIPES-1:0] pe_hold;
  logic [NUM_PIPES-1:0] pe_init_done;
  logic                 statistics_init_done;
  logic [NUM_PIPES-1:0] port_tvalid;
  logic [NUM_PIPES-1:0] port_tready;
  logic [NUM_PIPES-1:0] lane_tvalid;
  logic [NUM_PIPES-1:0] lane_tready;
  gt_egress_if egress[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_timer_if timer[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_queue_port_if queue_port[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_depart_if depart[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_port_stat_if port_stat[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_store_if store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cell_event_if cell_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_acct_move_if acct_move (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_enq_if enq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_commit_if commits (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_reclaim_if reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_counter_if counters (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_occupancy_if occupancy (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Unit events
  logic                                          buffer_init_done;
  logic         [          11:0]                 buffer_ecc_corrected;
  logic         [ NUM_PORTS-1:0]                 buffer_ecc_data;
  logic         [           7:0]                 buffer_ecc_fatal;
  logic         [ NUM_PIPES-1:0]                 admit_drop_valid;
  logic         [ NUM_PIPES-1:0][    PORT_W-1:0] admit_drop_port;
  drop_reason_e [ NUM_PIPES-1:0]                 admit_drop_reason;
  // Dropped lengths are read by the top-level checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ NUM_PIPES-1:0][     LEN_W-1:0] admit_drop_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          list_drop_valid;
  logic         [    PORT_W-1:0]                 list_drop_port;
  drop_reason_e                                  list_drop_reason;
  logic         [CELL_CNT_W-1:0]                 list_drop_frames;
  logic                                          demote_valid;
  logic         [    PORT_W-1:0]                 demote_port;
  logic         [CELL_CNT_W-1:0]                 demote_frames;
  logic         [ NUM_PORTS-1:0]                 peak_valid;
  logic         [ NUM_PORTS-1:0][   CYCLE_W-1:0] peak_cycle;
  logic         [ NUM_PORTS-1:0][CELL_CNT_W-1:0] peak_cells;
  logic                                          queue_ecc_single;
  logic                                          queue_ecc_double;
  logic         [ NUM_PORTS-1:0]                 swap_event;
  logic         [ NUM_PORTS-1:0]                 swap_break;
  logic         [ NUM_PORTS-1:0]                 resync_event;
  logic         [  BLOCKS_W-1:0]                 blocks_used;
  logic                                          queue_lost;
  logic                                          queue_overrun;
  logic                                          pairing_error;

  // Gate the pipes until initialization ends and on regulator holds
  gt_ingress_gate u_ingress_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_tvalid         (port_tvalid),
      .port_tready         (port_tready),
      .lane_tvalid         (lane_tvalid),
      .lane_tready         (lane_tready),
      .hold                (pe_hold),
      .buffer_init_done    (buffer_init_done),
      .regulator_init_done (pe_init_done),
      .statistics_init_done(statistics_init_done),
      .init_done           (cfg.init_done)
  );

  // Connect the gate to the pipe ports
  assign port_tvalid       = {s3_tvalid, s2_tvalid, s1_tvalid, s0_tvalid};
  assign s0_tready         = port_tready[0];
  assign s1_tready         = port_tready[1];
  assign s2_tready         = port_tready[2];
  assign s3_tready         = port_tready[3];

  // Pipe 0 ports
  assign ingress[0].tvalid = lane_tvalid[0];
  assign ingress[0].tdata  = s0_tdata;
  assign ingress[0].tkeep  = s0_tkeep;
  assign ingress[0].tlast  = s0_tlast;
  assign ingress[0].tuser  = s0_tuser;
  assign lane_tready[0]    = ingress[0].tready;

  // Pipe 1 ports
  assign ingress[1].tvalid = lane_tvalid[1];
  assign ingress[1].tdata  = s1_tdata;
  assign ingress[1].tkeep  = s1_tkeep;
  assign ingress[1].tlast  = s1_tlast;
  assign ingress[1].tuser  = s1_tuser;
  assign lane_tready[1]    = ingress[1].tready;

  // Pipe 2 ports
  assign ingress[2].tvalid = lane_tvalid[2];
  assign ingress[2].tdata  = s2_tdata;
  assign ingress[2].tkeep  = s2_tkeep;
  assign ingress[2].tlast  = s2_tlast;
  assign ingress[2].tuser  = s2_tuser;
  assign lane_tready[2]    = ingress[2].tready;

  // Pipe 3 ports
  assign ingress[3].tvalid = lane_tvalid[3];
  assign ingress[3].tdata  = s3_tdata;
  assign ingress[3].tkeep  = s3_tkeep;
  assign ingress[3].tlast  = s3_tlast;
  assign ingress[3].tuser  = s3_tuser;
  assign lane_tready[3]    = ingress[3].tready;

  // Port 0 ports
  assign m0_tvalid         = mac[0].tvalid;
  assign m0_tdata          = mac[0].tdata;
  assign m0_tkeep          = mac[0].tkeep;
  assign m0_tlast          = mac[0].tlast;
  assign m0_tuser          = mac[0].tuser;
  assign mac[0].tready     = m0_tready;

  // Port 1 ports
  assign m1_tvalid         = mac[1].tvalid;
  assign m1_tdata          = mac[1].tdata;
  assign m1_tkeep          = mac[1].tkeep;
  assign m1_tlast          = mac[1].tlast;
  assign m1_tuser          = mac[1].tuser;
  assign mac[1].tready     = m1_tready;

  // Port 2 ports
  assign m2_tvalid         = mac[2].tvalid;
  assign m2_tdata          = mac[2].tdata;
  assign m2_tkeep          = mac[2].tkeep;
  assign m2_tlast          = mac[2].tlast;
  assign m2_tuser          = mac[2].tuser;
  assign mac[2].tready     = m2_tready;

  // Port 3 ports
  assign m3_tvalid         = mac[3].tvalid;
  assign m3_tdata          = mac[3].tdata;
  assign m3_tkeep          = mac[3].tkeep;
  assign m3_tlast          = mac[3].tlast;
  assign m3_tuser          = mac[3].tuser;
  assign mac[3].tready     = m3_tready;

  // Ingress path, one parser and mapper per pipe
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    gt_parser u_parser (
        .clk  (clk),
        .rst_n(rst_n),
        .axis (ingress[pipe]),
        .cfg  (cfg),
        .cycle(cycle),
        .parse(parse[pipe])
    );

    gt_mapper #(
        .PIPE(pipe)
    ) u_mapper (
        .clk        (clk),
        .rst_n      (rst_n),
        .parse      (parse[pipe]),
        .cfg        (cfg),
        .cycle      (cycle),
        .iface_table(iface_table[pipe]),
        .pe_outcome (pe_decision[pipe]),
        .outcome    (decisions[pipe])
    );

    // Regulate DetNet-PE frames in the default build
`ifndef GT_MPLS_ONLY
    gt_pe_regulator #(
        .PIPE(pipe)
    ) u_pe_regulator (
        .clk       (clk),
        .rst_n     (rst_n),
        .parse     (parse[pipe]),
        .cfg       (cfg),
        .cycle     (cycle),
        .flow_table(flow_table[pipe]),
        .outcome   (pe_decision[pipe]),
        .hold      (pe_hold[pipe]),
        .init_done (pe_init_done[pipe])
    );
`else
    // Tie off the regulator in the MPLS-only build
    assign pe_decision[pipe].valid    = 1'b0;
    assign pe_decision[pipe].decision = '0;
    assign pe_hold[pipe]              = 1'b0;
    assign pe_init_done[pipe]         = 1'b1;
    assign flow_table[pipe].ack       = 1'b0;
    assign flow_table[pipe].rdata     = '0;
`endif
  end

  // Shared buffer
  gt_buffer_manager u_buffer_manager (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingress          (ingress),
      .store            (store),
      .cells            (cell_event),
      .commit           (commits),
      .egress           (egress),
      .reclaim          (reclaim),
      .cfg              (cfg),
      .init_done        (buffer_init_done),
      .ecc_corrected    (buffer_ecc_corrected),
      .ecc_uncorrectable(buffer_ecc_data),
      .ecc_fatal        (buffer_ecc_fatal)
  );

  // Verdicts and accounts
  gt_admission u_admission (
      .clk           (clk),
      .rst_n         (rst_n),
      .decision      (decisions),
      .store         (store),
      .cell_event    (cell_event),
      .acct_move     (acct_move),
      .enq           (enq),
      .cfg           (cfg),
      .drop_valid    (admit_drop_valid),
      .drop_port     (admit_drop_port),
      .drop_reason   (admit_drop_reason),
      .drop_bytes    (admit_drop_bytes),
      .admit_valid   (),
      .inflight_cells(occupancy.inflight),
      .reserve_used  (occupancy.reserve_used),
      .shared_used   (occupancy.shared_used),
      .class_used    (occupancy.class_used),
      .reclaim_cells (occupancy.reclaim_used),
      .group_floor   (occupancy.group_floor),
      .align_error   (pairing_error)
  );

  // Queues
  gt_queue_manager u_queue_manager (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq             (enq),
      .port_if         (queue_port),
      .acct_move       (acct_move),
      .reclaim         (reclaim),
      .cycle           (cycle),
      .cfg             (cfg),
      .queue_frames    (),
      .queue_cells     (occupancy.queue_cells),
      .queue_bytes     (),
      .peak_valid      (peak_valid),
      .peak_cycle      (peak_cycle),
      .peak_cells      (peak_cells),
      .stale_drop_valid(),
      .stale_drop_bytes(),
      .list_drop_valid (list_drop_valid),
      .list_drop_port  (list_drop_port),
      .list_drop_reason(list_drop_reason),
      .list_drop_frames(list_drop_frames),
      .list_drop_bytes (),
      .demote_valid    (demote_valid),
      .demote_port     (demote_port),
      .demote_frames   (demote_frames),
      .demote_bytes    (),
      .reclaim_valid   (),
      .reclaim_port    (),
      .reclaim_bytes   (),
      .blocks_used     (blocks_used),
      .tail_overflow   (queue_lost),
      .block_overrun   (queue_overrun),
      .ecc_single      (queue_ecc_single),
      .ecc_double      (queue_ecc_double),
      .fatal           (occupancy.queue_fatal)
  );

  // Occupancy seen by the register block
  assign occupancy.group_free  = cell_event.group_free;
  assign occupancy.blocks_used = 16'(blocks_used);

  // Egress path, one timer, scheduler and rewriter per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    gt_cycle_timer #(
        .PORT(port)
    ) u_cycle_timer (
        .clk         (clk),
        .rst_n       (rst_n),
        .ptp_ns      (ptp_ns),
        .ptp_frac    (ptp_frac),
        .ptp_step    (ptp_step),
        .cfg         (cfg),
        .tmr         (timer[port]),
        .stat        (port_stat[port]),
        .swap_event  (swap_event[port]),
        .swap_break  (swap_break[port]),
        .resync_event(resync_event[port])
    );

    gt_egress_scheduler #(
        .PORT(port)
    ) u_egress_scheduler (
        .clk        (clk),
        .rst_n      (rst_n),
        .tmr        (timer[port]),
        .queues     (queue_port[port]),
        .commit_lane(commits),
        .cycle      (cycle),
        .cfg        (cfg),
        .depart     (depart[port]),
        .stat       (port_stat[port])
    );

    gt_header_rewriter #(
        .PORT(port)
    ) u_header_rewriter (
        .clk   (clk),
        .rst_n (rst_n),
        .rd    (egress[port]),
        .mac   (mac[port]),
        .depart(depart[port]),
        .cfg   (cfg),
        .stat  (port_stat[port])
    );
  end

  // Counters
  gt_statistics u_statistics (
      .clk                 (clk),
      .rst_n               (rst_n),
      .decisions           (decisions),
      .port_events         (port_stat),
      .counters            (counters),
      .admit_drop_valid    (admit_drop_valid),
      .admit_drop_port     (admit_drop_port),
      .admit_drop_reason   (admit_drop_reason),
      .list_drop_valid     (list_drop_valid),
      .list_drop_port      (list_drop_port),
      .list_drop_reason    (list_drop_reason),
      .list_drop_frames    (list_drop_frames),
      .demote_valid        (demote_valid),
      .demote_port         (demote_port),
      .demote_frames       (demote_frames),
      .peak_valid          (peak_valid),
      .peak_cycle          (peak_cycle),
      .peak_cells          (peak_cells),
      .buffer_ecc_corrected(buffer_ecc_corrected),
      .buffer_ecc_data     (buffer_ecc_data),
      .buffer_ecc_fatal    (buffer_ecc_fatal),
      .queue_ecc_single    (queue_ecc_single),
      .queue_ecc_double    (queue_ecc_double),
      .queue_lost          (queue_lost),
      .queue_overrun       (queue_overrun),
      .queue_fatal         (occupancy.queue_fatal),
      .pairing_error       (pairing_error),
      .init_done           (statistics_init_done)
  );

  // Registers and tables
  gt_register_block u_register_block (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg),
      .cycle         (cycle),
      .iface_table   (iface_table),
      .flow_table    (flow_table),
      .counters      (counters),
      .occupancy     (occupancy),
      .swap_event    (swap_event),
      .swap_break    (swap_break),
      .resync_event  (resync_event),
      .irq           (irq)
  );

endmodule
