// Goji-TCQF top-level testbench

`timescale 1ps / 1ps

module tb_top;
  import gt_tb_pkg::*;

  localparam longint START_NS = 64'd1_000_000_000;
  // Recommended guard of the egress page (Guard), for the MAC of the stream rules
  localparam int GUARD_NS = 47;
  localparam int ALLOWANCE_NS = 200;
  localparam int LEAD_NS = 400;
  localparam int OVERHEAD = 24;
  localparam int BYTE_FS = 80000;
  localparam int WAIT_WINDOW_CLOCKS = 400;

  // Guard and allowance of the egress page. The allowance is the read path
  // latency of 49 clocks rounded up to whole nanoseconds (Read path latency).
  localparam int SPEC_GUARD_NS = GUARD_NS;
  localparam int SPEC_ALLOWANCE_NS = 123;

  // Reserves and shared pool of the common setup, 12.2 % and 36.6 % of the buffer
  localparam int RESERVE_CELLS = gt_pkg::BUF_CELLS * 2000 / 16384;
  localparam int SHARED_CELLS = gt_pkg::BUF_CELLS * 6000 / 16384;

  // Clock, reset and time
  logic clk;
  logic rst_n;
  longint clock;

  initial begin
    clk = 0;
    forever #(CLOCK_PS / 2) clk = ~clk;
  end

  gt_tb_axis_if #(.USER_W(22)) s_bus[4] (.clk(clk));
  gt_tb_axis_if #(.USER_W(1)) m_bus[4] (.clk(clk));
  gt_tb_axil_if axil_bus (.clk(clk));
  gt_tb_ptp_if ptp (.clk(clk));
  logic irq;

  // Handles that loops can index
  virtual gt_tb_axis_if #(.USER_W(22)) s_vif[4];
  virtual gt_tb_axis_if #(.USER_W(1)) m_vif[4];

  // Device under test
`define GT_TB_PIPE(i) \
      .s``i``_tvalid(s_bus[i].tvalid), \
      .s``i``_tready(s_bus[i].tready), \
      .s``i``_tdata(s_bus[i].tdata), \
      .s``i``_tkeep(s_bus[i].tkeep), \
      .s``i``_tlast(s_bus[i].tlast), \
      .s``i``_tuser(s_bus[i].tuser),
