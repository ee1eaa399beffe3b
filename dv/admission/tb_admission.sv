// Admission unit testbench

module tb_admission;
  import gt_pkg::*;

  localparam int ACCT_W = CELL_CNT_W + 2;
  localparam int PAIR_DELAY = LAT_DECISION - LAT_WFRAME;
  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int MAX_CLOCKS = 400_000;
  localparam int STALL_CLOCKS = 2_000;
  localparam int ALIGN_WINDOW = 4;
  localparam int ENQ_WAIT = LAT_ENQUEUE - LAT_DECISION - 2;

  // One frame as the mapper and the write lane see it
  // part: both halves, the record alone, or the decision alone
  typedef struct {
    int        decide;
    decision_t decision;
    wframe_t   record;
    int        part;
  } frame_t;

  localparam int PART_BOTH = 0;
  localparam int PART_RECORD = 1;
  localparam int PART_DECISION = 2;

  typedef struct {
    int         src;
    acct_kind_e kind;
    int         port;
    int         cls;
    int         cells;
  } free_t;

  typedef struct {
    bit valid;
    bit to_reclaim;
    int port;
    int cls;
    bit from_shared;
    int cells;
  } move_t;

  // Verdict expected on the output clock of a check
  typedef struct {
    bit           valid;
    bit           release_only;
    bit           admit;
    drop_reason_e reason;
    frame_t       frame;
  } verdict_t;

  typedef struct {
    bit detnet;
    int port;
    int cls;
    int cells;
  } refund_t;

  // Enqueue expected at a clock, and the placement record the testbench returns for it
  typedef struct {
    int     due;
    int     place_at;
    frame_t frame;
  } enqueue_t;

  logic clk;
  logic rst_n;

  gt_decision_if decision[NUM_PIPES] (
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
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic         [ NUM_PIPES-1:0]                                 drop_valid;
  logic         [ NUM_PIPES-1:0][        PORT_W-1:0]             drop_port;
  drop_reason_e [ NUM_PIPES-1:0]                                 drop_reason;
  logic         [ NUM_PIPES-1:0][         LEN_W-1:0]             drop_bytes;
  logic         [ NUM_PIPES-1:0]                                 admit_valid;
  logic signed  [    ACCT_W-1:0]                                 inflight_cells;
  logic         [ NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used;
  logic signed  [    ACCT_W-1:0]                                 shared_used;
  logic         [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used;
  logic         [ NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_cells;
  logic         [CELL_CNT_W-1:0]                                 group_floor;
  logic                                                          align_error;

  gt_admission u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .decision      (decision),
      .store         (store),
      .cell_event    (cell_event),
      .acct_move     (acct_move),
      .enq           (enq),
      .cfg           (cfg),
      .drop_valid    (drop_valid),
      .drop_port     (drop_port),
      .drop_reason   (drop_reason),
      .drop_bytes    (drop_bytes),
      .admit_valid   (admit_valid),
      .inflight_cells(inflight_cells),
      .reserve_used  (reserve_used),
      .shared_used   (shared_used),
      .class_used    (class_used),
      .reclaim_cells (reclaim_cells),
      .group_floor   (group_floor),
      .align_error   (align_error)
  );

  // Decision lanes driven from flat arrays
  logic      [NUM_PIPES-1:0] dec_valid;
  decision_t [NUM_PIPES-1:0] dec_value;
  logic      [NUM_PIPES-1:0] dut_verdict_valid;
  logic      [NUM_PIPES-1:0] dut_release;
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_lane
    assign decision[pipe].valid = dec_valid[pipe];
    assign decision[pipe].decision = dec_value[pipe];
  end
  assign dut_verdict_valid = store.verdict_valid;
  assign dut_release = store.release_frame;

  string    test_name;
  int       clock;
  int       checks;
  int       errors;
  int       last_progress;
  int       verdicts;
  int       align_expected;
  int       align_seen;
  int       last_misalign;

  // Planned stimulus
  frame_t   plans              [       NUM_PIPES] [             $];
  free_t    free_plans         [int]              [             $];
  move_t    move_plans         [int];
  int       alloc_debt         [       NUM_PIPES];
  int       group_free_low;
  bit       place_early;

  // Model accounts, as they stand at the start of the clock
  longint   m_inflight;
  longint   m_reserve          [       NUM_PORTS];
  longint   m_shared;
  longint   m_class            [       NUM_PORTS] [NUM_BE_CLASSES];
  longint   m_reclaim          [       NUM_PORTS];
  longint   m_reserve_before   [       NUM_PORTS];
  longint   m_reserve_before2  [       NUM_PORTS];
  longint   m_reserve_floor    [       NUM_PORTS];
  int       m_group_free_before[      NUM_GROUPS];

  // Model pipeline
  frame_t   m_records          [       NUM_PIPES] [             $];
  frame_t   m_checking         [       NUM_PIPES];
  bit       m_checking_valid   [       NUM_PIPES];
  verdict_t m_out              [       NUM_PIPES];
  refund_t  m_refunds          [               $];
  enqueue_t m_enqueues         [       NUM_PIPES] [             $];
  enqueue_t m_places           [       NUM_PIPES] [             $];
  wframe_t  m_write_lane       [       NUM_PIPES] [             $];
  int       m_last_place       [       NUM_PIPES];
  refund_t  m_excess_now       [               $];
  refund_t  m_excess_prev      [               $];
  longint   m_alloc_prev;
  free_t    m_frees_prev       [               $];
  move_t    m_move_prev;
  bit       m_move_prev_grant;
  bit       m_expect_answer;
  bit       m_expect_grant;

  // Coverage of the rules
  int       cov_reason         [NUM_DROP_REASONS];
  int       cov_prefix_refusal;
  int       cov_charge_refusal;
  int       cov_refund_seen;
  int       cov_free_late;
  int       cov_grant;
  int       cov_deny;
  int       cov_admit;
  int       cov_floor;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string what);
    errors++;
    $error("clock %0d: %s", clock, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic longint class_threshold(int cls, longint free_cells);
    int code;
    code = int'(cfg.global_cfg.alpha_log2[cls]);
    if (code > 9) code = 9;
    if (free_cells < 0) free_cells = 0;
    if (code < ALPHA_BIAS) return free_cells >>> (ALPHA_BIAS - code);
    return free_cells <<< (code - ALPHA_BIAS);
  endfunction

  // Group floor from the reserves and the headroom
  function automatic longint floor_of(longint reserve[NUM_PORTS]);
    longint unused;
    longint headroom;
    unused   = 0;
    headroom = BUF_CELLS - longint'(cfg.global_cfg.shared_cells);
    for (int port = 0; port < NUM_PORTS; port++) begin
      headroom -= longint'(cfg.global_cfg.reserve_cells[port]);
      if (longint'(cfg.global_cfg.reserve_cells[port]) > reserve[port]) begin
        unused += longint'(cfg.global_cfg.reserve_cells[port]) - reserve[port];
      end
    end
    if (headroom < 0) headroom = 0;
    return (unused + headroom) / 4;
  endfunction

  function automatic bit group_floor_holds();
    longint floor_cells;
    floor_cells = floor_of(m_reserve_floor);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (longint'(m_group_free_before[group]) < floor_cells) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit same_acct(longint model, logic [ACCT_W-1:0] seen);
    return ACCT_W'(model) == seen;
  endfunction

  // Cells a frame's length alone gives, from the specification
  function automatic int length_cells(int length);
    int beats;
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    return (beats <= 3) ? 1 : (beats + 3 + BEATS_PER_CELL - 1) / BEATS_PER_CELL;
  endfunction

  // Expect an admitted frame's enqueue ENQ_WAIT clocks after its verdict, and return its
  // placement record at a random clock before then, in verdict order
  function automatic void expect_enqueue(int lane, frame_t frame);
    enqueue_t item;
    item.due = clock + ENQ_WAIT;
    // Return half the records at once, or all of them when asked, so admission holds as many as
    // it ever can
    item.place_at = clock + 1 + ((place_early || $urandom_range(1) == 0) ? 0 :
                                 $urandom_range(PLACE_LIMIT - 1));
    if (item.place_at <= m_last_place[lane]) item.place_at = m_last_place[lane] + 1;
    m_last_place[lane] = item.place_at;
    item.frame = frame;
    m_enqueues[lane].push_back(item);
    m_places[lane].push_back(item);
  endfunction

  // Check the enqueue of one lane against the oldest expected one
  function automatic void compare_enqueue(int lane);
    desc_t want;
    qid_t qid;
    frame_t frame;
    bit due;
    due = (m_enqueues[lane].size() > 0) && (m_enqueues[lane][0].due == clock);
    check(enq.valid[lane] == due, $sformatf("lane %0d enq.valid %0b, expected %0b", lane,
                                           enq.valid[lane], due));
    if (!due) return;
    frame = m_enqueues[lane].pop_front().frame;
    want.head_cell = frame.record.head_cell;
    want.start_pos = frame.record.start_pos;
    want.first_beats_m1 = frame.record.first_beats_m1;
    want.cells = frame.record.cells;
    want.length = frame.decision.length;
    want.tag = frame.decision.tag;
    want.tag_loc = frame.decision.tag_loc;
    want.detnet = frame.decision.detnet;
    qid.port = frame.decision.port;
    qid.best_effort = !frame.decision.detnet;
    qid.index = frame.decision.index;
    check(enq.desc[lane] == want, $sformatf("lane %0d descriptor %h, expected %h", lane,
                                            enq.desc[lane], want));
    check(enq.qid[lane] == qid, $sformatf("lane %0d queue %h, expected %h", lane, enq.qid[lane],
                                          qid));
    m_excess_now.push_back('{frame.decision.detnet, int'(frame.decision.port),
                             int'(frame.decision.index),
                             length_cells(int'(frame.decision.length)) - int'(frame.record.cells)});
  endfunction

  // Compare the unit's outputs with the model on one clock
  function automatic void compare_outputs();
    verdict_t out;
    qid_t qid;
    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      out = m_out[lane];
      check(dut_verdict_valid[lane] == out.valid, $sformatf(
            "lane %0d verdict_valid %0b, expected %0b", lane, dut_verdict_valid[lane], out.valid));
      compare_enqueue(lane);
      check(admit_valid[lane] == (out.valid && out.admit), $sformatf(
            "lane %0d admit_valid %0b", lane, admit_valid[lane]));
      check(out.release_only || drop_valid[lane] == (out.valid && !out.admit), $sformatf(
            "lane %0d drop_valid %0b, expected %0b (reason %s)",
            lane,
            drop_valid[lane],
            out.valid && !out.admit,
            out.reason.name()
            ));
      if (!out.valid) continue;
      verdicts++;
      if (out.release_only) begin
        check(dut_release[lane], $sformatf("lane %0d record without decision not released", lane));
        continue;
      end
      last_progress = clock;
      check(dut_release[lane] == !out.admit, $sformatf(
            "lane %0d release_frame %0b, expected %0b", lane, dut_release[lane], !out.admit));
      if (out.admit) begin
        qid.port = out.frame.decision.port;
        qid.best_effort = !out.frame.decision.detnet;
        qid.index = out.frame.decision.index;
        check(store.verdict_queue[lane] == qid, $sformatf(
              "lane %0d verdict queue %h, expected %h", lane, store.verdict_queue[lane], qid));
        expect_enqueue(lane, out.frame);
      end else begin
        check(drop_reason[lane] == out.reason, $sformatf(
              "lane %0d drop reason %s, expected %s",
              lane,
              drop_reason[lane].name(),
              out.reason.name()
              ));
        check(drop_port[lane] == out.frame.decision.port, $sformatf(
              "lane %0d drop port %0d", lane, drop_port[lane]));
        check(drop_bytes[lane] == out.frame.decision.length, $sformatf(
              "lane %0d drop bytes %0d", lane, drop_bytes[lane]));
      end
    end

    // Answer to a demotion
    check(acct_move.grant == (m_expect_answer && m_expect_grant), $sformatf(
          "grant %0b, expected %0b", acct_move.grant, m_expect_answer && m_expect_grant));
    check(acct_move.deny == (m_expect_answer && !m_expect_grant), $sformatf(
          "deny %0b, expected %0b", acct_move.deny, m_expect_answer && !m_expect_grant));

    // Accounts
    check(same_acct(m_inflight, inflight_cells), $sformatf(
          "inflight_cells %0d, expected %0d", inflight_cells, m_inflight));
    check(same_acct(m_shared, shared_used), $sformatf(
          "shared_used %0d, expected %0d", shared_used, m_shared));
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(same_acct(m_reserve[port], reserve_used[port]), $sformatf(
            "reserve_used[%0d] %0d, expected %0d", port, reserve_used[port], m_reserve[port]));
      check(same_acct(m_reclaim[port], reclaim_cells[port]), $sformatf(
            "reclaim_cells[%0d] %0d, expected %0d",
            port,
            $signed(
                reclaim_cells[port]
            ),
            m_reclaim[port]
            ));
      for (int cls = 0; cls < NUM_BE_CLASSES; cls++) begin
        check(same_acct(m_class[port][cls], class_used[port][cls]), $sformatf(
              "class_used[%0d][%0d] %0d, expected %0d",
              port,
              cls,
              class_used[port][cls],
              m_class[port][cls]
              ));
      end
    end
  endfunction

  // Check the requests of one clock, charge them and queue their verdicts
  function automatic void model_check(move_t move);
    longint prefix_reserve[NUM_PORTS];
    longint prefix_shared;
    longint prefix_class[NUM_PORTS][NUM_BE_CLASSES];
    longint granted_reserve[NUM_PORTS];
    longint granted_shared;
    longint granted_class[NUM_PORTS][NUM_BE_CLASSES];
    longint refund_reserve[NUM_PORTS];
    longint refund_shared;
    longint refund_class[NUM_PORTS][NUM_BE_CLASSES];
    longint free_reserve[NUM_PORTS];
    longint free_shared;
    longint free_class[NUM_PORTS][NUM_BE_CLASSES];
    longint charge_inflight;
    longint charge_reserve[NUM_PORTS];
    longint charge_shared;
    longint charge_class[NUM_PORTS][NUM_BE_CLASSES];
    refund_t next_refunds[$];
    frame_t frame;
    verdict_t out;
    int port;
    int cls;
    longint cells;
    longint limit;
    bit ideal;
    bit no_refund;
    bit no_free;
    bit floor_ok;
    bit pass_pool;
    bit pass_class;
    bit grant;

    foreach (prefix_reserve[p]) begin
      prefix_reserve[p] = 0;
      granted_reserve[p] = 0;
      refund_reserve[p] = 0;
      free_reserve[p] = 0;
      charge_reserve[p] = 0;
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        prefix_class[p][c] = 0;
        granted_class[p][c] = 0;
        refund_class[p][c] = 0;
        free_class[p][c] = 0;
        charge_class[p][c] = 0;
      end
    end
    prefix_shared = 0;
    granted_shared = 0;
    refund_shared = 0;
    free_shared = 0;
    charge_shared = 0;
    charge_inflight = 0;

    // Cells that leave at the end of this clock, for coverage only
    foreach (m_refunds[i]) begin
      if (m_refunds[i].detnet) refund_reserve[m_refunds[i].port] += m_refunds[i].cells;
      else begin
        refund_shared += m_refunds[i].cells;
        refund_class[m_refunds[i].port][m_refunds[i].cls] += m_refunds[i].cells;
      end
    end
    foreach (m_frees_prev[i]) begin
      if (m_frees_prev[i].kind == ACCT_RESERVE)
        free_reserve[m_frees_prev[i].port] += m_frees_prev[i].cells;
      if (m_frees_prev[i].kind == ACCT_SHARED) begin
        free_shared += m_frees_prev[i].cells;
        free_class[m_frees_prev[i].port][m_frees_prev[i].cls] += m_frees_prev[i].cells;
      end
    end
    floor_ok = group_floor_holds();

    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      out.valid  = m_checking_valid[lane];
      out.admit  = 1'b0;
      out.reason = DROP_NONE;
      if (!m_checking_valid[lane]) begin
        m_out[lane] = out;
        continue;
      end
      frame = m_checking[lane];
      out.frame = frame;
      out.release_only = frame.part == PART_RECORD;
      if (out.release_only) begin
        m_out[lane] = out;
        continue;
      end
      port  = int'(frame.decision.port);
      cls   = int'(frame.decision.index);
      cells = longint'(length_cells(int'(frame.decision.length)));
      if (frame.decision.drop != DROP_NONE) begin
        out.reason = frame.decision.drop;
      end else if (!cfg.global_cfg.port_enable[port]) begin
        out.reason = DROP_PORT_DISABLED;
      end else if (frame.decision.detnet) begin
        limit = longint'(cfg.global_cfg.reserve_cells[port]);
        out.admit = m_reserve[port] + prefix_reserve[port] + cells <= limit;
        ideal = m_reserve[port] + granted_reserve[port] + cells <= limit;
        no_refund = m_reserve[port] - refund_reserve[port] + prefix_reserve[port] + cells <= limit;
        no_free = m_reserve[port] - free_reserve[port] + prefix_reserve[port] + cells <= limit;
        if (!out.admit) out.reason = DROP_RESERVE_FULL;
        if (!out.admit && ideal) cov_charge_refusal++;
        if (!out.admit && prefix_reserve[port] > 0) cov_prefix_refusal++;
        if (!out.admit && no_refund) cov_refund_seen++;
        if (!out.admit && no_free) cov_free_late++;
        prefix_reserve[port] += cells;
        if (out.admit) granted_reserve[port] += cells;
        charge_reserve[port] += cells;
        charge_inflight += cells;
      end else begin
        limit = longint'(cfg.global_cfg.shared_cells);
        pass_pool = m_shared + prefix_shared + cells <= limit && floor_ok;
        if (!floor_ok && m_shared + prefix_shared + cells <= limit) cov_floor++;
        pass_class = m_class[port][cls] + prefix_class[port][cls] + cells <=
            class_threshold(cls, limit - m_shared - prefix_shared);
        out.admit = pass_pool && pass_class;
        out.reason = !pass_pool ? DROP_POOL_FULL : !pass_class ? DROP_CLASS_THRESHOLD : DROP_NONE;
        ideal = m_shared + granted_shared + cells <= limit && m_class[port][cls]
            + granted_class[port][cls] + cells <= class_threshold(
            cls, limit - m_shared - granted_shared);
        no_refund = m_shared - refund_shared + prefix_shared + cells <= limit && m_class[port][cls]
            - refund_class[port][cls] + prefix_class[port][cls] + cells
            <= class_threshold(cls, limit - m_shared + refund_shared - prefix_shared);
        no_free = m_shared - free_shared + prefix_shared + cells <= limit && m_class[port][cls]
            - free_class[port][cls] + prefix_class[port][cls] + cells
            <= class_threshold(cls, limit - m_shared + free_shared - prefix_shared);
        if (!out.admit && ideal) cov_charge_refusal++;
        if (!out.admit && prefix_shared > 0) cov_prefix_refusal++;
        if (!out.admit && no_refund) cov_refund_seen++;
        if (!out.admit && no_free) cov_free_late++;
        prefix_shared += cells;
        prefix_class[port][cls] += cells;
        if (out.admit) begin
          granted_shared += cells;
          granted_class[port][cls] += cells;
        end
        charge_shared += cells;
        charge_class[port][cls] += cells;
        charge_inflight += cells;
      end
      if (out.admit) cov_admit++;
      else cov_reason[out.reason]++;
      if (!out.admit && frame.decision.drop == DROP_NONE && out.reason != DROP_PORT_DISABLED) begin
        next_refunds.push_back('{frame.decision.detnet, port, cls, int'(cells)});
      end
      m_out[lane] = out;
    end

    // Demotion after the four lanes, without the group floor
    m_expect_answer = move.valid && !move.to_reclaim;
    if (m_expect_answer) begin
      limit = longint'(cfg.global_cfg.shared_cells);
      cells = longint'(move.cells);
      grant = m_shared + prefix_shared + cells <= limit && m_class[move.port][move.cls]
          + prefix_class[move.port][move.cls] + cells
          <= class_threshold(move.cls, limit - m_shared - prefix_shared);
      m_expect_grant = grant;
      if (grant) cov_grant++;
      else cov_deny++;
      charge_shared += cells;
      charge_class[move.port][move.cls] += cells;
    end

    // Apply everything that lands at the end of this clock
    m_inflight += m_alloc_prev - charge_inflight;
    m_shared += charge_shared;
    foreach (m_reserve[p]) begin
      m_reserve_floor[p]   = m_reserve_before2[p];
      m_reserve_before2[p] = m_reserve_before[p];
      m_reserve_before[p]  = m_reserve[p];
      m_reserve[p] += charge_reserve[p];
      for (int c = 0; c < NUM_BE_CLASSES; c++) m_class[p][c] += charge_class[p][c];
    end
    foreach (m_refunds[i]) begin
      m_inflight += m_refunds[i].cells;
      if (m_refunds[i].detnet) m_reserve[m_refunds[i].port] -= m_refunds[i].cells;
      else begin
        m_shared -= m_refunds[i].cells;
        m_class[m_refunds[i].port][m_refunds[i].cls] -= m_refunds[i].cells;
      end
    end
    foreach (m_frees_prev[i]) begin
      case (m_frees_prev[i].kind)
        ACCT_INFLIGHT: m_inflight -= m_frees_prev[i].cells;
        ACCT_RESERVE: m_reserve[m_frees_prev[i].port] -= m_frees_prev[i].cells;
        ACCT_SHARED: begin
          m_shared -= m_frees_prev[i].cells;
          m_class[m_frees_prev[i].port][m_frees_prev[i].cls] -= m_frees_prev[i].cells;
        end
        default: m_reclaim[m_frees_prev[i].port] -= m_frees_prev[i].cells;
      endcase
    end
    if (m_move_prev.valid && !m_move_prev.to_reclaim) begin
      if (m_move_prev_grant) m_reserve[m_move_prev.port] -= m_move_prev.cells;
      else begin
        m_shared -= m_move_prev.cells;
        m_class[m_move_prev.port][m_move_prev.cls] -= m_move_prev.cells;
      end
    end
    if (m_move_prev.valid && m_move_prev.to_reclaim) begin
      if (m_move_prev.from_shared) begin
        m_shared -= m_move_prev.cells;
        m_class[m_move_prev.port][m_move_prev.cls] -= m_move_prev.cells;
      end else begin
        m_reserve[m_move_prev.port] -= m_move_prev.cells;
      end
      m_reclaim[m_move_prev.port] += m_move_prev.cells;
    end
    foreach (m_excess_prev[i]) begin
      m_inflight += m_excess_prev[i].cells;
      if (m_excess_prev[i].detnet) m_reserve[m_excess_prev[i].port] -= m_excess_prev[i].cells;
      else begin
        m_shared -= m_excess_prev[i].cells;
        m_class[m_excess_prev[i].port][m_excess_prev[i].cls] -= m_excess_prev[i].cells;
      end
    end
    m_excess_prev = m_excess_now;
    m_excess_now.delete();
    m_refunds = next_refunds;
    m_move_prev = move;
    m_move_prev_grant = m_expect_grant;
  endfunction

  // Sample the inputs of this clock and advance the model
  always @(posedge clk) begin
    frame_t frame;
    free_t  free;
    move_t  move;
    clock <= clock + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      compare_outputs();

      // Move of this clock
      move.valid = acct_move.req;
      move.to_reclaim = acct_move.to_reclaim;
      move.port = int'(acct_move.port);
      move.cls = int'(acct_move.cls);
      move.from_shared = acct_move.from_shared;
      move.cells = int'(acct_move.cells);
      model_check(move);

      // Requests checked on the next clock
      for (int lane = 0; lane < NUM_PIPES; lane++) begin
        m_checking_valid[lane] = dec_valid[lane];
        if (store.frame_valid[lane]) begin
          frame.decide = clock + PAIR_DELAY;
          frame.record = m_write_lane[lane].pop_front();
          m_records[lane].push_back(frame);
        end
        if (dec_valid[lane]) begin
          if (m_records[lane].size() == 0 || m_records[lane][0].decide != clock) begin
            // A decision alone gives no verdict
            m_checking_valid[lane] = 1'b0;
            if (last_misalign != clock) align_expected++;
            last_misalign = clock;
          end else begin
            frame = m_records[lane].pop_front();
            frame.decision = dec_value[lane];
            frame.part = PART_BOTH;
            m_checking[lane] = frame;
          end
        end else if (m_records[lane].size() > 0 && m_records[lane][0].decide == clock) begin
          // A record alone is released
          frame = m_records[lane].pop_front();
          frame.part = PART_RECORD;
          m_checking[lane] = frame;
          m_checking_valid[lane] = 1'b1;
          if (last_misalign != clock) align_expected++;
          last_misalign = clock;
        end
      end

      // Misalignment reported within a few clocks
      if (align_error) begin
        align_seen++;
        check(clock - last_misalign <= ALIGN_WINDOW, "align_error with every decision paired");
      end

      // Cell events of this clock land at the end of the next
      m_alloc_prev = 0;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) m_alloc_prev += cell_event.alloc_cells[pipe];
      m_frees_prev.delete();
      for (int src = 0; src < NUM_FREE_SRC; src++) begin
        if (cell_event.free_valid[src]) begin
          free.src   = src;
          free.kind  = cell_event.free_acct[src].kind;
          free.port  = int'(cell_event.free_acct[src].port);
          free.cls   = int'(cell_event.free_acct[src].cls);
          free.cells = int'(cell_event.free_cells[src]);
          m_frees_prev.push_back(free);
        end
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        m_group_free_before[group] = int'(cell_event.group_free[group]);
      end
    end
  end

  function automatic void model_reset();
    m_inflight = 0;
    m_shared   = 0;
    foreach (m_reserve[p]) begin
      m_reserve[p] = 0;
      m_reserve_before[p] = 0;
      m_reserve_before2[p] = 0;
      m_reserve_floor[p] = 0;
      m_reclaim[p] = 0;
      for (int c = 0; c < NUM_BE_CLASSES; c++) m_class[p][c] = 0;
    end
    foreach (m_checking_valid[lane]) begin
      m_checking_valid[lane] = 1'b0;
      m_out[lane].valid = 1'b0;
      m_records[lane].delete();
      m_enqueues[lane].delete();
      m_places[lane].delete();
      m_write_lane[lane].delete();
      m_last_place[lane] = 0;
    end
    m_excess_now.delete();
    m_excess_prev.delete();
    foreach (m_group_free_before[g]) m_group_free_before[g] = GROUP_ROWS;
    m_refunds.delete();
    m_frees_prev.delete();
    m_alloc_prev = 0;
    m_move_prev.valid = 1'b0;
    m_expect_answer = 1'b0;
    m_expect_grant = 1'b0;
  endfunction

  // Drive the planned stimulus of the coming clock
  always @(negedge clk) begin
    frame_t frame;
    int alloc_now;
    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      store.frame_valid[lane] <= 1'b0;
      dec_valid[lane] <= 1'b0;
      store.place_valid[lane] <= 1'b0;
      store.place_release[lane] <= 1'($urandom());
      store.place[lane] <= wframe_t'($urandom());
      if (m_places[lane].size() > 0 && m_places[lane][0].place_at == clock) begin
        store.place_valid[lane] <= 1'b1;
        store.place_release[lane] <= 1'b0;
        store.place[lane] <= m_places[lane].pop_front().frame.record;
      end
      dec_value[lane] <= decision_t'({$urandom(), $urandom(), $urandom()});
      foreach (plans[lane][i]) begin
        if (plans[lane][i].decide == clock + PAIR_DELAY && plans[lane][i].part != PART_DECISION) begin
          store.frame_valid[lane] <= 1'b1;
          m_write_lane[lane].push_back(plans[lane][i].record);
        end
        if (plans[lane][i].decide == clock && plans[lane][i].part != PART_RECORD) begin
          dec_valid[lane] <= 1'b1;
          dec_value[lane] <= plans[lane][i].decision;
        end
      end
      while (plans[lane].size() > 0 && plans[lane][0].decide <= clock)
      void'(plans[lane].pop_front());
    end

    // Group free counts near the floor when asked
    if (group_free_low > 0) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        cell_event.group_free[group] <=
            (ROW_W + 1)'(floor_of(m_reserve) - group_free_low + $urandom_range(2 * group_free_low));
      end
    end

    // Allocations, frees and moves
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      // Allocate each planned frame's cells, up to three a clock
      alloc_now = alloc_debt[pipe] > 3 ? 3 : alloc_debt[pipe];
      cell_event.alloc_cells[pipe] <= 2'(alloc_now);
      alloc_debt[pipe] -= alloc_now;
    end
    cell_event.free_valid <= '0;
    cell_event.free_acct  <= '0;
    cell_event.free_cells <= '0;
    if (free_plans.exists(clock)) begin
      foreach (free_plans[clock][i]) begin
        cell_event.free_valid[free_plans[clock][i].src] <= 1'b1;
        cell_event.free_acct[free_plans[clock][i].src] <= '{
            kind: free_plans[clock][i].kind,
            port: PORT_W'(free_plans[clock][i].port),
            cls: BE_CLASS_W'(free_plans[clock][i].cls)
        };
        cell_event.free_cells[free_plans[clock][i].src] <= 3'(free_plans[clock][i].cells);
      end
      free_plans.delete(clock);
    end
    acct_move.req <= 1'b0;
    acct_move.to_reclaim <= 1'($urandom());
    acct_move.port <= PORT_W'($urandom());
    acct_move.cls <= BE_CLASS_W'($urandom());
    acct_move.from_shared <= 1'b0;
    acct_move.cells <= CELL_CNT_W'($urandom());
    if (move_plans.exists(clock)) begin
      acct_move.req <= 1'b1;
      acct_move.to_reclaim <= move_plans[clock].to_reclaim;
      acct_move.port <= PORT_W'(move_plans[clock].port);
      acct_move.cls <= BE_CLASS_W'(move_plans[clock].cls);
      acct_move.from_shared <= move_plans[clock].from_shared;
      acct_move.cells <= CELL_CNT_W'(move_plans[clock].cells);
      move_plans.delete(clock);
    end
  end

  // Stop a run that hangs or runs away
  always @(posedge clk) begin
    if (clock > MAX_CLOCKS || (rst_n && last_progress >= 0 && clock - last_progress > STALL_CLOCKS)) begin
      $display("TEST FAILED watchdog at clock %0d, last verdict at %0d", clock, last_progress);
      $fatal(1, "watchdog");
    end
  end

  // Plan one frame whose decision is presented on the clock given
  function automatic void plan(int pipe, int decide, bit detnet, int port, int index, int cells,
                               drop_reason_e drop = DROP_NONE, int part = PART_BOTH);
    frame_t frame;
    int beats;
    int fewest;
    frame.decide = decide;
    frame.part   = part;

    // Pick a length whose length-only charge is the cells asked for, and the cells a placement
    // could really take, from a head at position 0 to one at position 3
    if (cells <= 1) begin
      beats = 1 + $urandom_range(2);
      fewest = 1;
    end else begin
      beats = BEATS_PER_CELL * cells - 6 + $urandom_range(3);
      if (beats < BEATS_PER_CELL) beats = BEATS_PER_CELL;
      fewest = (beats + BEATS_PER_CELL - 1) / BEATS_PER_CELL;
    end
    frame.decision.length = LEN_W'(BEAT_BYTES * (beats - 1) + 1 + $urandom_range(BEAT_BYTES - 1));
    if (frame.decision.length < MIN_FRAME_BYTES) frame.decision.length = LEN_W'(MIN_FRAME_BYTES);
    frame.record.head_cell = CELL_W'($urandom());
    frame.record.start_pos = POS_W'($urandom());
    frame.record.first_beats_m1 = POS_W'($urandom());
    frame.record.cells = FRAME_CELLS_W'(fewest + $urandom_range(cells - fewest));
    if (part != PART_DECISION) alloc_debt[pipe] += int'(frame.record.cells);
    frame.decision.port = PORT_W'(port);
    frame.decision.iface = IF_W'($urandom());
    frame.decision.flow = FLOW_W'($urandom());
    frame.decision.detnet = detnet;
    frame.decision.index = 3'(index);
    frame.decision.tag = TAG_W'($urandom());
    frame.decision.tag_loc = tag_loc_t'($urandom());
    frame.decision.drop = drop;
    plans[pipe].push_back(frame);
  endfunction

  function automatic void plan_free(int at, int src, acct_kind_e kind, int port, int cls,
                                    int cells);
    free_plans[at].push_back('{src, kind, port, cls, cells});
  endfunction

  // Free only from an account that the model shows well filled
  function automatic void free_some(int at, int src, acct_kind_e kind, int port, int cls,
                                    int cells);
    longint have;
    case (kind)
      ACCT_INFLIGHT: have = m_inflight;
      ACCT_RESERVE: have = m_reserve[port];
      ACCT_SHARED: have = m_class[port][cls] < m_shared ? m_class[port][cls] : m_shared;
      default: have = m_reclaim[port];
    endcase
    if (have >= cells + 24) plan_free(at, src, kind, port, cls, cells);
  endfunction

  function automatic void plan_move(int at, bit to_reclaim, int port, int cls, int cells);
    move_plans[at] = '{1'b1, to_reclaim, port, cls, 1'b0, cells};
  endfunction

  // Free cells of the model's accounts at random, several sources a clock
  function automatic void plan_random_frees(int at, int count);
    int port;
    int cls;
    int cells;
    acct_kind_e kind;
    for (int src = 0; src < NUM_FREE_SRC && src < count; src++) begin
      kind  = acct_kind_e'($urandom_range(3));
      port  = $urandom_range(NUM_PORTS - 1);
      cls   = $urandom_range(NUM_BE_CLASSES - 1);
      cells = 1 + $urandom_range(6);
      free_some(at, src, kind, port, cls, cells);
    end
  endfunction

  task automatic settle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  function automatic void set_accounts(int reserve, int shared, int alpha);
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.global_cfg.reserve_cells[port] = RESERVE_W'(reserve);
      cfg.global_cfg.port_enable[port]   = 1'b1;
    end
    cfg.global_cfg.shared_cells = RESERVE_W'(shared);
    for (int cls = 0; cls < NUM_BE_CLASSES; cls++) cfg.global_cfg.alpha_log2[cls] = ALPHA_W'(alpha);
  endfunction

  // Four pipes on one account at its limit, every clock
  task automatic test_four_pipe_limit();
    int at;
    set_accounts(60, 200, 9);
    for (int round = 0; round < 3000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (round % 2 == 0) plan(pipe, at, 1'b1, 1, $urandom_range(7), 1 + $urandom_range(15));
        else plan(pipe, at, 1'b0, 2, 3, 1 + $urandom_range(20));
      end
      free_some(at, 0, ACCT_RESERVE, 1, 0, 1 + $urandom_range(6));
      free_some(at, 1, ACCT_RESERVE, 1, 0, $urandom_range(6));
      free_some(at, 2, ACCT_SHARED, 2, 3, 1 + $urandom_range(6));
      free_some(at, 3, ACCT_SHARED, 2, 3, 1 + $urandom_range(6));
      if (round % 500 == 0) $display("progress: round %0d, %0d verdicts", round, verdicts);
      @(negedge clk);
    end
    settle(20);
    check(cov_prefix_refusal > 0 && cov_charge_refusal > 0 && cov_admit > 0, $sformatf(
          "coverage: prefix refusals %0d, refused on refunded charges %0d, admits %0d",
          cov_prefix_refusal,
          cov_charge_refusal,
          cov_admit
          ));
  endtask

  // A refused request is seen for one more clock, then refunded
  task automatic test_refund_timing();
    int at;
    set_accounts(100, 100, 9);
    for (int round = 0; round < 200; round++) begin
      at = clock + PAIR_DELAY + 2;

      // Fill the reserve to 60, refuse 45 and then 6, and probe 5 on the next three clocks
      plan(0, at, 1'b1, 0, 0, 30);
      plan(1, at, 1'b1, 0, 0, 30);
      plan(0, at + 1, 1'b1, 0, 0, 45);
      plan(2, at + 1, 1'b1, 0, 0, 6);
      plan(0, at + 2, 1'b1, 0, 0, 5);
      plan(0, at + 3, 1'b1, 0, 0, 5);
      plan(0, at + 4, 1'b1, 0, 0, 5);

      // The same on the shared pool
      plan(3, at, 1'b0, 3, 4, 30);
      plan(3, at + 1, 1'b0, 3, 4, 30);
      plan(3, at + 2, 1'b0, 3, 4, 45);
      plan(3, at + 3, 1'b0, 3, 4, 10);
      plan(3, at + 4, 1'b0, 3, 4, 10);
      settle(12);

      // Empty both accounts again
      for (int step = 0; step < 20; step++) begin
        if (m_reserve[0] > 0)
          plan_free(clock + 1, 4, ACCT_RESERVE, 0, 0, m_reserve[0] > 7 ? 7 : int'(m_reserve[0]));
        if (m_shared > 0)
          plan_free(clock + 1, 5, ACCT_SHARED, 3, 4, m_shared > 7 ? 7 : int'(m_shared));
        @(negedge clk);
      end
      settle(4);
    end
    check(cov_refund_seen > 0, $sformatf(
          "coverage: refusals on cells refunded later %0d", cov_refund_seen));
  endtask

  // A free is seen two clocks after it is reported
  task automatic test_free_timing();
    int at;
    set_accounts(40, 40, 9);
    for (int round = 0; round < 200; round++) begin
      at = clock + PAIR_DELAY + 2;
      plan(0, at, 1'b1, 2, 1, 20);
      plan(1, at, 1'b1, 2, 1, 20);
      plan(2, at, 1'b0, 0, 6, 20);
      plan(3, at, 1'b0, 0, 6, 20);
      plan_free(at + 3, 0, ACCT_RESERVE, 2, 0, 5);
      plan_free(at + 3, 1, ACCT_SHARED, 0, 6, 5);
      plan(0, at + 3, round % 2 == 0, round % 2 == 0 ? 2 : 0, round % 2 == 0 ? 1 : 6, 5);
      plan(0, at + 4, round % 2 == 1, round % 2 == 1 ? 2 : 0, round % 2 == 1 ? 1 : 6, 5);
      settle(14);
      for (int step = 0; step < 16; step++) begin
        if (m_reserve[2] > 0)
          plan_free(clock + 1, 4, ACCT_RESERVE, 2, 0, m_reserve[2] > 7 ? 7 : int'(m_reserve[2]));
        if (m_shared > 0)
          plan_free(clock + 1, 5, ACCT_SHARED, 0, 6, m_shared > 7 ? 7 : int'(m_shared));
        @(negedge clk);
      end
      settle(4);
    end
    check(cov_free_late > 0 && cov_admit > 0, $sformatf(
          "coverage: refusals on cells freed a clock earlier %0d", cov_free_late));
  endtask

  // Best effort fills the shared pool and never takes reserve
  task automatic test_pool_exhaust();
    int at;
    set_accounts(3000, 500, 9);
    for (int round = 0; round < 2000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        plan(pipe, at, 1'b0, $urandom_range(3), $urandom_range(7), 1 + $urandom_range(20));
      end
      if (round % 3 == 0) begin
        free_some(at, 0, ACCT_SHARED, $urandom_range(3), $urandom_range(7), 1 + $urandom_range(6));
      end
      if (round % 400 == 0) $display("progress: round %0d, shared %0d of 500", round, m_shared);
      @(negedge clk);
    end
    settle(20);
    check(cov_reason[DROP_POOL_FULL] > 0, "coverage: no pool refusal");
    foreach (m_reserve[p])
      check(m_reserve[p] == 0, $sformatf("reserve %0d charged by best effort", p));
  endtask

  // Class thresholds at alpha 1/64 and 8
  task automatic test_alpha();
    int at;
    set_accounts(100, 6400, 9);
    cfg.global_cfg.alpha_log2[1] = 4'd0;
    cfg.global_cfg.alpha_log2[2] = 4'd9;
    cfg.global_cfg.alpha_log2[3] = 4'd15;
    cfg.global_cfg.alpha_log2[4] = 4'd6;
    cfg.global_cfg.alpha_log2[5] = 4'd3;
    for (int round = 0; round < 3000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        plan(pipe, at, 1'b0, $urandom_range(1), 1 + $urandom_range(4), 1 + $urandom_range(10));
      end
      for (int src = 0; src < 3; src++) begin
        free_some(at, src, ACCT_SHARED, $urandom_range(1), 1 + $urandom_range(4),
                  1 + $urandom_range(6));
      end
      if (round % 500 == 0)
        $display(
            "progress: round %0d, class 1 uses %0d, shared %0d", round, m_class[0][1], m_shared
        );
      @(negedge clk);
    end
    settle(20);
    check(cov_reason[DROP_CLASS_THRESHOLD] > 0 && cov_admit > 0,
          "coverage: no class threshold refusal");
  endtask

  // DetNet over its reserve is refused with its reason
  task automatic test_reserve_full();
    int at;
    set_accounts(200, 1000, 9);
    cfg.global_cfg.reserve_cells[3] = '0;
    for (int round = 0; round < 1500; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        plan(pipe, at, 1'b1, $urandom_range(3), $urandom_range(7), 1 + $urandom_range(30));
      end
      free_some(at, 0, ACCT_RESERVE, $urandom_range(3), 0, 1 + $urandom_range(6));
      free_some(at, 1, ACCT_RESERVE, $urandom_range(3), 0, 1 + $urandom_range(6));
      if (round % 500 == 0)
        $display("progress: round %0d, reserve 0 at %0d of 200", round, m_reserve[0]);
      @(negedge clk);
    end
    settle(20);
    check(cov_reason[DROP_RESERVE_FULL] > 0 && cov_admit > 0, "coverage: no reserve refusal");
  endtask

  // Best effort refused while a group is below the floor of unused reserve and headroom
  task automatic test_group_floor();
    int at;
    set_accounts(1000, 2000, 9);
    group_free_low = 40;
    for (int round = 0; round < 3000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        plan(pipe, at, pipe < 2, $urandom_range(3), $urandom_range(7), 1 + $urandom_range(20));
      end
      free_some(at, 0, ACCT_RESERVE, $urandom_range(3), 0, 1 + $urandom_range(6));
      free_some(at, 1, ACCT_RESERVE, $urandom_range(3), 0, 1 + $urandom_range(6));
      free_some(at, 2, ACCT_SHARED, $urandom_range(3), $urandom_range(7), 1 + $urandom_range(6));
      if (round % 1000 == 0) $display("progress: round %0d, floor %0d", round, floor_of(m_reserve));
      @(negedge clk);
    end
    settle(20);
    check(cov_floor > 0 && cov_admit > 0, $sformatf(
          "coverage: %0d refusals by the group floor", cov_floor));
    $display("progress: %0d refusals by the group floor", cov_floor);
  endtask

  // Records without decisions and decisions without records, among paired frames
  task automatic test_align();
    int at;
    int part;
    set_accounts(300, 800, 7);
    for (int round = 0; round < 3000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if ($urandom_range(99) < 60) begin
          part = $urandom_range(19) == 0 ? PART_RECORD :
              $urandom_range(19) == 0 ? PART_DECISION : PART_BOTH;
          plan(pipe, at, 1'($urandom()), $urandom_range(3), $urandom_range(7), 1 + $urandom_range(20
               ), DROP_NONE, part);
        end
      end
      plan_random_frees(at, 4);
      if (round % 1000 == 0)
        $display("progress: round %0d, %0d misaligned so far", round, align_expected);
      @(negedge clk);
    end
    settle(20);
    check(align_expected > 0, "coverage: no misaligned frame");
  endtask

  // An admitted one-cell frame on every pipe every clock, each record returned on the clock after
  // its verdict, so every lane holds the most placement records it ever can
  task automatic test_place_backlog();
    int at;
    set_accounts(4000, 4000, 9);
    place_early = 1'b1;
    for (int round = 0; round < 3000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) plan(pipe, at, 1'b1, pipe, 0, 1);
      plan_random_frees(at, 4);
      if (round % 1000 == 0) $display("progress: round %0d, %0d verdicts", round, verdicts);
      @(negedge clk);
    end
    settle(ENQ_WAIT + 20);
    place_early = 1'b0;
  endtask

  // Everything at once, with drops from the mapper, disabled ports and moves
  task automatic test_random();
    int at;
    int port;
    int cells;
    set_accounts(300, 800, 6);
    cfg.global_cfg.port_enable[3] = 1'b0;
    foreach (cfg.global_cfg.alpha_log2[c])
      cfg.global_cfg.alpha_log2[c] = ALPHA_W'($urandom_range(15));
    for (int round = 0; round < 20000; round++) begin
      at = clock + PAIR_DELAY + 2;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if ($urandom_range(99) < 70) begin
          // Mostly small frames, so that a pipe's cells arrive at its allocation rate
          plan(pipe, at, 1'($urandom()), $urandom_range(3), $urandom_range(7), $urandom_range(19
               ) == 0 ? 1 + $urandom_range(MAX_FRAME_CELLS - 1) : 1 + $urandom_range(3),
               $urandom_range(9) == 0 ? drop_reason_e'(1 + $urandom_range(13)) : DROP_NONE);
        end
      end
      plan_random_frees(at, $urandom_range(NUM_FREE_SRC));
      // Move only cells that the reserve holds, as the queue manager does
      if ($urandom_range(9) == 0) begin
        port  = $urandom_range(3);
        cells = 1 + $urandom_range(60);
        if (m_reserve[port] >= cells + 64)
          plan_move(at, 1'($urandom()), port, $urandom_range(7), cells);
      end
      if (round % 5000 == 0) $display("progress: round %0d, %0d verdicts", round, verdicts);
      @(negedge clk);
    end
    settle(20);
    check(cov_grant > 0 && cov_deny > 0, $sformatf(
          "coverage: grants %0d, denies %0d", cov_grant, cov_deny));
    check(cov_reason[DROP_PORT_DISABLED] > 0, "coverage: no disabled-port refusal");
  endtask

  // Reset in mid-traffic, then a request in the first clock after it
  task automatic test_reset();
    int at;
    set_accounts(100, 300, 7);
    for (int round = 0; round < 6; round++) begin
      $display("progress: reset round %0d", round);
      for (int step = 0; step < 500; step++) begin
        at = clock + PAIR_DELAY + 2;
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          plan(pipe, at, 1'($urandom()), $urandom_range(3), $urandom_range(7), 1 + $urandom_range(20
               ));
        end
        plan_random_frees(at, 3);
        @(negedge clk);
      end
      rst_n = 1'b0;
      foreach (plans[lane]) plans[lane].delete();
      free_plans.delete();
      move_plans.delete();
      settle(2 + $urandom_range(4));

      // Records in the first clock after reset
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        plan(pipe, clock + 1 + PAIR_DELAY, 1'b1, pipe, 0, 3);
      end
      @(negedge clk);
      rst_n = 1'b1;
      settle(PAIR_DELAY + 4);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clock = 0;
    checks = 0;
    errors = 0;
    verdicts = 0;
    align_expected = 0;
    align_seen = 0;
    last_misalign = -100;
    last_progress = -1;
    foreach (alloc_debt[pipe]) alloc_debt[pipe] = 0;
    group_free_low = 0;
    cov_prefix_refusal = 0;
    cov_charge_refusal = 0;
    cov_refund_seen = 0;
    cov_free_late = 0;
    cov_grant = 0;
    cov_deny = 0;
    cov_admit = 0;
    cov_floor = 0;
    foreach (cov_reason[r]) cov_reason[r] = 0;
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
    for (int group = 0; group < NUM_GROUPS; group++)
    cell_event.group_free[group] = (ROW_W + 1)'(GROUP_ROWS);
    dec_valid = '0;
    store.frame_valid = '0;
    cell_event.alloc_cells = '0;
    cell_event.free_valid = '0;
    acct_move.req = 1'b0;
    model_reset();
    $display("progress: test %s, seed %0d", test_name, seed);

    rst_n = 1'b0;
    settle(5);
    rst_n = 1'b1;
    last_progress = clock;
    case (test_name)
      "four_pipe_limit": test_four_pipe_limit();
      "refund_timing": test_refund_timing();
      "free_timing": test_free_timing();
      "pool_exhaust": test_pool_exhaust();
      "alpha": test_alpha();
      "reserve_full": test_reserve_full();
      "random": test_random();
      "reset": test_reset();
      "group_floor": test_group_floor();
      "align": test_align();
      "place_backlog": test_place_backlog();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    settle(20);

    $display("progress: %0d verdicts, %0d admitted, refusals reserve %0d pool %0d class %0d",
             verdicts, cov_admit, cov_reason[DROP_RESERVE_FULL], cov_reason[DROP_POOL_FULL],
             cov_reason[DROP_CLASS_THRESHOLD]);
    check(verdicts > 0, "no verdict was checked");
    check(align_seen == align_expected, $sformatf(
          "%0d align_error pulses, %0d misaligned frames", align_seen, align_expected));
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
