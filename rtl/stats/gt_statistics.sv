// Statistics counters

module gt_statistics
  import gt_pkg::*;
#(
    parameter int BUF_CORRECTED_W = 12,
    parameter int BUF_DATA_ERR_W  = NUM_PORTS,
    parameter int BUF_FATAL_W     = 8
) (
    input logic                 clk,
    input logic                 rst_n,
          gt_decision_if.mon    decisions  [NUM_PIPES],
          gt_port_stat_if.stats port_events[NUM_PORTS],
          gt_counter_if.stats   counters,

    // Final verdicts of admission, every dropped frame of a pipe
    input logic         [NUM_PIPES-1:0]             admit_drop_valid,
    input logic         [NUM_PIPES-1:0][PORT_W-1:0] admit_drop_port,
    input drop_reason_e [NUM_PIPES-1:0]             admit_drop_reason,

    // Lists dropped or demoted at a boundary
    input logic                          list_drop_valid,
    input logic         [    PORT_W-1:0] list_drop_port,
    input drop_reason_e                  list_drop_reason,
    input logic         [CELL_CNT_W-1:0] list_drop_frames,
    input logic                          demote_valid,
    input logic         [    PORT_W-1:0] demote_port,
    input logic         [CELL_CNT_W-1:0] demote_frames,

    // Peak cells of a cycle queue, reported when it is detached
    input logic [NUM_PORTS-1:0]                 peak_valid,
    input logic [NUM_PORTS-1:0][   CYCLE_W-1:0] peak_cycle,
    input logic [NUM_PORTS-1:0][CELL_CNT_W-1:0] peak_cells,

    // Memory errors found this clock
    input logic [BUF_CORRECTED_W-1:0] buffer_ecc_corrected,
    input logic [ BUF_DATA_ERR_W-1:0] buffer_ecc_data,
    input logic [    BUF_FATAL_W-1:0] buffer_ecc_fatal,
    input logic                       queue_ecc_single,
    input logic                       queue_ecc_double,

    // Errors that leave unit state unreliable
    input logic queue_lost,
    input logic queue_overrun,
    input logic queue_fatal,
    input logic pairing_error,

    // Sweep of the per-flow counters done
    output logic init_done
);

  // Drop sources: admission verdicts, dropped lists, then per port the scheduler,
  // departure drops and aborts of the rewriter
  localparam int SRC_ADMISSION = 0;
  localparam int SRC_LIST = NUM_PIPES;
  localparam int SRC_PORT = NUM_PIPES + 1;
  localparam int PORT_SRCS = 3;
  localparam int NUM_DROP_SRC = NUM_PIPES + 1 + PORT_SRCS * NUM_PORTS;
  localparam int DELTA_W = CELL_CNT_W + 1;
  localparam int ECC_COUNT_W = $clog2(BUF_CORRECTED_W + BUF_FATAL_W + 2);

  // Kinds of sent frames (DetNet, demoted, best effort) and of interface counters
  localparam int NUM_SENT_KINDS = 3;
  localparam int NUM_IFACE_KINDS = 3;
  localparam int KIND_W = 2;

  // Interface counters, one word of three counters per (interface, port) in every pipe
  localparam int ENTRY_ADDR_W = IF_W + PORT_W;
  localparam int NUM_ENTRIES = NUM_IFS * NUM_PORTS;
  localparam int IFACE_WORD_W = NUM_IFACE_KINDS * COUNTER_W;
  localparam int HALF_SUM_W = COUNTER_W / 2;

  // Over-contract counters of PE flows, 0x48000 + 0x10000 pipe + 8 flow
  localparam logic [2:0] FLOW_COUNTER_PAGE = 3'b100;

  // Counter addresses
  localparam logic [AXIL_ADDR_W-1:0] ADDR_DROP = 20'h80000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SENT = 20'h80400;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_RESYNC = 20'h80500;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_DEMOTED = 20'h80520;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ECC = 20'h80540;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ERROR = 20'h80560;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PEAK = 20'h80600;

  // Error causes, in the bit order of the error status register
  localparam int ERR_LOST = 0;
  localparam int ERR_OVERRUN = 1;
  localparam int ERR_FATAL = 2;
  localparam int ERR_PAIRING = 3;
  localparam int NUM_ERRORS = 4;

  typedef enum logic [1:0] {
    GROUP_DROP,
    GROUP_SENT,
    GROUP_MISC
  } group_e;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_FLOP,
    READ_IFACE_DATA,
    READ_IFACE_PAIR,
    READ_IFACE_SUM,
    READ_FLOW_DATA,
    READ_FLOW_DONE
  } read_state_e;

  // Drop events
  logic         [NUM_DROP_SRC-1:0]                                       drop_valid;
  logic         [NUM_DROP_SRC-1:0][      CELL_CNT_W-1:0]                 drop_frames;
  logic         [NUM_DROP_SRC-1:0][          PORT_W-1:0]                 drop_port;
  drop_reason_e [NUM_DROP_SRC-1:0]                                       drop_reason;
  logic         [   NUM_PORTS-1:0][NUM_DROP_REASONS-1:0][   DELTA_W-1:0] drop_delta;
  logic         [   NUM_PORTS-1:0][NUM_DROP_REASONS-1:0][   DELTA_W-1:0] drop_delta_q;
  logic         [   NUM_PORTS-1:0][NUM_DROP_REASONS-1:0][ COUNTER_W-1:0] drop_count;

  // Sent frames
  logic         [   NUM_PORTS-1:0]                                       sent_valid;
  logic         [   NUM_PORTS-1:0][          KIND_W-1:0]                 sent_kind;
  logic         [   NUM_PORTS-1:0][           LEN_W-1:0]                 sent_length;
  logic         [   NUM_PORTS-1:0][  NUM_SENT_KINDS-1:0][ COUNTER_W-1:0] sent_frames;
  logic         [   NUM_PORTS-1:0][  NUM_SENT_KINDS-1:0][ COUNTER_W-1:0] sent_bytes;

  // Other events
  logic         [   NUM_PORTS-1:0]                                       resync_seen;
  logic         [   NUM_PORTS-1:0][      CELL_CNT_W-1:0]                 demote_seen;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 resync_count;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 demote_count;
  logic         [             2:0][     ECC_COUNT_W-1:0]                 ecc_seen;
  logic         [             2:0][       COUNTER_W-1:0]                 ecc_count;
  logic         [  NUM_ERRORS-1:0]                                       error_seen;
  logic         [   COUNTER_W-1:0]                                       lost_count;
  logic         [   COUNTER_W-1:0]                                       overrun_count;
  logic         [   COUNTER_W-1:0]                                       pairing_count;
  logic                                                                  fatal_seen;
  logic         [             2:0]                                       health;

  // Peak occupancy of each cycle queue since it was last read
  logic         [   NUM_PORTS-1:0][           MAX_N-1:0][CELL_CNT_W-1:0] peak_hold;
  logic                                                                  peak_read;
  logic                                                                  peak_clear;

  // Interface counters
  logic         [   NUM_PIPES-1:0][     NUM_ENTRIES-1:0]                 word_written;
  logic         [   NUM_PIPES-1:0][    IFACE_WORD_W-1:0]                 mirror_data;
  logic         [   NUM_PIPES-1:0][       COUNTER_W-1:0]                 pipe_count;
  logic         [  HALF_SUM_W+1:0]                                       sum_low;
  logic         [             1:0][      HALF_SUM_W-1:0]                 sum_high_pair;

  // Reads
  read_state_e                                                           read_state;
  group_e                                                                pick_group;
  logic                                                                  pick_hit;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 pick_drop;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 pick_sent;
  logic         [   COUNTER_W-1:0]                                       pick_misc;
  group_e                                                                picked_group;
  logic                                                                  picked_hit;
  logic                                                                  picked_flow;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 picked_drop;
  logic         [   NUM_PORTS-1:0][       COUNTER_W-1:0]                 picked_sent;
  logic         [   COUNTER_W-1:0]                                       picked_misc;
  logic         [      PORT_W-1:0]                                       picked_drop_port;
  logic         [      PORT_W-1:0]                                       picked_sent_port;
  logic         [   COUNTER_W-1:0]                                       flop_value;
  logic                                                                  iface_read;
  logic         [ENTRY_ADDR_W-1:0]                                       iface_addr;
  logic         [      KIND_W-1:0]                                       iface_kind;
  logic                                                                  iface_hit;

  // Per-flow counters
  logic         [   NUM_PIPES-1:0][       COUNTER_W-1:0]                 flow_data;
  logic         [   NUM_PIPES-1:0]                                       flow_init_done;
  logic                                                                  flow_hit;
  logic                                                                  flow_read;
  logic         [      PIPE_W-1:0]                                       flow_pipe;
  logic         [      PIPE_W-1:0]                                       flow_read_pipe;
  logic         [   COUNTER_W-1:0]                                       flow_value;

  // Map a drop reason of the interface counters to its kind
  function automatic logic [KIND_W-1:0] iface_kind_of(input drop_reason_e reason);
    logic [KIND_W-1:0] kind;
    case (reason)
      DROP_LATE: kind = KIND_W'(0);
      DROP_EARLY: kind = KIND_W'(1);
      default: kind = KIND_W'(2);
    endcase
    return kind;
  endfunction

  // Gather drop events from every source
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe_src
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_valid[SRC_ADMISSION+pipe] <= 1'b0;
      end else begin
        drop_valid[SRC_ADMISSION+pipe] <= admit_drop_valid[pipe];
      end
    end

    always_ff @(posedge clk) begin
      drop_port[SRC_ADMISSION+pipe]   <= admit_drop_port[pipe];
      drop_reason[SRC_ADMISSION+pipe] <= admit_drop_reason[pipe];
      drop_frames[SRC_ADMISSION+pipe] <= CELL_CNT_W'(1);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_src
    localparam int SRC = SRC_PORT + PORT_SRCS * port;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_valid[SRC+:PORT_SRCS] <= '0;
        resync_seen[port]          <= 1'b0;
        demote_seen[port]          <= '0;
      end else begin
        drop_valid[SRC]   <= port_events[port].drop_valid;
        drop_valid[SRC+1] <= port_events[port].depart_drop_valid;
        drop_valid[SRC+2] <= port_events[port].abort_valid;
        resync_seen[port] <= port_events[port].resync;
        demote_seen[port] <= (demote_valid && (demote_port == PORT_W'(port))) ? demote_frames : '0;
      end
    end

    always_ff @(posedge clk) begin
      drop_port[SRC+:PORT_SRCS]   <= {PORT_SRCS{PORT_W'(port)}};
      drop_reason[SRC]            <= port_events[port].drop_reason;
      drop_reason[SRC+1]          <= port_events[port].depart_drop_reason;
      drop_reason[SRC+2]          <= port_events[port].abort_reason;
      drop_frames[SRC+:PORT_SRCS] <= {PORT_SRCS{CELL_CNT_W'(1)}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid[SRC_LIST] <= 1'b0;
      ecc_seen             <= '0;
    end else begin
      drop_valid[SRC_LIST] <= list_drop_valid;
      ecc_seen[0] <= ECC_COUNT_W'($countones(
          buffer_ecc_corrected
      )) + ECC_COUNT_W'(queue_ecc_single);
      ecc_seen[1] <= ECC_COUNT_W'($countones(buffer_ecc_data));
      ecc_seen[2] <= ECC_COUNT_W'($countones(buffer_ecc_fatal)) + ECC_COUNT_W'(queue_ecc_double);
    end
  end

  always_ff @(posedge clk) begin
    drop_port[SRC_LIST]   <= list_drop_port;
    drop_reason[SRC_LIST] <= list_drop_reason;
    drop_frames[SRC_LIST] <= list_drop_frames;
  end

  // Count the sources that hit each drop counter, then add
  always_comb begin
    drop_delta = '0;
    for (int src = 0; src < NUM_DROP_SRC; src++) begin
      for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
        if (drop_valid[src] && (int'(drop_reason[src]) == reason)) begin
          drop_delta[drop_port[src]][reason] += DELTA_W'(drop_frames[src]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_delta_q <= '0;
    end else begin
      drop_delta_q <= drop_delta;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
          drop_count[port][reason] <= drop_count[port][reason] + COUNTER_W'(drop_delta_q[port][reason]);
        end
      end
    end
  end

  // Count frames and bytes committed for sending
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sent
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_valid[port] <= 1'b0;
      end else begin
        sent_valid[port] <= port_events[port].sent_valid
                          && (int'(port_events[port].sent_kind) < NUM_SENT_KINDS);
      end
    end

    always_ff @(posedge clk) begin
      sent_length[port] <= port_events[port].sent_bytes;
      sent_kind[port]   <= port_events[port].sent_kind;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_frames[port]  <= '0;
        sent_bytes[port]   <= '0;
        resync_count[port] <= '0;
        demote_count[port] <= '0;
      end else begin
        for (int kind = 0; kind < NUM_SENT_KINDS; kind++) begin
          if (sent_valid[port] && (int'(sent_kind[port]) == kind)) begin
            sent_frames[port][kind] <= sent_frames[port][kind] + 1'b1;
            sent_bytes[port][kind]  <= sent_bytes[port][kind] + COUNTER_W'(sent_length[port]);
          end
        end
        if (resync_seen[port]) begin
          resync_count[port] <= resync_count[port] + 1'b1;
        end
        demote_count[port] <= demote_count[port] + COUNTER_W'(demote_seen[port]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_count <= '0;
    end else begin
      for (int kind = 0; kind < 3; kind++) begin
        ecc_count[kind] <= ecc_count[kind] + COUNTER_W'(ecc_seen[kind]);
      end
    end
  end

  // Register error causes; the test request stands in for the three unit events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen <= '0;
      fatal_seen <= 1'b0;
    end else begin
      error_seen[ERR_LOST]    <= queue_lost || counters.error_test;
      error_seen[ERR_OVERRUN] <= queue_overrun || counters.error_test;
      error_seen[ERR_FATAL]   <= queue_fatal && !fatal_seen;
      error_seen[ERR_PAIRING] <= pairing_error || counters.error_test;
      fatal_seen              <= queue_fatal;
    end
  end

  // Count error causes; the fatal entry is counted by its causes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_count    <= '0;
      overrun_count <= '0;
      pairing_count <= '0;
    end else begin
      lost_count    <= lost_count + COUNTER_W'(error_seen[ERR_LOST]);
      overrun_count <= overrun_count + COUNTER_W'(error_seen[ERR_OVERRUN]);
      pairing_count <= pairing_count + COUNTER_W'(error_seen[ERR_PAIRING]);
    end
  end

  // Keep health until reset: queues, buffer cells, admission accounts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      health <= '0;
    end else begin
      if (queue_lost || queue_fatal) begin
        health[0] <= 1'b1;
      end
      if (|buffer_ecc_fatal) begin
        health[1] <= 1'b1;
      end
      if (pairing_error) begin
        health[2] <= 1'b1;
      end
    end
  end

  assign counters.error_event = error_seen;
  assign counters.health      = health;

  // Pass interrupt events to the register block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters.ecc_corrected <= 1'b0;
      counters.ecc_data      <= 1'b0;
      counters.ecc_fatal     <= 1'b0;
    end else begin
      counters.ecc_corrected <= |ecc_seen[0];
      counters.ecc_data      <= |ecc_seen[1];
      counters.ecc_fatal     <= |ecc_seen[2];
    end
  end

  // Count late, early and over-budget frames per (interface, port) in each pipe.
  // The mirror RAM takes the same writes and serves software reads, so reads
  // never take a slot from the counting pipeline.
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_iface
    logic                                event_valid;
    logic [ENTRY_ADDR_W-1:0]             event_addr;
    logic [      KIND_W-1:0]             event_kind;
    logic [             1:0][KIND_W-1:0] kind_pipe;
    logic                                rsp_valid;
    logic [ENTRY_ADDR_W-1:0]             rsp_addr;
    logic [IFACE_WORD_W-1:0]             rsp_data;
    logic [IFACE_WORD_W-1:0]             update;
    logic [IFACE_WORD_W-1:0]             mirror_raw;
    logic                                mirror_live;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                req_ready;
    logic                                cfg_ack;
    logic [IFACE_WORD_W-1:0]             cfg_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign event_valid = decisions[pipe].valid
                       && ((decisions[pipe].decision.drop == DROP_LATE)
                        || (decisions[pipe].decision.drop == DROP_EARLY)
                        || (decisions[pipe].decision.drop == DROP_OVER_BUDGET));
    assign event_addr = {decisions[pipe].decision.iface, decisions[pipe].decision.port};
    assign event_kind = iface_kind_of(decisions[pipe].decision.drop);

    always_ff @(posedge clk) begin
      kind_pipe <= {kind_pipe[0], event_kind};
    end

    gt_rmw_pipe #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH(IFACE_WORD_W),
        .STEAL_AFTER(1023)
    ) u_counters (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(event_valid),
        .req_ready(req_ready),
        .req_addr(event_addr),
        .rsp_valid(rsp_valid),
        .rsp_addr(rsp_addr),
        .rsp_data(rsp_data),
        .wr_valid(rsp_valid),
        .wr_data(update),
        .cfg_req(1'b0),
        .cfg_we(1'b0),
        .cfg_addr('0),
        .cfg_wdata('0),
        .cfg_ack(cfg_ack),
        .cfg_rdata(cfg_rdata)
    );

    // Increment one counter of the word; a word never written counts from zero
    always_comb begin
      update = word_written[pipe][rsp_addr] ? rsp_data : '0;
      for (int kind = 0; kind < NUM_IFACE_KINDS; kind++) begin
        if (int'(kind_pipe[1]) == kind) begin
          update[kind*COUNTER_W+:COUNTER_W] = update[kind*COUNTER_W+:COUNTER_W] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        word_written[pipe] <= '0;
      end else if (rsp_valid) begin
        word_written[pipe][rsp_addr] <= 1'b1;
      end
    end

    gt_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH(IFACE_WORD_W)
    ) u_mirror (
        .clk(clk),
        .wr_en(rsp_valid),
        .wr_addr(rsp_addr),
        .wr_data(update),
        .rd_en(iface_read),
        .rd_addr(iface_addr),
        .rd_data(mirror_raw)
    );

    // Take the written flag on the read clock. The RAM gives the old word when the first count
    // is written on that clock, and the flag of the next clock would pass it on.
    always_ff @(posedge clk) begin
      mirror_live <= word_written[pipe][iface_addr];
    end

    assign mirror_data[pipe] = mirror_live ? mirror_raw : '0;
  end

  // Count over-contract drops per PE flow in the default build
`ifndef GT_MPLS_ONLY
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_flow
    logic over_contract;

    assign over_contract = decisions[pipe].valid
                         && (decisions[pipe].decision.drop == DROP_OVER_CONTRACT);

    gt_flow_counters u_flow_counters (
        .clk       (clk),
        .rst_n     (rst_n),
        .drop_valid(over_contract),
        .drop_flow (decisions[pipe].decision.flow[FLOW_IDX_W-1:0]),
        .read_valid(flow_read && (flow_pipe == PIPE_W'(pipe))),
        .read_flow (counters.addr[3+:FLOW_IDX_W]),
        .read_data (flow_data[pipe]),
        .init_done (flow_init_done[pipe])
    );
  end
`else
  assign flow_data      = '0;
  assign flow_init_done = '1;
`endif

  assign init_done = &flow_init_done;

  // Decode the counter of a built flow, which the MPLS-only build lacks
  assign flow_pipe = counters.addr[17:16];
  assign flow_hit = PE_EN && (counters.addr[19:18] == 2'b01)
                  && (counters.addr[15:13] == FLOW_COUNTER_PAGE)
                  && ((FLOW_W + 1)'(counters.addr[12:3]) < (FLOW_W + 1)'(FLOWS_PER_PIPE));
  assign flow_read = (read_state == READ_IDLE) && counters.req && !counters.ack && flow_hit;

  // Take the counter of the pipe read
  always_ff @(posedge clk) begin
    if (flow_read) begin
      flow_read_pipe <= flow_pipe;
    end
  end

  always_ff @(posedge clk) begin
    flow_value <= flow_data[flow_read_pipe];
  end

  // Pick a counter of each group on the clock the read arrives, then the group on the next,
  // so the address fans out to shallow multiplexers only
  always_comb begin
    logic [7:3] offset;
    offset    = counters.addr[7:3];
    pick_hit  = 1'b0;
    pick_misc = '0;
    if (counters.addr[19:10] == ADDR_DROP[19:10]) begin
      pick_group = GROUP_DROP;
      pick_hit   = offset[7:3] < 5'(NUM_DROP_REASONS);
    end else if (counters.addr[19:8] == ADDR_SENT[19:8]) begin
      pick_group = GROUP_SENT;
      pick_hit   = offset[5:4] < 2'(NUM_SENT_KINDS);
    end else begin
      pick_group = GROUP_MISC;
      if (counters.addr[19:5] == ADDR_RESYNC[19:5]) begin
        pick_hit  = 1'b1;
        pick_misc = resync_count[offset[4:3]];
      end else if (counters.addr[19:5] == ADDR_DEMOTED[19:5]) begin
        pick_hit  = 1'b1;
        pick_misc = demote_count[offset[4:3]];
      end else if ((counters.addr[19:5] == ADDR_ECC[19:5]) && (offset[4:3] != 2'd3)) begin
        pick_hit = 1'b1;
        for (int kind = 0; kind < 3; kind++) begin
          if (int'(offset[4:3]) == kind) begin
            pick_misc = ecc_count[kind];
          end
        end
      end else if ((counters.addr[19:5] == ADDR_ERROR[19:5]) && (offset[4:3] != 2'd3)) begin
        pick_hit = 1'b1;
        case (offset[4:3])
          2'd0: pick_misc = lost_count;
          2'd1: pick_misc = overrun_count;
          default: pick_misc = pairing_count;
        endcase
      end else if (peak_read) begin
        pick_hit  = 1'b1;
        pick_misc = COUNTER_W'(peak_hold[offset[7:6]][offset[5:3]]);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      pick_drop[port] = '0;
      pick_sent[port] = '0;
      for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
        if (int'(offset[7:3]) == reason) begin
          pick_drop[port] = drop_count[port][reason];
        end
      end
      for (int kind = 0; kind < NUM_SENT_KINDS; kind++) begin
        if (int'(offset[5:4]) == kind) begin
          pick_sent[port] = offset[3] ? sent_bytes[port][kind] : sent_frames[port][kind];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_state == READ_IDLE) begin
      picked_group <= pick_group;
      picked_hit <= pick_hit;
      picked_flow <= flow_hit;
      picked_drop <= pick_drop;
      picked_sent <= pick_sent;
      picked_misc <= pick_misc;
      picked_drop_port <= counters.addr[9:8];
      picked_sent_port <= counters.addr[7:6];
    end
  end

  always_comb begin
    if (picked_flow) begin
      flop_value = flow_value;
    end else begin
      case (picked_group)
        GROUP_DROP: flop_value = picked_drop[picked_drop_port];
        GROUP_SENT: flop_value = picked_sent[picked_sent_port];
        default: flop_value = picked_misc;
      endcase
    end
  end

  // Keep the largest report. A read of the low word clears it on the clock that picks the value,
  // so a report of that clock starts the new peak.
  assign peak_read = counters.addr[19:8] == ADDR_PEAK[19:8];
  assign peak_clear = (read_state == READ_IDLE) && counters.req && !counters.ack && peak_read
                    && !counters.write && !counters.addr[2];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_peak
    for (genvar queue = 0; queue < MAX_N; queue++) begin : g_queue
      logic report;
      logic cleared;
      assign report = peak_valid[port] && (peak_cycle[port] == CYCLE_W'(queue));
      assign cleared = peak_clear && (counters.addr[7:6] == PORT_W'(port))
                     && (counters.addr[5:3] == CYCLE_W'(queue));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          peak_hold[port][queue] <= '0;
        end else if (report && (cleared || (peak_cells[port] > peak_hold[port][queue]))) begin
          peak_hold[port][queue] <= peak_cells[port];
        end else if (cleared) begin
          peak_hold[port][queue] <= '0;
        end
      end
    end
  end

  // Interface counters sit at 0x90000 + 0x80 interface + 0x20 port + 8 kind
  assign iface_hit  = (counters.addr[19:13] == 7'h48) && (counters.addr[4:3] != 2'd3);
  assign iface_addr = {counters.addr[12:7], counters.addr[6:5]};
  assign iface_kind = counters.addr[4:3];
  assign iface_read = (read_state == READ_IDLE) && counters.req && iface_hit;

  // Serve one read at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state   <= READ_IDLE;
      counters.ack <= 1'b0;
    end else begin
      counters.ack <= 1'b0;
      case (read_state)
        READ_IDLE: begin
          if (counters.req && !counters.ack) begin
            if (iface_hit) begin
              read_state <= READ_IFACE_DATA;
            end else if (flow_hit) begin
              read_state <= READ_FLOW_DATA;
            end else begin
              read_state <= READ_FLOP;
            end
          end
        end
        READ_FLOP: begin
          read_state   <= READ_IDLE;
          counters.ack <= 1'b1;
        end
        READ_IFACE_DATA: read_state <= READ_IFACE_PAIR;
        READ_IFACE_PAIR: read_state <= READ_IFACE_SUM;
        READ_IFACE_SUM: begin
          read_state   <= READ_IDLE;
          counters.ack <= 1'b1;
        end
        READ_FLOW_DATA: read_state <= READ_FLOW_DONE;
        READ_FLOW_DONE: begin
          read_state   <= READ_IDLE;
          counters.ack <= 1'b1;
        end
        default: read_state <= READ_IDLE;
      endcase
    end
  end

  // Take the kind read from each pipe
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pick
    always_ff @(posedge clk) begin
      pipe_count[pipe] <= '0;
      for (int kind = 0; kind < NUM_IFACE_KINDS; kind++) begin
        if (int'(iface_kind) == kind) begin
          pipe_count[pipe] <= mirror_data[pipe][kind*COUNTER_W+:COUNTER_W];
        end
      end
    end
  end

  // Add the low halves of all four pipes and the high halves in pairs, then carry the low sum
  // into the high one. A 64-bit carry chain does not fit the clock.
  always_ff @(posedge clk) begin
    sum_low <= (HALF_SUM_W + 2)'(pipe_count[0][HALF_SUM_W-1:0])
             + (HALF_SUM_W + 2)'(pipe_count[1][HALF_SUM_W-1:0])
             + (HALF_SUM_W + 2)'(pipe_count[2][HALF_SUM_W-1:0])
             + (HALF_SUM_W + 2)'(pipe_count[3][HALF_SUM_W-1:0]);
    sum_high_pair[0] <= pipe_count[0][COUNTER_W-1:HALF_SUM_W] + pipe_count[1][COUNTER_W-1:HALF_SUM_W];
    sum_high_pair[1] <= pipe_count[2][COUNTER_W-1:HALF_SUM_W] + pipe_count[3][COUNTER_W-1:HALF_SUM_W];
  end

  always_ff @(posedge clk) begin
    if (read_state == READ_IDLE) begin
      counters.hit <= iface_hit || flow_hit;
    end else if ((read_state == READ_FLOP) || (read_state == READ_FLOW_DONE)) begin
      counters.hit  <= picked_hit || picked_flow;
      counters.data <= flop_value;
    end else if (read_state == READ_IFACE_SUM) begin
      counters.data <= {
        sum_high_pair[0] + sum_high_pair[1] + HALF_SUM_W'(sum_low[HALF_SUM_W+1:HALF_SUM_W]),
        sum_low[HALF_SUM_W-1:0]
      };
    end
  end

endmodule
