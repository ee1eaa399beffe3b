// Buffer manager tests, included in the testbench module

  // Wait a number of clocks
  task automatic wait_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_idle(int clocks);
    drain("idle", clocks);
  endtask

  // Learn each lane's window phase from where a lone four-beat frame lands
  task automatic calibrate();
    bm_frame probe[NUM_PIPES];
    bit saved;
    saved = aim_enable;
    aim_enable = 0;
    for (int w = 0; w < NUM_PIPES; w++) begin
      probe[w] = make_frame(w, w, BEATS_PER_CELL * BEAT_BYTES, ROUTE_RELEASE);
      gen_q[w].push_back(probe[w]);
    end
    drain("calibration", 20_000);
    for (int w = 0; w < NUM_PIPES; w++) begin
      int group;
      int position;
      group = int'(probe[w].wframe.head_cell >> ROW_W);
      position = int'(probe[w].wframe.start_pos);
      aim_offset[w] = int'((4 * ((group - w) & 3) + position - probe[w].first_clk) & 15);
      $display("[%0d] pipe %0d: frame accepted on clock %0d landed in group %0d position %0d, phase offset %0d",
               cycle, w, probe[w].first_clk, group, position, aim_offset[w]);
    end
    aim_enable = saved;
  endtask

  // Phase on which pipe w must start a frame to land in group g at position p
  function automatic int aim_for(int w, int group, int position);
    return 4 * ((group - w) & 3) + position;
  endfunction

  function automatic int group_of(bm_frame frame);
    return int'(frame.wframe.head_cell >> ROW_W);
  endfunction

  // Clear the egress timing of every port
  function automatic void clear_port_timing();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_frames_out[p] = 0;
      port_wire_milli[p] = 0;
      port_first_beat_clk[p] = 0;
      port_last_beat_clk[p] = 0;
      out_beats[p] = 0;
      commit_wait_clocks[p] = 0;
      foreach (bank_beats[p][b]) bank_beats[p][b] = 0;
    end
  endfunction

  // Compare each port's time for its frames with their wire time at 100 Gb/s
  function automatic void check_line_rate(string phase, int slack_clocks);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint elapsed;
      real    beat_rate;
      if (port_frames_out[p] == 0) continue;
      elapsed = port_last_beat_clk[p] - port_first_beat_clk[p] + 1;
      beat_rate = real'(out_beats[p]) / real'(elapsed);
      $display("[%0d] %s port %0d: %0d frames, %0d beats in %0d clocks (%0.3f beats a clock), wire time %0d clocks, commit waited %0d clocks",
               cycle, phase, p, port_frames_out[p], out_beats[p], elapsed, beat_rate,
               port_wire_milli[p] / 1000, commit_wait_clocks[p]);
      check(elapsed * 1000 <= port_wire_milli[p] + 1000 * slack_clocks,
            $sformatf("%s port %0d below line rate: %0d clocks for frames that take %0d on the wire",
                      phase, p, elapsed, port_wire_milli[p] / 1000));
    end
  endfunction

  // Compare each port's time with the larger of its wire time and the specification's bound of
  // three reads per bank in 16 clocks, for frames that lie wholly in their head cell
  function automatic void check_bank_rate(string phase, int slack_clocks);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint elapsed;
      longint busiest;
      longint bound;
      if (port_frames_out[p] == 0) continue;
      elapsed = port_last_beat_clk[p] - port_first_beat_clk[p] + 1;
      busiest = 0;
      foreach (bank_beats[p][b]) if (bank_beats[p][b] > busiest) busiest = bank_beats[p][b];
      bound = busiest * 16 / 3;
      if (port_wire_milli[p] / 1000 > bound) bound = port_wire_milli[p] / 1000;
      $display("[%0d] %s port %0d: %0d frames in %0d clocks, %0.3f frames a clock, busiest bank %0d beats, bound %0d clocks",
               cycle, phase, p, port_frames_out[p], elapsed,
               real'(port_frames_out[p]) / real'(elapsed), busiest, bound);
      check(elapsed <= bound + slack_clocks,
            $sformatf("%s port %0d slower than its bank and wire bound: %0d clocks against %0d",
                      phase, p, elapsed, bound));
    end
  endfunction

  // Test 1: random frames with random backpressure
  task automatic test_random();
    int frames;
    frames = num_frames > 0 ? num_frames : 1500;
    in_gap_pct = 10;
    in_hold_mid_frame = 1;
    out_ready_pct = 70;
    release_pct = 20;
    discard_pct = 5;
    reclaim_pct = 5;
    commit_gap_pct = 20;
    verdict_min = STORE_LATENCY;
    verdict_max = 24;
    void'($value$plusargs("discard_pct=%d", discard_pct));
    void'($value$plusargs("reclaim_pct=%d", reclaim_pct));
    void'($value$plusargs("ready_pct=%d", out_ready_pct));
    for (int i = 0; i < frames; i++) begin
      int w;
      w = $urandom_range(NUM_PIPES - 1);

      // Send an occasional giant, which the parser would drop, so admission releases it
      if (chance(1)) gen_q[w].push_back(make_frame(w, $urandom_range(NUM_PORTS - 1),
                                                   $urandom_range(9600, 12000), ROUTE_RELEASE));
      else gen_q[w].push_back(make_frame(w, $urandom_range(NUM_PORTS - 1), random_length(), random_route()));
    end
    $display("[%0d] random: %0d frames queued", cycle, frames);
    drain("random", 400_000 + 200 * frames);
  endtask

  bit bank_rate_phase;

  // Test 2: every frame head in one group, 64-byte frames between longer ones
  task automatic test_one_group();
    int pairs;
    int per_port;
    pairs = num_frames > 0 ? num_frames : 120;
    calibrate();
    aim_enable = 1;
    out_ready_pct = 100;

    // Phase A: 60-byte frames interleaved with 7-beat frames
    hold_commits = 1;
    for (int i = 0; i < pairs; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame short_frame;
        bm_frame long_frame;
        short_frame = make_frame(w, (w + i) % NUM_PORTS, MIN_FRAME_BYTES, ROUTE_SEND);
        short_frame.aim_phase = aim_for(w, 0, 0);
        long_frame = make_frame(w, (w + i + 1) % NUM_PORTS, $urandom_range(385, 448), ROUTE_SEND);
        long_frame.aim_phase = aim_for(w, 0, 1);
        gen_q[w].push_back(short_frame);
        gen_q[w].push_back(long_frame);
      end
    end
    traffic_enable = 1;
    fill_and_release("one group, 60 and 7-beat frames", 2 * pairs * NUM_PIPES);

    // Phase B: 65-byte frames, which need 0.70 beats a clock, all in one group
    hold_commits = 1;
    per_port = num_frames > 0 ? num_frames : 120;
    for (int i = 0; i < per_port / 2; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        for (int half = 0; half < 2; half++) begin
          bm_frame frame;
          frame = make_frame(w, (w + 2 * i + half) % NUM_PORTS, 65, ROUTE_SEND);
          frame.aim_phase = aim_for(w, 0, 2 * half);
          gen_q[w].push_back(frame);
        end
      end
    end
    bank_rate_phase = 1;
    fill_and_release("one group, 65-byte frames", per_port * NUM_PIPES);
    bank_rate_phase = 0;

    // Phase C: 60-byte frames only, every head in one bank, against line rate
    hold_commits = 1;
    for (int i = 0; i < per_port; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame frame;
        frame = make_frame(w, (w + i) % NUM_PORTS, MIN_FRAME_BYTES, ROUTE_SEND);
        frame.aim_phase = aim_for(w, 0, 0);
        gen_q[w].push_back(frame);
      end
    end
    bank_rate_phase = 1;
    fill_and_release("one group, 60-byte frames in one bank", per_port * NUM_PIPES);
    bank_rate_phase = 0;
    aim_enable = 0;
  endtask

  // Store a backlog with commits held, then commit it all and time the ports
  task automatic fill_and_release(string phase, int frames);
    int start_stored;
    int placed;
    int total;
    start_stored = frames_stored;
    while (queued_frames() > 0 || frames_stored - start_stored < frames || verdicts_pending() > 0)
      @(posedge clk);
    placed = 0;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < admitted_q[p].size(); i++) begin
        total++;
        if (group_of(admitted_q[p][i]) == 0) placed++;
      end
    end
    $display("[%0d] %s: %0d frames stored, %0d with the head in group 0", cycle, phase, total, placed);
    clear_port_timing();
    drain(phase, 200_000);
    if (bank_rate_phase) check_bank_rate(phase, 64);
    check_line_rate(phase, 64);
  endtask

  function automatic int verdicts_pending();
    int sum;
    sum = 0;
    for (int w = 0; w < NUM_PIPES; w++) sum += verdict_q[w].size() + stored_q[w].size();
    return sum;
  endfunction

  // Test 3: long frames of fixed sizes fill the buffer through all four free lists
  int     min_group_free[NUM_GROUPS];
  bit     watch_stalls;
  int     unpredicted_stalls;
  longint first_stall_clk;
  int     held_at_first_stall;

  always @(posedge clk) begin
    if (rst_n && init_seen && watch_stalls) begin
      for (int g = 0; g < NUM_GROUPS; g++)
        if (dut_free_group(g) < min_group_free[g]) min_group_free[g] = dut_free_group(g);
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (in_tvalid[w] && !in_tready[w]) begin
          if (first_stall_clk < 0) begin
            first_stall_clk = cycle;
            held_at_first_stall = accounts.cells_held();
          end
          if (!stall_predicted(w)) unpredicted_stalls++;
        end
      end
    end
  end

  task automatic test_free_lists();
    int per_pipe;
    per_pipe = num_frames > 0 ? num_frames : 260;
    foreach (min_group_free[g]) min_group_free[g] = GROUP_ROWS;
    first_stall_clk = -1;
    unpredicted_stalls = 0;
    out_ready_pct = 100;
    hold_commits = 1;
    for (int i = 0; i < per_pipe; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        int length;
        length = ((i + w) % 2 == 0) ? 1514 : MAX_FRAME_BYTES;
        gen_q[w].push_back(make_frame(w, (w + i) % NUM_PORTS, length, ROUTE_SEND));
      end
    end
    watch_stalls = 1;
    traffic_enable = 1;

    // Run until every lane has stalled for a while, or all frames are in
    begin
      int stalled_for;
      stalled_for = 0;
      while (stalled_for < 2000 && (queued_frames() > 0 || verdicts_pending() > 0)) begin
        @(posedge clk);
        if ((in_tvalid & ~in_tready) == {NUM_PIPES{1'b1}}) stalled_for++;
        else stalled_for = 0;
        if (cycle % 5000 == 0)
          $display("[%0d] free lists: %0d cells held, DUT free %0d/%0d/%0d/%0d", cycle,
                   accounts.cells_held(), dut_free_group(0), dut_free_group(1), dut_free_group(2),
                   dut_free_group(3));
      end
    end
    $display("[%0d] free lists: first stall on clock %0d with %0d of %0d cells held, lowest free per group %0d/%0d/%0d/%0d",
             cycle, first_stall_clk, held_at_first_stall, TOTAL_CELLS, min_group_free[0],
             min_group_free[1], min_group_free[2], min_group_free[3]);
    check(first_stall_clk >= 0, "free lists: the buffer never filled; raise +frames");
    check(held_at_first_stall >= TOTAL_CELLS - FILL_SLACK_CELLS,
          $sformatf("free lists: first stall with only %0d of %0d cells held", held_at_first_stall,
                    TOTAL_CELLS));
    for (int g = 0; g < NUM_GROUPS; g++)
      check(min_group_free[g] <= LOW_GROUP_CELLS,
            $sformatf("free lists: group %0d never went below %0d free cells", g, min_group_free[g]));
    check(unpredicted_stalls == 0,
          $sformatf("free lists: %0d stalled lane-clocks while the lane's group had free cells",
                    unpredicted_stalls));
    watch_stalls = 0;
    drain("free lists", 600_000);
  endtask

  // Test 4: four pipes aim 64-byte frames for port 0 at one group and position
  task automatic test_same_slot();
    int rounds;
    int backlog_mid;
    int backlog_max_late;
    rounds = num_frames > 0 ? num_frames : 400;
    calibrate();
    aim_enable = 1;
    out_ready_pct = 100;
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame frame;
        frame = make_frame(w, 0, MIN_FRAME_BYTES, ROUTE_SEND);
        frame.aim_phase = aim_for(w, 0, 1);
        gen_q[w].push_back(frame);
      end
    end
    clear_port_timing();
    traffic_enable = 1;
    backlog_mid = 0;
    backlog_max_late = 0;
    while (queued_frames() > 0) begin
      int backlog;
      @(posedge clk);
      backlog = expect_q[0].size() + admitted_q[0].size();
      if (queued_frames() < rounds * NUM_PIPES / 2 && backlog_mid == 0) backlog_mid = backlog + 1;
      if (queued_frames() < rounds * NUM_PIPES / 4 && backlog > backlog_max_late) backlog_max_late = backlog;
      if (cycle % 2000 == 0) $display("[%0d] same slot: port 0 backlog %0d frames", cycle, backlog);
    end
    $display("[%0d] same slot: backlog at half way %0d, largest in the last quarter %0d", cycle,
             backlog_mid - 1, backlog_max_late);
    check(backlog_max_late <= BACKLOG_LIMIT,
          $sformatf("same slot: port 0 backlog grew to %0d frames", backlog_max_late));
    check_spread("same slot", 0);
    drain("same slot", 200_000);
    for (int p = 0; p < 1; p++)
      $display("[%0d] same slot port 0: %0d frames in %0d clocks", cycle, port_frames_out[0],
               port_last_beat_clk[0] - port_first_beat_clk[0] + 1);
  endtask

  // Check the spread of one port's short frames over the banks against the placement rule
  function automatic void check_spread(string phase, int expect_repeats);
    $display("[%0d] %s: %0d short frames placed, %0d in a bank of their queue's last three from their lane",
             cycle, phase, shorts_placed, short_repeats);
    check(short_repeats <= expect_repeats,
          $sformatf("%s: %0d short frames started in a bank of their queue's last three, expected at most %0d",
                    phase, short_repeats, expect_repeats));
  endfunction

  // Test 5: 480-byte frames every 16 clocks on one pipe while the others fill the buffer
  task automatic test_fill_read();
    int rounds;
    int sent_at_full;
    bit full;
    longint start;
    rounds = num_frames > 0 ? num_frames : 300;
    out_ready_pct = 100;
    verdict_min = STORE_LATENCY;
    verdict_max = STORE_LATENCY;
    foreach (min_group_free[g]) min_group_free[g] = GROUP_ROWS;
    first_stall_clk = -1;
    unpredicted_stalls = 0;
    start_spacing[0] = 16;
    hold_port = 4'b1110;
    watch_stalls = 1;
    traffic_enable = 1;
    full = 0;
    sent_at_full = 0;
    start = cycle;

    // Pipe 0 sends to port 0 with verdicts and commits as early as allowed, the others fill
    while (!full || port_frames_out[0] - sent_at_full < rounds) begin
      if (gen_q[0].size() == 0) gen_q[0].push_back(make_frame(0, 0, 480, ROUTE_SEND));
      for (int w = 1; w < NUM_PIPES; w++)
        if (gen_q[w].size() == 0)
          gen_q[w].push_back(make_frame(w, w, $urandom_range(1000, MAX_FRAME_BYTES), ROUTE_SEND));
      @(posedge clk);
      if (!full && accounts.cells_held() >= TOTAL_CELLS - FILL_SLACK_CELLS) begin
        full = 1;
        sent_at_full = port_frames_out[0];
        $display("[%0d] fill and read: buffer full, %0d cells held", cycle, accounts.cells_held());
      end

      // Let the filling ports trickle only while their pipes are stalled, so the buffer stays full
      if (full && (in_tvalid[3:1] & ~in_tready[3:1]) == 3'b111 && chance(10)) begin
        hold_port = 4'b0000;
        repeat (3) @(posedge clk);
        hold_port = 4'b1110;
      end
      if (cycle % 4000 == 0)
        $display("[%0d] fill and read: %0d cells held, %0d frames sent on port 0, free %0d/%0d/%0d/%0d",
                 cycle, accounts.cells_held(), port_frames_out[0], dut_free_group(0),
                 dut_free_group(1), dut_free_group(2), dut_free_group(3));
      if (cycle - start > 400_000) begin
        check(0, $sformatf("fill and read: %0d frames sent on port 0 after the buffer %s",
                           port_frames_out[0] - sent_at_full, full ? "filled" : "never filled"));
        break;
      end
    end
    start_spacing[0] = 0;
    hold_port = 0;
    watch_stalls = 0;
    $display("[%0d] fill and read: %0d frames on port 0 while full, lowest free per group %0d/%0d/%0d/%0d, pipe 0 stalled %0d clocks, unpredicted stalls %0d",
             cycle, port_frames_out[0] - sent_at_full, min_group_free[0], min_group_free[1],
             min_group_free[2], min_group_free[3], in_stall_clocks[0], unpredicted_stalls);
    check(unpredicted_stalls == 0,
          $sformatf("fill and read: %0d stalled lane-clocks while every group had more free cells than the pools hold",
                    unpredicted_stalls));
    drain("fill and read", 600_000);
  endtask

  // Test 6: error injection
  task automatic inject(mem_sel_e mem, bit double_bit);
    @(posedge clk);
    cfg_if.inject_valid  <= 1'b1;
    cfg_if.inject_mem    <= mem;
    cfg_if.inject_double <= double_bit;
    @(posedge clk);
    cfg_if.inject_valid  <= 1'b0;
    @(posedge clk);
  endtask

  function automatic bm_frame send_one(int pipe, int port, int length);
    bm_frame frame;
    frame = make_frame(pipe, port, length, ROUTE_SEND);
    gen_q[pipe].push_back(frame);
    return frame;
  endfunction

  function automatic longint pulses_in(longint counts[], int first, int count);
    longint sum;
    sum = 0;
    for (int b = first; b < first + count; b++) sum += counts[b];
    return sum;
  endfunction

  task automatic test_errors();
    bm_frame frame;
    ecc_counts_t counts_before;
    ecc_counts_t counts_after;
    longint corrected_before[ECC_CORRECTED_W];
    out_ready_pct = 100;
    traffic_enable = 1;

    // Single-bit data error: corrected on read lane 0 and counted
    corrected_before = corrected_pulses;
    counts_before = dut_ecc_counts();
    inject(MEM_DATA, 0);
    frame = send_one(0, 0, 256);
    drain("data single", 20_000);
    counts_after = dut_ecc_counts();
    check(corrected_pulses[0] == corrected_before[0] + 1,
          $sformatf("data single: read lane 0 corrected pulses went from %0d to %0d",
                    corrected_before[0], corrected_pulses[0]));
    check(counts_after.corrected == counts_before.corrected + 1,
          $sformatf("data single: %0d corrected pulses in all", counts_after.corrected - counts_before.corrected));
    check(counts_after.uncorrectable == counts_before.uncorrectable, "data single: uncorrectable pulse");
    check(counts_after.fatal == counts_before.fatal, "data single: fatal pulse");

    // Double-bit data error: the first beat carries error, one uncorrectable pulse on lane 1
    counts_before = dut_ecc_counts();
    inject(MEM_DATA, 1);
    frame = send_one(1, 1, 256);
    frame.expect_error[0] = 1;
    drain("data double", 20_000);
    counts_after = dut_ecc_counts();
    check(counts_after.uncorrectable == counts_before.uncorrectable + 1 && uncorrectable_pulses[1] > 0,
          $sformatf("data double: %0d uncorrectable pulses, %0d on lane 1",
                    counts_after.uncorrectable - counts_before.uncorrectable, uncorrectable_pulses[1]));
    check(counts_after.corrected == counts_before.corrected, "data double: corrected pulse");
    check(counts_after.fatal == counts_before.fatal, "data double: fatal pulse");

    // Single-bit link error: corrected in the head cell's group, the frame reads whole
    corrected_before = corrected_pulses;
    counts_before = dut_ecc_counts();
    inject(MEM_LINK, 0);
    frame = send_one(2, 2, 1024);
    drain("link single", 20_000);
    counts_after = dut_ecc_counts();
    check(corrected_pulses[4+group_of(frame)] == corrected_before[4+group_of(frame)] + 1 &&
          counts_after.corrected == counts_before.corrected + 1,
          $sformatf("link single: %0d corrected pulses, %0d on the links of group %0d",
                    counts_after.corrected - counts_before.corrected,
                    corrected_pulses[4+group_of(frame)] - corrected_before[4+group_of(frame)],
                    group_of(frame)));
    check(counts_after.fatal == counts_before.fatal, "link single: fatal pulse");

    // Single-bit free-list error: corrected when the entry is handed out again
    counts_before = dut_ecc_counts();
    inject(MEM_FREE, 0);
    churn_free_lists("free single", 0);
    counts_after = dut_ecc_counts();
    check(pulses_in(corrected_pulses, 8, 4) - pulses_in(corrected_before, 8, 4) == 1,
          $sformatf("free single: %0d corrected free-list pulses",
                    pulses_in(corrected_pulses, 8, 4) - pulses_in(corrected_before, 8, 4)));
    check(counts_after.fatal == counts_before.fatal, "free single: fatal pulse");

    // Double-bit link error: fatal, the rest of the frame carries error, cells behind it are lost
    counts_before = dut_ecc_counts();
    inject(MEM_LINK, 1);
    frame = send_one(3, 3, 1024);
    frame.link_broken = 1;
    wait_for_fatal("link double", 20_000);
    while (expect_q[3].size() > 0 && cycle - last_progress < 2000) @(posedge clk);
    check(expect_q[3].size() == 0, "link double: the frame did not leave port 3");

    // Only the head cell, whose link is bad, is freed
    wait_clocks(200);
    check(frame.free_left == int'(frame.wframe.cells) - 1,
          $sformatf("link double: %0d of the frame's %0d cells freed, expected the head cell only",
                    int'(frame.wframe.cells) - frame.free_left, frame.wframe.cells));
    counts_after = dut_ecc_counts();
    check(counts_after.fatal == counts_before.fatal + 1 && fatal_pulses[group_of(frame)] > 0,
          $sformatf("link double: %0d fatal pulses, expected one on the links of group %0d",
                    counts_after.fatal - counts_before.fatal, group_of(frame)));

    // Double-bit free-list error: fatal, after a reset
    restart();
    counts_before = dut_ecc_counts();
    inject(MEM_FREE, 1);
    churn_free_lists("free double", 1);
    counts_after = dut_ecc_counts();
    check(pulses_in(fatal_pulses, 4, 4) - counts_before.fatal >= 0 &&
          counts_after.fatal == counts_before.fatal + 1,
          $sformatf("free double: %0d fatal pulses", counts_after.fatal - counts_before.fatal));
    restart();

    // Clean traffic after the reset
    for (int i = 0; i < 200; i++) begin
      int w;
      w = i % NUM_PIPES;
      gen_q[w].push_back(make_frame(w, $urandom_range(NUM_PORTS - 1), random_length(), ROUTE_SEND));
    end
    drain("after errors", 200_000);
  endtask

  // Reset, forget everything outstanding and wait for initialization
  task automatic restart();
    traffic_enable = 0;
    apply_reset(8);
    wait_init();
    traffic_enable = 1;
  endtask

  // Allocate and release cells until an armed free-list entry has been handed out again
  task automatic churn_free_lists(string phase, bit until_fatal);
    longint start;
    longint corrected_start;
    longint fatal_start;
    ecc_counts_t counts;
    start = cycle;
    counts = dut_ecc_counts();
    corrected_start = pulses_in(corrected_pulses, 8, 4);
    fatal_start = counts.fatal;
    while (cycle - start < 200_000) begin
      if (until_fatal && dut_ecc_counts().fatal > fatal_start) break;
      if (!until_fatal && pulses_in(corrected_pulses, 8, 4) > corrected_start) break;
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (gen_q[w].size() < 2) begin
          bm_frame frame;
          frame = make_frame(w, w, MAX_FRAME_BYTES, ROUTE_RELEASE);
          gen_q[w].push_back(frame);
        end
      end
      @(posedge clk);
    end
    $display("[%0d] %s: entry handed out after %0d clocks, %0d cells allocated", cycle, phase,
             cycle - start, accounts.total_alloc);
    if (until_fatal) begin
      check_conservation = 0;
      traffic_enable = 0;
    end else begin
      drain(phase, 100_000);
    end
  endtask

  task automatic wait_for_fatal(string phase, int limit);
    longint start;
    longint fatal_start;
    start = cycle;
    fatal_start = dut_ecc_counts().fatal;
    while (dut_ecc_counts().fatal == fatal_start && cycle - start < limit) @(posedge clk);
    check(dut_ecc_counts().fatal > fatal_start,
          $sformatf("%s: no fatal pulse within %0d clocks", phase, cycle - start));
    $display("[%0d] %s: fatal pulse after %0d clocks", cycle, phase, cycle - start);

    // Cells behind the broken pointer stay lost until reset
    check_conservation = 0;
  endtask

  // Test 7: reset in mid-traffic, and a transfer on the first clock after reset
  task automatic test_reset();
    int frames;
    frames = num_frames > 0 ? num_frames : 400;
    in_gap_pct = 10;
    in_hold_mid_frame = 1;
    out_ready_pct = 80;
    release_pct = 20;
    discard_pct = 5;
    reclaim_pct = 5;
    verdict_min = STORE_LATENCY;
    verdict_max = 16;
    void'($value$plusargs("discard_pct=%d", discard_pct));
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < frames; i++) begin
        int w;
        w = $urandom_range(NUM_PIPES - 1);
        gen_q[w].push_back(make_frame(w, $urandom_range(NUM_PORTS - 1), random_length(), random_route()));
      end
      traffic_enable = 1;
      wait_clocks(1000 + $urandom_range(3000));
      $display("[%0d] reset %0d in mid-traffic: %0d frames stored, %0d sent, %0d cells held", cycle,
               round, frames_stored, frames_sent, accounts.cells_held());

      // Reset with a beat offered on the first clock after it
      start_reset(1 + $urandom_range(20));
      for (int w = 0; w < NUM_PIPES; w++)
        gen_q[w].push_back(make_frame(w, w, 64 * (w + 1) - 4 * round, ROUTE_SEND));
      beat_at_reset_end = 1;
      finish_reset();
      first_beat_after_reset();
      for (int i = 0; i < frames / 4; i++) begin
        int w;
        w = $urandom_range(NUM_PIPES - 1);
        gen_q[w].push_back(make_frame(w, $urandom_range(NUM_PORTS - 1), random_length(), random_route()));
      end
      drain($sformatf("after reset %0d", round), 400_000);
    end
  endtask

  // The offered beats wait for initialization and are then taken
  task automatic first_beat_after_reset();
    longint accepted[NUM_PIPES];
    bit offered_first;
    foreach (accepted[w]) accepted[w] = -1;
    offered_first = 1;
    while (1) begin
      bit waiting;
      @(posedge clk);
      if (cycle == reset_end_clk + 1) offered_first = (in_tvalid == {NUM_PIPES{1'b1}});
      waiting = 0;
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (accepted[w] < 0 && in_tvalid[w] && in_tready[w]) accepted[w] = cycle;
        if (accepted[w] < 0) waiting = 1;
      end
      if (!waiting || cycle - reset_end_clk > INIT_CLOCKS_MAX + 64) break;
    end
    @(posedge clk);
    check(offered_first, "no beat offered on the first clock after reset");
    for (int w = 0; w < NUM_PIPES; w++) begin
      check(accepted[w] >= 0, $sformatf("pipe %0d: beat offered at reset end never taken", w));
      check(init_seen && accepted[w] >= init_done_clk,
            $sformatf("pipe %0d: first beat after reset taken on clock %0d, initialization done on %0d", w,
                      accepted[w], init_done_clk));
    end
    // The unit leaves reset one clock after rst_n rises
    check(init_done_clk - reset_end_clk == INIT_CLOCKS + 1,
          $sformatf("initialization took %0d clocks", init_done_clk - reset_end_clk));
    $display("[%0d] after reset: initialization done after %0d clocks, first beats taken after %0d clocks",
             cycle, init_done_clk - reset_end_clk, accepted[0] - reset_end_clk);
  endtask

  // Test 8: one beat a clock per pipe for back-to-back frames of each size
  int line_sizes[] = '{60, 61, 64, 124, 128, 256, 1514, 9212};

  task automatic test_line_rate();
    out_ready_pct = 100;
    release_pct = 85;
    foreach (line_sizes[s]) begin
      int size;
      int frames;
      longint beats_before[NUM_PIPES];
      longint stalls_before[NUM_PIPES];
      longint start;
      longint finish;
      size = line_sizes[s];
      frames = (num_frames > 0 ? num_frames : 1200) / ((size + BEAT_BYTES - 1) / BEAT_BYTES);
      if (frames < 4) frames = 4;
      for (int w = 0; w < NUM_PIPES; w++) begin
        for (int i = 0; i < frames; i++)
          gen_q[w].push_back(make_frame(w, (w + i) % NUM_PORTS, size, random_route()));
        beats_before[w] = in_beats[w];
        stalls_before[w] = in_stall_clocks[w];
      end
      start = cycle;
      traffic_enable = 1;
      while (queued_frames() > 0 || current_busy()) @(posedge clk);
      finish = cycle;
      for (int w = 0; w < NUM_PIPES; w++) begin
        longint beats;
        longint stalls;
        beats = in_beats[w] - beats_before[w];
        stalls = in_tready_low_clocks(w, stalls_before[w]);
        $display("[%0d] line rate %0d bytes pipe %0d: %0d beats, %0d clocks ready low", cycle, size, w,
                 beats, stalls);
        check(stalls == 0, $sformatf("line rate %0d bytes: pipe %0d ready low on %0d clocks", size, w,
                                     stalls));
      end
      drain($sformatf("line rate %0d", size), 200_000);
    end
  endtask

  // Test 9: egress line rate at every size, with heads placed as back-to-back writes place them
  task automatic test_egress_rate();
    out_ready_pct = 100;
    foreach (line_sizes[s]) begin
      int size;
      int beats;
      int per_port;
      size = line_sizes[s];
      beats = (size + BEAT_BYTES - 1) / BEAT_BYTES;
      per_port = (num_frames > 0 ? num_frames : 3000) / (beats / BEATS_PER_CELL + 2);
      if (per_port > 240) per_port = 240;
      if (per_port < 8) per_port = 8;
      hold_commits = 1;
      for (int i = 0; i < per_port; i++)
        for (int w = 0; w < NUM_PIPES; w++)
          gen_q[w].push_back(make_frame(w, (w + i) % NUM_PORTS, size, ROUTE_SEND));
      traffic_enable = 1;
      fill_and_release($sformatf("egress rate %0d bytes", size), per_port * NUM_PIPES);
    end
  endtask

  function automatic bit current_busy();
    for (int w = 0; w < NUM_PIPES; w++) if (current[w] != null) return 1;
    return 0;
  endfunction

  function automatic longint in_tready_low_clocks(int w, longint counts_before);
    return in_stall_clocks[w] - counts_before;
  endfunction

  // Run the test by name

  // Adversarial placement: arrival phases that put one queue's short frames in one bank under a
  // fixed placement. Each pattern is stored with commits held, then each queue of port 0 is read
  // alone and timed against its wire time. The placement rule is checked from the records.
  function automatic int queue_id(int port, bit best_effort, int index);
    qid_t qid;
    qid.port = PORT_W'(port);
    qid.best_effort = best_effort;
    qid.index = 3'(index);
    return int'(qid);
  endfunction

  function automatic void clear_placement_counts();
    shorts_placed = 0;
    short_repeats = 0;
    foreach (queue_shorts[w, q]) begin
      queue_shorts[w][q] = 0;
      queue_repeats[w][q] = 0;
    end
    foreach (in_stall_clocks[w]) in_stall_clocks[w] = 0;
    foreach (in_beats[w]) in_beats[w] = 0;
  endfunction

  // Wait until every queued frame is stored and placed, with commits held
  task automatic store_all(string phase);
    longint start;
    longint first_clk;
    hold_commits = 1;
    traffic_enable = 1;
    start = cycle;
    first_clk = -1;
    while (queued_frames() > 0 || verdicts_pending() > 0 || place_pending() > 0) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        $display("TEST FAILED %s did not store its frames", phase);
        dump_state();
        $fatal(1, "store timeout");
      end
    end
    for (int w = 0; w < NUM_PIPES; w++)
      $display("[%0d] %s pipe %0d: %0d beats taken, ready low on %0d clocks with a beat waiting",
               cycle, phase, w, in_beats[w], in_stall_clocks[w]);
  endtask

  function automatic int place_pending();
    int sum;
    sum = 0;
    for (int w = 0; w < NUM_PIPES; w++) sum += place_q[w].size();
    return sum;
  endfunction

  // Read one queue of port 0 alone and compare its time with its wire time
  task automatic read_queue(string phase, int queue, int slack_clocks);
    clear_port_timing();
    commit_queue[0] = queue;
    hold_port = 4'b1110;
    hold_commits = 0;
    while ((queue >= 0 ? queued_in(0, queue) : admitted_q[0].size()) > 0 || expect_q[0].size() > 0 ||
           presented_commit[0] != null)
      @(posedge clk);
    repeat (8) @(posedge clk);
    check_line_rate($sformatf("%s, queue %0h", phase, queue), slack_clocks);
    hold_commits = 1;
    commit_queue[0] = -1;
  endtask

  function automatic int queued_in(int port, int queue);
    int count;
    count = 0;
    foreach (admitted_q[port][i]) if (int'(admitted_q[port][i].queue) == queue) count++;
    return count;
  endfunction

  // Check the placement rule from the records: no short frame of a queue in a bank of that
  // queue's last three from its lane, or at most one in 32 where the staging was forced
  function automatic void check_forced(string phase, bit idle_lanes);
    $display("[%0d] %s: %0d short frames, %0d started in a bank of their queue's last three",
             cycle, phase, shorts_placed, short_repeats);
    foreach (queue_shorts[w, q]) begin
      if (queue_shorts[w][q] == 0) continue;
      if (idle_lanes)
        check(queue_repeats[w][q] == 0,
              $sformatf("%s: lane %0d queue %0h has %0d of %0d short frames in a bank of its last three, on lanes that were never backed up",
                        phase, w, q, queue_repeats[w][q], queue_shorts[w][q]));
      else
        check(queue_repeats[w][q] * 32 <= queue_shorts[w][q] + 31,
              $sformatf("%s: lane %0d queue %0h has %0d of %0d short frames in a bank of its last three, above one in 32",
                        phase, w, q, queue_repeats[w][q], queue_shorts[w][q]));
    end
  endfunction

  // Check the lanes took one beat a clock while their frames came back to back
  function automatic void check_no_stall(string phase);
    for (int w = 0; w < NUM_PIPES; w++)
      check(in_stall_clocks[w] == 0, $sformatf("%s: pipe %0d ready low on %0d clocks", phase, w,
                                               in_stall_clocks[w]));
  endfunction

  // Drain whatever is left on every port
  task automatic read_rest(string phase);
    hold_port = '0;
    commit_queue[0] = -1;
    drain(phase, 400_000);
  endtask

  task automatic test_adversarial();
    int rounds;
    int detnet_q;
    rounds = num_frames > 0 ? num_frames : 150;
    aim_enable = 1;
    foreach (aim_offset[w]) aim_offset[w] = 0;
    out_ready_pct = 100;
    detnet_q = queue_id(0, 1'b0, 0);

    // Round robin at low load: every pipe's DetNet frame for port 0 at phase 0 of 16
    clear_placement_counts();
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame frame;
        frame = make_frame(w, 0, MIN_FRAME_BYTES, ROUTE_SEND);
        frame.queue = detnet_q;
        frame.aim_phase = 0;
        gen_q[w].push_back(frame);
      end
    end
    store_all("round robin, low load");
    check_no_stall("round robin, low load");
    check_forced("round robin, low load", 1);
    read_queue("round robin, low load", detnet_q, 64);
    read_rest("round robin, low load");

    // Round robin at saturation: 16 sources a pipe, one frame a clock, port 0 gets a DetNet
    // source and three best-effort sources at fixed phases
    clear_placement_counts();
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        for (int source = 0; source < 16; source++) begin
          bm_frame frame;
          frame = make_frame(w, source % NUM_PORTS, MIN_FRAME_BYTES, ROUTE_SEND);
          frame.queue = queue_id(source % NUM_PORTS, source >= NUM_PORTS, source / NUM_PORTS);
          frame.aim_phase = source;
          gen_q[w].push_back(frame);
        end
      end
    end
    store_all("round robin, saturation");
    check_no_stall("round robin, saturation");
    check_forced("round robin, saturation", 0);
    read_queue("round robin, saturation", detnet_q, 64);
    read_queue("round robin, saturation", queue_id(0, 1'b1, 1), 64);
    read_queue("round robin, saturation, classes 2 and 3 mixed", -1, 64);
    read_rest("round robin, saturation");

    // One 64-byte DetNet frame and one 960-byte best-effort frame in every 16 clocks at full pipe
    // rate, so each short frame's natural slot repeats its phase. The lane may idle up to three
    // slots for each short frame, so the pipe keeps at least 16 beats in 19 clocks.
    clear_placement_counts();
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame frame;
        frame = make_frame(w, 0, MIN_FRAME_BYTES, ROUTE_SEND);
        frame.queue = detnet_q;
        frame.aim_phase = (16 - 4 * w) % 16;
        gen_q[w].push_back(frame);
        frame = make_frame(w, 1 + w % 3, 15 * BEAT_BYTES, ROUTE_RELEASE);
        frame.aim_phase = -1;
        gen_q[w].push_back(frame);
      end
    end
    begin
      longint start;
      start = cycle;
      store_all("short and 15-beat frames at full rate");
      for (int w = 0; w < NUM_PIPES; w++) begin
        $display("[%0d] short and 15-beat frames at full rate pipe %0d: %0d beats in %0d clocks",
                 cycle, w, in_beats[w], cycle - start);
        check(in_beats[w] * 19 >= (in_beats[w] + in_stall_clocks[w]) * 16 - 19 * 64,
              $sformatf("pipe %0d took %0d beats with ready low on %0d clocks, below 16 in 19",
                        w, in_beats[w], in_stall_clocks[w]));
      end
    end
    check_forced("short and 15-beat frames at full rate", 1);
    read_queue("short and 15-beat frames at full rate", detnet_q, 64);
    read_rest("short and 15-beat frames at full rate");

    // One DetNet and three best-effort frames for port 0 per period, at the four positions of one
    // window
    clear_placement_counts();
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        for (int k = 0; k < 4; k++) begin
          bm_frame frame;
          frame = make_frame(w, 0, MIN_FRAME_BYTES, ROUTE_SEND);
          frame.queue = (k == 0) ? detnet_q : queue_id(0, 1'b1, k);
          frame.aim_phase = k;
          gen_q[w].push_back(frame);
        end
      end
    end
    store_all("DetNet and best effort by phase");
    check_forced("DetNet and best effort by phase", 1);
    read_queue("DetNet and best effort by phase", detnet_q, 64);
    read_rest("DetNet and best effort by phase");

    // Three-beat frames of one queue at one phase
    clear_placement_counts();
    for (int i = 0; i < rounds; i++) begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        bm_frame frame;
        frame = make_frame(w, 0, 133 - 4, ROUTE_SEND);
        frame.queue = detnet_q;
        frame.aim_phase = 1;
        gen_q[w].push_back(frame);
      end
    end
    store_all("133-byte frames at one phase");
    check_no_stall("133-byte frames at one phase");
    check_forced("133-byte frames at one phase", 1);
    read_queue("133-byte frames at one phase", detnet_q, 64);
    read_rest("133-byte frames at one phase");

    // Random phased sources: each pipe repeats a random period of frames of 60 to 250 bytes
    // for random queues, mostly of port 0
    clear_placement_counts();
    for (int w = 0; w < NUM_PIPES; w++) begin
      int period_len[8];
      int period_phase[8];
      int period_queue[8];
      int count;
      count = 2 + $urandom_range(6);
      for (int k = 0; k < count; k++) begin
        period_len[k] = $urandom_range(MIN_FRAME_BYTES, 250);
        period_phase[k] = $urandom_range(15);
        period_queue[k] = $urandom_range(3) == 0 ? queue_id($urandom_range(1, 3), 1'b1, 0)
                        : queue_id(0, 1'($urandom()), $urandom_range(1));
      end
      for (int i = 0; i < rounds; i++) begin
        for (int k = 0; k < count; k++) begin
          bm_frame frame;
          qid_t qid;
          qid = period_queue[k];
          frame = make_frame(w, int'(qid.port), period_len[k], ROUTE_SEND);
          frame.queue = qid;
          frame.aim_phase = period_phase[k];
          gen_q[w].push_back(frame);
        end
      end
    end
    store_all("random phased sources");
    check_forced("random phased sources", 0);
    for (int q = 0; q < 2; q++) begin
      read_queue("random phased sources", queue_id(0, 1'b0, q), 64);
      read_queue("random phased sources", queue_id(0, 1'b1, q), 64);
    end
    read_rest("random phased sources");
    aim_enable = 0;
  endtask

  task automatic run_test(string name);
    case (name)
      "random":     test_random();
      "one_group":  test_one_group();
      "free_lists": test_free_lists();
      "same_slot":  test_same_slot();
      "fill_read":  test_fill_read();
      "errors":     test_errors();
      "reset":      test_reset();
      "line_rate":  test_line_rate();
      "egress_rate": test_egress_rate();
      "adversarial": test_adversarial();
      default: begin
        $display("TEST FAILED unknown test %s", name);
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
