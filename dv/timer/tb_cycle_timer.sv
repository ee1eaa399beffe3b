// Cycle timer unit testbench

module tb_cycle_timer;
  import gt_pkg::*;

  // Node time is kept in units of 2^-16 ns
  localparam longint UNIT = 64'd65536;
  localparam longint ADVANCE = 64'd163840;
  localparam int START_CLOCKS = 72;
  localparam int RESET_FILL = 3;
  localparam int STEP_EFFECT = 79;
  localparam int STEP_BOUNDARY = 80;
  localparam int STEP_REPORT = 4;
  localparam int STEP_START = 3;
  localparam int STEP_TRACK = 5;
  localparam int BOUNDARY_LATENCY = 4;
  localparam int SKIP_GAP = 1;
  localparam int SKIP_WAIT_GAP = 7;
  localparam int REMAIN_DELAY_MAX = 14;
  localparam int HISTORY = 16;
  localparam longint REMAIN_MAX = 64'd65535;
  localparam int MAX_CLOCKS = 2_000_000;
  localparam int STALL_CLOCKS = 60_000;
  localparam int COMMIT_AHEAD = 13;
  localparam int ANNOUNCE_LEAD = 5;
  localparam int ANNOUNCE_QUIET = 20;

  typedef struct {
    string       kind;
    int          low;
    int          high;
    bit          chain;
    int          gap;
    int          id;
    int unsigned bcount;
    bit [7:0]    mask;
    bit          resync;
    int          n;
    bit          bank;
    longint      at;
  } expect_t;

  typedef struct {
    int     clock;
    longint delta_ns;
  } step_t;

  typedef struct {
    int     clock;
    longint size;
  } forward_t;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] ptp_ns;
  logic [FRAC_W-1:0] ptp_frac;
  logic ptp_step;
  logic swap_event;
  logic swap_break;
  logic resync_event;

  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_timer_if tmr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_port_stat_if stat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  gt_cycle_timer #(
      .PORT(0)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ptp_ns      (ptp_ns),
      .ptp_frac    (ptp_frac),
      .ptp_step    (ptp_step),
      .cfg         (cfg),
      .tmr         (tmr),
      .stat        (stat),
      .swap_event  (swap_event),
      .swap_break  (swap_break),
      .resync_event(resync_event)
  );

  // Stimulus state
  string       test_name;
  int          clock;
  int          checks;
  int          errors;
  int          last_progress;
  longint      now_u;
  longint      last_advance;
  longint      pending_step_u;
  bit          jitter;
  int          ready_stall_pct;

  // Model state, in the time base of the running schedule
  bit          m_running;
  bit          m_starting;
  int          m_start_clock;
  longint      m_start_time;
  bit          m_deriving;
  int          m_derive_end;
  longint      m_derive_time;
  longint      m_offset;
  longint      m_k;
  int          m_id;
  int unsigned m_b;
  int          m_n;
  longint      m_tc;
  longint      m_phase;
  bit          m_bank;
  longint      m_next;
  int          m_jumps;
  int          m_swaps;
  int          m_breaks;
  int          m_outcome_clock;
  expect_t     expected        [$];
  step_t       steps           [$];
  forward_t    forward_steps   [$];
  longint      step_total;
  longint      outcome_forward;
  longint      outcome_net;
  longint      time_history    [HISTORY];
  longint      total_history   [HISTORY];
  longint      next_history    [HISTORY];
  longint      absorbed_history[HISTORY];
  bit          zero_history    [HISTORY];

  // Observation state
  bit          seen_high;
  bit          seen_take;
  int          first_high;
  int          last_take;
  int          taken;
  int          resync_pulses;
  int          swap_pulses;
  int          break_pulses;
  int          enable_fall;
  int          m_last_change;
  int          reset_clock;
  int          remain_checks;
  int          remain_now_checks;
  bit [REMAIN_DELAY_MAX:0] remain_delays;
  bit          remain_delay_failed;
  int          remain_commit_checks;
  int          ahead_clock;
  bit          ahead_bank_seen;
  longint      ahead_len_seen;
  bit          ahead_prev;
  int          last_step_clock;
  int          announced;
  int          announce_due;
  int          unannounced;
  int          announce_required;
  int          announce_late;
  bit          due_seen;
  int unsigned sched_b;
  int          sched_id;
  int          dropped;
  int          swap_change_clock;
  int          disarm_at;

  // Action placed a given number of clocks from the next boundary to fall due
  bit          place_armed;
  string       place_action;
  int          place_offset;
  longint      place_step;
  int          place_at;
  int          place_u;
  longint      place_target;
  int unsigned place_b;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Report a mismatch
  function automatic void fail(string what);
    errors++;
    $error("clock %0d: %s", clock, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint floor_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  function automatic longint bank_tc(bit bank);
    return longint'(cfg.port_cfg[0][bank].tc_ns) * UNIT;
  endfunction

  function automatic longint bank_phase(bit bank);
    return longint'(cfg.port_cfg[0][bank].phase_ns) * UNIT;
  endfunction

  function automatic int bank_n(bit bank);
    return int'(cfg.port_cfg[0][bank].n);
  endfunction

  function automatic bit bank_valid(bit bank);
    return bank_n(bank) >= MIN_N && bank_n(bank) <= MAX_N &&
        cfg.port_cfg[0][bank].tc_ns >= MIN_TC_NS && cfg.port_cfg[0][bank].tc_ns <= MAX_TC_NS;
  endfunction

  // Queue one expected boundary
  function automatic void push(string kind, int low, int high, bit chain, int id, bit [7:0] mask,
                               bit resync);
    expect_t entry;
    m_b++;
    entry.kind = kind;
    entry.low = low;
    entry.high = high;
    entry.chain = chain;
    entry.gap = SKIP_GAP;
    entry.id = id;
    entry.bcount = m_b;
    entry.mask = mask;
    entry.resync = resync;
    entry.n = m_n;
    entry.bank = m_bank;
    entry.at = 0;
    expected.push_back(entry);
  endfunction

  // Clock on which a boundary at time at_u rises when it is found due on the clock an outcome
  // takes effect. The time left then follows the new time base, so the boundary rises 4 clocks
  // after the first clock at or past it in that base, and no earlier than the clock after.
  function automatic int rise_after_outcome(longint at_u);
    int first;
    first = clock;
    for (int at = clock - 1; at >= clock - BOUNDARY_LATENCY + 1; at--) begin
      if (time_history[at%HISTORY] >= at_u) first = at;
    end
    return (first + BOUNDARY_LATENCY > clock + 1) ? first + BOUNDARY_LATENCY : clock + 1;
  endfunction

  // The swap is decided on the clock before the boundary rises, from swap_arm as the timer
  // sees it then
  function automatic bit swap_armed_at_rise();
    if (disarm_at >= 0 && disarm_at <= clock + BOUNDARY_LATENCY - 1) return 1'b0;
    return cfg.swap_arm[0];
  endfunction

  // The next boundary was a swap point on one of the clocks its announcement is formed on
  function automatic bit swap_point_near();
    if (cfg.swap_bcount[0] != m_b + 1 || !bank_valid(!m_bank)) return 1'b0;
    return cfg.swap_arm[0] || (clock - swap_change_clock <= ANNOUNCE_LEAD);
  endfunction

  // Issue the boundaries of the running schedule that are due
  function automatic void model_due(longint time_u);
    bit [7:0] mask;
    int new_id;
    longint new_tc;
    longint new_phase;
    longint new_k;
    int new_n;
    bit continuous;
    bit quiet;
    int rise;
    longint at_u;
    while (m_running && time_u - m_offset >= m_next) begin
      quiet = !m_deriving && !m_starting && (expected.size() == 0) &&
          (clock - m_last_change > ANNOUNCE_QUIET) && (clock - last_step_clock > ANNOUNCE_QUIET) &&
          !swap_point_near();
      mask = 8'(1) << m_id;
      if (swap_armed_at_rise() && cfg.swap_bcount[0] == m_b + 1 && bank_valid(!m_bank)) begin
        // Swap at this boundary into the other bank's grid
        new_tc = bank_tc(!m_bank);
        new_phase = bank_phase(!m_bank);
        new_n = bank_n(!m_bank);
        new_k = floor_div(2 * m_next + new_tc - 2 * new_phase + 2 * new_tc - 1, 2 * new_tc) - 1;
        new_id = int'(floor_mod(new_k, new_n));
        continuous = new_id == (m_id + 1) % m_n;
        m_swaps++;
        m_last_change = clock;
        if (!continuous) m_breaks++;
        m_bank = !m_bank;
        m_n = new_n;
        m_tc = new_tc;
        m_phase = new_phase;
        m_k = new_k;
        m_id = new_id;
        m_next = new_phase + (new_k + 1) * new_tc;
        push("swap", clock + BOUNDARY_LATENCY, clock + BOUNDARY_LATENCY, 1'b0, m_id,
             continuous ? mask : 8'hff, !continuous);
        check_announce(continuous ? "swap" : "broken swap", quiet);
      end else begin
        at_u = m_next;
        rise = (clock == m_outcome_clock) ? rise_after_outcome(at_u) : clock + BOUNDARY_LATENCY;
        m_k++;
        m_id = (m_id + 1) % m_n;
        m_next += m_tc;
        push("normal", rise, rise, 1'b0, m_id, mask, 1'b0);
        expected[expected.size()-1].at = at_u;
        check_announce("normal", quiet);
      end
    end
  endfunction

  // Classify a finished step derivation
  function automatic void model_classify(bit held);
    longint k_new;
    int pending;
    bit [7:0] mask;
    m_last_change = clock;
    m_outcome_clock = clock;
    k_new = floor_div(m_derive_time - m_phase, m_tc);
    m_deriving = 1'b0;
    m_offset = 0;
    outcome_forward = forward_total(1'b0);
    outcome_net = forward_total(1'b1);
    forward_steps.delete();

    // Skipped boundaries not yet raised count in k
    pending = expected.size() - (held ? 1 : 0);
    if (k_new == m_k || k_new == m_k - 1) begin
      m_next = m_phase + (m_k + 1) * m_tc;

      // A boundary found due before the outcome and not yet raised follows the new time base
      foreach (expected[i]) begin
        if (expected[i].kind == "normal" && !expected[i].chain && expected[i].low > clock &&
            now_u >= expected[i].at) begin
          expected[i].low  = rise_after_outcome(expected[i].at);
          expected[i].high = expected[i].low;
        end
      end
    end else if (k_new > m_k && k_new <= m_k + m_n - 1) begin
      for (longint skip = m_k; skip < k_new; skip++) begin
        mask = 8'(1) << m_id;
        m_id = (m_id + 1) % m_n;
        push("skip", clock + STEP_BOUNDARY - STEP_EFFECT, clock + STEP_BOUNDARY - STEP_EFFECT,
             skip > m_k || pending > 0 || held, m_id, mask, 1'b0);
      end
      m_k = k_new;
      m_next = m_phase + (m_k + 1) * m_tc;
    end else begin
      // Drop the pending skips and jump
      repeat (pending) void'(expected.pop_back());
      m_b -= pending;
      m_k = k_new;
      m_id = int'(floor_mod(k_new, m_n));
      m_next = m_phase + (m_k + 1) * m_tc;
      m_jumps++;
      push("jump", clock + STEP_BOUNDARY - STEP_EFFECT, clock + STEP_BOUNDARY - STEP_EFFECT, held,
           m_id, 8'hff, 1'b1);
    end

    // The boundary after a held skip waited for this outcome
    if (held && expected.size() > 1) begin
      expected[1].chain = 1'b1;
      expected[1].gap   = SKIP_WAIT_GAP;
    end
  endfunction

  // A step restarts the start derivation until the clock after it ends
  function automatic bit start_open();
    if (!m_starting && !(m_running && expected.size() > 0 && expected[0].kind == "start"
                         && !tmr.running)) begin
      return 1'b0;
    end
    return clock + STEP_START > m_start_clock && clock + STEP_START < m_start_clock + START_CLOCKS;
  endfunction

  // The start boundary is expected but has not risen yet
  function automatic bit start_ahead();
    return expected.size() > 0 && expected[0].kind == "start" && expected[0].low > clock;
  endfunction

  function automatic void restart_start();
    if (!m_starting) begin
      void'(expected.pop_back());
      m_b--;
    end
    $display("progress: step at start clock %0d restarts the start derivation",
             clock - m_start_clock);
    m_running = 1'b0;
    m_starting = 1'b1;
    m_start_clock = clock + STEP_START;
    m_start_time = now_u;
  endfunction

  // Start the grid at enable
  function automatic void model_start();
    m_last_change = clock;
    m_starting = 1'b0;
    m_running = 1'b1;
    m_tc = bank_tc(m_bank);
    m_phase = bank_phase(m_bank);
    m_n = bank_n(m_bank);
    m_k = floor_div(m_start_time - m_phase, m_tc);
    m_id = int'(floor_mod(m_k, m_n));
    m_next = m_phase + (m_k + 1) * m_tc;
    m_offset = 0;
    push("start", m_start_clock + START_CLOCKS, m_start_clock + START_CLOCKS, 1'b0, m_id, 8'hff,
         1'b1);
  endfunction

  // Compare one taken boundary with the model
  function automatic void check_take(int rise);
    expect_t entry;
    if (expected.size() == 0) begin
      fail($sformatf(
           "unexpected boundary id=%0d b=%0d mask=%02h resync=%0b",
           tmr.cycle_id,
           tmr.bcount,
           tmr.flush_mask,
           tmr.resync
           ));

      // Follow the unit's count and ID so that later boundaries are still judged
      m_b  = tmr.bcount;
      m_id = int'(tmr.cycle_id);
      return;
    end
    entry = expected.pop_front();
    if (entry.chain) begin
      check(rise == last_take + entry.gap, $sformatf(
            "%s boundary b=%0d rose at %0d, expected %0d (previous taken at %0d)",
            entry.kind,
            entry.bcount,
            rise,
            last_take + entry.gap,
            last_take
            ));
    end else begin
      check(rise >= entry.low && rise <= entry.high, $sformatf(
            "%s boundary b=%0d rose at %0d, expected %0d..%0d",
            entry.kind,
            entry.bcount,
            rise,
            entry.low,
            entry.high
            ));
    end
    check(int'(tmr.cycle_id) == entry.id, $sformatf(
          "%s boundary b=%0d id %0d, expected %0d", entry.kind, entry.bcount, tmr.cycle_id, entry.id
          ));
    check(tmr.bcount == entry.bcount, $sformatf(
          "%s boundary bcount %0d, expected %0d", entry.kind, tmr.bcount, entry.bcount));
    check(tmr.flush_mask == entry.mask, $sformatf(
          "%s boundary b=%0d flush_mask %02h, expected %02h",
          entry.kind,
          entry.bcount,
          tmr.flush_mask,
          entry.mask
          ));
    check(tmr.resync == entry.resync, $sformatf(
          "%s boundary b=%0d resync %0b, expected %0b",
          entry.kind,
          entry.bcount,
          tmr.resync,
          entry.resync
          ));
    check(int'(tmr.n) == entry.n, $sformatf(
          "%s boundary b=%0d n %0d, expected %0d", entry.kind, entry.bcount, tmr.n, entry.n));
    check(tmr.bank == entry.bank, $sformatf(
          "%s boundary b=%0d bank %0b, expected %0b", entry.kind, entry.bcount, tmr.bank, entry.bank
          ));
    taken++;
    last_progress = clock;
    if (taken % 20 == 0) begin
      $display("progress: clock %0d, %0d boundaries checked, b=%0d", clock, taken, tmr.bcount);
    end
  endfunction

  // Record the model of this clock for the time-left checks
  function automatic void record_history();
    int slot;
    slot = clock % HISTORY;
    time_history[slot] = now_u;
    total_history[slot] = step_total;
    next_history[slot] = m_next;
    absorbed_history[slot] = step_total - m_offset;
    zero_history[slot] = !m_running || m_starting || expected.size() > 0;
  endfunction

  function automatic void clear_history();
    for (int slot = 0; slot < HISTORY; slot++) begin
      time_history[slot] = 0;
      total_history[slot] = 0;
      next_history[slot] = 0;
      absorbed_history[slot] = 0;
      zero_history[slot] = 1'b1;
    end
  endfunction

  // Time left to the boundary of the model at clock state_at, seen at node time of clock time_at
  function automatic longint past_left(int state_at, int time_at);
    int state_slot;
    int time_slot;
    state_slot = state_at % HISTORY;
    time_slot = time_at % HISTORY;
    return next_history[state_slot] - (time_history[time_slot] - total_history[time_slot]
        + absorbed_history[state_slot]);
  endfunction

  // Steps that remain_now_ns has taken in by this clock, each forward one or their sum
  function automatic longint forward_total(bit net);
    longint total;
    total = 0;
    foreach (forward_steps[i]) begin
      if (clock >= forward_steps[i].clock + STEP_TRACK && (net || forward_steps[i].size > 0)) begin
        total += forward_steps[i].size;
      end
    end
    return total < 0 ? 0 : total;
  endfunction

  function automatic longint whole_ns(longint left_u);
    longint value;
    value = left_u < 0 ? 0 : left_u / UNIT;
    return value > REMAIN_MAX ? REMAIN_MAX : value;
  endfunction

  // Whether a value is the model's time left, less a forward amount, within the allowed delay
  function automatic bit left_matches(longint value, longint forward,
                                      output bit [REMAIN_DELAY_MAX:0] delays);
    bit matched;
    matched = 1'b0;
    delays  = '0;
    for (int state_at = clock - REMAIN_DELAY_MAX; state_at <= clock; state_at++) begin
      if (state_at < reset_clock) continue;
      if (zero_history[state_at%HISTORY]) begin
        if (value == 0) matched = 1'b1;
        continue;
      end
      for (int time_at = clock - REMAIN_DELAY_MAX; time_at <= state_at; time_at++) begin
        if (time_at < reset_clock) continue;
        if (whole_ns(past_left(state_at, time_at) - forward) == value) begin
          matched = 1'b1;
          if (state_at == clock) delays[clock-time_at] = 1'b1;
        end
      end
    end
    return matched;
  endfunction

  // remain_now_ns against remain_ns of the same clock, less the forward steps
  function automatic bit now_matches(longint remain, longint remain_now, longint forward);
    if (forward == 0) return remain_now == remain;
    return remain_now == whole_ns((remain - forward / UNIT) * UNIT)
        || remain_now == whole_ns((remain - forward / UNIT - 1) * UNIT);
  endfunction

  // Compare remain_ns and remain_now_ns with the model
  function automatic void check_remain();
    bit must_be_zero;
    bit skipping;
    bit steady;
    bit [REMAIN_DELAY_MAX:0] delays;
    bit [REMAIN_DELAY_MAX:0] unused;
    longint forward;
    longint net;
    longint remain;
    longint remain_now;
    remain = longint'(tmr.remain_ns);
    remain_now = longint'(tmr.remain_now_ns);
    forward = forward_total(1'b0);
    net = forward_total(1'b1);

    // Zero while no boundary can be used
    skipping = 1'b0;
    foreach (expected[i]) begin
      if (expected[i].kind == "skip" && clock > m_outcome_clock) skipping = 1'b1;
    end
    must_be_zero = !tmr.running || !cfg.global_cfg.port_enable[0] || tmr.boundary || skipping;
    remain_checks++;
    if (must_be_zero) begin
      check(remain == 0, $sformatf(
            "remain_ns %0d while no boundary can be used (running %0b, enable %0b, boundary %0b, skipping %0b)",
            remain, tmr.running, cfg.global_cfg.port_enable[0], tmr.boundary, skipping));
    end else begin
      check(left_matches(remain, 0, delays), $sformatf(
            "remain_ns %0d, model %0d now and %0d %0d clocks ago", remain,
            whole_ns(past_left(clock, clock)), whole_ns(past_left(clock, clock - REMAIN_DELAY_MAX)),
            REMAIN_DELAY_MAX));

      // Away from changes the delay must stay the same
      steady = m_running && !m_starting && expected.size() == 0 && !m_deriving
          && clock - m_last_change > REMAIN_DELAY_MAX + 2 && clock - last_take > REMAIN_DELAY_MAX + 2;
      if (steady && !remain_delay_failed) begin
        remain_delays &= delays;
        if (remain_delays == 0) begin
          remain_delay_failed = 1'b1;
          fail($sformatf("remain_ns %0d follows the node time with a changing delay", remain));
        end
      end
    end

    // remain_now_ns is remain_ns less the forward steps taken in, on the outcome clock either
    remain_now_checks++;
    if (clock == m_outcome_clock) begin
      check(now_matches(remain, remain_now, 0) || now_matches(remain, remain_now, outcome_forward)
              || now_matches(remain, remain_now, outcome_net), $sformatf(
            "remain_now_ns %0d, remain_ns %0d on the outcome clock, forward steps %0d ns",
            remain_now, remain, outcome_forward / UNIT));
    end else begin
      check(now_matches(remain, remain_now, forward) || now_matches(remain, remain_now, net),
            $sformatf("remain_now_ns %0d, remain_ns %0d, forward steps of %0d ns (net %0d ns)",
                      remain_now, remain, forward / UNIT, net / UNIT));
    end
    if (forward != 0 && !must_be_zero) begin
      check(left_matches(remain_now, forward, unused) || left_matches(remain_now, net, unused),
            $sformatf("remain_now_ns %0d, model %0d now less forward steps of %0d ns", remain_now,
                      whole_ns(past_left(clock, clock) - forward), forward / UNIT));
    end
  endfunction

  // Advance of the node time on a clock, without a step taken in on it
  function automatic longint advance_at(int at);
    int slot;
    int previous;
    slot = at % HISTORY;
    previous = (at - 1) % HISTORY;
    return (time_history[slot] - total_history[slot]) - (time_history[previous] - total_history[previous]);
  endfunction

  // remain_commit_ns is the exact time left behind remain_now_ns less 13
  // advances of the node time, rounded down, 0 with remain_now_ns
  function automatic void check_remain_commit();
    longint remain_now;
    longint remain_commit;
    longint lead_u;
    longint low;
    longint high;
    if (clock - 5 < reset_clock) return;
    remain_now = longint'(tmr.remain_now_ns);
    remain_commit = longint'(tmr.remain_commit_ns);
    lead_u = COMMIT_AHEAD * advance_at(clock - 4);
    low = whole_ns(remain_now * UNIT - lead_u);
    high = whole_ns(remain_now * UNIT + UNIT - 1 - lead_u);
    remain_commit_checks++;
    if (remain_now == 0) begin
      check(remain_commit == 0, $sformatf("remain_commit_ns %0d while remain_now_ns is 0", remain_commit));
    end else if (remain_now == REMAIN_MAX) begin
      check(remain_commit >= low, $sformatf(
            "remain_commit_ns %0d, at least %0d with remain_now_ns at its top", remain_commit, low));
    end else begin
      check(remain_commit >= low && remain_commit <= high, $sformatf(
            "remain_commit_ns %0d, expected %0d to %0d from remain_now_ns %0d and an advance of %0d units",
            remain_commit, low, high, remain_now, advance_at(clock - 4)));
    end
  endfunction

  // Note an announcement. It is one clock long and names the bank and the
  // length of the cycle that the next boundary starts.
  function automatic void note_ahead();
    check(!ahead_prev, "ahead high on two clocks in a row");
    check(tmr.running, "ahead while the timer is not running");
    if (ahead_clock >= 0) fail($sformatf("ahead at clock %0d and again at %0d before a boundary fell due",
                                         ahead_clock, clock));
    ahead_clock = clock;
    ahead_bank_seen = tmr.ahead_bank;
    ahead_len_seen = longint'(tmr.ahead_len_ns);
    announced++;
  endfunction

  // A boundary falls due on this clock. An announced one was announced 5
  // clocks before, or 4 when the prediction from the last advance rounds late.
  // A normal boundary away from steps, starts and untaken boundaries must be
  // announced, and no other is, a swap point included.
  function automatic void check_announce(string kind, bit quiet);
    longint tc_ns;
    if (kind == "normal" && quiet) announce_required++;
    if (ahead_clock < 0) begin
      if (kind == "normal" && quiet) begin
        unannounced++;
        fail($sformatf("normal boundary b=%0d fell due at clock %0d without an announcement", m_b, clock));
      end
      return;
    end
    announce_due++;
    check(kind == "normal", $sformatf("%s boundary b=%0d announced at clock %0d", kind, m_b, ahead_clock));
    if (clock - ahead_clock == ANNOUNCE_LEAD - 1) announce_late++;
    check(clock - ahead_clock == ANNOUNCE_LEAD || clock - ahead_clock == ANNOUNCE_LEAD - 1, $sformatf(
          "%s boundary b=%0d fell due at clock %0d, announced at %0d", kind, m_b, clock, ahead_clock));
    check(ahead_bank_seen == m_bank, $sformatf("%s boundary b=%0d announced with bank %0b, expected %0b",
                                               kind, m_b, ahead_bank_seen, m_bank));
    tc_ns = longint'(cfg.port_cfg[0][m_bank].tc_ns);
    check(ahead_len_seen == tc_ns, $sformatf("boundary b=%0d announced with a length of %0d ns, Tc %0d",
                                             m_b, ahead_len_seen, tc_ns));
    ahead_clock = -1;
  endfunction

  // Observe the outputs and advance the model, once a clock
  always @(posedge clk) begin
    bit rise;
    bit take;
    step_t step;
    clock <= clock + 1;
    if (!rst_n) begin
      seen_high <= 1'b0;
      seen_take <= 1'b0;
      reset_clock <= clock + 1;
      clear_history();
      ahead_clock = -1;
      ahead_prev = 1'b0;
      sched_b = 0;
      sched_id = 0;
    end else begin
      // Note a boundary that has fallen due and is not yet taken, for the announcement
      due_seen = expected.size() > 0;

      // No boundary is issued while port_enable is low
      if (!cfg.global_cfg.port_enable[0]) begin
        check(!tmr.boundary, $sformatf("boundary b=%0d issued with port_enable low", tmr.bcount));
      end

      // Away from a boundary the count and ID are those the scheduler took last
      if (!tmr.boundary) begin
        check(tmr.bcount == sched_b && int'(tmr.cycle_id) == sched_id, $sformatf(
              "bcount %0d and cycle_id %0d, the scheduler took b=%0d and ID %0d", tmr.bcount,
              tmr.cycle_id, sched_b, sched_id));
      end

      // Boundaries
      rise = tmr.boundary && (!seen_high || seen_take);
      take = tmr.boundary && tmr.boundary_ready;
      if (rise) first_high = clock;
      if (take) begin
        check_take(first_high);
        last_take = clock;
        sched_b   = tmr.bcount;
        sched_id  = int'(tmr.cycle_id);
      end
      seen_high <= tmr.boundary;
      seen_take <= take;
      if (!tmr.boundary && expected.size() > 0) begin
        if (!expected[0].chain && expected[0].high < clock
            || expected[0].chain && last_take + expected[0].gap < clock) begin
          fail($sformatf(
               "%s boundary b=%0d missing, due by %0d",
               expected[0].kind,
               expected[0].bcount,
               expected[0].chain ? last_take + expected[0].gap : expected[0].high
               ));
          void'(expected.pop_front());
        end
      end

      if (tmr.running) begin
        check(tmr.cycle_id < tmr.n, $sformatf("cycle_id %0d not below n %0d", tmr.cycle_id, tmr.n));
      end

      // Step reports
      if (tmr.step) begin
        if (steps.size() == 0) begin
          fail("step reported without a PTP step");
        end else begin
          step = steps.pop_front();
          check(clock == step.clock + STEP_REPORT, $sformatf(
                "step of PTP clock %0d reported at %0d", step.clock, clock));
          check(tmr.step_delta_ns == step.delta_ns, $sformatf(
                "step_delta_ns %0d, expected %0d", tmr.step_delta_ns, step.delta_ns));
        end
      end
      if (steps.size() > 0 && steps[0].clock + STEP_REPORT < clock) begin
        fail($sformatf("step of clock %0d not reported", steps[0].clock));
        void'(steps.pop_front());
      end

      // Events
      check(resync_event == stat.resync, "resync_event and stat.resync differ");
      if (stat.resync) resync_pulses++;
      if (swap_event) swap_pulses++;
      if (swap_break) break_pulses++;
      if (enable_fall >= 0 && clock > enable_fall) begin
        check(!tmr.running, "running still high after port_enable fell");
      end

      // Model
      if (ptp_step) begin
        last_step_clock = clock;
        steps.push_back('{clock, floor_div(pending_step_u, UNIT)});
        $display("progress: PTP step of %0d ns at clock %0d, b=%0d", floor_div(pending_step_u, UNIT),
                 clock, m_b);
        step_total += pending_step_u;
        if (start_open()) begin
          restart_start();
        end else if (m_running && !m_starting) begin
          if (!m_deriving) m_offset = 0;
          m_offset += pending_step_u;
          m_deriving = 1'b1;
          m_derive_end = clock + STEP_EFFECT;
          m_derive_time = now_u;
          forward_steps.push_back('{clock, pending_step_u});
        end
      end
      if (m_starting && clock == m_start_clock + 1) model_start();
      if (m_deriving && clock == m_derive_end) model_classify(tmr.boundary && !take);
      model_due(now_u);
      due_seen = due_seen || (expected.size() > 0);

      // Time left, against the model of this clock and the clocks before
      record_history();
      check_remain();
      check_remain_commit();

      // Boundary announcements. One that no boundary follows is an error,
      // unless a step came in the clocks around it. A boundary that has
      // fallen due is never announced, so it takes the late release.
      if (tmr.ahead) begin
        check(cfg.global_cfg.port_enable[0], "ahead with port_enable low");
        check(!due_seen, $sformatf(
              "ahead for boundary b=%0d, which fell due at or before this clock",
              expected.size() > 0 ? expected[0].bcount : sched_b));
        note_ahead();
      end
      ahead_prev = tmr.ahead;
      if (ahead_clock >= 0 && clock > ahead_clock + ANNOUNCE_LEAD) begin
        if (last_step_clock < ahead_clock - 2 * ANNOUNCE_LEAD)
          fail($sformatf("ahead at clock %0d, but no boundary fell due by clock %0d", ahead_clock, clock));
        ahead_clock = -1;
      end

      // Stop the model when port_enable falls, abandoning any derivation
      // and dropping every boundary not yet taken
      if (!cfg.global_cfg.port_enable[0] && (m_running || m_starting)) begin
        check(tmr.running == (m_running && !start_ahead()), $sformatf(
              "running %0b on the clock port_enable is first seen low", tmr.running));
        if (expected.size() > 0) begin
          $display("progress: port_enable low at clock %0d drops %s boundary b=%0d untaken", clock,
                   expected[0].kind, expected[0].bcount);
          m_b -= expected.size();
          dropped += expected.size();
          expected.delete();
        end
        enable_fall = clock;
        m_running = 1'b0;
        m_starting = 1'b0;
        m_deriving = 1'b0;
        m_offset = 0;
        forward_steps.delete();
      end
    end
  end

  // Drive time, stepped when asked
  always @(negedge clk) begin
    longint advance;
    advance = ADVANCE;
    if (jitter) advance = ADVANCE - 64'd300 + longint'($urandom_range(600));
    ptp_step <= 1'b0;
    if (pending_step_u != 0 && !ptp_step) begin
      now_u = now_u + last_advance + pending_step_u;
      ptp_step <= 1'b1;
    end else begin
      if (ptp_step) pending_step_u = 0;
      now_u = now_u + advance;
      last_advance = advance;
    end
    ptp_ns <= TIME_W'(now_u >>> 16);
    ptp_frac <= FRAC_W'(now_u);
    tmr.boundary_ready <= ($urandom_range(99) >= ready_stall_pct);
    place_next();
  end

  // Find the clock of the placed action from the next boundary, exactly once the boundary
  // falls due and predicted from the time left before. The time of this negedge is that of
  // the next posedge, whose number is clock, so an input set here is seen on that clock. The
  // boundary is followed in the time base before a placed step, which is applied on the
  // negedge after the action.
  function automatic void place_next();
    longint left;
    if (!place_armed) return;
    if (place_at < 0) begin
      if (!m_running || m_starting || m_deriving || expected.size() > 0) return;
      place_target = m_next + m_offset;
      place_b = m_b + 1;
    end
    left = place_target - now_u;
    if (place_action == "step" && place_at >= 0 && clock > place_at) left += place_step;
    if (left <= 0 && place_u < 0) place_u = clock;
    if (place_at < 0) begin
      if (left <= 0 && place_offset >= 0) begin
        place_at = clock + place_offset;
      end else if (left > 0 && place_offset < 0 &&
                   (left + ADVANCE - 1) / ADVANCE <= -place_offset) begin
        place_at = clock;
      end
      if (place_at >= 0 && place_action == "disarm") disarm_at = place_at;
    end

    // Take the action, and stop watching once the boundary has fallen due
    if (clock == place_at) begin
      case (place_action)
        "stop": cfg.global_cfg.port_enable[0] = 1'b0;
        "disarm": begin
          cfg.swap_arm[0] = 1'b0;
          swap_change_clock = clock;
        end
        "step": pending_step_u = place_step;
        default: fail($sformatf("unknown placed action %s", place_action));
      endcase
    end
    if (place_at >= 0 && clock >= place_at && place_u >= 0) place_armed = 1'b0;
  endfunction

  // Stop a run that hangs or runs away
  always @(posedge clk) begin
    if (clock > MAX_CLOCKS || (clock - last_progress > STALL_CLOCKS && last_progress >= 0)) begin
      $display("TEST FAILED watchdog at clock %0d, last boundary at %0d", clock, last_progress);
      $fatal(1, "watchdog");
    end
  end

  // Position of the model's time within its current cycle, in units
  function automatic longint into_cycle();
    return now_u - m_offset - (m_next - m_tc);
  endfunction

  // Wait for a point in the current cycle, as a fraction of Tc in percent
  task automatic wait_in_cycle(int percent);
    @(negedge clk);
    while (!(into_cycle() >= m_tc * percent / 100 && into_cycle() < m_tc * (percent + 5) / 100
             && expected.size() == 0 && !m_deriving)) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_boundaries(int count);
    int target;
    target = taken + count;
    while (taken < target) @(negedge clk);
  endtask

  task automatic wait_quiet();
    while (expected.size() > 0 || m_deriving || m_starting) @(negedge clk);
  endtask

  // Program one bank
  task automatic set_bank(bit bank, int n, int tc_ns, longint phase_ns);
    cfg.port_cfg[0][bank].n = N_W'(n);
    cfg.port_cfg[0][bank].tc_ns = TC_W'(tc_ns);
    cfg.port_cfg[0][bank].phase_ns = TIME_W'(phase_ns);
  endtask

  // Enable the port at a time well away from any grid boundary
  task automatic enable_port_only();
    longint tc_u;
    longint offset;
    tc_u = bank_tc(m_bank);
    do begin
      @(negedge clk);
      offset = floor_mod(now_u - bank_phase(m_bank), tc_u);
    end while (offset < tc_u / 10 || offset > tc_u / 2 || clock < reset_clock + RESET_FILL);
    cfg.global_cfg.port_enable[0] = 1'b1;
    enable_fall = -1;
    @(posedge clk);
    m_starting = 1'b1;
    m_start_clock = clock;
    m_start_time = now_u;
  endtask

  // Enable the port and wait for the start boundary
  task automatic enable_port();
    enable_port_only();
    wait_quiet();
    check(tmr.running, "running low after the start boundary");
  endtask

  task automatic disable_port();
    wait_in_cycle(40);
    cfg.global_cfg.port_enable[0] = 1'b0;
    repeat (4) @(negedge clk);
    check(!tmr.running, "running high with the port disabled");
  endtask

  // Step the node time by a signed amount in units
  task automatic step_time(longint delta_u);
    pending_step_u = delta_u;
    @(negedge clk);
    while (pending_step_u != 0) @(negedge clk);
  endtask

  function automatic longint random_time();
    return (longint'($urandom_range(1_000_000)) + 64'd1_000) * 64'd1_000_000 * UNIT +
        longint'($urandom());
  endfunction

  // Tests
  task automatic test_enable();
    for (int round = 0; round < 4; round++) begin
      set_bank(m_bank, 3 + $urandom_range(5), 2000 + $urandom_range(8000), longint'($urandom_range(
               1_000_000)));
      $display("progress: enable round %0d, N %0d, Tc %0d ns", round, bank_n(m_bank), bank_tc(
               m_bank) / UNIT);
      enable_port();
      wait_boundaries(4 + $urandom_range(4));
      disable_port();
      repeat ($urandom_range(3000)) @(negedge clk);
    end
  endtask

  task automatic test_extremes();
    int tcs[2] = '{2000, 20000};
    int ns [2] = '{3, 8};
    foreach (tcs[i]) begin
      foreach (ns[j]) begin
        $display("progress: Tc %0d ns, N %0d", tcs[i], ns[j]);
        set_bank(m_bank, ns[j], tcs[i], longint'($urandom_range(50_000)));
        enable_port();
        wait_boundaries(ns[j] + 2);
        disable_port();
      end
    end
  endtask

  task automatic test_step_half();
    int percents[4] = '{30, 30, 70, 70};
    int signs[4] = '{1, -1, 1, -1};
    set_bank(m_bank, 4, 10000, longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int round = 0; round < 8; round++) begin
      $display("progress: half-cycle step %0d at %0d%%", signs[round%4], percents[round%4]);
      wait_in_cycle(percents[round%4]);
      step_time(signs[round%4] * m_tc / 2);
      wait_quiet();
      wait_boundaries(2);
    end
  endtask

  task automatic test_step_multi();
    set_bank(m_bank, 8, 2000 + $urandom_range(3000), longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int cycles = 2; cycles <= 7; cycles++) begin
      $display("progress: step of %0d cycles", cycles);
      wait_in_cycle(20);
      step_time(cycles * m_tc + m_tc / 3);
      wait_quiet();
      wait_boundaries(2);
    end
  endtask

  task automatic test_step_resync();
    longint sizes[5];
    set_bank(m_bank, 3 + $urandom_range(5), 2000 + $urandom_range(8000), longint'($urandom_range(
             1_000_000)));
    enable_port();
    wait_boundaries(2);
    sizes = '{
        m_n * m_tc + m_tc / 4,
        -3 * m_tc,
        100 * m_tc + m_tc / 5,
        -m_n * m_tc - m_tc / 5,
        (m_n + 5) * m_tc
    };
    foreach (sizes[i]) begin
      $display("progress: step of %0d ns", sizes[i] / UNIT);
      wait_in_cycle(40);
      step_time(sizes[i]);
      wait_quiet();
      wait_boundaries(2);
    end
  endtask

  task automatic test_step_restart();
    set_bank(m_bank, 5, 4000 + $urandom_range(4000), longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int round = 0; round < 6; round++) begin
      $display("progress: two steps within one derivation, round %0d", round);
      wait_in_cycle(20);
      step_time((round % 2 ? -1 : 1) * m_tc / 5);
      repeat (10 + $urandom_range(50)) @(negedge clk);
      step_time(round < 2 ? m_tc / 5 : round < 4 ? 2 * m_tc + m_tc / 4 : 20 * m_tc);
      wait_quiet();
      wait_boundaries(2);
    end
  endtask

  // Arm a swap into the inactive bank at the boundary count given
  task automatic swap_at(int unsigned target);
    cfg.swap_bcount[0] = target;
    cfg.swap_arm[0] = 1'b1;
    while (m_b < target) @(negedge clk);
    wait_quiet();
    cfg.swap_arm[0] = 1'b0;
  endtask

  task automatic test_swap_tc_phase();
    bit next;
    set_bank(m_bank, 8, 10000, longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int round = 0; round < 6; round++) begin
      next = !m_bank;
      set_bank(next, round < 3 ? m_n : 3 + $urandom_range(5), 2000 + $urandom_range(18000),
               longint'($urandom_range(1_000_000)));
      $display("progress: swap %0d to Tc %0d ns, phase %0d ns, N %0d", round,
               cfg.port_cfg[0][next].tc_ns, cfg.port_cfg[0][next].phase_ns,
               cfg.port_cfg[0][next].n);
      swap_at(m_b + 2 + $urandom_range(2));
      wait_boundaries(3);
    end
    check(swap_pulses == m_swaps, $sformatf("%0d swap events, expected %0d", swap_pulses, m_swaps));
    check(break_pulses == m_breaks, $sformatf(
          "%0d swap breaks, expected %0d", break_pulses, m_breaks));
  endtask

  // Swap N at a boundary where both ID sequences restart at 0
  task automatic swap_n(int old_n, int new_n);
    longint period;
    longint k_target;
    bit next;
    set_bank(m_bank, old_n, 2000 + $urandom_range(2000), longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    next = !m_bank;
    set_bank(next, new_n, int'(m_tc / UNIT), m_phase / UNIT);
    period   = old_n * new_n;
    k_target = m_k + 2;
    while (floor_mod(k_target, period) != 0) k_target++;
    $display("progress: swap N %0d to %0d at grid cycle %0d", old_n, new_n, k_target);
    swap_at(m_b + int'(k_target - m_k));
    check(m_id == 0, "model: the swap cycle does not restart at 0");
    wait_boundaries(2 * new_n + 1);
    check(swap_pulses == 1 && break_pulses == 0, $sformatf(
          "swap events %0d, breaks %0d, expected 1 and 0", swap_pulses, break_pulses));
  endtask

  // Swaps to a bank out of range, and a swap disarmed before its boundary, are not made
  task automatic test_swap_refused();
    int unsigned target;
    set_bank(m_bank, 5, 3000 + $urandom_range(3000), longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int round = 0; round < 4; round++) begin
      $display("progress: refused swap %0d", round);
      if (round % 2 == 0) set_bank(!m_bank, 2, 4000, 0);
      else set_bank(!m_bank, 6, 1999, 0);
      swap_at(m_b + 2);
      check(cfg.port_cfg[0][m_bank].n == 5, "model: bank flipped on a refused swap");
      wait_boundaries(1);
    end

    // Arm, then disarm in mid-cycle of the cycle before the target
    set_bank(!m_bank, 4, 5000, 1000);
    target = m_b + 3;
    cfg.swap_bcount[0] = target;
    cfg.swap_arm[0] = 1'b1;
    while (m_b < target - 1) @(negedge clk);
    wait_in_cycle(50);
    cfg.swap_arm[0] = 1'b0;
    $display("progress: swap disarmed before boundary %0d", target);
    wait_boundaries(3);

    // A valid swap still works afterwards
    swap_at(m_b + 2);
    wait_boundaries(2);
    check(swap_pulses == 1 && m_swaps == 1, $sformatf(
          "swap events %0d, model swaps %0d, expected 1", swap_pulses, m_swaps));
  endtask

  // Disable the port while a step derivation runs, then enable it again
  task automatic test_disable_step();
    set_bank(m_bank, 4, 4000 + $urandom_range(4000), longint'($urandom_range(1_000_000)));
    for (int round = 0; round < 3; round++) begin
      $display("progress: disable during a derivation, round %0d", round);
      enable_port();
      wait_boundaries(2);
      wait_in_cycle(30);
      step_time(round == 1 ? 3 * m_tc : m_tc / 4);
      repeat (10 + $urandom_range(50)) @(negedge clk);
      cfg.global_cfg.port_enable[0] = 1'b0;
      repeat (200) @(negedge clk);
      check(!tmr.running, "running high after a disable during a derivation");
    end
    enable_port();
    wait_boundaries(3);
  endtask

  // Steps while the port starts, up to the clock after the start derivation ends
  task automatic test_step_start();
    int offsets[12];
    longint tc_u;
    longint offset;
    set_bank(m_bank, 5, 3000 + $urandom_range(3000), longint'($urandom_range(1_000_000)));
    offsets = '{-2, 1, 20, 50, 63, 64, 65, 66, 67, 68, 69, 70};
    foreach (offsets[round]) begin
      $display("progress: step %0d clocks after enable, round %0d", offsets[round], round);
      tc_u = bank_tc(m_bank);
      do begin
        @(negedge clk);
        offset = floor_mod(now_u - bank_phase(m_bank), tc_u);
      end while (offset < tc_u / 10 || offset > tc_u / 4);
      cfg.global_cfg.port_enable[0] = 1'b1;
      enable_fall = -1;
      @(posedge clk);
      m_starting = 1'b1;
      m_start_clock = clock;
      m_start_time = now_u;

      // Step by whole cycles and a third, forward or back, onto mid-cycle
      while (clock < m_start_clock + offsets[round] - 1) @(negedge clk);
      pending_step_u = longint'($urandom_range(6)) * tc_u - 2 * tc_u + tc_u / 3;
      @(negedge clk);
      while (pending_step_u != 0) @(negedge clk);
      wait_quiet();
      check(tmr.running, "running low after the start boundary");
      wait_boundaries(2);
      disable_port();
      repeat (10) @(negedge clk);
    end
  endtask

  // A step while skipped boundaries wait for the scheduler
  task automatic test_step_skips();
    longint second[6];
    set_bank(m_bank, 8, 4000 + $urandom_range(2000), longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);

    // More skips behind, a jump, just past N - 1, a kept cycle, exactly N - 1 beyond
    second = '{2 * m_tc, 9 * m_tc, 8 * m_tc, -m_tc / 3, 4 * m_tc, 7 * m_tc};
    foreach (second[round]) begin
      $display("progress: step of %0d ns during skipped boundaries, round %0d",
               second[round] / UNIT, round);
      wait_in_cycle(20);
      ready_stall_pct = 100;
      step_time(3 * m_tc + m_tc / 5);
      repeat (STEP_BOUNDARY + 4) @(negedge clk);
      check(tmr.boundary && expected.size() == 3, $sformatf(
            "model: %0d boundaries expected, first skip held %0b", expected.size(), tmr.boundary));
      step_time(second[round]);
      repeat (STEP_BOUNDARY + 20) @(negedge clk);
      ready_stall_pct = 20;
      wait_quiet();
      wait_boundaries(2);
    end
  endtask

  // Place an action some clocks from the next boundary to fall due, and wait until it is taken
  task automatic place(string action, int offset, longint step_u);
    place_action = action;
    place_offset = offset;
    place_step = step_u;
    place_at = -1;
    place_u = -1;
    disarm_at = -1;
    place_armed = 1'b1;
    while (place_armed) @(negedge clk);
  endtask

  // Clear port_enable on each clock around the take of a normal boundary, which the bench
  // takes on the clock it rises, and around the start boundary
  task automatic test_stop_boundary();
    int start_rise;
    set_bank(m_bank, 3 + $urandom_range(5), 2000, longint'($urandom_range(1_000_000)));
    ready_stall_pct = 0;
    for (int offset = 0; offset <= 8; offset++) begin
      enable_port();
      wait_boundaries(1 + $urandom_range(1));
      wait_in_cycle(10);
      place("stop", offset, 0);
      $display("progress: port_enable low on u+%0d of boundary b=%0d (u = clock %0d)",
               place_at - place_u, place_b, place_u);
      repeat (20) @(negedge clk);
      check(!tmr.running && !tmr.boundary, "timer active after port_enable fell");
    end
    for (int offset = -2; offset <= 8; offset++) begin
      enable_port_only();
      start_rise = m_start_clock + START_CLOCKS;
      while (clock < start_rise + offset) @(negedge clk);
      cfg.global_cfg.port_enable[0] = 1'b0;
      $display("progress: port_enable low on s%0s%0d of the start boundary (s = clock %0d)",
               offset < 0 ? "" : "+", offset, start_rise);
      repeat (20) @(negedge clk);
      check(!tmr.running && !tmr.boundary, "timer active after port_enable fell");
    end
    ready_stall_pct = 20;
    enable_port();
    wait_boundaries(3);

    // A boundary rises on u+4, or s for the start, and is taken on that clock. A stop seen on
    // that clock or before drops it, which makes five normal boundaries and three starts.
    check(dropped == 8, $sformatf("%0d boundaries dropped untaken by a stop, expected 8", dropped));
    $display("progress: %0d boundaries dropped untaken by a stop", dropped);
  endtask

  // Disarm a swap on each clock around its boundary, both banks alike
  task automatic test_ahead_swap();
    int unsigned target;
    set_bank(m_bank, 3 + $urandom_range(5), 2000, longint'($urandom_range(1_000_000)));
    enable_port();
    wait_boundaries(2);
    for (int offset = -6; offset <= 5; offset++) begin
      set_bank(!m_bank, m_n, int'(m_tc / UNIT), m_phase / UNIT);
      wait_in_cycle(5);
      target = m_b + 1;
      cfg.swap_bcount[0] = target;
      cfg.swap_arm[0] = 1'b1;
      swap_change_clock = clock;
      place("disarm", offset, 0);
      check(place_b == target, $sformatf(
            "swap target %0d placed at boundary b=%0d", target, place_b));
      $display("progress: swap to b=%0d disarmed on u%0s%0d (u = clock %0d)", target,
               place_at < place_u ? "" : "+", place_at - place_u, place_u);
      wait_quiet();
      wait_boundaries(2);
    end
    check(swap_pulses == m_swaps && m_swaps > 0, $sformatf(
          "%0d swap events, model swaps %0d", swap_pulses, m_swaps));
  endtask

  // Step forward 76 to 80 clocks before a boundary, so that the boundary falls due in the
  // last clocks of the step derivation
  task automatic test_ahead_step();
    longint sizes[3] = '{9, 185, 195};
    int step_clock;
    set_bank(m_bank, 5, 2000, longint'($urandom_range(1_000_000)));
    jitter = 1'b0;
    enable_port();
    wait_boundaries(2);
    foreach (sizes[i]) begin
      for (int lead = 76; lead <= 80; lead++) begin
        wait_in_cycle(10);
        place("step", -(lead + 1), sizes[i] * UNIT);
        step_clock = last_step_clock;
        $display("progress: step of %0d ns %0d clocks before boundary b=%0d", sizes[i],
                 place_u - step_clock, place_b);
        check(place_u - step_clock == lead, $sformatf(
              "step placed %0d clocks before the boundary", place_u - step_clock));
        wait_quiet();
        wait_boundaries(2);
      end
    end
  endtask

  task automatic test_reset();
    set_bank(m_bank, 6, 3000 + $urandom_range(3000), longint'($urandom_range(1_000_000)));
    for (int round = 0; round < 3; round++) begin
      $display("progress: reset round %0d", round);
      enable_port();
      wait_boundaries(2 + round);
      if (round == 1) begin
        wait_in_cycle(30);
        step_time(m_tc * 3 + m_tc / 4);
        repeat (20 + $urandom_range(30)) @(negedge clk);
      end else begin
        wait_in_cycle(20 + 30 * round);
      end

      // Reset in mid-operation, the port stays enabled
      rst_n = 1'b0;
      repeat (3 + $urandom_range(5)) @(negedge clk);
      expected.delete();
      steps.delete();
      forward_steps.delete();
      m_running = 1'b0;
      m_deriving = 1'b0;
      m_offset = 0;
      m_b = 0;
      m_bank = 1'b0;
      cfg.global_cfg.port_enable[0] = 1'b0;
      rst_n = 1'b1;
      @(negedge clk);
      check(!tmr.running && !tmr.boundary, "timer active in the first clock after reset");
      check(tmr.bcount == 0, $sformatf("bcount %0d after reset", tmr.bcount));
    end
    enable_port();
    wait_boundaries(3);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "enable";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clock = 0;
    checks = 0;
    errors = 0;
    last_progress = -1;
    taken = 0;
    remain_checks = 0;
    remain_now_checks = 0;
    remain_delays = '1;
    remain_delay_failed = 1'b0;
    remain_commit_checks = 0;
    ahead_clock = -1;
    ahead_prev = 1'b0;
    last_step_clock = -1000;
    announced = 0;
    announce_due = 0;
    unannounced = 0;
    announce_required = 0;
    announce_late = 0;
    sched_b = 0;
    sched_id = 0;
    dropped = 0;
    swap_change_clock = -1000;
    disarm_at = -1;
    place_armed = 1'b0;
    place_at = -1;
    place_u = -1;
    reset_clock = 0;
    m_outcome_clock = 0;
    outcome_forward = 0;
    outcome_net = 0;
    step_total = 0;
    clear_history();
    m_last_change = 0;
    jitter = 1'b1;
    ready_stall_pct = 20;
    enable_fall = -1;
    pending_step_u = 0;
    now_u = random_time();
    last_advance = ADVANCE;
    m_running = 1'b0;
    m_starting = 1'b0;
    m_deriving = 1'b0;
    m_offset = 0;
    m_b = 0;
    m_bank = 1'b0;
    m_jumps = 0;
    m_swaps = 0;
    m_breaks = 0;
    resync_pulses = 0;
    swap_pulses = 0;
    break_pulses = 0;
    ptp_step = 1'b0;
    ptp_ns = TIME_W'(now_u >>> 16);
    ptp_frac = FRAC_W'(now_u);
    cfg.port_cfg = '0;
    cfg.global_cfg = '0;
    cfg.swap_arm = '0;
    cfg.swap_bcount = '0;
    cfg.init_done = 1'b1;
    cfg.iface_enable = '0;
    cfg.iface_tag_mode = '0;
    cfg.inject_valid = 1'b0;
    cfg.inject_mem = MEM_DATA;
    cfg.inject_double = 1'b0;
    tmr.boundary_ready = 1'b1;
    $display("progress: test %s, seed %0d, node time %0d ns", test_name, seed, now_u / UNIT);

    // Reset
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    last_progress = clock;

    case (test_name)
      "enable": test_enable();
      "extremes": test_extremes();
      "step_half": test_step_half();
      "step_multi": test_step_multi();
      "step_resync": test_step_resync();
      "step_restart": test_step_restart();
      "swap_tc_phase": test_swap_tc_phase();
      "swap_n4_n5": swap_n(4, 5);
      "swap_n8_n4": swap_n(8, 4);
      "reset": test_reset();
      "swap_refused": test_swap_refused();
      "disable_step": test_disable_step();
      "step_skips": test_step_skips();
      "step_start": test_step_start();
      "stop_boundary": test_stop_boundary();
      "ahead_swap": test_ahead_swap();
      "ahead_step": test_ahead_step();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_quiet();
    repeat (20) @(negedge clk);

    // Close the counts
    check(resync_pulses == m_jumps, $sformatf(
          "%0d resynchronizations counted, expected %0d", resync_pulses, m_jumps));
    check(expected.size() == 0, $sformatf("%0d boundaries never issued", expected.size()));
    check(taken > 0, "no boundary was checked");
    check(remain_checks > 0 && remain_now_checks > 0, "no time left was checked");
    $display("progress: remain_ns delays consistent with the model %b", remain_delays);
    $display("progress: %0d boundaries, %0d remain_ns and %0d remain_now_ns values checked", taken,
             remain_checks, remain_now_checks);
    $display("progress: %0d remain_commit_ns values checked, %0d announcements, %0d of them followed by their boundary, %0d of them one clock late, %0d boundaries that had to be announced",
             remain_commit_checks, announced, announce_due, announce_late, announce_required);
    check(remain_commit_checks > 0, "no remain_commit_ns value was checked");
    check(announce_due > 0 || test_name == "reset", "no boundary announcement was checked");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