`define GT_TB_PORT(p) \
      .m``p``_tvalid(m_bus[p].tvalid), \
      .m``p``_tready(m_bus[p].tready), \
      .m``p``_tdata(m_bus[p].tdata), \
      .m``p``_tkeep(m_bus[p].tkeep), \
      .m``p``_tlast(m_bus[p].tlast), \
      .m``p``_tuser(m_bus[p].tuser),

  gt_tcqf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      `GT_TB_PIPE(0)
      `GT_TB_PIPE(1)
      `GT_TB_PIPE(2)
      `GT_TB_PIPE(3)
      `GT_TB_PORT(0)
      `GT_TB_PORT(1)
      `GT_TB_PORT(2)
      `GT_TB_PORT(3)
      .ptp_ns(ptp.ns),
      .ptp_frac(ptp.frac),
      .ptp_step(ptp.step),
      .s_axil_awvalid(axil_bus.awvalid),
      .s_axil_awready(axil_bus.awready),
      .s_axil_awaddr(axil_bus.awaddr),
      .s_axil_wvalid(axil_bus.wvalid),
      .s_axil_wready(axil_bus.wready),
      .s_axil_wdata(axil_bus.wdata),
      .s_axil_wstrb(axil_bus.wstrb),
      .s_axil_bvalid(axil_bus.bvalid),
      .s_axil_bready(axil_bus.bready),
      .s_axil_bresp(axil_bus.bresp),
      .s_axil_arvalid(axil_bus.arvalid),
      .s_axil_arready(axil_bus.arready),
      .s_axil_araddr(axil_bus.araddr),
      .s_axil_rvalid(axil_bus.rvalid),
      .s_axil_rready(axil_bus.rready),
      .s_axil_rdata(axil_bus.rdata),
      .s_axil_rresp(axil_bus.rresp),
      .irq(irq)
  );

`undef GT_TB_PIPE
`undef GT_TB_PORT

  // Testbench state
  tb_axil_master axil;
  tb_config cfg;
  tb_npu_driver npu[4];
  tb_mac_model mac[4];
  tb_frame_builder builder;
  tb_rng rng;
  tb_frame sent[int];
  int next_tag;
  int checks;
  int errors;
  int model_errors;
  int expect_fd[4];
  string test_name;
  string out_dir;
  int unsigned seed;
  bit running;
  bit check_order_only;
  longint max_clocks;
  longint last_progress;
  longint pending_step_ns;
  bit bus_quiet_in_reset;
  int ready_low[4];
  int reset_clocks;
  bit count_ready;
  bit [63:0] used_ifaces[4];
  bit track_margin;
  longint worst_margin_ns;
  longint margin_count;
  longint wait_margin_ns;      // worst margin of a DetNet frame that started soon after a MAC wait
  bit margins_only;            // note margins of unstepped cycles without checking them, in tests with steps
  longint last_step_clock = -1;
  longint margin_skip_b = -1;
  int stall_port = -1;         // port whose MAC stalls in front of the frame ahead of a cycle's last DetNet frame
  longint stall_b;
  int stall_after;             // DetNet departures of count stall_b before the stall
  int stall_seen;
  int stall_length;            // stream bytes of the last two DetNet frames
  longint stall_clocks;
  longint wait_margin_count;
  string wait_margin_frame;
  longint departed_bytes[int][4][longint];
  longint departed_flow_bytes[int][longint];

  // Checks: check(ok, message) counts a pass or reports a failure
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

  // Node time: 2.5 ns a clock, and a step when asked for
  task automatic ptp_jump(longint delta_ns);
    pending_step_ns = delta_ns;
    last_step_clock = clock;
    @(posedge clk);
    @(posedge clk);
    $display("tb_top: node time stepped by %0d ns at clock %0d, port 0 now in count %0d from %0d ns, time %0d ns",
             delta_ns, clock, gtm_bcount(0), gtm_boundary_ns(0, gtm_bcount(0)), ptp.ns);
  endtask

  always @(negedge clk) begin
    if (pending_step_ns != 0) begin
      ptp.ns <= ptp.ns + 64'(pending_step_ns);
      ptp.step <= 1'b1;
      pending_step_ns = 0;
    end else begin
      {ptp.ns, ptp.frac} <= {ptp.ns, ptp.frac} + {64'd2, 16'h8000};
      ptp.step <= 1'b0;
    end
  end

  // A step planned on a clock counted from the clock u on which port 0's node
  // time first reaches a boundary. The step is applied on the negedge after
  // the clock before, so the DUT sees ptp.step high on u + plan_offset.
  longint plan_boundary_ns = -1;
  int plan_offset;
  longint plan_step_ns;
  longint plan_u;
  longint plan_s;
  longint plan_phase;          // node time on u past the boundary, in 2^-16 ns

  function automatic void plan_step();
    longint now;
    longint due;
    if (ptp.step) plan_s = clock;
    if (plan_boundary_ns < 0) return;
    now = longint'(ptp.ns) * 65536 + longint'(ptp.frac);
    if (plan_u < 0 && now >= plan_boundary_ns * 65536) begin
      plan_u = clock;
      plan_phase = now - plan_boundary_ns * 65536;
    end
    due = plan_u >= 0 ? plan_u : clock + (plan_boundary_ns * 65536 - now + 163839) / 163840;
    if (clock == due + plan_offset - 1) begin
      if (plan_u < 0) plan_phase = now + (due - clock) * 163840 - plan_boundary_ns * 65536;
      plan_u = due;
      pending_step_ns = plan_step_ns;
      last_step_clock = clock;
      plan_boundary_ns = -1;
    end
  endfunction

  // First clock and abort flag of every departure, by model id
  longint depart_first_clock[int];
  bit depart_abort[int];

  // Scoreboard of one departure
  function automatic void score(int port, tb_departure d);
    int tag;
    int id;
    tb_frame f;
    longint kind;
    longint offset;
    longint value;
    int mismatches = 0;
    int first_changed = -1;
    if (d.data.size() < 12) begin
      fail_check($sformatf("port %0d: frame of %0d bytes has no source address", port, d.data.size()));
      return;
    end
    tag = {d.data[8], d.data[9], d.data[10], d.data[11]};
    if (!sent.exists(tag)) begin
      fail_check($sformatf("port %0d: frame with unknown mark 0x%08h left", port, tag));
      return;
    end
    f = sent[tag];
    id = f.model_id;
    if (id < 0) begin
      fail_check($sformatf("port %0d: frame 0x%08h left before its last beat went in", port, tag));
      return;
    end
    depart_first_clock[id] = d.first_clock;
    depart_abort[id] = d.abort;
    if (gtm_depart(id, port, d.first_clock, d.start_ns, d.end_ns, int'(d.abort)) != 0) begin
      fail_check($sformatf("port %0d: %s", port, gtm_error()));
      model_errors = gtm_errors();
      return;
    end
    pass_check();
    if (track_margin && !d.abort) note_departure(port, id, f.flow, d);
    if (port == stall_port && !d.abort && gtm_verdict(id, V_DETNET) != 0 && gtm_verdict(id, V_TARGET_B) == stall_b) begin
      stall_seen++;
      if (stall_seen == stall_after) stall_in_front(port);
    end

    // Content: unchanged but for the tag and the IPv4 checksum
    kind = gtm_verdict(id, V_EXPECT_KIND);
    offset = gtm_verdict(id, V_TAG_OFFSET);
    value = gtm_verdict(id, V_EXPECT_VALUE);
    if (d.data.size() != f.data.size()) begin
      fail_check($sformatf("port %0d: frame %0d left with %0d bytes, sent with %0d", port, id, d.data.size(),
                           f.data.size()));
      return;
    end
    foreach (d.data[i]) begin
      bit tag_byte = 0;
      if (kind == 1 && i == offset + 2) tag_byte = 1;
      if (kind == 2 && (i == offset + 1 || i == offset + 10 || i == offset + 11)) tag_byte = 1;
      if (kind == 3 && (i == offset || i == offset + 1)) tag_byte = 1;
      if (!tag_byte && d.data[i] != f.data[i]) begin
        if (mismatches == 0) first_changed = i;
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("port %0d: frame %0d has %0d changed bytes outside its tag, first at byte %0d",
                                     port, id, mismatches, first_changed));
    if (kind == 1) begin
      byte unsigned b = d.data[offset+2];
      check(b[3:1] == value[2:0] && b[0] == f.data[offset+2][0] && b[7:4] == f.data[offset+2][7:4],
            $sformatf("port %0d: frame %0d (pipe %0d, interface %0d, %0d labels) TC %0d at byte %0d, expected %0d",
                      port, id, f.pipe, f.iface, f.labels, b[3:1], offset + 2, value));
    end else if (kind == 2) begin
      byte unsigned b = d.data[offset+1];
      int unsigned sum = 0;
      for (int i = 0; i < 20; i += 2) sum += {d.data[offset+i], d.data[offset+i+1]};
      while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
      check(b[7:2] == value[5:0] && b[1:0] == f.data[offset+1][1:0],
            $sformatf("port %0d: frame %0d DSCP 0x%02h, expected 0x%02h", port, id, b[7:2], value));
      check(sum == 16'hFFFF, $sformatf("port %0d: frame %0d IPv4 checksum wrong", port, id));
    end else if (kind == 3) begin
      int dscp = {d.data[offset][3:0], d.data[offset+1][7:6]};
      check(dscp == value && d.data[offset][7:4] == f.data[offset][7:4] &&
            d.data[offset+1][5:0] == f.data[offset+1][5:0],
            $sformatf("port %0d: frame %0d IPv6 DSCP 0x%02h, expected 0x%02h", port, id, dscp, value));
    end
    if (expect_fd[port] != 0 && !d.abort)
      $fdisplay(expect_fd[port], "%08h %0d %0d %0d", tag, kind, kind == 1 ? (offset - f.mpls_offset) / 4 : 0, value);
  endfunction

  // Time left to the end of the cycle at the end of FCS, and the bytes each
  // interface got out in each cycle
  function automatic void note_departure(int port, int id, int flow, tb_departure d);
    longint b;
    longint cycle_end;
    longint margin;
    if (gtm_verdict(id, V_DETNET) == 0) return;
    b = gtm_verdict(id, V_TARGET_B);

    // A cycle that a step may have stretched or cut has no end this can know
    if (margins_only && (last_step_clock >= 0 && d.first_clock - last_step_clock < 4 * grid_tc[port] * 2 / 5 ||
                         gtm_boundary_ns(port, b) < 0)) return;
    cycle_end = gtm_boundary_ns(port, b + 1);
    if (cycle_end < 0) cycle_end = gtm_boundary_ns(port, b) + grid_tc[port];

    // A demoted frame leaves after its cycle, and a swap cycle may be longer than Tc
    if (margins_only && (d.start_ns >= cycle_end || b == margin_skip_b)) return;
    margin = cycle_end - d.end_ns;
    if (margin_count == 0 || margin < worst_margin_ns) worst_margin_ns = margin;
    margin_count++;
    if (!margins_only)
      check(margin >= 0, $sformatf("port %0d: DetNet frame %0d ends %0d ns after its cycle b=%0d", port, id, -margin,
                                   b));

    // Keep the closest call among frames that started within 1 us of a wait of their MAC
    if (mac[port].last_wait_clock >= 0 && d.first_clock - mac[port].last_wait_clock <= WAIT_WINDOW_CLOCKS) begin
      if (wait_margin_count == 0 || margin < wait_margin_ns) begin
        wait_margin_ns = margin;
        wait_margin_frame = $sformatf("frame %0d on port %0d, count %0d, %0d bytes, first beat at clock %0d, %0d clocks after a wait",
                                      id, port, b, gtm_verdict(id, V_LENGTH), d.first_clock,
                                      d.first_clock - mac[port].last_wait_clock);
      end
      wait_margin_count++;
    end
    if (margins_only) return;
    if (gtm_verdict(id, V_CLASS) == 9)
      departed_flow_bytes[gtm_verdict(id, V_PIPE) * 1024 + flow][b] += gtm_verdict(id, V_LENGTH);
    else
      departed_bytes[gtm_verdict(id, V_IFACE)][port][b] += gtm_verdict(id, V_LENGTH);
  endfunction

  // Hold the MAC's tready low from the next clock, in front of the frame
  // ahead of the cycle's last DetNet frame, until the wire has run idle long
  // enough that the last frame could end no earlier than 40 ns past the
  // boundary less the guard, but still before the boundary
  function automatic void stall_in_front(int port);
    longint wire_ps = longint'(stall_length + OVERHEAD) * 80;
    longint offset_ps = longint'(ptp.ns) * 1000 - clock * CLOCK_PS;
    longint limit_ps = (gtm_boundary_ns(port, stall_b) + grid_tc[port] - SPEC_GUARD_NS) * 1000 - offset_ps;
    longint idle_ps = limit_ps + 40000 - (mac[port].wire_free_ps + 2 * wire_ps);
    longint until_ps = mac[port].wire_free_ps + (idle_ps > 0 ? idle_ps : 0);
    mac[port].next_ready = 0;
    mac[port].stall_from = clock + 1;
    mac[port].stall_until = (until_ps + CLOCK_PS - 1) / CLOCK_PS;
    stall_clocks = mac[port].stall_until - mac[port].stall_from;
    $display("tb_top: port %0d MAC stalls from clock %0d for %0d clocks, %0d ns of it with the wire idle", port,
             clock + 1, stall_clocks, idle_ps / 1000);
    check(idle_ps > 0, $sformatf("port %0d: with no stall the last DetNet frame would end %0d ns before the guard",
                                 port, idle_ps / 1000 - 40));
  endfunction

  // Closest calls of the DetNet departures, overall and soon after a MAC wait
  function automatic void report_margins();
    longint waits = 0;
    for (int p = 0; p < 4; p++) waits += mac[p].waits;
    $display("tb_top: %0d DetNet departures, worst margin %0d ns before the boundary", margin_count, worst_margin_ns);
    $display("tb_top: %0d clocks of MAC wait with the wire idle, %0d DetNet departures within %0d clocks of one",
             waits, wait_margin_count, WAIT_WINDOW_CLOCKS);
    if (wait_margin_count > 0)
      $display("tb_top: closest after a wait %0d ns before the boundary, %s", wait_margin_ns, wait_margin_frame);
  endfunction

  // Admitted DetNet frames that did not leave whole, which must be none.
  // Each one is reported; call it after the last DetNet cycle has drained.
  function automatic int lost_detnet(output int admitted);
    int lost = 0;
    admitted = 0;
    foreach (sent[tag]) begin
      int id = sent[tag].model_id;
      if (id < 0 || gtm_verdict(id, V_DETNET) == 0 || gtm_verdict(id, V_DROP) != 0) continue;
      // A decision at a boundary may go either way, and the counters allow for it
      if (gtm_verdict(id, V_FATE) != 1 && gtm_verdict(id, V_AMBIGUOUS) != 0 && gtm_verdict(id, V_ALT_DROP) != 0)
        continue;
      admitted++;
      if (gtm_verdict(id, V_FATE) != 1) begin
        lost++;
        fail_check($sformatf("admitted DetNet frame %0d (pipe %0d, interface %0d, port %0d, %0d bytes) has fate %0d",
                             id, sent[tag].pipe, sent[tag].iface, sent[tag].port, sent[tag].length(),
                             gtm_verdict(id, V_FATE)));
      end
    end
    return lost;
  endfunction

  // Per-clock work, on values sampled at the rising edge
  always @(posedge clk) begin
    clock++;
    if (!rst_n) reset_clocks++;
    else reset_clocks = 0;
    if (!rst_n) begin
      // Outputs are registered, so the first clock of reset may still show traffic
      if (bus_quiet_in_reset && reset_clocks > 1) begin
        for (int i = 0; i < 4; i++) begin
          if (s_vif[i].tready !== 1'b0 || m_vif[i].tvalid !== 1'b0)
            fail_check($sformatf("pipe or port %0d ready or valid during reset", i));
        end
        if (axil_bus.awready !== 1'b0 || axil_bus.wready !== 1'b0 || axil_bus.arready !== 1'b0)
          fail_check("AXI4-Lite ready during reset");
      end
    end else if (running) begin
      gtm_clock(clock, longint'(ptp.ns), int'(ptp.frac), int'(ptp.step));
      plan_step();
      for (int i = 0; i < 4; i++) begin
        automatic int sent_before = npu[i].sent;
        if (count_ready && npu[i].busy() && !s_vif[i].tready) ready_low[i]++;
        npu[i].tick(clock, longint'(ptp.ns));
        if (npu[i].sent != sent_before || (s_vif[i].tvalid && s_vif[i].tready)) last_progress = clock;
      end
      for (int p = 0; p < 4; p++) begin
        mac[p].tick(clock, longint'(ptp.ns));
        if (mac[p].waited) gtm_mac_wait(p);
        if (mac[p].errors != 0) begin
          fail_check(mac[p].last_error);
          mac[p].errors = 0;
        end
        while (mac[p].done.size() != 0) begin
          score(p, mac[p].done.pop_front());
          last_progress = clock;
        end
      end
      if (gtm_errors() != model_errors) begin
        errors += gtm_errors() - model_errors;
        $error("model: %s", gtm_error());
        model_errors = gtm_errors();
      end
    end
  end

  always @(negedge clk) begin
    if (running && rst_n) begin
      for (int i = 0; i < 4; i++) npu[i].drive();
      for (int p = 0; p < 4; p++) mac[p].drive();
    end
  end

  // Progress report
  always @(posedge clk) begin
    if (running && rst_n && clock % 20000 == 0) begin
      automatic int frames_in = 0;
      automatic int frames_out = 0;
      for (int i = 0; i < 4; i++) frames_in += npu[i].sent;
      for (int p = 0; p < 4; p++) frames_out += mac[p].frames;
      $display("tb_top: clock %0d, %0d frames in, %0d out, %0d checks, %0d errors", clock, frames_in, frames_out,
               checks, errors);
    end
  end

  // Watchdog: a bound on the whole test and on clocks without progress
  always @(posedge clk) begin
    if (max_clocks != 0 && clock > max_clocks) begin
      $display("TEST FAILED watchdog: %0d clocks", clock);
      $fatal(1, "watchdog: test ran past %0d clocks", max_clocks);
    end
    if (running && rst_n && clock - last_progress > 200000) begin
      $display("TEST FAILED watchdog: no frame moved for 200000 clocks");
      $fatal(1, "watchdog: no progress since clock %0d", last_progress);
    end
  end

  // Bus levels before the first falling edge
  task automatic quiet_buses();
    for (int i = 0; i < 4; i++) begin
      s_vif[i].tvalid = 0;
      s_vif[i].tdata = '0;
      s_vif[i].tkeep = '0;
      s_vif[i].tlast = 0;
      s_vif[i].tuser = '0;
      m_vif[i].tready = 0;
    end
    axil.idle();
  endtask

  // Reset, and the model with it
  task automatic reset_dut(int clocks);
    running = 0;
    rst_n = 0;
    for (int i = 0; i < 4; i++) npu[i].flush();
    sent.delete();
    quiet_buses();
    gtm_reset();
    model_errors = 0;
    set_model_assumptions();
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    set_window_phase();
  endtask

  // The buffer's clock count starts at 0 on the first clock after reset, and
  // a frame's head cell starts two slots after its first beat
  function automatic void set_window_phase();
    int shift = 0;
    void'($value$plusargs("WINDOW_SHIFT=%d", shift));
    gtm_set(F_CELLS_EXACT, 0, 0, staged_placement() ? 0 : 1);
    gtm_set(F_WINDOW_OFFSET, 0, 0, ((2 + shift - (clock + 1)) % 4 + 4) % 4);
    for (int i = 0; i < 4; i++) npu[i].phase_zero = clock + 1;
  endfunction

  // Write placement of the buffer: 1 (the default) for short frames staged until their verdict
  function automatic bit staged_placement();
    int staged = 1;
    void'($value$plusargs("STAGED_PLACEMENT=%d", staged));
    return staged != 0;
  endfunction

  // Timing the model takes as given where the block may answer either way
  function automatic void set_model_assumptions();
    int publish_min = 8;
    int publish_max = 8;
`ifdef GT_MPLS_ONLY
    gtm_set(F_BUILD_IP, 0, 0, 0);
`else
    gtm_set(F_BUILD_IP, 0, 0, 1);
`endif
    gtm_set(F_BUILD_PE, 0, 0, 0);
    gtm_set(F_BUILD_CELLS, 0, 0, gt_pkg::BUF_CELLS);
    gtm_set(F_BUILD_FLOWS, 0, 0, gt_pkg::FLOWS_PER_PIPE);
    // Boundary due at t, raised at t + 4, taken at once, flushed at t + 5, the
    // flush done at t + 7 and the new cycle published at t + 8
    void'($value$plusargs("PUBLISH_MIN=%d", publish_min));
    void'($value$plusargs("PUBLISH_MAX=%d", publish_max));
    gtm_set(F_PUBLISH_MIN, 0, 0, publish_min);
    gtm_set(F_PUBLISH_MAX, 0, 0, publish_max);
    gtm_set(F_SETTLE, 0, 0, 200);
    gtm_set(F_RELEASE_SLACK, 0, 0, 32);
    gtm_set(F_REFUND_LAG, 0, 0, 2);
    begin
      int release_delay = 16;
      void'($value$plusargs("RELEASE_DELAY=%d", release_delay));
      gtm_set(F_RELEASE_DELAY, 0, 0, release_delay);
    end

    // Cell charges and the enqueue latency of the write placement. With short
    // frames staged until their verdict, a frame is charged the cells its
    // length gives, a short frame takes one cell, a long frame's head position
    // is not known, and every frame is enqueued 96 clocks after its last beat.
    begin
      int by_length = staged_placement();
      int short_one_cell = staged_placement();
      int enqueue_lag = staged_placement() ? 96 : 8;
      void'($value$plusargs("CHARGE_BY_LENGTH=%d", by_length));
      void'($value$plusargs("SHORT_ONE_CELL=%d", short_one_cell));
      void'($value$plusargs("ENQUEUE_LAG=%d", enqueue_lag));
      gtm_set(F_CHARGE_BY_LENGTH, 0, 0, by_length);
      gtm_set(F_SHORT_ONE_CELL, 0, 0, short_one_cell);
      gtm_set(F_ENQUEUE_LAG, 0, 0, enqueue_lag);
    end
  endfunction

  task automatic wait_init();
    bit [31:0] value;
    int polls = 0;
    do begin
      axil.read_ok(REG_INIT_STATUS, value);
      polls++;
    end while (!value[0] && polls < 2000);
    check(value[0], "initialization did not finish");

    // The regulator is a build option that the block reports
    axil.read_ok(REG_BUILD, value);
