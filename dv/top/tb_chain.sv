// Goji-TCQF three-node chain testbench

`timescale 1ps / 1ps

module tb_chain;
  import gt_tb_pkg::*;

  localparam int HOPS = 3;
  localparam int LANES = 4 * HOPS;
  localparam int FLOWS = 8;
  localparam int BUF_CELLS = 16384;
  localparam int N = 4;
  localparam int TC_NS = 4000;
  localparam int OFFSET = 2;
  localparam int DMIN = 1;
  localparam int DMAX = 2;
  // Recommended guard of the egress page (Guard)
  localparam int GUARD_NS = 47;
  localparam int ALLOWANCE_NS = 200;
  localparam int LEAD_NS = 400;
  localparam int OVERHEAD = 24;
  localparam int BYTE_FS = 80000;
  localparam int MAX_FRAME = 9212;
  localparam int LINK_BASE_NS = TC_NS / 40;
  localparam int LINK_VARIATION_NS = TC_NS * 45 / 100;
  localparam int FRAMES_PER_CYCLE = 2;
  localparam longint START_NS = 64'd1_000_000_000;

  // Clock, reset and node time, shared by every node
  logic clk;
  logic rst_n;
  longint clock;

  initial begin
    clk = 0;
    forever #(CLOCK_PS / 2) clk = ~clk;
  end

  gt_tb_axis_if #(.USER_W(22)) s_bus[LANES] (.clk(clk));
  gt_tb_axis_if #(.USER_W(1)) m_bus[LANES] (.clk(clk));
  gt_tb_axil_if axil_bus[HOPS] (.clk(clk));
  gt_tb_ptp_if ptp (.clk(clk));
  logic [HOPS-1:0] irq;

  virtual gt_tb_axis_if #(.USER_W(22)) s_vif[LANES];
  virtual gt_tb_axis_if #(.USER_W(1)) m_vif[LANES];
  virtual gt_tb_axil_if axil_vif[HOPS];

  // Nodes under test
`define GT_CHAIN_PIPE(i) \
      .s``i``_tvalid(s_bus[4*h+i].tvalid), \
      .s``i``_tready(s_bus[4*h+i].tready), \
      .s``i``_tdata(s_bus[4*h+i].tdata), \
      .s``i``_tkeep(s_bus[4*h+i].tkeep), \
      .s``i``_tlast(s_bus[4*h+i].tlast), \
      .s``i``_tuser(s_bus[4*h+i].tuser),
