// Top-level cases at clock edges

  // Number of the rising edge in progress or last passed. It matches clock
  // but does not depend on the order in which the edge processes run.
  function automatic longint edge_clock();
    return ($time + CLOCK_PS / 2) / CLOCK_PS;
  endfunction

  // Control port events, by clock
  longint edge_bvalid_clock = -1;
  longint edge_ar_clock = -1;
  bit edge_bvalid_before;

  always @(posedge clk) begin
    if (axil_bus.bvalid && !edge_bvalid_before) edge_bvalid_clock = edge_clock();
    edge_bvalid_before = axil_bus.bvalid;
    if (axil_bus.arvalid && axil_bus.arready) edge_ar_clock = edge_clock();
  end

  // Return just after rising edge c, so that an access started now drives
  // its valid on the falling edge of c and transfers on c + 1
  task automatic after_edge(longint c);
    @(negedge clk);
    check(clock < c, $sformatf("edge %0d planned after it passed, now %0d", c, clock));
    while (clock < c - 1) @(negedge clk);
    @(posedge clk);
  endtask

  // Return on the falling edge of clock c
  task automatic at_falling(longint c);
    @(negedge clk);
    while (clock < c) @(negedge clk);
  endtask

  // Node time in 2^-16 ns on the rising edge of clock c, counted from the
  // falling edge of now, where ptp shows the value of this clock's edge
  function automatic longint node_units(longint c);
    return (longint'(ptp.ns) * 65536 + longint'(ptp.frac)) + (c - clock) * 163840;
  endfunction

  // First clock whose node time is at or past ns, from a falling edge
  function automatic longint due_clock(longint ns);
    longint left = ns * 65536 - node_units(clock);
    return left <= 0 ? clock : clock + (left + 163839) / 163840;
  endfunction

  // Wait on falling edges until the node time is between from_ns and
  // to_ns into a cycle of length tc_ns
  task automatic wait_into_cycle(int tc_ns, int from_ns, int to_ns);
    longint start = clock;
    @(negedge clk);
    while (!(longint'(ptp.ns) % tc_ns >= from_ns && longint'(ptp.ns) % tc_ns < to_ns) && clock - start < 100000)
      @(negedge clk);
  endtask

  // Stop a port's timer with its enable kept, by an N out of range in both
  // banks. Nothing may be in flight while the enable is low. The model keeps
  // the valid settings and its grid runs on, which moves only its boundary
  // count, and best effort does not use the count.
  task automatic dwrr_stop(int port, int tc);
    bit [3:0] others = 4'hF & ~(4'b1 << port);
    axil.write_ok(REG_PORT_ENABLE, 32'(others));
    for (int bank = 0; bank < 2; bank++) axil.write_ok(banked(port, bank, 'h000), 32'(tc) << 16);
    axil.write_ok(REG_PORT_ENABLE, 32'hF);
  endtask

  // Start a stopped port the documented way with N of 4, so that the start
  // boundary falls cut_ns before a boundary of the grid, 72 clocks after the
  // enable is answered
  task automatic dwrr_start(int port, int tc, longint cut_ns, int start, output longint start_ns);
    bit [3:0] others = 4'hF & ~(4'b1 << port);
    longint enable_clock;
    axil.write_ok(REG_PORT_ENABLE, 32'(others));
    for (int bank = 0; bank < 2; bank++) axil.write_ok(banked(port, bank, 'h000), 32'(4) | 32'(tc) << 16);
    @(negedge clk);
    start_ns = (longint'(ptp.ns) + 400) / tc * tc + tc - cut_ns;
    if (start_ns < longint'(ptp.ns) + 300) start_ns += tc;
    enable_clock = due_clock(start_ns) - 72;
    after_edge(enable_clock - 4);
    axil.write_ok(REG_PORT_ENABLE, 32'hF);
    check(edge_bvalid_clock == enable_clock, $sformatf("start %0d: enable answered on clock %0d, planned %0d", start,
                                                     edge_bvalid_clock, enable_clock));
  endtask

  // DWRR order on port 0, with no DetNet, from eight classes backlogged
  // with frames of one length while the port's timer is stopped. The port is
  // started so many times that its first cycle, which ends on the grid, is
  // cut from 180 ns upwards in steps of 5 ns, because only there does the
  // end of a cycle meet commits that the allowance term covers. Each start
  // runs one more whole cycle, and the classes are kept topped up while the
  // port runs. The replay of the rules of the egress page judges every
  // departure, and the DWRR state carries over a stop as over a boundary.
  // Class c sends frames of length + spread * c bytes, so that the heads of
  // one decision can differ in length.
  task automatic test_dwrr_order(int length, int spread, int quanta[8], int starts);
    int tc = 2000;
    int target = SHARED_CELLS / 16 > 64 ? 64 : SHARED_CELLS / 16;
    longint offered[8];
    bit feeding = 0;
    bit [31:0] status;
    longint clock_start = -1;
    longint clock_end;
    base_setup(4, tc, 1, 2, 4);
    egress_spec();
    for (int bank = 0; bank < 2; bank++)
      for (int c = 0; c < 8; c++) cfg.quantum(0, bank, c, quanta[c]);
    $display("tb_top: port 0 quanta %0d %0d %0d %0d %0d %0d %0d %0d, frames of %0d + %0d c bytes, %0d queued a class",
             quanta[0], quanta[1], quanta[2], quanta[3], quanta[4], quanta[5], quanta[6], quanta[7], length, spread,
             target);

    // Keep every class at the target while feeding, the fewest first
    fork
      forever begin
        for (int pipe = 0; pipe < 4 && feeding; pipe++) begin
          if (npu[pipe].queue.size() < 2) begin
            int pick = -1;
            longint fewest = 0;
            for (int c = 0; c < 8; c++) begin
              longint outstanding = offered[c] - gtm_be_bytes(0, c) / (length + spread * c);
              if (outstanding < target && (pick < 0 || outstanding < fewest)) begin
                pick = c;
                fewest = outstanding;
              end
            end
            if (pick >= 0) begin
              offer(best_effort(pipe, 0, pick, length + spread * pick));
              offered[pick]++;
            end
          end
        end
        @(posedge clk);
      end
    join_none

    for (int start = 0; start < starts; start++) begin
      longint cut_ns = 180 + 5 * start;
      longint start_ns;
      longint enable_clock;

      // Stop the timer with the enable kept
      feeding = 0;
      wait_idle(100000);
      wait_clocks(20);
      dwrr_stop(0, tc);

      // Top up the backlog while the timer is stopped
      feeding = 1;
      wait_clocks(50);
      wait_idle(100000);
      wait_clocks(120);
      axil.read_ok(REG_SWAP + 20'h08, status);
      check(status[0] == 0, $sformatf("start %0d: port 0 runs with N out of range, status 0x%08h", start, status));
      feeding = 0;
      wait_idle(100000);
      wait_clocks(20);

      dwrr_start(0, tc, cut_ns, start, start_ns);
      enable_clock = edge_bvalid_clock;
      feeding = 1;
      if (clock_start < 0) clock_start = clock;
      $display("tb_top: start %0d on clock %0d, %0d ns before the grid's boundary at %0d ns", start,
               enable_clock + 72, cut_ns, start_ns + cut_ns);

      // Run the cut cycle and one whole cycle
      while (longint'(ptp.ns) < start_ns + cut_ns + tc + 100) @(posedge clk);
      axil.read_ok(REG_SWAP + 20'h08, status);
      check(status[0] == 1, $sformatf("start %0d: port 0 not running, status 0x%08h", start, status));
    end
    clock_end = clock;
    feeding = 0;

    // Replay every departure against the rules
    dwrr_order(0, clock_start, clock_end);
    finish_test(2000);
  endtask

  // DWRR decisions whose heads of one length meet one room, on a port
  // started from a stop with every class backlogged. Before each stop the
  // classes drain and one frame of class last leaves alone, so that each
  // start finds the turn with that class, its queue empty and every deficit
  // 0. The search of the first decisions then begins at class last + 1. The
  // first cycle after the start is cut_from + start ns long, so the room of
  // its first decisions moves across the head length in steps of 1 ns, less
  // than the room falls in one clock while the allowance term holds it on
  // the idle wire. A cut cycle whose end meets a class holding the turn with
  // credit for its next frame either sends that frame last or carries the
  // turn over the boundary. Both kinds must reach +MIN_EDGES, so that a sweep
  // that no longer reaches the end of the cycle fails.
  task automatic test_dwrr_one_room(int port, int length, int quanta[8], int allowance_ns, int lead_ns, int last,
                                    int cut_from, int starts);
    int tc = 2000;
    int depth = 6;
    int pipe = 0;
    longint offered[8];
    longint window_from[$];
    longint window_to[$];
    int min_edges = 0;
    int sent_last = 0;
    int carried = 0;
    bit [31:0] status;
    void'($value$plusargs("MIN_EDGES=%d", min_edges));
    base_setup(4, tc, 1, 2, 4);
    egress_spec();
    for (int bank = 0; bank < 2; bank++) begin
      cfg.port_egress(port, bank, GUARD_NS, allowance_ns, lead_ns, OVERHEAD, BYTE_FS);
      for (int c = 0; c < 8; c++) cfg.quantum(port, bank, c, quanta[c]);
    end
    $display("tb_top: port %0d, guard %0d ns, allowance %0d ns, lead %0d ns, frames of %0d bytes, %0d a class queued",
             port, GUARD_NS, allowance_ns, lead_ns, length, depth);
    $display("tb_top: class %0d leaves last before each stop, first cycles of %0d to %0d ns", last, cut_from,
             cut_from + starts - 1);
    $display("tb_top: quanta %0d %0d %0d %0d %0d %0d %0d %0d", quanta[0], quanta[1], quanta[2], quanta[3], quanta[4],
             quanta[5], quanta[6], quanta[7]);

    for (int start = 0; start < starts; start++) begin
      longint cut_ns = cut_from + start;
      longint start_ns;
      longint first_clock;
      longint end_clock;
      int backlog[$];
      string order = "";

      // Drain every class, then send one frame of class last alone
      dwrr_drained(port, length, offered, start);
      offer(best_effort(pipe, port, last, length));
      pipe = (pipe + 1) % 4;
      offered[last]++;
      dwrr_drained(port, length, offered, start);

      // Queue the backlog with the timer stopped
      wait_clocks(20);
      dwrr_stop(port, tc);
      for (int k = 0; k < depth; k++)
        for (int c = 0; c < 8; c++) begin
          tb_frame f = best_effort(pipe, port, c, length);
          offer(f);
          backlog.push_back(f.tag);
          pipe = (pipe + 1) % 4;
          offered[c]++;
        end

      // Wait long enough for the replay to know every head was queued before
      // the first decisions, which it places up to 400 clocks ahead of the wire
      wait_idle(100000);
      wait_clocks(500);
      axil.read_ok(REG_SWAP + 20'(32 * port + 8), status);
      check(status[0] == 0, $sformatf("start %0d: port %0d runs with N out of range, status 0x%08h", start, port,
                                      status));

      // Start and run the cut cycle
      dwrr_start(port, tc, cut_ns, start, start_ns);
      first_clock = edge_bvalid_clock + 72;
      end_clock = due_clock(start_ns + cut_ns);
      window_from.push_back(first_clock);
      window_to.push_back(end_clock);
      while (clock < end_clock) @(posedge clk);
      axil.read_ok(REG_SWAP + 20'(32 * port + 8), status);
      check(status[0] == 1, $sformatf("start %0d: port %0d not running, status 0x%08h", start, port, status));

      // Show the classes sent in the cut cycle, in wire order
      wait_clocks(60);
      for (longint c = first_clock; c <= end_clock; c++)
        foreach (backlog[i]) begin
          int id = sent[backlog[i]].model_id;
          if (id >= 0 && depart_first_clock.exists(id) && depart_first_clock[id] == c)
            order = {order, $sformatf(" %0d", sent[backlog[i]].cls)};
        end
      $display("tb_top: start %0d on clock %0d, first cycle of %0d ns to clock %0d, classes sent in it:%s", start,
               first_clock, cut_ns, end_clock, order);
    end
    dwrr_drained(port, length, offered, starts);

    // Replay every departure, and every class backlogged through each cut cycle
    dwrr_replay(port);
    foreach (window_from[i])
      for (int c = 0; c < 8; c++) begin
        longint gaps = gtm_be_empty(port, c, window_from[i], window_to[i], 0);
        check(gaps == 0, $sformatf("start %0d: class %0d of port %0d emptied %0d times from clock %0d to %0d", i, c,
                                   port, gaps, window_from[i], window_to[i]));
      end

    // Count the cut cycles whose end met a head holding the turn with credit
    foreach (window_from[i]) begin
      int outcome = gtm_dwrr_edge(port, window_from[i], window_to[i]);
      if (outcome == 1) sent_last++;
      if (outcome == 2) carried++;
    end
    $display("tb_top: cut cycles ending on a head that held the turn with credit: %0d sent it last, %0d found no room",
             sent_last, carried);
    check(min_edges > 0, "no minimum count of cut cycles given by +MIN_EDGES");
    check(sent_last >= min_edges, $sformatf("only %0d cut cycles sent the head last, %0d needed", sent_last, min_edges));
    check(carried >= min_edges, $sformatf("only %0d cut cycles found no room for the head, %0d needed", carried,
                                          min_edges));
    finish_test(2000);
  endtask

  // Wait until every best-effort frame offered to a port has left it
  task automatic dwrr_drained(int port, int length, longint offered[8], int start);
    longint begun = clock;
    bit drained = 0;
    while (!drained && clock - begun < 200000) begin
      @(posedge clk);
      drained = 1;
      for (int c = 0; c < 8; c++) if (gtm_be_bytes(port, c) / length != offered[c]) drained = 0;
    end
    check(drained, $sformatf("start %0d: best effort of port %0d still queued after %0d clocks", start, port,
                             clock - begun));
  endtask

  // The low word of CNT_PEAK of a cycle queue of port 0, read
  // with its address on each clock from 0 to 15 after the boundary that
  // detaches the queue falls due, and again 40 clocks later. The queue holds
  // 1 to 12 DetNet frames of lengths whose cells the model knows exactly,
  // and its cells must show in one of the two reads.
  task automatic test_peak_read(int rounds);
    int n = 4;
    int tc = 2000;
    int exact_beats[5] = '{1, 2, 3, 5, 9};
    int missed = 0;
    int twice = 0;
    base_setup(n, tc, 1, 3, 4);
    egress_spec();
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end

    for (int trial = 0; trial < 16 * rounds; trial++) begin
      int distance = trial % 16;
      int count = rng.range(1, 12);
      longint k0;
      int queue;
      bit [19:0] address;
      longint b0;
      longint cells = 0;
      int ids[$];
      longint due;
      bit [31:0] stale;
      bit [31:0] first;
      bit [31:0] second;

      // Early in a cycle, clear the peak of the next cycle's queue
      wait_into_cycle(tc, 150, 400);
      k0 = longint'(ptp.ns) / tc;
      queue = int'((k0 + 1) % n);
      address = REG_PEAKS + 20'(8 * queue);
      b0 = gtm_bcount(0);
      axil.read_ok(address, stale);
      check(stale == 0, $sformatf("trial %0d: peak of queue %0d reads %0d before its frames", trial, queue, stale));

      // Frames for the next cycle on pipes 0 to 3
      for (int k = 0; k < count; k++) begin
        int beats = exact_beats[rng.below(5)];
        int length = rng.range(beats == 1 ? 60 : 64 * beats - 63, 64 * beats);
        tb_frame f = transit(k % 4, 0, k % 4, length, 1, n);
        offer(f);
        ids.push_back(f.tag);
      end
      wait_idle(4000);
      wait_clocks(120);

      // Cells of the queue by the model
      foreach (ids[i]) begin
        int id = sent[ids[i]].model_id;
        check(id >= 0 && gtm_verdict(id, V_DROP) == 0 && gtm_verdict(id, V_QUEUE) == queue &&
              gtm_verdict(id, V_TARGET_B) == b0 + 1,
              $sformatf("trial %0d: frame %0d not placed in queue %0d for count %0d", trial, id, queue, b0 + 1));
        if (id >= 0) cells += gtm_verdict(id, V_CELLS);
      end

      // Reads at the distance and 40 clocks later
      @(negedge clk);
      due = due_clock((k0 + 2) * tc);
      after_edge(due + distance - 1);
      axil.read_ok(address, first);
      check(edge_ar_clock == due + distance, $sformatf("trial %0d: first read taken on clock %0d, planned %0d", trial,
                                                     edge_ar_clock, due + distance));
      after_edge(due + distance + 39);
      axil.read_ok(address, second);
      check(edge_ar_clock == due + distance + 40, $sformatf("trial %0d: second read taken on clock %0d, planned %0d",
                                                          trial, edge_ar_clock, due + distance + 40));
      $display("tb_top: trial %0d, queue %0d, %0d frames of %0d cells, reads on due+%0d and due+%0d: %0d and %0d",
               trial, queue, count, cells, distance, distance + 40, first, second);
      if (first != cells && second != cells) missed++;
      if (first == cells && second == cells) twice++;
      check((first == cells || second == cells) && (first == 0 || first == cells) && (second == 0 || second == cells),
            $sformatf({"trial %0d: queue %0d held %0d cells, and its peak read %0d on due+%0d and %0d on due+%0d ",
                       "(boundary due on clock %0d)"}, trial, queue, cells, first, distance, second, distance + 40,
                      due));
    end
    $display("tb_top: %0d of %0d trials lost the peak, %0d showed it in both reads", missed, 16 * rounds, twice);
    finish_test(2000);
  endtask

  // A write of port 0's active bank whose s_axil_bvalid rises
  // from L - 2 to L + 6 around one DetNet frame whose last beat is accepted
  // on L. The frame decides at L + 2, so it must follow the old value when
  // the write's bvalid comes later, and the new one otherwise. Kind 0 flips
  // the WINDOW dmin between 3 and 0 under a frame with d = 2, kind 1 the
  // valid bit of the frame's DSCP_TO_CYCLE entry, kind 2 the PE dmin of
  // WINDOW between 3 and 0 under a PE frame, and kind 3 the PE look-ahead
  // between 2 and 7 with PE dmin 3, which empties the window or not.
  task automatic test_decision_edge(int kind, int rounds);
    int n = 8;
    int tc = 2000;
    int iface = kind == 1 ? 16 : 0;
    int flow = 5;
    int bank;
    int state = -1;
    int outcomes[int];
    int expected_k[int];
    longint decide_k[int];
    longint last_count = 0;
    bit [31:0] status;
    string what = kind == 0 ? "WINDOW dmin" : kind == 1 ? "DSCP_TO_CYCLE valid bit" :
                  kind == 2 ? "WINDOW PE dmin" : "WINDOW PE look-ahead";
    int reason = kind == 0 ? R_LATE : kind == 1 ? 5 : R_OVER_CONTRACT;
    base_setup(n, tc, 0, 7, 24);
    egress_spec();
    axil.read_ok(REG_SWAP + 20'h08, status);
    bank = int'(status[1]);
    $display("tb_top: %s of bank %0d written around the decision point of a frame on interface %0d", what, bank,
             iface);
    if (kind >= 2) begin
      for (int b = 0; b < 2; b++) cfg.flow_contract(0, flow, b, 1000000, 10000);
      cfg.flow_port(0, flow, 0);
    end

    for (int trial = 0; trial < 18 * rounds; trial++) begin
      int delta = trial % 9 - 2;
      int old_value = (trial / 9) % 2 == 0 ? 1 : 0;
      int new_value = 1 - old_value;
      int expect_value;
      int cycle;
      int dscp;
      bit [19:0] address;
      bit [31:0] word[2];
      bit [1:0] resp;
      longint offer_clock;
      longint last_clock;
      longint write_clock;
      longint count;
      tb_frame f;

      // The frame's cycle and the register it meets
      wait_into_cycle(tc, 250, 1000);
      cycle = (gtm_cycle_id(0) + 2) % n;
      dscp = grid_dscp[0][cycle];
      for (int v = 0; v < 2; v++) begin
        case (kind)
          0: word[v] = 32'(v ? 3 : 0) | 32'(7) << 8 | 32'(3) << 16 | 32'(7) << 24;
          1: word[v] = 32'(cycle) | 32'(v) << 3;
          2: word[v] = 32'(0) | 32'(7) << 8 | 32'(v ? 3 : 0) << 16 | 32'(7) << 24;
          default: word[v] = 32'(0) | 32'(7) << 8 | 32'(3) << 16 | 32'(v ? 2 : 7) << 24;
        endcase
      end
      address = kind == 1 ? banked(0, bank, 'h100 + 4 * dscp) : banked(0, bank, 'h00C);

      // Set the old value ahead of the trial
      if (kind == 1 || state != old_value) begin
        axil.write_ok(address, word[old_value]);
        model_edge_value(kind, bank, dscp, cycle, old_value);
        state = old_value;
      end

      // Frame offered on o decides on o + 4, write driven on L + delta - 4
      @(negedge clk);
      offer_clock = clock + 8;
      last_clock = offer_clock + 2;
      write_clock = last_clock + delta - 4;
      expect_value = last_clock + delta > last_clock + 2 ? old_value : new_value;
      // A 64-byte frame carries an IPv6 header, which DSCP mode needs
      f = transit(0, 0, iface, kind == 1 ? 64 : 60, 2, n);
      if (kind >= 2) begin
        f.cls = 9;
        f.flow = flow;
      end
      fork
        begin
          at_falling(offer_clock);
          model_edge_value(kind, bank, dscp, cycle, expect_value);
          offer(f);
        end
        begin
          after_edge(write_clock);
          axil.write(address, word[new_value], resp);
        end
      join
      at_falling(last_clock + 4);
      model_edge_value(kind, bank, dscp, cycle, new_value);
      state = new_value;
      check(f.last_clock == last_clock && edge_bvalid_clock == last_clock + delta,
            $sformatf("trial %0d: last beat on %0d and bvalid on %0d, planned %0d and %0d", trial, f.last_clock,
                      edge_bvalid_clock, last_clock, last_clock + delta));

      // Late or no-tag count of the trial, or the PE frame's offset
      if (kind == 2) begin
        expected_k[f.tag] = expect_value ? 3 : 0;
        decide_k[f.tag] = node_units(last_clock + 2) / 65536 / tc;
        $display("tb_top: trial %0d, bvalid on L%s%0d, PE dmin %0d to %0d, expected from the %s value", trial,
                 delta < 0 ? "" : "+", delta, old_value ? 3 : 0, new_value ? 3 : 0,
                 expect_value == old_value ? "old" : "new");
      end else begin
        // Value 1 drops the frame: dmin 3 for d = 2 as late, a cleared valid
        // bit as no tag and an empty PE window as over contract
        int drops = kind == 1 ? 1 - expect_value : expect_value;
        wait_clocks(20);
        read_drops(0, reason, count);
        $display("tb_top: trial %0d, bvalid on L%s%0d, %s value %0d to %0d: %0d drops with reason %0d, expected %0d",
                 trial, delta < 0 ? "" : "+", delta, what, old_value, new_value, count - last_count, reason, drops);
        check(count - last_count == drops,
              $sformatf("trial %0d: %s value %0d written with bvalid on L%s%0d, %0d drops with reason %0d, the %s value gives %0d",
                        trial, what, new_value, delta < 0 ? "" : "+", delta, count - last_count, reason,
                        expect_value == old_value ? "old" : "new", drops));
        last_count = count;
      end
    end

    // A PE frame leaves in the cycle of its offset from the decision
    if (kind == 2) begin
      wait_idle(100000);
      wait_clocks(longint'(n) * tc * 2 / 5);
      foreach (expected_k[tag]) begin
        int id = sent[tag].model_id;
        longint k = depart_first_clock.exists(id) ? node_units(depart_first_clock[id]) / 65536 / tc - decide_k[tag] : -1;
        check(k == expected_k[tag], $sformatf("PE frame %0d left %0d cycles after its decision, expected %0d", id, k,
                                              expected_k[tag]));
      end
    end
    finish_test(2000);
  endtask

  // The model's copy of the value a trial of test_decision_edge flips
  function automatic void model_edge_value(int kind, int bank, int dscp, int cycle, int v);
    if (kind == 1) begin
      gtm_set(F_PORT_DSCP_TO_CYCLE, 0, bank << 8 | dscp, cycle | v << 3);
      return;
    end
    gtm_set(F_PORT_DMIN, 0, bank, kind == 0 && v ? 3 : 0);
    gtm_set(F_PORT_DMAX, 0, bank, 7);
    gtm_set(F_PORT_PE_DMIN, 0, bank, kind != 2 || v ? 3 : 0);
    gtm_set(F_PORT_PE_LOOKAHEAD, 0, bank, kind == 3 && v ? 2 : 7);
  endfunction