`ifdef GT_MPLS_ONLY
    check(value[1:0] == 2'b00, $sformatf("MPLS-only build reports BUILD 0x%08h", value));
`else
    check(value[1] == 1'b1, $sformatf("default build reports BUILD 0x%08h without IP", value));
`endif
    gtm_set(F_BUILD_PE, 0, 0, value[0]);
  endtask

  // Tag modes: interfaces 0 to 15 read MPLS depth f / 4, 16 to 23 read DSCP
  function automatic int mode_of(int f);
    return f < 16 ? f / 4 : 4;
  endfunction

  function automatic int offset_of(int f, int port, int n);
    return (f + port) % n;
  endfunction

  // Settings shared by every test: N, Tc and the transit window on every
  // port and bank, interfaces 0 to ifaces - 1 on pipe f mod 4 with open
  // budgets, reserves of 2,000 cells and a 6,000-cell shared pool in the
  // default build (125 and 375 in the layout build), quanta of 1,536 (c + 1)
  // bytes, and every port enabled. Returns with the grids running.
  task automatic base_setup(int n, int tc_ns, int dmin, int dmax, int ifaces);
    wait_init();
    for (int p = 0; p < 4; p++) begin
      grid_n[p] = n;
      grid_tc[p] = tc_ns;
      grid_phase[p] = 0;
      for (int bank = 0; bank < 2; bank++) begin
        cfg.port_cycle(p, bank, n, tc_ns, 0);
        cfg.port_window(p, bank, dmin, dmax, dmin, dmax);
        cfg.port_egress(p, bank, GUARD_NS, ALLOWANCE_NS, LEAD_NS, OVERHEAD, BYTE_FS);
        cfg.port_boundary(p, bank, 0, 7, 0, 0);
        for (int c = 0; c < 8; c++) cfg.quantum(p, bank, c, 1536 * (c + 1));
        for (int k = 0; k < 8; k++) begin
          grid_dscp[p][k] = k << 2 | 3;
          cfg.cycle_to_dscp(p, bank, k, k << 2 | 3);
          cfg.dscp_to_cycle(p, bank, k << 2 | 3, k, 1);
        end
      end
      cfg.reserve(p, RESERVE_CELLS);
    end
    cfg.shared(SHARED_CELLS);
    for (int c = 0; c < 8; c++) cfg.alpha(c, 8);
    for (int f = 0; f < ifaces; f++) begin
      cfg.iface_pipe(f, f % 4);
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++)
          cfg.iface(f, p, bank, 1, mode_of(f), offset_of(f, p, n), 24'hFFFFFF, 16383);
    end
    cfg.enable_ports(4'hF);

    // The timer starts after one derivation of the grid
    wait_clocks(200);
  endtask

  // Hand a frame to its pipe with a fresh mark. The frame queues behind the
  // pipe's earlier frames, after gap_before idle clocks, and starts only at
  // start_phase of the 16-clock rotation when that is set.
  function automatic void offer(tb_frame f);
    f.set_tag(next_tag);
    sent[next_tag] = f;
    next_tag++;
    npu[f.pipe].queue.push_back(f);
  endfunction

  // Transit DetNet frame on interface f whose tag gives distance want_d from
  // the port's cycle as its first beat goes in, with n cycle IDs
  function automatic tb_frame transit(int pipe, int port, int f, int length, int want_d, int n);
    tb_frame frame;
    int mode = mode_of(f);
    frame = mode == 4 ? builder.build(length, builder.rng.below(3), 0, builder.rng.chance(50) ? 4 : 6, 0, 0, 64)
                      : builder.build(length, builder.rng.below(3), builder.rng.range(mode + 1, 4),
                                      builder.rng.below(3) * 2 == 2 ? 4 : 6, 0, 0, 64);
    frame.pipe = pipe;
    frame.port = port;
    frame.iface = f;
    frame.cls = 8;
    frame.tag_mode = mode;
    frame.offset = offset_of(f, port, n);
    frame.want_d = want_d;
    used_ifaces[port][f] = 1;
    return frame;
  endfunction

  // Best-effort frame of class cls on interface = pipe
  function automatic tb_frame best_effort(int pipe, int port, int cls, int length);
    tb_frame frame = builder.any(length, 0, 0, 0);
    frame.pipe = pipe;
    frame.port = port;
    frame.iface = pipe;
    frame.cls = cls;
    return frame;
  endfunction

  task automatic wait_clocks(longint clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Wait until every pipe has sent all it was offered, within a bound
  task automatic wait_idle(longint bound);
    longint start = clock;
    while (clock - start < bound) begin
      bit busy = 0;
      for (int i = 0; i < 4; i++) busy |= npu[i].busy();
      if (!busy) break;
      @(posedge clk);
    end
  endtask

  // Wait for a port's cycle ID, 200 clocks clear of its boundaries, so that
  // the test does not depend on when the mapper sees a new cycle
  task automatic wait_cycle(int port, int id);
    longint start = clock;
    while (!(gtm_cycle_id(port) == id && gtm_quiet(port, clock + 200, 200)) && clock - start < 400000)
      @(posedge clk);
  endtask

  // What the model predicted, per port
  function automatic void report_model();
    if ($test$plusargs("DUMP_DROPS")) begin
      foreach (sent[tag]) begin
        int id = sent[tag].model_id;
        if (id >= 0 && gtm_verdict(id, V_DROP) != 0)
          $display("tb_top: frame %0d pipe %0d interface %0d port %0d dropped, reason %0d, last beat at clock %0d",
                   id, sent[tag].pipe, sent[tag].iface, sent[tag].port, gtm_verdict(id, V_DROP),
                   sent[tag].last_clock);
      end
    end
    for (int p = 0; p < 4; p++) begin
      string line = $sformatf("tb_top: port %0d sent DetNet %0d, demoted %0d, best effort %0d; drops", p,
                              gtm_sent_frames(p, 0), gtm_sent_frames(p, 1), gtm_sent_frames(p, 2));
      for (int r = 1; r < NUM_REASONS; r++)
        if (gtm_drops(p, r) != 0) line = {line, $sformatf(" r%0d=%0d", r, gtm_drops(p, r))};
      $display("%s", line);
    end
  endfunction

  // Counters against the model
  task automatic compare_counters();
    longint value;
    longint decided = 0;
    for (int p = 0; p < 4; p++) begin
      for (int r = 1; r < NUM_REASONS; r++) begin
        longint expected = gtm_drops(p, r);
        longint open = gtm_drops_open(p, r);
        axil.read64(REG_DROPS + 20'('h100 * p + 8 * r), value);
        decided += value;
        check(value >= expected - open && value <= expected + open,
              $sformatf("port %0d drop reason %0d: counter %0d, model %0d (open %0d)", p, r, value, expected, open));
      end
      for (int k = 0; k < 3; k++) begin
        axil.read64(REG_SENT + 20'('h40 * p + 'h10 * k), value);
        decided += value;
        check(value == gtm_sent_frames(p, k), $sformatf("port %0d kind %0d: %0d frames sent, MAC saw %0d", p, k,
                                                        value, gtm_sent_frames(p, k)));
        axil.read64(REG_SENT + 20'('h40 * p + 'h10 * k + 8), value);
        check(value == gtm_sent_bytes(p, k), $sformatf("port %0d kind %0d: %0d bytes sent, MAC saw %0d", p, k,
                                                       value, gtm_sent_bytes(p, k)));
      end
      axil.read64(REG_RESYNCS + 20'(8 * p), value);
      check(value == gtm_resyncs(p), $sformatf("port %0d: %0d resynchronizations, model %0d", p, value,
                                               gtm_resyncs(p)));
      for (int f = 0; f < 64; f++) begin
        if (!used_ifaces[p][f]) continue;
        for (int k = 0; k < 3; k++) begin
          int reason = R_LATE + k;
          longint expected = gtm_if_count(f, p, reason);
          longint open = gtm_drops_open(p, reason);
          axil.read64(REG_IF_COUNTERS + 20'('h80 * f + 'h20 * p + 8 * k), value);
          check(value >= expected - open && value <= expected + open,
                $sformatf("interface %0d port %0d reason %0d: counter %0d, model %0d", f, p, reason, value,
                          expected));
        end
      end
    end

    // Every frame handed over is counted once, as sent or as dropped
    check(decided == longint'(gtm_frames()), $sformatf("counters account for %0d frames, %0d were sent in",
                                                       decided, gtm_frames()));
  endtask

  // Cell conservation at a quiet point, where every frame is decided and no
  // release is outstanding: the model's accounts against its frames, and
  // free, queued and in-flight cells adding up to the buffer.
  // Call it only once traffic has stopped for at least the release delay.
  task automatic check_occupancy(string where);
    longint total = gtm_occupancy(OCC_TOTAL, -1);
    longint free_cells = gtm_occupancy(OCC_FREE, -1);
    longint queued = gtm_occupancy(OCC_QUEUED, -1);
    longint in_flight = gtm_occupancy(OCC_IN_FLIGHT, -1);
    check(gtm_check_accounts() == 0, $sformatf("%s: model accounts: %s", where, gtm_error()));
    check(in_flight == 0, $sformatf("%s: %0d cells still in flight at a quiet point", where, in_flight));
    check(free_cells + queued + in_flight == total, $sformatf("%s: %0d free + %0d queued + %0d in flight != %0d", where,
                                                              free_cells, queued, in_flight, total));
    $display("tb_top: %s: model holds %0d cells queued (reserve %0d, shared %0d), %0d free", where, queued,
             gtm_occupancy(OCC_RESERVE, -1), gtm_occupancy(OCC_SHARED, -1), free_cells);
    if (occupancy_registers()) compare_occupancy(where);
  endtask

  // The block's occupancy registers are read at quiet points unless
  // +OCCUPANCY_REGS=0 turns them off
  function automatic bit occupancy_registers();
    int on = 1;
    void'($value$plusargs("OCCUPANCY_REGS=%d", on));
    return on != 0;
  endfunction

  // Occupancy registers at a quiet point: the cells add up to the buffer,
  // nothing is in flight or waiting for reclaim, and every account matches
  // the model, which knows a long frame's cells only up to its charge
  task automatic compare_occupancy(string where);
    bit [31:0] value;
    longint free_sum = 0;
    longint held = 0;
    longint reclaim = 0;
    longint shared;
    longint in_flight;
    for (int g = 0; g < 4; g++) begin
      axil.read_ok(REG_FREE_CELLS + 20'(4 * g), value);
      free_sum += value[15:0];
    end
    for (int p = 0; p < 4; p++) begin
      longint model_cells = gtm_occupancy(OCC_RESERVE, p);
      longint open = gtm_account_open(0, p, 0);
      axil.read_ok(REG_RESERVE_USED + 20'(4 * p), value);
      held += longint'(signed'(value));
      check(longint'(signed'(value)) <= model_cells && longint'(signed'(value)) >= model_cells - open,
            $sformatf("%s: reserve of port %0d holds %0d cells, model %0d (open %0d)", where, p, signed'(value),
                      model_cells, open));
      axil.read_ok(REG_RECLAIM_USED + 20'(4 * p), value);
      reclaim += longint'(signed'(value));
      for (int c = 0; c < 8; c++) begin
        longint class_cells = gtm_class_used(p, c);
        longint class_open = gtm_account_open(2, p, c);
        axil.read_ok(REG_CLASS_USED + 20'('h20 * p + 4 * c), value);
        check(longint'(signed'(value)) <= class_cells && longint'(signed'(value)) >= class_cells - class_open,
              $sformatf("%s: port %0d class %0d holds %0d cells, model %0d (open %0d)", where, p, c, signed'(value),
                        class_cells, class_open));
      end
    end
    axil.read_ok(REG_SHARED_USED, value);
    shared = longint'(signed'(value));
    begin
      longint model_shared = gtm_occupancy(OCC_SHARED, -1);
      check(shared <= model_shared && shared >= model_shared - gtm_account_open(1, -1, 0),
            $sformatf("%s: shared pool holds %0d cells, model %0d", where, shared, model_shared));
    end
    axil.read_ok(REG_IN_FLIGHT, value);
    in_flight = longint'(signed'(value));
    $display("tb_top: %s: registers show %0d free, %0d reserved, %0d shared, %0d to reclaim, %0d in flight", where,
             free_sum, held, shared, reclaim, in_flight);
    check(in_flight == 0 && reclaim == 0, $sformatf("%s: %0d cells in flight and %0d to reclaim at a quiet point",
                                                    where, in_flight, reclaim));
    check(free_sum + held + shared + reclaim + in_flight == gtm_occupancy(OCC_TOTAL, -1),
          $sformatf("%s: %0d free + %0d reserved + %0d shared + %0d to reclaim + %0d in flight != %0d cells", where,
                    free_sum, held, shared, reclaim, in_flight, gtm_occupancy(OCC_TOTAL, -1)));
  endtask

  // Wait, within a bound, for a quiet point and check there: nothing in
  // flight in the model, no frame moved for 200 clocks, and no boundary near
  // enough to move one while the registers are read
  task automatic quiet_point(string where, longint bound);
    longint start = clock;
    bit quiet = 0;
    while (!quiet && clock - start < bound) begin
      quiet = gtm_occupancy(OCC_IN_FLIGHT, -1) == 0 && clock - last_progress >= 200;
      for (int p = 0; p < 4; p++) quiet &= gtm_quiet(p, clock + 600, 600) != 0;
      if (!quiet) @(posedge clk);
    end
    check(quiet, $sformatf("%s: no quiet point within %0d clocks", where, bound));
    if (quiet) check_occupancy(where);
  endtask

  // End of a test: drain, compare, decode the captures. drain() alone lets a
  // test add its own checks before conclude(), which ends the simulation.
  task automatic finish_test(longint drain_clocks);
    drain(drain_clocks);
    conclude();
  endtask

  task automatic drain(longint drain_clocks);
    longint start;
    wait_idle(2000000);
    wait_clocks(drain_clocks);

    // Let a best-effort backlog finish leaving, so the counters are still
    start = clock;
    while (clock - last_progress < 2000 && clock - start < 2000000) @(posedge clk);
    void'(gtm_finish(clock));
    if (gtm_errors() != model_errors) begin
      errors += gtm_errors() - model_errors;
      $error("model: %s", gtm_error());
      model_errors = gtm_errors();
    end
    report_model();
    compare_counters();
    check_occupancy("after drain");
    check(axil.errors == 0, "AXI4-Lite accesses failed");
  endtask

  task automatic conclude();
    int status;
    running = 0;
    for (int p = 0; p < 4; p++) begin
      if (mac[p].pcap != null) mac[p].pcap.close();
      if (expect_fd[p] != 0) $fclose(expect_fd[p]);
      expect_fd[p] = 0;
    end
    for (int i = 0; i < 4; i++)
      if (npu[i].pcap != null) npu[i].pcap.close();

    // Decode the captures, which counts as one check and fails the test if it cannot run
    status = $system($sformatf("python3 dv/scripts/check_pcap.py --dir %s", out_dir));
    check(status == 0, $sformatf("capture check failed with status %0d", status));

    $display("tb_top: ended at clock %0d", clock);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    $finish;
  endtask

  // Tests
  task automatic test_transit(int frames, int detnet_percent, bit backpressure);
    int n = 8;
    base_setup(n, 4000, 1, 4, 24);
    if (backpressure) begin
      for (int p = 0; p < 4; p++) begin
        mac[p].fifo_limit = 4 * 128;
        mac[p].stall_percent = 20;
      end
    end
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      int port = rng.below(4);
      int length = builder.length(2000);
      tb_frame f;
      if (rng.chance(detnet_percent)) begin
        int iface = pipe + 4 * rng.below(backpressure ? 4 : 6);
        f = transit(pipe, port, iface, length, rng.range(2, 4), n);
      end else begin
        f = best_effort(pipe, port, rng.below(8), length);
      end
      f.gap_before = rng.range(0, (length + 63) / 64 * 2);
      offer(f);
    end
    finish_test(6 * 4000 * 2 / 5);
  endtask

  task automatic test_case_file(string name, int n, int tag_mode);
    tb_frame frames[$];
    int count = tb_case_reader::read({"dv/tests/cases/", name, ".frames"}, frames);
    check(count > 0, $sformatf("case file %s read as %0d", name, count));
    base_setup(n, 4000, 1, n - 2, 24);
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;

    // Interfaces 0 to 3 read the label depth the test names
    if (tag_mode >= 0 && tag_mode < 4) begin
      for (int f = 0; f < 4; f++)
        for (int p = 0; p < 4; p++)
          for (int bank = 0; bank < 2; bank++)
            cfg.iface(f, p, bank, 1, tag_mode, offset_of(f, p, n), 24'hFFFFFF, 16383);
    end

    // Labelled frames arrive on interface = pipe, IP frames on 16 + pipe
    foreach (frames[k]) begin
      tb_frame f = frames[k];
      if (f.cls == 8) begin
        f.iface = f.mpls_offset >= 0 || (tag_mode >= 0 && tag_mode < 4) ? f.pipe : 16 + f.pipe;
        f.tag_mode = f.mpls_offset >= 0 ? (tag_mode >= 0 && tag_mode < 4 ? tag_mode : 0) : 4;
        f.offset = offset_of(f.iface, f.port, n);
        f.want_d = 2;
        used_ifaces[f.port][f.iface] = 1;
      end
      if (f.cls < 8) f.iface = f.pipe;
      f.gap_before = 4;
      offer(f);
    end
    finish_test(6 * 4000 * 2 / 5);
  endtask

  // Sender cycle 1 lands in the receiver's cycle 3 with three buffers
  task automatic test_reference();
    tb_frame frames[$];
    int ids[$];
    int count = tb_case_reader::read("dv/tests/cases/reference_n3.frames", frames);
    check(count == 5, $sformatf("reference case read as %0d frames", count));
    base_setup(3, 4000, 1, 2, 4);

    // Cycles 1, 2, 3 are IDs 1, 2, 0: offset 2 takes TC 1 to ID 0
    for (int bank = 0; bank < 2; bank++) cfg.iface(0, 0, bank, 1, 0, 2, 24'hFFFFFF, 16383);
    used_ifaces[0][0] = 1;
    for (int round = 0; round < 3; round++) begin
      wait_cycle(0, round == 0 ? 1 : round == 1 ? 2 : 0);
      foreach (frames[k]) begin
        tb_frame f = frames[k].copy();
        f.port = 0;
        f.iface = 0;
        f.set_tc(1);
        offer(f);
      end
      wait_idle(4000);
      wait_clocks(20);
      quiet_point($sformatf("after round %0d", round), 20000);
    end
    drain(4 * 4000 * 2 / 5);

    // Hand-worked expectation: ten frames in one cycle with ID 0, five late
    begin
      longint target = -1;
      int admitted = 0;
      int late = 0;
      foreach (sent[tag]) begin
        int id = sent[tag].model_id;
        if (gtm_verdict(id, V_DROP) == 0) begin
          admitted++;
          if (target < 0) target = gtm_verdict(id, V_TARGET_B);
          check(gtm_verdict(id, V_TARGET_B) == target && gtm_verdict(id, V_QUEUE) == 0,
                "reference frames land in one cycle with ID 0");
        end else if (gtm_verdict(id, V_DROP) == R_LATE) begin
          late++;
        end
      end
      check(admitted == 10 && late == 5, $sformatf("reference: %0d admitted, %0d late", admitted, late));
    end
    conclude();
  endtask

  // 64-byte frames on every clock on every pipe, limited by interface budgets
  task automatic test_line_rate(int clocks);
    int n = 4;
    base_setup(n, 4000, 1, 2, 4);
    for (int f = 0; f < 4; f++)
      for (int bank = 0; bank < 2; bank++)
        cfg.iface(f, f, bank, 1, 0, offset_of(f, f, n), 400 * 60, 400);
    count_ready = 1;
    for (int k = 0; k < clocks; k++) begin
      for (int pipe = 0; pipe < 4; pipe++) begin
        offer(transit(pipe, pipe, pipe, 60, 1 + k % 2, n));
      end
    end
    wait_idle(clocks * 4);
    count_ready = 0;
    for (int i = 0; i < 4; i++)
      check(ready_low[i] <= clocks / 1024 + 1,
            $sformatf("pipe %0d: tready low on %0d clocks of %0d", i, ready_low[i], clocks));
    finish_test(4 * 4000 * 2 / 5);
  endtask

  // Upstream senders seen through a link delay that varies by a share of Tc
  task automatic test_variation(int variation_percent, int frames);
    int n = 4;
    int tc = 4000;
    base_setup(n, tc, 1, 2, 8);
    for (int f = 0; f < 8; f++)
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++) cfg.iface(f, p, bank, 1, 0, 3, 24'hFFFFFF, 16383);
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      int port = rng.below(4);
      tb_frame f = transit(pipe, port, pipe + 4 * rng.below(2), rng.range(60, 400), -1, n);
      f.tag_mode = 0;
      f.offset = 3;
      f.want_d = -1;
      f.sender_delay_ns = longint'(tc) * 3 / 2 + rng.below(tc * variation_percent / 100 + 1);
      f.gap_before = rng.range(0, 60);
      offer(f);
    end
    wait_idle(2000000);
    wait_clocks(100);
    begin
      longint late = 0;
      longint open = 0;
      longint seen = 0;
      for (int p = 0; p < 4; p++) begin
        longint value;
        axil.read64(REG_DROPS + 20'('h100 * p + 8 * R_LATE), value);
        seen += value;
        late += gtm_drops(p, R_LATE);
        open += gtm_drops_open(p, R_LATE);
      end
      $display("tb_top: variation %0d %% of Tc: %0d late frames counted, model %0d (%0d open either way)",
               variation_percent, seen, late, open);
      if (variation_percent < 50) begin
        check(late == 0, $sformatf("%0d late frames at a variation below Tc / 2", late));
        check(seen == 0, $sformatf("%0d late frames counted at a variation below Tc / 2", seen));
      end else begin
        check(late > 0, "a variation of 0.6 Tc gives late frames");
      end
    end
    finish_test(4 * tc * 2 / 5);
  endtask

  // Every port's small frames forced into one bank of one group at line rate.
  // Pipe w runs 4w clocks behind pipe 0 and sends to port q in window q of
  // every 16 clocks, so the heads of port q all land on one position of group
  // m0 + q. Budgets hold DetNet at half of each port.
  task automatic test_one_group(int periods);
    int n = 4;
    base_setup(n, 4000, 1, 2, 4);
    for (int f = 0; f < 4; f++)
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++) cfg.iface(f, p, bank, 1, 0, offset_of(f, p, n), 74 * 60, 74);
    for (int pipe = 0; pipe < 4; pipe++) begin
      for (int k = 0; k < periods; k++) begin
        for (int q = 0; q < 4; q++) begin
          tb_frame f = transit(pipe, q, pipe, 60, 1 + k % 2, n);
          f.tag_mode = 0;
          f.gap_before = (k == 0 && q == 0) ? 4 * ((4 - pipe) % 4) : 3;
          offer(f);
        end
      end
    end
    finish_test(4 * 4000 * 2 / 5);
  endtask

  // Burst of 64-byte frames on all pipes, each into its own queue
  task automatic test_burst(int clocks);
    int n = 4;
    base_setup(n, 4000, 1, 2, 4);
    count_ready = 1;
    for (int k = 0; k < clocks; k++)
      for (int pipe = 0; pipe < 4; pipe++) offer(transit(pipe, pipe, pipe, 60, 2, n));
    wait_idle(clocks * 8);
    count_ready = 0;
    for (int i = 0; i < 4; i++)
      check(ready_low[i] <= clocks / 1024 + 1, $sformatf("pipe %0d: tready low on %0d clocks in a burst of %0d",
                                                         i, ready_low[i], clocks));
    finish_test(4 * 4000 * 2 / 5);
  endtask

  // A 9,216-byte frame at d = dmax whose budget is one byte short
  task automatic test_budget();
    int n = 4;
    tb_frame f;
    base_setup(n, 4000, 1, 2, 4);
    for (int bank = 0; bank < 2; bank++) begin
      cfg.iface(0, 0, bank, 1, 0, offset_of(0, 0, n), 9211, 16383);
      cfg.iface(4, 0, bank, 1, 0, offset_of(4, 0, n), 9212, 16383);
    end
    cfg.iface_pipe(4, 0);
    f = transit(0, 0, 0, 9212, 2, n);
    f.tag_mode = 0;
    offer(f);
    f = transit(0, 0, 4, 9212, 2, n);
    f.tag_mode = 0;
    offer(f);
    wait_idle(100000);
    wait_clocks(40);
    begin
      int first = sent[next_tag-2].model_id;
      int second = sent[next_tag-1].model_id;
      check(gtm_verdict(first, V_DROP) == R_OVER_BUDGET, "9,212 bytes against a 9,211-byte budget is dropped");
      check(gtm_verdict(second, V_DROP) == 0, "9,212 bytes against a 9,212-byte budget is admitted");
    end
    finish_test(4 * 4000 * 2 / 5);
  endtask

  // Wait until port 0 is a share of the way into its cycle
  task automatic wait_phase(int percent);
    longint start = clock;
    forever begin
      longint begun = gtm_boundary_ns(0, gtm_bcount(0));
      longint into = longint'(ptp.ns) - begun;
      if (begun >= 0 && into * 100 >= longint'(grid_tc[0]) * percent && into * 100 < longint'(grid_tc[0]) * (percent + 5))
        break;
      if (clock - start > 100000) begin
        fail_check("port 0 never reached the asked point of its cycle");
        break;
      end
      @(posedge clk);
    end
  endtask

  // DetNet traffic with a backlog in every cycle, for steps and swaps
  task automatic offer_backlog(int frames, int n, int d_low, int d_high);
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      tb_frame f = transit(pipe, rng.below(4), pipe + 4 * rng.below(2), rng.range(200, 1514),
                           rng.range(d_low, d_high), n);
      f.gap_before = rng.range(4, 40);
      offer(f);
    end
  endtask

  // PTP steps of half a cycle in mid-cycle, forward and back, with a backlog
  task automatic test_ptp_step(int frames);
    int n = 4;
    int tc = 4000;
    base_setup(n, tc, 1, 2, 8);
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;
    offer_backlog(frames, n, 1, 2);
    wait_clocks(3 * tc * 2 / 5);

    // Forward inside the cycle, back inside the cycle, forward over a boundary
    wait_phase(30);
    $display("tb_top: step +%0d ns at %0d%% of the cycle", tc / 2, 30);
    ptp_jump(tc / 2);
    wait_clocks(2 * tc * 2 / 5);
    wait_phase(60);
    $display("tb_top: step -%0d ns at %0d%% of the cycle", tc / 2, 60);
    ptp_jump(-tc / 2);
    wait_clocks(2 * tc * 2 / 5);
    wait_phase(70);
    $display("tb_top: step +%0d ns at %0d%% of the cycle", tc / 2, 70);
    ptp_jump(tc / 2);
    wait_clocks(2 * tc * 2 / 5);
    wait_phase(40);
    $display("tb_top: step -%0d ns at %0d%% of the cycle", 10 * tc, 40);
    ptp_jump(-10 * tc);
    finish_test(6 * tc * 2 / 5);
  endtask

  // N from 4 to 5 at a bank swap, with every cycle queue occupied. The swap
  // falls on a cycle k that is a multiple of 20, where both ID sequences
  // restart at 0, so no queued frame changes its cycle.
  task automatic test_swap(int frames);
    int tc = 4000;
    longint k_now;
    longint k_swap;
    longint target;
    base_setup(4, tc, 1, 3, 8);
    for (int p = 0; p < 4; p++) begin
      cfg.port_cycle(p, 1, 5, tc, 0);
      cfg.port_window(p, 1, 1, 3, 1, 3);
      for (int f = 0; f < 8; f++) cfg.iface(f, p, 1, 1, mode_of(f), offset_of(f, p, 5), 24'hFFFFFF, 16383);
    end
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;

    // Arm every port for the same count
    k_now = longint'(ptp.ns) / tc;
    k_swap = (k_now / 20 + 1) * 20;
    if (k_swap - k_now < 4) k_swap += 20;
    target = gtm_bcount(0) + (k_swap - k_now);
    $display("tb_top: swap to N = 5 armed for count %0d (cycle %0d)", target, k_swap);
    for (int p = 0; p < 4; p++) cfg.swap(p, target);

    // Traffic up to the swap with N = 4, then with N = 5
    offer_backlog(frames / 2, 4, 1, 3);
    while (gtm_bcount(0) < target - 1) @(posedge clk);
    wait_idle(400000);
    while (gtm_bcount(0) < target) @(posedge clk);
    wait_clocks(400);
    quiet_point("after the swap", 40000);
    for (int p = 0; p < 4; p++) grid_n[p] = 5;
    offer_backlog(frames / 2, 5, 1, 3);
    drain(8 * tc * 2 / 5);

    // Every port must show the new bank and N = 5 at the end
    begin
      bit [31:0] status;
      for (int p = 0; p < 4; p++) begin
        axil.read_ok(REG_SWAP + 20'(32 * p + 8), status);
        check(status[1] == 1'b1 && status[11:8] == 4'd5,
              $sformatf("port %0d status 0x%08h after the swap", p, status));
      end
    end
    conclude();
  endtask

  // Best-effort departures of a port against the DWRR rules, replayed by the
  // model once the port's best effort has drained
  task automatic dwrr_replay(int port);
    int unexplained;
    longint start;
    wait_idle(2000000);
    start = clock;
    while (clock - last_progress < 2000 && clock - start < 2000000) @(posedge clk);
    unexplained = gtm_dwrr_replay(port);
    $display("tb_top: DWRR replay of port %0d: %0d passed-over classes checked, %0d departures the rules cannot explain",
             port, gtm_dwrr_checks(), unexplained);
    check(unexplained == 0, $sformatf("port %0d: %0d departures break the DWRR rules, last: %s", port, unexplained,
                                      gtm_error()));
    check(gtm_dwrr_checks() > 0, $sformatf("port %0d: the DWRR replay found no class it could judge", port));
  endtask

  // The DWRR replay, and the saturation that the share target assumes: no
  // class queue empty between from and to
  task automatic dwrr_order(int port, longint from_clock, longint to_clock);
    dwrr_replay(port);
    for (int c = 0; c < 8; c++) begin
      longint gaps = gtm_be_empty(port, c, from_clock, to_clock, 0);
      longint clocks = gtm_be_empty(port, c, from_clock, to_clock, 1);
      $display("tb_top: class %0d queue of port %0d empty %0d times for %0d clocks, at most %0d times for %0d clocks",
               c, port, gaps, clocks, gtm_be_empty(port, c, from_clock, to_clock, 2),
               gtm_be_empty(port, c, from_clock, to_clock, 3));
      check(gaps == 0, $sformatf("class %0d of port %0d was not saturated: its queue emptied %0d times (%0d clocks)", c,
                                 port, gaps, clocks));
    end
  endtask

  // Best effort at saturation on port 0: DWRR shares over 50 cycles and the
  // share of the time that best effort fills
  task automatic test_dwrr(int cycles);
    int tc = 10000;
    longint bytes_start[8];
    longint bytes_end[8];
    longint busy_start;
    longint clock_start;
    longint clock_end;
    longint total = 0;
    longint quanta = 0;
    bit feeding = 1;
    base_setup(4, tc, 1, 2, 4);
    for (int c = 0; c < 8; c++) cfg.alpha(c, 3);

    // At saturation every class sits at its threshold, and when the buffer
    // reports a free is not specified, so admission is left open
    gtm_set(F_BE_OPEN, 0, 0, 1);

    // Set the allowance register's minimum and the recommended guard
    for (int bank = 0; bank < 2; bank++) cfg.port_egress(0, bank, GUARD_NS, 123, LEAD_NS, OVERHEAD, BYTE_FS);
    fork
      while (feeding) begin
        for (int pipe = 0; pipe < 4; pipe++) begin
          if (npu[pipe].queue.size() < 4) begin
            tb_frame f = best_effort(pipe, 0, rng.below(8), rng.range(60, 1514));
            offer(f);
          end
        end
        @(posedge clk);
      end
    join_none
    wait_clocks(2 * tc * 2 / 5);
    for (int c = 0; c < 8; c++) bytes_start[c] = gtm_be_bytes(0, c);
    busy_start = mac[0].wire_busy_ps;
    clock_start = clock;
    $display("tb_top: measuring best effort on port 0 over %0d cycles", cycles);
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    clock_end = clock;
    for (int c = 0; c < 8; c++) begin
      bytes_end[c] = gtm_be_bytes(0, c) - bytes_start[c];
      total += bytes_end[c];
    end
    feeding = 0;

    // Shares against the quanta, within 2 % of each share
    for (int c = 0; c < 8; c++) begin
      longint share_ppm = gtm_be_share_ppm(0, c);
      longint seen_ppm = total > 0 ? bytes_end[c] * 1000000 / total : 0;
      longint error_ppm = seen_ppm > share_ppm ? seen_ppm - share_ppm : share_ppm - seen_ppm;
      $display("tb_top: class %0d got %0d ppm of the bytes, share %0d ppm", c, seen_ppm, share_ppm);
      check(error_ppm * 100 <= share_ppm * 2, $sformatf("class %0d got %0d ppm against a share of %0d ppm", c,
                                                        seen_ppm, share_ppm));
    end

    // With no DetNet, best effort fills at least 95 % of the wire time
    begin
      longint busy = mac[0].wire_busy_ps - busy_start;
      longint span = (clock - clock_start) * CLOCK_PS;
      $display("tb_top: port 0 wire busy %0d ppm of the time", busy * 1000000 / span);
      check(busy * 100 >= span * 95, $sformatf("best effort filled %0d ppm of the wire time", busy * 1000000 / span));
    end
    dwrr_order(0, clock_start, clock_end);
    finish_test(40000);
  endtask

  // Best effort at saturation on port 0 next to DetNet at half its line rate:
  // DWRR shares over the measured cycles, and best effort busy on at least
  // 95 % of the time that DetNet leaves free. DetNet is paced at 50 % of the
  // wire time over four interfaces whose budgets allow 60 %. A quantum unit
  // above 0 sets class c's quantum to unit * (c + weight_from) bytes in both
  // banks, in place of the common setup's.
  task automatic test_dwrr_detnet(int cycles, int quantum_unit = 0, int weight_from = 1);
    int n = 4;
    int tc = 10000;
    int dmax = 2;
    int lead_cells = (LEAD_NS * 100 + 671) / 672;
    int cell_budget = (2000 - lead_cells) / (dmax + 1) / 4;
    int byte_budget = tc * 125 / 10 * 60 / 100 / 4;
    longint per_clock_milli = longint'(tc) * 125 / 10 * 1000 / 2 / 4 / (tc * 2 / 5);
    longint credit_milli[4];
    int next_length[4];
    longint bytes_start[8];
    longint bytes_end[8];
    longint busy_start;
    longint detnet_bytes_start;
    longint detnet_frames_start;
    longint clock_start;
    longint clock_end;
    longint span_ps;
    longint busy_ps;
    longint detnet_ps;
    longint total = 0;
    bit feeding = 1;
    int lost;
    int admitted;
    base_setup(n, tc, 1, dmax, 4);
    for (int c = 0; c < 8; c++) cfg.alpha(c, 3);
    for (int f = 0; f < 4; f++)
      for (int bank = 0; bank < 2; bank++)
        cfg.iface(f, 0, bank, 1, mode_of(f), offset_of(f, 0, n), byte_budget, cell_budget);

    // Quanta of the test
    if (quantum_unit > 0) begin
      for (int bank = 0; bank < 2; bank++)
        for (int c = 0; c < 8; c++) cfg.quantum(0, bank, c, quantum_unit * (c + weight_from));
      $display("tb_top: quanta of port 0 are %0d bytes times the class number plus %0d", quantum_unit, weight_from);
    end
    egress_spec();
    gtm_set(F_BE_OPEN, 0, 0, 1);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
      next_length[i] = rng.range(60, 1514);
    end
    track_margin = 1;

    // DetNet by credit in wire bytes, best effort whenever a pipe runs short
    fork
      while (feeding) begin
        for (int pipe = 0; pipe < 4; pipe++) begin
          credit_milli[pipe] += per_clock_milli;
          if (credit_milli[pipe] >= longint'(next_length[pipe] + OVERHEAD) * 1000) begin
            offer(transit(pipe, 0, pipe, next_length[pipe], 1 + pipe % dmax, n));
            credit_milli[pipe] -= longint'(next_length[pipe] + OVERHEAD) * 1000;
            next_length[pipe] = rng.range(60, 1514);
          end
          if (npu[pipe].queue.size() < 4) offer(best_effort(pipe, 0, rng.below(8), rng.range(60, 1514)));
        end
        @(posedge clk);
      end
    join_none
    wait_clocks(2 * tc * 2 / 5);
    for (int c = 0; c < 8; c++) bytes_start[c] = gtm_be_bytes(0, c);
    busy_start = mac[0].wire_busy_ps;
    detnet_bytes_start = gtm_sent_bytes(0, 0);
    detnet_frames_start = gtm_sent_frames(0, 0);
    clock_start = clock;
    $display("tb_top: measuring best effort next to DetNet on port 0 over %0d cycles", cycles);
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    clock_end = clock;
    for (int c = 0; c < 8; c++) begin
      bytes_end[c] = gtm_be_bytes(0, c) - bytes_start[c];
      total += bytes_end[c];
    end
    span_ps = (clock - clock_start) * CLOCK_PS;
    busy_ps = mac[0].wire_busy_ps - busy_start;
    detnet_ps = (gtm_sent_bytes(0, 0) - detnet_bytes_start + OVERHEAD * (gtm_sent_frames(0, 0) -
                                                                         detnet_frames_start)) * 80;
    feeding = 0;

    // Shares against the quanta, within 2 % of each share
    for (int c = 0; c < 8; c++) begin
      longint share_ppm = gtm_be_share_ppm(0, c);
      longint seen_ppm = total > 0 ? bytes_end[c] * 1000000 / total : 0;
      longint error_ppm = seen_ppm > share_ppm ? seen_ppm - share_ppm : share_ppm - seen_ppm;
      $display("tb_top: class %0d got %0d ppm of the best-effort bytes, share %0d ppm", c, seen_ppm, share_ppm);
      check(error_ppm * 100 <= share_ppm * 2, $sformatf("class %0d got %0d ppm against a share of %0d ppm", c,
                                                        seen_ppm, share_ppm));
    end

    // DetNet at half the port, best effort on 95 % of the rest
    $display("tb_top: port 0 DetNet on %0d ppm of the wire time, best effort on %0d ppm of the rest",
             detnet_ps * 1000000 / span_ps, (busy_ps - detnet_ps) * 1000000 / (span_ps - detnet_ps));
    check(detnet_ps * 100 >= span_ps * 49, $sformatf("DetNet on %0d ppm of the wire time, below half",
                                                      detnet_ps * 1000000 / span_ps));
    check((busy_ps - detnet_ps) * 100 >= (span_ps - detnet_ps) * 95,
          $sformatf("best effort on %0d ppm of the time DetNet leaves free",
                    (busy_ps - detnet_ps) * 1000000 / (span_ps - detnet_ps)));

    // Drain every cycle that holds DetNet, then count what was lost
    wait_idle(2000000);
    wait_clocks(longint'(dmax + 2) * tc * 2 / 5);
    lost = lost_detnet(admitted);
    $display("tb_top: %0d admitted DetNet frames, %0d lost, worst margin %0d ns before the boundary", admitted, lost,
             worst_margin_ns);
    check(lost == 0, $sformatf("%0d admitted DetNet frames lost", lost));
    check(margin_count > 0 && worst_margin_ns >= 0, $sformatf("worst margin %0d ns", worst_margin_ns));
    track_margin = 0;
    dwrr_order(0, clock_start, clock_end);
    finish_test(100);
  endtask

  // Guard and allowance of the egress page on every port and bank
  task automatic egress_spec();
    for (int p = 0; p < 4; p++)
      for (int bank = 0; bank < 2; bank++)
        cfg.port_egress(p, bank, SPEC_GUARD_NS, SPEC_ALLOWANCE_NS, LEAD_NS, OVERHEAD, BYTE_FS);
  endtask

  // Best effort in full one-beat frames, the only size at which four pipes can
  // offer twice every port's rate next to DetNet at half of it
  function automatic int busy_length();
    return 64;
  endfunction

  // DetNet at half of every port within budgets from the reserve rule, best
  // effort saturating the pipes, frames of 64 to 9,216 bytes on all four pipes
  task automatic test_target_load(int cycles);
    int n = 4;
    int tc = 10000;
    int dmax = 2;
    int reserve = 2000;
    int lead_cells = (LEAD_NS * 100 + 671) / 672;
    int cell_budget = (reserve - lead_cells) / (dmax + 1) / 4;
    int half_port = tc * 125 / 10 / 2 / 4;
    int byte_budget = half_port * 6 / 5;
    longint per_clock_milli = longint'(half_port) * 1080 / (tc * 2 / 5);
    longint credit_milli[4][4];
    int next_length[4][4];
    longint be_wire[4];
    int be_port[4] = '{0, 1, 2, 3};
    longint detnet_bytes_start[4];
    longint detnet_frames_start[4];
    longint clock_start;
    longint span_ps;
    bit feeding = 1;
    bit measuring = 0;
    int lost;
    int admitted;
    base_setup(n, tc, 1, dmax, 4);
    for (int f = 0; f < 4; f++)
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++)
          cfg.iface(f, p, bank, 1, mode_of(f), offset_of(f, p, n), byte_budget, cell_budget);
    $display("tb_top: reserve %0d cells, budget %0d bytes and %0d cells per interface, port and cycle (rule: %0d <= %0d)",
             reserve, byte_budget, cell_budget, 4 * cell_budget * (dmax + 1) + lead_cells, reserve);

    // Best-effort admission at saturation depends on when cells are freed, so it is left open
    gtm_set(F_BE_OPEN, 0, 0, 1);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    for (int i = 0; i < 4; i++)
      for (int p = 0; p < 4; p++) next_length[i][p] = builder.length(9212);
    track_margin = 1;

    // DetNet paced at 54 % of each port against budgets of 60 %, with a
    // distance fixed per pipe and port, best effort whenever a pipe runs short
    fork
      while (feeding) begin
        for (int pipe = 0; pipe < 4; pipe++) begin
          for (int p = 0; p < 4; p++) begin
            credit_milli[pipe][p] += per_clock_milli;
            if (credit_milli[pipe][p] >= longint'(next_length[pipe][p]) * 1000) begin
              tb_frame f = transit(pipe, p, pipe, next_length[pipe][p], 1 + (pipe + p) % dmax, n);
              f.tag_mode = mode_of(pipe);
              offer(f);
              credit_milli[pipe][p] -= longint'(next_length[pipe][p]) * 1000;
              next_length[pipe][p] = builder.length(9212);
            end
          end
          if (npu[pipe].queue.size() < 2) begin
            tb_frame f = best_effort(pipe, be_port[pipe], rng.below(8), busy_length());
            be_port[pipe] = (be_port[pipe] + 1) % 4;
            offer(f);
            if (measuring) be_wire[f.port] += f.length() + OVERHEAD;
          end
        end
        @(posedge clk);
      end
    join_none

    // Measure after two cycles of warm-up
    wait_clocks(2 * tc * 2 / 5);
    for (int p = 0; p < 4; p++) begin
      detnet_bytes_start[p] = gtm_sent_bytes(p, 0);
      detnet_frames_start[p] = gtm_sent_frames(p, 0);
    end
    clock_start = clock;
    measuring = 1;
    count_ready = 1;
    $display("tb_top: measuring over %0d cycles of %0d ns", cycles, tc);
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    measuring = 0;
    count_ready = 0;
    for (int i = 0; i < 4; i++)
      $display("tb_top: pipe %0d tready low on %0d of %0d clocks with a frame waiting", i, ready_low[i],
               clock - clock_start);
    span_ps = (clock - clock_start) * CLOCK_PS;
    for (int p = 0; p < 4; p++) begin
      longint wire_bytes = gtm_sent_bytes(p, 0) - detnet_bytes_start[p] + OVERHEAD * (gtm_sent_frames(p, 0) -
                                                                                 detnet_frames_start[p]);
      longint detnet_ppm = wire_bytes * 80 * 1000000 / span_ps;
      longint be_ppm = be_wire[p] * 80 * 1000000 / span_ps;
      $display("tb_top: port %0d DetNet sent %0d ppm of the wire time, best effort offered %0d ppm", p, detnet_ppm,
               be_ppm);
      check(detnet_ppm >= 500000, $sformatf("port %0d carried DetNet on only %0d ppm of the wire time", p,
                                            detnet_ppm));
      check(be_ppm >= 2000000, $sformatf("port %0d was offered best effort of only %0d ppm", p, be_ppm));
    end
    feeding = 0;

    // Drain every cycle that holds DetNet, then count what was lost
    wait_idle(2000000);
    wait_clocks(longint'(dmax + 2) * tc * 2 / 5);
    lost = lost_detnet(admitted);
    $display("tb_top: %0d admitted DetNet frames, %0d lost, worst margin %0d ns before the boundary over %0d departures",
             admitted, lost, worst_margin_ns, margin_count);
    check(lost == 0, $sformatf("%0d admitted DetNet frames lost", lost));
    check(margin_count > 0 && worst_margin_ns >= 0, $sformatf("worst margin %0d ns", worst_margin_ns));
    track_margin = 0;
    finish_test(100);
  endtask

  // One interface at twice its budget on port 0, next to in-budget interfaces
  // on every port and on the same pipe, and if asked one PE flow at three
  // times its contract on port 1 next to in-contract flows
  task automatic test_isolation_iface(int cycles, bit with_flow);
    int n = 4;
    int tc = 10000;
    int byte_budget = 8000;
    int cell_budget = 60;
    int offender_length = 1000;
    localparam int PE_FLOWS = 4;
    int pe_pipe[PE_FLOWS] = '{1, 1, 2, 0};
    int pe_flow[PE_FLOWS] = '{5, 6, 5, 3};
    int pe_port[PE_FLOWS] = '{1, 1, 1, 0};
    int pe_percent[PE_FLOWS] = '{300, 60, 60, 60};
    int contract_bytes = 4000;
    int contract_cells = 40;
    int pe_length = 500;
    longint pe_credit_milli[PE_FLOWS];
    longint pe_sent_bytes[longint];
    longint per_clock_milli[8][4];
    longint credit_milli[8][4];
    int next_length[8][4];
    longint offered_bytes[longint];
    longint expect_bytes[longint];
    longint expect_cells[longint];
    int victims = 0;
    bit feeding = 1;
    bit [31:0] build;
    base_setup(n, tc, 1, 2, 8);
    for (int f = 0; f < 8; f++)
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++)
          cfg.iface(f, p, bank, 1, mode_of(f), offset_of(f, p, n), byte_budget, cell_budget);
    axil.read_ok(REG_BUILD, build);
    $display("tb_top: PE regulator %s, flow part %s", build[0] ? "built" : "not built", with_flow ? "on" : "off");
    if (with_flow) begin
      check(build[0] == 1'b1, "the flow part needs the PE regulator");
      for (int k = 0; k < PE_FLOWS; k++) begin
        for (int bank = 0; bank < 2; bank++)
          cfg.flow_contract(pe_pipe[k], pe_flow[k], bank, contract_bytes, contract_cells);
        cfg.flow_port(pe_pipe[k], pe_flow[k], pe_port[k]);
      end
    end

    // Offender at 200 % of its byte budget, victims at 60 %
    for (int f = 0; f < 8; f++)
      for (int p = 0; p < 4; p++) begin
        int percent = f == 0 && p == 0 ? 200 : 60;
        per_clock_milli[f][p] = longint'(byte_budget) * percent * 10 / (tc * 2 / 5);
        next_length[f][p] = f == 0 && p == 0 ? offender_length : rng.range(200, 1514);
      end
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    track_margin = 1;
    fork
      while (feeding) begin
        for (int k = 0; k < PE_FLOWS && with_flow; k++) begin
          pe_credit_milli[k] += longint'(contract_bytes) * pe_percent[k] * 10 / (tc * 2 / 5);
          if (pe_credit_milli[k] >= longint'(pe_length) * 1000) begin
            tb_frame frame = transit(pe_pipe[k], pe_port[k], pe_pipe[k], pe_length, 1, n);
            frame.tag_mode = mode_of(pe_pipe[k]);
            frame.cls = 9;
            frame.flow = pe_flow[k];
            offer(frame);
            pe_credit_milli[k] -= longint'(pe_length) * 1000;
          end
        end
        for (int f = 0; f < 8; f++) begin
          for (int p = 0; p < 4; p++) begin
            credit_milli[f][p] += per_clock_milli[f][p];
            if (credit_milli[f][p] >= longint'(next_length[f][p]) * 1000) begin
              tb_frame frame = transit(f % 4, p, f, next_length[f][p], f == 0 && p == 0 ? 1 : 1 + f % 2, n);
              frame.tag_mode = mode_of(f);
              offer(frame);
              credit_milli[f][p] -= longint'(next_length[f][p]) * 1000;
              next_length[f][p] = f == 0 && p == 0 ? offender_length : rng.range(200, 1514);
            end
          end
        end
        @(posedge clk);
      end
    join_none
    if (with_flow) start_flow_watch(pe_pipe[0], pe_flow[0]);
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    feeding = 0;
    wait_idle(2000000);
    wait_clocks(4 * tc * 2 / 5);
    if (with_flow) stop_flow_watch();

    // Victims: every frame admitted, sent, and in the cycle its sender chose
    foreach (sent[tag]) begin
      tb_frame f = sent[tag];
      int id = f.model_id;
      if (f.cls == 8 && f.iface == 0 && f.port == 0) continue;
      if (f.cls == 9 && f.pipe == pe_pipe[0] && f.flow == pe_flow[0]) continue;
      victims++;
      check(gtm_verdict(id, V_DROP) == 0 && gtm_verdict(id, V_FATE) == 1,
            $sformatf("victim frame %0d (interface %0d, port %0d) drop %0d fate %0d", id, f.iface, f.port,
                      gtm_verdict(id, V_DROP), gtm_verdict(id, V_FATE)));
      check(gtm_verdict(id, V_TARGET_B) == f.chosen_b + f.want_d,
            $sformatf("victim frame %0d (interface %0d, port %0d) in cycle b=%0d, its sender chose %0d", id,
                      f.iface, f.port, gtm_verdict(id, V_TARGET_B), f.chosen_b + f.want_d));
    end

    // Offender: in each target cycle the frames that fit in arrival order, and no more
    for (int id = 0; id < gtm_frames(); id++) begin
      longint b;
      int length;
      int cells;
      if (gtm_verdict(id, V_CLASS) != 8 || gtm_verdict(id, V_IFACE) != 0 || gtm_verdict(id, V_PORT) != 0) continue;
      b = gtm_verdict(id, V_TARGET_B);
      length = int'(gtm_verdict(id, V_LENGTH));
      cells = int'(gtm_verdict(id, V_CELLS));
      if (!offered_bytes.exists(b)) begin
        offered_bytes[b] = 0;
        expect_bytes[b] = 0;
        expect_cells[b] = 0;
      end
      offered_bytes[b] += length;
      if (expect_bytes[b] + length <= byte_budget && expect_cells[b] + cells <= cell_budget) begin
        expect_bytes[b] += length;
        expect_cells[b] += cells;
      end
    end
    begin
      longint offered_total = 0;
      longint admitted_total = 0;
      foreach (offered_bytes[b]) begin
        longint seen = departed_bytes[0][0].exists(b) ? departed_bytes[0][0][b] : 0;
        offered_total += offered_bytes[b];
        admitted_total += seen;
        check(seen == expect_bytes[b], $sformatf("offender in cycle b=%0d: %0d bytes offered, %0d sent, %0d fit",
                                                b, offered_bytes[b], seen, expect_bytes[b]));
        check(seen <= byte_budget, $sformatf("offender sent %0d bytes in cycle b=%0d, budget %0d", seen, b,
                                             byte_budget));
      end
      $display("tb_top: offender offered %0d bytes, sent %0d (budget %0d bytes over %0d cycles); %0d victim frames",
               offered_total, admitted_total, byte_budget, offered_bytes.num(), victims);
    end

    // Offender flow: every cycle between the first two and the last two filled to its contract, none over
    if (with_flow) begin
      longint first_b = -1;
      longint last_b = -1;
      longint offender_total = 0;
      longint offender_offered = 0;
      foreach (sent[tag]) begin
        int id = sent[tag].model_id;
        if (sent[tag].cls != 9 || sent[tag].pipe != pe_pipe[0] || sent[tag].flow != pe_flow[0]) continue;
        offender_offered += sent[tag].length();
        if (gtm_verdict(id, V_DROP) == 0) pe_sent_bytes[gtm_verdict(id, V_TARGET_B)] += sent[tag].length();
      end
      foreach (pe_sent_bytes[b]) begin
        if (first_b < 0) first_b = b;
        last_b = b;
      end
      foreach (pe_sent_bytes[b]) begin
        longint seen = 0;
        if (departed_flow_bytes.exists(pe_pipe[0] * 1024 + pe_flow[0]) &&
            departed_flow_bytes[pe_pipe[0]*1024+pe_flow[0]].exists(b))
          seen = departed_flow_bytes[pe_pipe[0]*1024+pe_flow[0]][b];
        check(seen == pe_sent_bytes[b], $sformatf("offender flow sent %0d bytes in cycle b=%0d, model admitted %0d",
                                                  seen, b, pe_sent_bytes[b]));
        offender_total += pe_sent_bytes[b];
        check(pe_sent_bytes[b] <= contract_bytes, $sformatf("offender flow got %0d bytes in cycle b=%0d, contract %0d",
                                                            pe_sent_bytes[b], b, contract_bytes));
        if (b > first_b + 1 && b < last_b - 1)
          check(pe_sent_bytes[b] > contract_bytes - pe_length,
                $sformatf("offender flow got only %0d bytes in cycle b=%0d, contract %0d", pe_sent_bytes[b], b,
                          contract_bytes));
      end
      $display("tb_top: offender flow offered %0d bytes, admitted %0d (contract %0d bytes over %0d cycles)",
               offender_offered, offender_total, contract_bytes, pe_sent_bytes.num());
      check(pe_sent_bytes.num() > 4, "offender flow admitted in too few cycles to judge");
    end
    track_margin = 0;
    if (!with_flow) finish_test(100);
    drain(100);
    isolation_flow_counters(pe_pipe[0], pe_flow[0], pe_port[0], n);
    conclude();
  endtask

  // Buffer count mod 16 of a first beat whose head cell would start at
  // position 0 of group 0 on its pipe, the one-bank phase of the design review
  function automatic int bank_zero_phase(int pipe);
    return (4 * ((4 - pipe) % 4) + 14) % 16;
  endfunction

  // Cells that the length alone gives a frame of this many stream bytes
  function automatic int length_cells(int length);
    int beats = (length + 63) / 64;
    return beats <= 3 ? 1 : (beats + 6) / 4;
  endfunction

  // Frames of one length that fit a share of a cycle at line rate
  function automatic int frames_in(int tc_ns, int percent, int length);
    return int'(longint'(tc_ns) * 1000 * percent / 100 / ((length + OVERHEAD) * 80));
  endfunction

  // Port 0 fed by every pipe at fixed phases of the buffer's 16-clock
  // rotation, DetNet budgets at half the port split over four interfaces.
  // A length of 0 draws every frame's length from 60 to 1,514 stream bytes.
  // Pattern 0: each pipe sends one DetNet frame at its one-bank phase and
  // three best-effort frames behind it in every 16 clocks. Pattern 1: each
  // pipe sends one 64-byte frame every 16 clocks at its one-bank phase, three
  // in four of them DetNet. Checked: no admitted DetNet frame lost or late,
  // DetNet at half the port, and in pattern 0 best effort busy on at least
  // 95 % of the time DetNet leaves free.
  task automatic test_bank_pattern(int length, int pattern, int cycles);
    int n = 4;
    int tc = 10000;
    int per_iface = pattern == 0 ? frames_in(tc, 50, length) / 4 : 200;
    int cells = length_cells(length);
    int reserve = 2000;
    int lead_cells = (LEAD_NS * 100 + 671) / 672;
    longint busy_start;
    longint detnet_bytes_start;
    longint detnet_frames_start;
    longint clock_start;
    longint span_ps;
    longint busy_ps;
    longint detnet_ps;
    int turn[4];
    bit feeding = 1;
    int lost;
    int admitted;
    int refused = 0;
    int budget_bytes;
    int budget_cells;
    base_setup(n, tc, 1, 1, 4);
    egress_spec();

    // Mixed lengths are held to half the port in stream bytes, with the cells the reserve rule allows
    if (length == 0) begin
      budget_bytes = tc * 125 / 10 / 2 / 4;
      budget_cells = (reserve - lead_cells) / 2 / 4;
    end else begin
      budget_bytes = per_iface * length;
      budget_cells = per_iface * cells;
    end
    for (int f = 0; f < 4; f++)
      for (int bank = 0; bank < 2; bank++)
        cfg.iface(f, 0, bank, 1, mode_of(f), offset_of(f, 0, n), budget_bytes, budget_cells);
    $display("tb_top: pattern %0d, %0d-byte frames, budget %0d bytes and %0d cells an interface and cycle (rule: %0d <= %0d)",
             pattern, length, budget_bytes, budget_cells, 4 * budget_cells * 2 + lead_cells, reserve);
    check(4 * budget_cells * 2 + lead_cells <= reserve, "budgets keep the reserve rule");
    gtm_set(F_BE_OPEN, 0, 0, 1);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    track_margin = 1;

    // Keep every pipe's queue a few periods ahead
    fork
      while (feeding) begin
        for (int pipe = 0; pipe < 4; pipe++) begin
          if (npu[pipe].queue.size() < 8) begin
            if (pattern == 0) begin
              tb_frame f = transit(pipe, 0, pipe, length == 0 ? rng.range(60, 1514) : length, 1, n);
              f.start_phase = bank_zero_phase(pipe);
              offer(f);
              for (int k = 0; k < 3; k++)
                offer(best_effort(pipe, 0, rng.below(8), length == 0 ? rng.range(60, 1514) : length));
            end else begin
              tb_frame f = turn[pipe] % 4 == 3 ? best_effort(pipe, 0, rng.below(8), length)
                                                   : transit(pipe, 0, pipe, length, 1, n);
              f.start_phase = bank_zero_phase(pipe);
              offer(f);
              turn[pipe]++;
            end
          end
        end
        @(posedge clk);
      end
    join_none

    // Measure after two cycles of warm-up
    wait_clocks(2 * tc * 2 / 5);
    busy_start = mac[0].wire_busy_ps;
    detnet_bytes_start = gtm_sent_bytes(0, 0);
    detnet_frames_start = gtm_sent_frames(0, 0);
    clock_start = clock;
    $display("tb_top: measuring port 0 over %0d cycles", cycles);
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    span_ps = (clock - clock_start) * CLOCK_PS;
    busy_ps = mac[0].wire_busy_ps - busy_start;
    detnet_ps = (gtm_sent_bytes(0, 0) - detnet_bytes_start + OVERHEAD * (gtm_sent_frames(0, 0) -
                                                                         detnet_frames_start)) * 80;
    feeding = 0;
    $display("tb_top: port 0 DetNet on %0d ppm of the wire time, busy on %0d ppm, best effort on %0d ppm of the rest",
             detnet_ps * 1000000 / span_ps, busy_ps * 1000000 / span_ps,
             (busy_ps - detnet_ps) * 1000000 / (span_ps - detnet_ps));
    check(detnet_ps * 100 >= span_ps * 49, $sformatf("DetNet on %0d ppm of the wire time, below half",
                                                      detnet_ps * 1000000 / span_ps));
    if (pattern == 0)
      check((busy_ps - detnet_ps) * 100 >= (span_ps - detnet_ps) * 95,
            $sformatf("best effort on %0d ppm of the time DetNet leaves free",
                      (busy_ps - detnet_ps) * 1000000 / (span_ps - detnet_ps)));

    // Drain every cycle that holds DetNet, then count what was lost
    wait_idle(2000000);
    wait_clocks(3 * tc * 2 / 5);
    lost = lost_detnet(admitted);
    if (pattern == 1) begin
      foreach (sent[tag]) begin
        int id = sent[tag].model_id;
        if (sent[tag].cls == 8 && id >= 0 && gtm_verdict(id, V_DROP) != 0) refused++;
      end
      check(refused == 0, $sformatf("%0d DetNet frames refused below their budget", refused));
    end
    $display("tb_top: %0d admitted DetNet frames, %0d lost, worst margin %0d ns before the boundary over %0d departures",
             admitted, lost, worst_margin_ns, margin_count);
    check(lost == 0, $sformatf("%0d admitted DetNet frames lost", lost));
    check(margin_count > 0 && worst_margin_ns >= 0, $sformatf("worst margin %0d ns", worst_margin_ns));
    track_margin = 0;
    finish_test(100);
  endtask

  // One PE flow at exactly its byte and cell contract in 256-byte frames,
  // every frame of a block of cycles at one phase of the buffer's rotation,
  // all 16 phases in turn. Nothing of the flow may be lost.
  task automatic test_contract_phase(int cycles_per_phase);
    int n = 4;
    int tc = 4000;
    int length = 256;
    int per_cycle = 10;
    int spacing = tc * 2 / 5 / per_cycle;
    int pipe = 1;
    int flow = 7;
    int lost = 0;
    int frames = 0;
    bit [31:0] build;
    base_setup(n, tc, 1, 2, 4);
    axil.read_ok(REG_BUILD, build);
    check(build[0] == 1'b1, "the contract sweep needs the PE regulator");
    for (int bank = 0; bank < 2; bank++)
      cfg.flow_contract(pipe, flow, bank, per_cycle * length, per_cycle * length_cells(length));
    cfg.flow_port(pipe, flow, 2);
    $display("tb_top: flow contract %0d bytes and %0d cells a cycle, %0d frames of %0d bytes every %0d clocks",
             per_cycle * length, per_cycle * length_cells(length), per_cycle, length, spacing);
    npu[pipe].avoid_boundaries = 1;
    track_margin = 1;
    for (int phase = 0; phase < 16; phase++) begin
      for (int k = 0; k < cycles_per_phase * per_cycle; k++) begin
        tb_frame f = transit(pipe, 2, pipe, length, 1, n);
        f.tag_mode = mode_of(pipe);
        f.cls = 9;
        f.flow = flow;
        f.start_phase = phase;
        f.gap_before = spacing - 16;
        offer(f);
      end
    end
    wait_idle(4000000);
    wait_clocks(4 * tc * 2 / 5);
    foreach (sent[tag]) begin
      int id = sent[tag].model_id;
      frames++;
      if (id < 0 || gtm_verdict(id, V_DROP) != 0 || gtm_verdict(id, V_FATE) != 1) begin
        lost++;
        fail_check($sformatf("flow frame %0d (phase %0d) drop %0d fate %0d", id, sent[tag].start_phase,
                             id < 0 ? -1 : gtm_verdict(id, V_DROP), id < 0 ? -1 : gtm_verdict(id, V_FATE)));
      end
    end
    $display("tb_top: %0d frames of the flow over 16 phases, %0d lost", frames, lost);
    check(frames == 16 * cycles_per_phase * per_cycle && lost == 0, $sformatf("%0d of %0d flow frames lost", lost,
                                                                             frames));
    track_margin = 0;
    finish_test(100);
  endtask

  // Reset in mid-traffic, then an access on the first clock after it
  task automatic test_reset(int frames);
    bit [31:0] value;
    base_setup(8, 4000, 1, 4, 8);
    for (int k = 0; k < frames; k++) begin
      tb_frame f = best_effort(k % 4, rng.below(4), rng.below(8), builder.length(1514));
      offer(f);
    end
    wait_clocks(3000);
    bus_quiet_in_reset = 1;
    running = 0;
    rst_n = 0;
    for (int i = 0; i < 4; i++) npu[i].flush();
    for (int p = 0; p < 4; p++) mac[p].abandon();
    quiet_buses();
    sent.delete();
    gtm_reset();
    model_errors = 0;
    set_model_assumptions();
    wait_clocks(16);

    // Raise reset and present a read on the same falling edge
    @(negedge clk);
    rst_n = 1;
    set_window_phase();
    axil_bus.araddr = REG_ID;
    axil_bus.arvalid = 1;
    axil_bus.rready = 1;
    @(posedge clk);
    check(axil_bus.arready === 1'b1 || axil_bus.arready === 1'b0, "AXI4-Lite ready known after reset");
    while (!axil_bus.arready) @(posedge clk);
    @(negedge clk);
    axil_bus.arvalid = 0;
    while (!axil_bus.rvalid) @(posedge clk);
    check(axil_bus.rdata == ID_VALUE && axil_bus.rresp == 0, $sformatf("ID read after reset gave 0x%08h",
                                                                        axil_bus.rdata));
    @(negedge clk);
    axil_bus.rready = 0;
    bus_quiet_in_reset = 0;
    axil.write_ok(REG_IRQ_MASK, 32'h0000_0F0F);
    axil.read_ok(REG_IRQ_MASK, value);
    check(value == 32'h0000_0F0F, "plain register written on the first clocks after reset");
    axil.read_ok(REG_PORT_ENABLE, value);
    check(value == 0, "ports disabled after reset");

    // Traffic again, against a fresh model
    for (int i = 0; i < 4; i++) used_ifaces[i] = 0;
    running = 1;
    base_setup(8, 4000, 1, 4, 8);
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      int port = rng.below(4);
      tb_frame f = rng.chance(50) ? transit(pipe, port, pipe, builder.length(1514), rng.range(2, 4), 8)
                                  : best_effort(pipe, port, rng.below(8), builder.length(1514));
      offer(f);
    end
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;
    finish_test(6 * 4000 * 2 / 5);
  endtask

  // Further top-level cases
`include "tb_top_cases.svh"

  // Cases at clock edges
`include "tb_top_edges.svh"

  // Test selection
  initial begin
    int frames;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "transit";
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = {"build/top_tb/", test_name};
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 2000;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    $display("tb_top: test %s, seed %0d, captures in %s", test_name, seed, out_dir);
    if (gtm_abi() != F_NUM * 100 + V_NUM) $fatal(1, "model numbering 0x%0h does not match the testbench", gtm_abi());

    s_vif[0] = s_bus[0];
    s_vif[1] = s_bus[1];
    s_vif[2] = s_bus[2];
    s_vif[3] = s_bus[3];
    m_vif[0] = m_bus[0];
    m_vif[1] = m_bus[1];
    m_vif[2] = m_bus[2];
    m_vif[3] = m_bus[3];
    max_clocks = 20_000_000;
    ptp.ns = START_NS;
    ptp.frac = 0;
    ptp.step = 0;
    pending_step_ns = 0;
    clock = 0;
    rng = new(seed);
    builder = new(seed + 1);
    axil = new(axil_bus);
    cfg = new(axil);
    for (int i = 0; i < 4; i++) begin
      npu[i] = new(s_vif[i], i, seed + 10 + i);
      mac[i] = new(m_vif[i], i, seed + 20 + i);
    end
    void'($system($sformatf("mkdir -p %s", out_dir)));
    for (int i = 0; i < 4; i++) begin
      npu[i].pcap = new($sformatf("%s/ingress_%0d.pcap", out_dir, i));
      mac[i].pcap = new($sformatf("%s/egress_%0d.pcap", out_dir, i));
      expect_fd[i] = $fopen($sformatf("%s/expect_%0d.txt", out_dir, i), "w");
    end

    rst_n = 0;
    quiet_buses();
    bus_quiet_in_reset = 1;
    reset_dut(16);
    bus_quiet_in_reset = 0;
    running = 1;
    last_progress = clock;

    case (test_name)
      "transit": test_transit(frames, 40, 0);
      "backpressure": test_transit(frames, 40, 1);
      "transit_mix": test_case_file("transit_mix", 8, -1);
      "dscp_mix": test_case_file("dscp_mix", 8, 4);
      "parse_errors": test_case_file("parse_errors", 8, 3);
      "reference": test_reference();
      "line_rate": test_line_rate(frames);
      "variation_045": test_variation(45, frames);
      "variation_060": test_variation(60, frames);
      "one_group": test_one_group(frames);
      "burst": test_burst(frames);
      "budget": test_budget();
      "reset": test_reset(frames);
      "ptp_step": test_ptp_step(frames);
      "swap": test_swap(frames);
      "dwrr": test_dwrr(frames);
      "target_load": test_target_load(frames);
      "isolation_iface": test_isolation_iface(frames, 0);
      "isolation_flow": test_isolation_iface(frames, 1);
      "bank_pattern_64": test_bank_pattern(60, 0, frames);
      "bank_pattern_128": test_bank_pattern(124, 0, frames);
      "bank_pattern_133": test_bank_pattern(129, 0, frames);
      "bank_pattern_1518": test_bank_pattern(1514, 0, frames);
      "bank_pattern_mix": test_bank_pattern(0, 0, frames);
      "mac_stall_last_detnet": test_mac_stall_last_detnet();
      "ptp_step_early_fwd": test_ptp_step_early(1);
      "ptp_step_early_back": test_ptp_step_early(-1);
      "ptp_step_near_fwd": test_ptp_step_near(1);
      "ptp_step_near_back": test_ptp_step_near(-1);
      "ptp_step_near_long": test_ptp_step_near_long();
      "swap_early_commit": test_swap_early_commit();
      "mac_stall_held": test_mac_stall_held();
      "round_robin_64": test_bank_pattern(60, 1, frames);
      "contract_phase": test_contract_phase(frames);
      "dwrr_detnet": test_dwrr_detnet(frames);
      "dwrr_detnet_quanta": test_dwrr_detnet(frames, 64, 1);
      "dwrr_detnet_floor": test_dwrr_detnet(frames, 48, 3);
      "pe_line_rate": test_pe_line_rate(frames);
      "wrong_pipe": test_wrong_pipe(frames);
      "swap_occupied": test_swap_occupied(frames);
      "reset_detnet": test_reset_detnet(frames);
      "pool_exhaust": test_pool_exhaust(frames);
      "long_random": test_long_random(frames);
      "flow_counters": test_flow_counters(frames);
      "stop_boundary": test_stop_boundary();
      "ahead_late": test_ahead_late();
      "stop_commit": test_stop_commit();
      "dwrr_order_109": test_dwrr_order(109, 0, '{54, 80, 232, 145, 125, 234, 46, 157}, frames);
      "dwrr_order_77": test_dwrr_order(77, 0, '{144, 97, 32, 34, 155, 180, 65, 54}, frames);
      "dwrr_order_109_spread": test_dwrr_order(109, 8, '{54, 80, 232, 145, 125, 234, 46, 157}, frames);
      "dwrr_order_77_spread": test_dwrr_order(77, 8, '{144, 97, 32, 34, 155, 180, 65, 54}, frames);
      "dwrr_one_room_start": test_dwrr_one_room(3, 548, '{424, 1231, 1427, 2148, 1763, 1882, 1109, 1812}, 161, 445,
                                                7, 330, frames);
      "dwrr_one_room_end": test_dwrr_one_room(0, 77, '{144, 97, 32, 34, 155, 180, 65, 54}, SPEC_ALLOWANCE_NS, LEAD_NS,
                                              3, 180, frames);
      "peak_read": test_peak_read(frames);
      "window_decision": test_decision_edge(0, frames);
      "dscp_decision": test_decision_edge(1, frames);
`ifndef GT_MPLS_ONLY
      "pe_window_decision": test_decision_edge(2, frames);
      "pe_lookahead_decision": test_decision_edge(3, frames);
`endif
      default: begin
        $display("TEST FAILED unknown test %s", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  end

endmodule