`define GT_CHAIN_PORT(p) \
      .m``p``_tvalid(m_bus[4*h+p].tvalid), \
      .m``p``_tready(m_bus[4*h+p].tready), \
      .m``p``_tdata(m_bus[4*h+p].tdata), \
      .m``p``_tkeep(m_bus[4*h+p].tkeep), \
      .m``p``_tlast(m_bus[4*h+p].tlast), \
      .m``p``_tuser(m_bus[4*h+p].tuser),

  for (genvar h = 0; h < HOPS; h++) begin : g_node
    gt_tcqf_top dut (
        .clk(clk),
        .rst_n(rst_n),
        `GT_CHAIN_PIPE(0)
        `GT_CHAIN_PIPE(1)
        `GT_CHAIN_PIPE(2)
        `GT_CHAIN_PIPE(3)
        `GT_CHAIN_PORT(0)
        `GT_CHAIN_PORT(1)
        `GT_CHAIN_PORT(2)
        `GT_CHAIN_PORT(3)
        .ptp_ns(ptp.ns),
        .ptp_frac(ptp.frac),
        .ptp_step(ptp.step),
        .s_axil_awvalid(axil_bus[h].awvalid),
        .s_axil_awready(axil_bus[h].awready),
        .s_axil_awaddr(axil_bus[h].awaddr),
        .s_axil_wvalid(axil_bus[h].wvalid),
        .s_axil_wready(axil_bus[h].wready),
        .s_axil_wdata(axil_bus[h].wdata),
        .s_axil_wstrb(axil_bus[h].wstrb),
        .s_axil_bvalid(axil_bus[h].bvalid),
        .s_axil_bready(axil_bus[h].bready),
        .s_axil_bresp(axil_bus[h].bresp),
        .s_axil_arvalid(axil_bus[h].arvalid),
        .s_axil_arready(axil_bus[h].arready),
        .s_axil_araddr(axil_bus[h].araddr),
        .s_axil_rvalid(axil_bus[h].rvalid),
        .s_axil_rready(axil_bus[h].rready),
        .s_axil_rdata(axil_bus[h].rdata),
        .s_axil_rresp(axil_bus[h].rresp),
        .irq(irq[h])
    );

    initial axil_vif[h] = axil_bus[h];
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    initial begin
      s_vif[k] = s_bus[k];
      m_vif[k] = m_bus[k];
    end
  end

`undef GT_CHAIN_PIPE
`undef GT_CHAIN_PORT

  // Testbench state
  tb_axil_master axil[HOPS];
  tb_config cfg[HOPS];
  tb_npu_driver npu[LANES];
  tb_mac_model mac[LANES];
  tb_frame_builder builder;
  tb_rng rng;
  int checks;
  int errors;
  int unsigned seed;
  int be_percent;
  int cycles;
  bit running;
  bit be_feeding;
  bit be_measuring;
  longint max_clocks;
  longint last_progress;
  int next_tag;

  // Frames in transit between nodes, in arrival order per lane
  tb_frame pending[LANES][$];
  longint pending_ns[LANES][$];
  longint link_free_ns[LANES];

  // What the testbench knows of each marked frame
  int frame_flow[int];
  longint frame_send_ns[int];
  longint frame_cycle[int];
  int frame_hop[int];
  int generated;
  int delivered;
  longint latency_min[FLOWS];
  longint latency_max[FLOWS];
  int latency_count[FLOWS];
  longint be_wire[HOPS][4];
  int be_port[LANES];
  longint be_sent[HOPS][4];
  longint detnet_sent[HOPS][4];
  longint measure_start;

  function automatic void pass_check();
    checks++;
  endfunction

  function automatic void fail_check(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit ok, string message);
    if (ok) pass_check();
    else fail_check(message);
  endfunction

  // Egress port of a flow at each node: flows 0 to 3 turn one port up per
  // node, flows 4 to 7 one port down, so every port carries two flows
  function automatic int flow_port(int flow, int hop);
    return flow < 4 ? (flow + hop) % 4 : (flow - hop + 4 * HOPS) % 4;
  endfunction

  // Serialization of a frame of L stream bytes at 100 Gb/s, in ns
  function automatic longint wire_ns(int length);
    return (longint'(length + OVERHEAD) * BYTE_FS + 999999) / 1000000;
  endfunction

  // Node time advances 2.5 ns a clock
  always @(negedge clk) begin
    {ptp.ns, ptp.frac} <= {ptp.ns, ptp.frac} + {64'd2, 16'h8000};
    ptp.step <= 1'b0;
  end

  // Queue a frame on a lane at its arrival time, keeping arrival order
  function automatic void schedule(int lane, tb_frame f, longint arrival_ns);
    int at = pending_ns[lane].size();
    while (at > 0 && pending_ns[lane][at-1] > arrival_ns) at--;
    if (at == pending_ns[lane].size()) begin
      pending[lane].push_back(f);
      pending_ns[lane].push_back(arrival_ns);
    end else begin
      pending[lane].insert(at, f);
      pending_ns[lane].insert(at, arrival_ns);
    end
  endfunction

  // A link holds frame order, and each frame sees its own share of the variation
  function automatic longint link_arrival(int lane, longint end_ns);
    longint arrival = end_ns + LINK_BASE_NS + rng.below(LINK_VARIATION_NS + 1);
    if (arrival < link_free_ns[lane]) arrival = link_free_ns[lane];
    link_free_ns[lane] = arrival;
    return arrival;
  endfunction

  // A frame leaving node h on port p
  function automatic void departed(int h, int p, tb_departure d);
    int tag;
    int flow;
    longint cycle;
    int tc;
    if (d.data.size() < 20) begin
      fail_check($sformatf("node %0d port %0d: frame of %0d bytes", h, p, d.data.size()));
      return;
    end
    tag = {d.data[8], d.data[9], d.data[10], d.data[11]};
    if (!frame_flow.exists(tag)) begin
      fail_check($sformatf("node %0d port %0d: unknown frame 0x%08h", h, p, tag));
      return;
    end
    flow = frame_flow[tag];

    // Best effort stays on its node
    if (flow < 0) begin
      if (be_measuring) be_sent[h][p] += d.data.size() + OVERHEAD;
      return;
    end
    if (be_measuring) detnet_sent[h][p] += d.data.size() + OVERHEAD;

    // DetNet: right node and port, whole, in the mapped cycle and carrying its ID
    cycle = d.start_ns / TC_NS;
    tc = (d.data[16] >> 1) & 7;
    check(frame_hop[tag] == h && flow_port(flow, h) == p,
          $sformatf("flow %0d frame 0x%08h left node %0d port %0d, expected node %0d port %0d", flow, tag, h, p,
                    frame_hop[tag], flow_port(flow, h)));
    check(!d.abort, $sformatf("flow %0d frame 0x%08h aborted at node %0d", flow, tag, h));
    check(cycle == frame_cycle[tag] + OFFSET,
          $sformatf("flow %0d frame 0x%08h left node %0d in cycle %0d, mapped to %0d", flow, tag, h, cycle,
                    frame_cycle[tag] + OFFSET));
    check(d.end_ns <= (cycle + 1) * TC_NS,
          $sformatf("flow %0d frame 0x%08h at node %0d ends at %0d ns, past its cycle end %0d ns", flow, tag, h,
                    d.end_ns, (cycle + 1) * TC_NS));
    check(tc == int'(cycle % N), $sformatf("flow %0d frame 0x%08h left node %0d with TC %0d in cycle ID %0d", flow,
                                           tag, h, tc, cycle % N));
    frame_cycle[tag] = cycle;

    // Over the link to the next node, or end to end
    if (h + 1 < HOPS) begin
      tb_frame f = new();
      f.data = d.data;
      f.tag = tag;
      f.pipe = p;
      f.port = flow_port(flow, h + 1);
      f.iface = p;
      f.cls = 8;
      frame_hop[tag] = h + 1;
      schedule(4 * (h + 1) + p, f, link_arrival(4 * h + p, d.end_ns));
    end else begin
      longint latency = d.end_ns - frame_send_ns[tag];
      if (latency_count[flow] == 0 || latency < latency_min[flow]) latency_min[flow] = latency;
      if (latency_count[flow] == 0 || latency > latency_max[flow]) latency_max[flow] = latency;
      latency_count[flow]++;
      delivered++;
      frame_hop[tag] = HOPS;
    end
  endfunction

  // Best effort of one node: one-beat frames with a share of larger ones up to
  // the maximum. A large frame holds its pipe for many clocks at a lower wire
  // rate per clock, so one in 100 keeps the offered load well above 200 % of
  // every port even when the pipes pause.
  function automatic tb_frame local_best_effort(int h, int pipe);
    int pick = rng.below(100);
    int length = pick < 99 ? 64 : rng.range(65, MAX_FRAME);
    tb_frame f = builder.any(length, 0, 0, 0);
    f.pipe = pipe;
    f.port = be_port[4 * h + pipe];
    be_port[4 * h + pipe] = (be_port[4 * h + pipe] + 1) % 4;
    f.iface = pipe;
    f.cls = rng.below(8);
    f.set_tag(next_tag);
    frame_flow[next_tag] = -1;
    next_tag++;
    if (be_measuring) be_wire[h][f.port] += length + OVERHEAD;
    return f;
  endfunction

  // Per-clock work
  always @(posedge clk) begin
    clock++;
    if (running && rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        automatic int sent_before = npu[k].sent;

        // Link frames go ahead of local frames that have not started
        while (pending[k].size() != 0 && pending_ns[k][0] <= longint'(ptp.ns)) begin
          automatic int at = 0;
          while (at < npu[k].queue.size() && frame_flow[npu[k].queue[at].tag] >= 0) at++;
          if (at == npu[k].queue.size()) npu[k].queue.push_back(pending[k].pop_front());
          else npu[k].queue.insert(at, pending[k].pop_front());
          void'(pending_ns[k].pop_front());
        end
        if (be_feeding && npu[k].queue.size() == 0) npu[k].queue.push_back(local_best_effort(k / 4, k % 4));
        npu[k].tick(clock, longint'(ptp.ns));
        if (npu[k].sent != sent_before) last_progress = clock;
        mac[k].tick(clock, longint'(ptp.ns));
        if (mac[k].errors != 0) begin
          fail_check(mac[k].last_error);
          mac[k].errors = 0;
        end
        while (mac[k].done.size() != 0) begin
          departed(k / 4, k % 4, mac[k].done.pop_front());
          last_progress = clock;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (running && rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        npu[k].drive();
        mac[k].drive();
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (max_clocks != 0 && clock > max_clocks) begin
      $display("TEST FAILED watchdog: %0d clocks", clock);
      $fatal(1, "watchdog: test ran past %0d clocks", max_clocks);
    end
    if (running && rst_n && clock - last_progress > 100000) begin
      $display("TEST FAILED watchdog: no frame moved for 100000 clocks");
      $fatal(1, "watchdog: no progress since clock %0d", last_progress);
    end
  end

  // Settings of one node: every port on the same grid, interface q bound to
  // pipe q with the offset that the link delay asks for
  task automatic setup_node(int h);
    bit [31:0] value;
    int polls = 0;
    int lead_cells = (LEAD_NS * 100 + 671) / 672;
    int cell_budget = (2000 - lead_cells) / (DMAX + 1) / 4;
    do begin
      axil[h].read_ok(REG_INIT_STATUS, value);
      polls++;
    end while (!value[0] && polls < 2000);
    check(value[0], $sformatf("node %0d: initialization did not finish", h));
    for (int p = 0; p < 4; p++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg[h].port_cycle(p, bank, N, TC_NS, 0);
        cfg[h].port_window(p, bank, DMIN, DMAX, DMIN, DMAX);
        cfg[h].port_egress(p, bank, GUARD_NS, ALLOWANCE_NS, LEAD_NS, OVERHEAD, BYTE_FS);
        cfg[h].port_boundary(p, bank, 0, 7, 0, 0);
        for (int c = 0; c < 8; c++) cfg[h].quantum(p, bank, c, 1536 * (c + 1));
      end
      cfg[h].reserve(p, 2000);
    end
    cfg[h].shared(6000);
    for (int c = 0; c < 8; c++) cfg[h].alpha(c, 8);
    for (int f = 0; f < 4; f++) begin
      cfg[h].iface_pipe(f, f);
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++) cfg[h].iface(f, p, bank, 1, 0, OFFSET, 24'hFFFFFF, cell_budget);
    end
    cfg[h].enable_ports(4'hF);
  endtask

  // Talkers ahead of node 0: each flow sends its frames anywhere in its
  // cycle s with TC s mod N, and they reach node 0 over a varying link
  task automatic talk(longint first_cycle, int count);
    for (longint s = first_cycle; s < first_cycle + count; s++) begin
      while (longint'(ptp.ns) < s * TC_NS - TC_NS) @(posedge clk);
      for (int flow = 0; flow < FLOWS; flow++) begin
        for (int k = 0; k < FRAMES_PER_CYCLE; k++) begin
          int length = rng.chance(10) ? MAX_FRAME : builder.length(MAX_FRAME);
          longint send_ns = s * TC_NS + rng.below(TC_NS - int'(wire_ns(length)));
          int pipe = flow % 4;
          tb_frame f = builder.build(length, 0, 1, 4, int'(s % N), 0, 64);
          f.pipe = pipe;
          f.port = flow_port(flow, 0);
          f.iface = pipe;
          f.cls = 8;
          f.set_tag(next_tag);
          frame_flow[next_tag] = flow;
          frame_send_ns[next_tag] = send_ns;
          frame_cycle[next_tag] = s;
          frame_hop[next_tag] = 0;
          next_tag++;
          generated++;
          schedule(pipe, f, send_ns + wire_ns(length) + LINK_BASE_NS + rng.below(LINK_VARIATION_NS + 1));
        end
      end
    end
  endtask

  // Counters of one node: no DetNet drop of any kind
  task automatic check_node_drops(int h);
    longint value;
    longint total = 0;
    for (int p = 0; p < 4; p++) begin
      for (int r = 5; r <= 15; r++) begin
        if (r == 6 || r == 7) continue;
        axil[h].read64(REG_DROPS + 20'('h100 * p + 8 * r), value);
        total += value;
        check(value == 0, $sformatf("node %0d port %0d: %0d frames dropped for reason %0d", h, p, value, r));
      end
      for (int r = 18; r <= 21; r++) begin
        axil[h].read64(REG_DROPS + 20'('h100 * p + 8 * r), value);
        total += value;
        check(value == 0, $sformatf("node %0d port %0d: %0d frames dropped for reason %0d", h, p, value, r));
      end
    end
    $display("tb_chain: node %0d DetNet drop counters total %0d", h, total);
  endtask

  // Occupancy registers of one node once every port has been still for
  // 1,000 clocks: the cells add up to the buffer with nothing in flight
  task automatic check_node_occupancy(int h);
    bit [31:0] value;
    longint total = 0;
    longint in_flight;
    longint still = 0;
    longint start = clock;
    while (still < 1000 && clock - start < 400000) begin
      bit moved = 0;
      @(posedge clk);
      for (int k = 0; k < LANES; k++) moved |= m_vif[k].tvalid && m_vif[k].tready;
      still = moved ? 0 : still + 1;
    end
    for (int g = 0; g < 4; g++) begin
      axil[h].read_ok(REG_FREE_CELLS + 20'(4 * g), value);
      total += value[15:0];
    end
    for (int p = 0; p < 4; p++) begin
      axil[h].read_ok(REG_RESERVE_USED + 20'(4 * p), value);
      total += longint'(signed'(value));
      axil[h].read_ok(REG_RECLAIM_USED + 20'(4 * p), value);
      total += longint'(signed'(value));
    end
    axil[h].read_ok(REG_SHARED_USED, value);
    total += longint'(signed'(value));
    axil[h].read_ok(REG_IN_FLIGHT, value);
    in_flight = longint'(signed'(value));
    total += in_flight;
    $display("tb_chain: node %0d occupancy registers add up to %0d cells, %0d in flight", h, total, in_flight);
    check(total == BUF_CELLS && in_flight == 0, $sformatf("node %0d: cells add up to %0d with %0d in flight", h, total,
                                                      in_flight));
  endtask

  initial begin
    longint first_cycle;
    longint bound_ns;
    longint worst_spread;
    #1;
    bound_ns = 2 * TC_NS + wire_ns(MAX_FRAME);
    worst_spread = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("BE=%d", be_percent)) be_percent = 0;
    if (!$value$plusargs("FRAMES=%d", cycles)) cycles = 12;
    $display("tb_chain: %0d nodes, Tc %0d ns, N %0d, link variation %0d ns, best effort %0d %%, %0d talker cycles",
             HOPS, TC_NS, N, LINK_VARIATION_NS, be_percent, cycles);
    max_clocks = 400000;
    ptp.ns = START_NS;
    ptp.frac = 0;
    ptp.step = 0;
    rng = new(seed);
    builder = new(seed + 1);
    for (int h = 0; h < HOPS; h++) begin
      axil[h] = new(axil_vif[h]);
      cfg[h] = new(axil[h]);
      axil[h].idle();
    end
    for (int k = 0; k < LANES; k++) begin
      npu[k] = new(s_vif[k], k % 4, seed + 10 + k);
      npu[k].modelled = 0;
      mac[k] = new(m_vif[k], k % 4, seed + 30 + k);
      s_vif[k].tvalid = 0;
      s_vif[k].tdata = '0;
      s_vif[k].tkeep = '0;
      s_vif[k].tlast = 0;
      s_vif[k].tuser = '0;
      m_vif[k].tready = 0;
      link_free_ns[k] = 0;
      be_port[k] = k % 4;
    end
    for (int f = 0; f < FLOWS; f++) latency_count[f] = 0;

    // Reset, then every node's settings at once
    rst_n = 0;
    repeat (16) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    running = 1;
    last_progress = clock;
    fork
      setup_node(0);
      setup_node(1);
      setup_node(2);
    join
    repeat (400) @(posedge clk);

    // Talkers, with best effort on every pipe of every node if asked for
    be_feeding = be_percent > 0;
    first_cycle = longint'(ptp.ns) / TC_NS + 2;
    measure_start = clock;
    be_measuring = 1;
    talk(first_cycle, cycles);
    while (longint'(ptp.ns) < (first_cycle + cycles) * TC_NS) @(posedge clk);
    be_measuring = 0;
    begin
      longint span_ps;
      span_ps = (clock - measure_start) * CLOCK_PS;
      for (int h = 0; h < HOPS; h++)
        for (int p = 0; p < 4; p++)
          $display("tb_chain: node %0d port %0d DetNet %0d ppm, best effort offered %0d ppm, sent %0d ppm of the wire time",
                   h, p, detnet_sent[h][p] * 80 * 1000000 / span_ps, be_wire[h][p] * 80 * 1000000 / span_ps,
                   be_sent[h][p] * 80 * 1000000 / span_ps);
      if (be_percent > 0)
        for (int h = 0; h < HOPS; h++)
          for (int p = 0; p < 4; p++)
            check(be_wire[h][p] * 80 * 100 >= span_ps * be_percent,
                  $sformatf("node %0d port %0d offered best effort of %0d ppm", h, p,
                            be_wire[h][p] * 80 * 1000000 / span_ps));
    end
    be_feeding = 0;

    // Drain the path: six cycles from the talkers' last cycle to the end
    while (longint'(ptp.ns) < (first_cycle + cycles + OFFSET * HOPS + 2) * TC_NS) @(posedge clk);
    running = 0;
    repeat (8) @(posedge clk);

    // Every DetNet frame delivered, and each flow within the bound
    check(delivered == generated, $sformatf("%0d of %0d DetNet frames delivered", delivered, generated));
    foreach (frame_flow[tag])
      if (frame_flow[tag] >= 0 && frame_hop[tag] != HOPS)
        fail_check($sformatf("flow %0d frame 0x%08h lost after node %0d", frame_flow[tag], tag, frame_hop[tag] - 1));
    for (int f = 0; f < FLOWS; f++) begin
      longint spread;
      spread = latency_max[f] - latency_min[f];
      $display("tb_chain: flow %0d latency %0d to %0d ns over %0d frames, spread %0d ns, bound %0d ns", f,
               latency_min[f], latency_max[f], latency_count[f], spread, bound_ns);
      check(latency_count[f] > 0, $sformatf("flow %0d delivered nothing", f));
      check(spread <= bound_ns, $sformatf("flow %0d spread %0d ns over the bound %0d ns", f, spread, bound_ns));
      if (spread > worst_spread) worst_spread = spread;
    end
    $display("tb_chain: worst spread %0d ns against 2 Tc plus one %0d-byte serialization = %0d ns", worst_spread,
             MAX_FRAME + 4, bound_ns);
    for (int h = 0; h < HOPS; h++) check_node_drops(h);
    if (!$test$plusargs("OCCUPANCY_REGS=0"))
      for (int h = 0; h < HOPS; h++) check_node_occupancy(h);
    for (int h = 0; h < HOPS; h++) check(axil[h].errors == 0, $sformatf("node %0d: AXI4-Lite accesses failed", h));

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
