// Idle time of egress port 0 by cause

module gt_tb_idle_monitor;
  import gt_pkg::*;

  localparam longint CLOCK_PS = 2500;
  localparam int MARGIN_NS = 38;
  localparam int KINDS = 11;
  localparam int CAUSES = 2 * KINDS;

  typedef enum int {
    C_REWRITE = 0,
    C_READ = 1,
    C_COMMIT = 2,
    C_ORDER = 3,
    C_PAUSE = 4,
    C_NO_SEND = 5,
    C_EMPTY = 6,
    C_GUARD = 7,
    C_MARGIN = 8,
    C_MODEL = 9,
    C_OTHER = 10
  } cause_e;

  string names[KINDS] = '{
      "frame in rewriter pipeline",
      "committed, waiting for read data",
      "decided, commit not yet taken by read lane",
      "boundary being ordered",
      "decision pause after boundary",
      "decision made without a send",
      "no frame queued",
      "no fit, inside guard",
      "no fit, guard to guard + 38 ns",
      "no fit, more than guard + 38 ns left",
      "other"
  };

  // Totals of the cycle and of the run
  longint idle_ps[CAUSES];
  longint total_ps[CAUSES];
  longint cycle_clocks;
  longint cycle_detnet_ps;
  longint cycle_busy_ps;
  longint cycles;
  longint clock;
  longint wire_free_ps;
  bit in_frame;
  int frame_bytes;
  bit frame_detnet;
  int in_rewriter;
  int in_lane;

  // Latency from commit push to the MAC's first beat
  longint push_clock[$];
  longint latency_sum;
  longint latency_count;
  longint latency_min;
  longint latency_max;
  longint boundary_clock;
  longint first_after_boundary_sum;
  bit waiting_first;

  // Model busy time against the wire
  longint excess_sum;
  longint excess_count;
  longint in_flight_ps;
  longint flight_ps[$];

  // Wire time of a frame at the port's settings
  function automatic longint wire_ps(longint length);
    return (length + longint'(tb_top.dut.g_port[0].u_egress_scheduler.overhead)) *
        longint'(tb_top.dut.g_port[0].u_egress_scheduler.byte_time) / 1000;
  endfunction

  function automatic cause_e classify();
    int remain;
    int guard;
    bit queued;
    if (in_rewriter > 0) return C_REWRITE;
    if (in_lane > 0) return C_READ;
    if (tb_top.dut.g_port[0].u_egress_scheduler.commit_count != 0 ||
        tb_top.dut.g_port[0].u_egress_scheduler.sent_q)
      return C_COMMIT;
    if (tb_top.dut.g_port[0].u_egress_scheduler.state != 1) return C_ORDER;
    if (tb_top.dut.g_port[0].u_egress_scheduler.settle != 0) return C_PAUSE;
    if (tb_top.dut.g_port[0].u_egress_scheduler.cooldown) return C_NO_SEND;
    queued = 0;
    for (int q = 0; q < 16; q++) begin
      if (tb_top.dut.g_port[0].u_egress_scheduler.queues.nonempty[q]) queued = 1;
    end
    if (!queued) return C_EMPTY;
    remain = int'(tb_top.dut.g_port[0].u_egress_scheduler.tmr.remain_now_ns);
    guard = int'(tb_top.dut.g_port[0].u_egress_scheduler.guard_ns);
    if (remain <= guard) return C_GUARD;
    if (remain <= guard + MARGIN_NS) return C_MARGIN;
    if (!tb_top.dut.g_port[0].u_egress_scheduler.can_decide ||
        tb_top.dut.g_port[0].u_egress_scheduler.decide)
      return C_OTHER;
    return C_MODEL;
  endfunction

  task automatic report_cycle(string label, longint span_clocks, longint detnet_ps, longint busy_ps,
                              longint acc[CAUSES]);
    longint span_ps = span_clocks * CLOCK_PS;
    longint free_ps = span_ps - detnet_ps;
    longint idle = 0;
    for (int c = 0; c < CAUSES; c++) idle += acc[c];
    $display("idle_monitor: %s span %0d ns, DetNet %0d ppm, busy %0d ppm, best effort %0d ppm of free, idle %0d ns",
             label, span_ps / 1000, detnet_ps * 1000000 / span_ps, busy_ps * 1000000 / span_ps,
             (busy_ps - detnet_ps) * 1000000 / free_ps, idle / 1000);
    for (int c = 0; c < CAUSES; c++) begin
      if (acc[c] != 0)
        $display("idle_monitor: %s   %s%s %0d ns %0d ppm of free", label, c >= KINDS ? "restart, " : "",
                 names[c % KINDS], acc[c] / 1000,
                 acc[c] * 1000000 / free_ps);
    end
  endtask

  longint run_clocks;
  longint run_detnet_ps;
  longint run_busy_ps;
  int skip_cycles = 3;
  int trace_cycle = -1;

  initial begin
    latency_min = 1 << 30;
    void'($value$plusargs("IDLE_SKIP=%d", skip_cycles));
    void'($value$plusargs("IDLE_TRACE=%d", trace_cycle));
  end

  always @(posedge tb_top.clk) begin
    bit accepted;
    bit first_beat;
    longint idle;
    clock++;
    if (tb_top.rst_n) begin
      accepted = tb_top.m_bus[0].tvalid && tb_top.m_bus[0].tready;
      first_beat = accepted && !in_frame;

      // Wire time of this clock before anything starts
      idle = 0;
      if (!first_beat && !in_frame) begin
        automatic longint from = clock * CLOCK_PS > wire_free_ps ? clock * CLOCK_PS : wire_free_ps;
        idle = (clock + 1) * CLOCK_PS - from;
        if (idle < 0) idle = 0;
      end
      if (idle > 0) idle_ps[int'(classify()) + (waiting_first ? KINDS : 0)] += idle;
      if (idle > 0 && cycles == trace_cycle && (int'(classify()) <= 2) && !waiting_first)
        $display("idle_monitor: trace clock %0d after boundary, %0d ps, %s, in lane %0d, in rewriter %0d, commits %0d",
                 clock - boundary_clock, idle, names[classify()], in_lane, in_rewriter,
                 tb_top.dut.g_port[0].u_egress_scheduler.commit_count);

      // Model busy time against the wire plus frames in flight
      if (tb_top.dut.g_port[0].u_egress_scheduler.u_model.busy != 0) begin
        automatic longint wire_left = wire_free_ps > clock * CLOCK_PS ? wire_free_ps - clock * CLOCK_PS : 0;
        automatic longint model_ps = longint'(tb_top.dut.g_port[0].u_egress_scheduler.u_model.busy) *
            longint'(tb_top.dut.g_port[0].u_egress_scheduler.byte_time) / 16000;
        excess_sum += model_ps - wire_left - in_flight_ps;
        excess_count++;
      end

      // Frames through the egress path
      if (tb_top.dut.g_port[0].u_egress_scheduler.u_commit.push_valid) begin
        automatic longint w = wire_ps(longint'(tb_top.dut.g_port[0].u_egress_scheduler.u_commit.push_entry.commit.desc.length));
        push_clock.push_back(clock);
        flight_ps.push_back(w);
        in_flight_ps += w;
      end
      if (tb_top.dut.g_port[0].u_egress_scheduler.pop_valid &&
          tb_top.dut.g_port[0].u_egress_scheduler.u_commit.pop_ready &&
          tb_top.dut.g_port[0].u_egress_scheduler.pop_discard) begin
        void'(push_clock.pop_front());
        in_flight_ps -= flight_ps.pop_front();
      end
      if (tb_top.dut.g_port[0].u_egress_scheduler.u_commit.log_push_valid) in_lane++;
      if (tb_top.dut.g_port[0].u_header_rewriter.take && !tb_top.dut.g_port[0].u_header_rewriter.in_frame) begin
        in_lane--;
        in_rewriter++;
      end
      if (tb_top.dut.g_port[0].u_header_rewriter.enter_first && tb_top.dut.g_port[0].u_header_rewriter.enter_late)
      begin
        in_rewriter--;
        void'(push_clock.pop_front());
        in_flight_ps -= flight_ps.pop_front();
      end
      if (first_beat) begin
        automatic longint pushed = push_clock.pop_front();
        in_flight_ps -= flight_ps.pop_front();
        in_rewriter--;
        latency_sum += clock - pushed;
        latency_count++;
        if (clock - pushed < latency_min) latency_min = clock - pushed;
        if (clock - pushed > latency_max) latency_max = clock - pushed;
        if (waiting_first) begin
          first_after_boundary_sum += clock - boundary_clock;
          waiting_first = 0;
        end
        in_frame = 1;
        frame_bytes = 0;
        frame_detnet = tb_top.dut.g_port[0].u_header_rewriter.skid_out.rewrite == REWRITE_CYCLE;
        if (clock * CLOCK_PS > wire_free_ps) wire_free_ps = clock * CLOCK_PS;
      end
      if (accepted) begin
        frame_bytes += $countones(tb_top.m_bus[0].tkeep);
        if (tb_top.m_bus[0].tlast) begin
          automatic longint w = wire_ps(frame_bytes);
          wire_free_ps += w;
          cycle_busy_ps += w;
          if (frame_detnet) cycle_detnet_ps += w;
          in_frame = 0;
        end
      end
      cycle_clocks++;

      // Close a cycle at each boundary taken
      if (tb_top.dut.g_port[0].u_egress_scheduler.accept) begin
        cycles++;
        boundary_clock = clock;
        waiting_first = 1;
        if (cycles > skip_cycles) begin
          report_cycle($sformatf("cycle %0d", cycles), cycle_clocks, cycle_detnet_ps, cycle_busy_ps, idle_ps);
          for (int c = 0; c < CAUSES; c++) total_ps[c] += idle_ps[c];
          run_clocks += cycle_clocks;
          run_detnet_ps += cycle_detnet_ps;
          run_busy_ps += cycle_busy_ps;
          if (cycles - skip_cycles == 10) begin
            report_cycle("total", run_clocks, run_detnet_ps, run_busy_ps, total_ps);
            $display("idle_monitor: push to first beat at the MAC %0d to %0d clocks, mean %0d.%02d",
                     latency_min, latency_max, latency_sum / latency_count,
                     latency_sum * 100 / latency_count % 100);
            $display("idle_monitor: boundary taken to first beat at the MAC, mean %0d clocks",
                     first_after_boundary_sum / cycles);
            $display("idle_monitor: model busy time ahead of the wire plus frames in flight, mean %0d ps",
                     excess_sum / excess_count);
          end
        end
        for (int c = 0; c < CAUSES; c++) idle_ps[c] = 0;
        cycle_clocks = 0;
        cycle_detnet_ps = 0;
        cycle_busy_ps = 0;
      end
    end
  end

endmodule

// Only the file list tb_top_idle.f binds the monitor, because it reads internal state of the
// scheduler and rewriter of port 0
bind tb_top gt_tb_idle_monitor idle_monitor ();
