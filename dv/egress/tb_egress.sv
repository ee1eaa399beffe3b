// Egress testbench: timer, scheduler and rewriter of one port

module tb_egress;
  import gt_pkg::*;

  localparam int PORT = 0;
  localparam real CLOCK_NS = 2.5;
  localparam int TC_NS = 10000;
  localparam int GUARD_NS = 300;
  localparam int DEFAULT_ALLOW_NS = 150;
  localparam int DEFAULT_LEAD_NS = 1200;
  localparam int READ_LATENCY = 24;
  localparam int FLUSH_CLOCKS = 3;
  localparam int MAX_CLOCKS = 400000;
  localparam int BE_BACKLOG = 96;
  localparam int DETNET_SHARE_BYTES = 45000;
  localparam int STALL_LEAD_NS = 4000;
  localparam int STALL_NS = 3000;
  localparam real MAC_ROOM_NS = 100.0;
  localparam int WATCHDOG_CLOCKS = 20000;
  localparam int DEFAULT_BYTE_TIME_FS = 80000;
  localparam int PACE_CYCLES = 6;
  localparam real PACE_FROM_NS = 1500.0;
  localparam real PACE_UNTIL_NS = 2500.0;
  // Nine clocks of stale busy time that the egress page allows, and the clock
  // from a decision to the commit that this bench sees
  localparam real PACE_TOLERANCE_NS = 25.0;
  // The owner case is decided with the wire time left on the MAC read up to
  // four clocks old when the commit lands
  localparam int PACE_STALE_CLOCKS = 4;
  localparam real PACE_ROUNDING_NS = 1.0;
  localparam int SHORT_MIN_LEN = 60;
  localparam int RACE_STEPS = 4;
  localparam int RACE_LAND_NS = 400;
  localparam int BOUND_STEPS = 40;
  localparam int STALE_FRAMES = 3;
  localparam int HOLD_BEFORE_NS = 3000;
  localparam int HOLD_AFTER_CLOCKS = 20;
  localparam int EVENT_SETTLE_CLOCKS = 8;
  // An allowance far above the read latency and a lead time just past it, so
  // that the allowance term alone holds a frame back until its owner is taken
  localparam int OWNER_ALLOW_NS = 600;
  localparam int OWNER_LEAD_NS = 640;
  localparam int OWNER_CLASS = 0;
  localparam int OWNER_LONG_BYTES = 9000;
  localparam int OWNER_SHORT_BYTES = 200;
  localparam int OWNER_BACKLOG = 6;
  localparam int OWNER_CYCLES = 4;
  // A decision every two clocks, the dequeue register, and one clock for the
  // order in which this bench updates its model
  localparam int OWNER_LIVE_CLOCKS = 4;
  localparam real OWNER_SETTLE_NS = 100.0;
  localparam real OWNER_END_SLACK_NS = 50.0;
  localparam int OWNER_MIN_EVENTS = 5;
  localparam real OWNER_DECIDES_NS = 50.0;
  localparam int OWNER_BURST = 2;
  localparam real DEPART_TOLERANCE_NS = 6.0;
  // Three one-beat DetNet frames pushed this long before a boundary, with the
  // MAC holding its first beats for a stall of growing length
  localparam real AHEAD_PUSH_NS = 790.0;
  localparam real AHEAD_STALL_FIRST_NS = 190.0;
  localparam real AHEAD_STALL_STEP_NS = 10.0;
  localparam int AHEAD_TRIALS = 12;
  localparam int AHEAD_FRAMES = 3;
  localparam int AHEAD_MIN_DUE = 3;
  // The MAC takes a first beat only with less than this wire time left, so
  // that it holds the second frame while the third is checked
  localparam real AHEAD_MAC_ROOM_NS = 20.0;
  // Largest shortfall of the departure room against the boundary: the
  // 13-clock margin, one clock of the rewriter's register and rounding
  localparam real DEPART_ROOM_SHORT_NS = 40.0;
  // A step forward and one back on each clock from u-7 to u+7, in both
  // announcement phases, with an early frame of 1 to 15 beats released on u
  // and a shorter one behind it. The frame is of 10 beats for the steps on u-3.
  localparam int RELEASE_SPAN = 7;
  localparam int RELEASE_MIN_BEATS = 1;
  localparam int RELEASE_MAX_BEATS = 15;
  localparam int RELEASE_CASE_OFFSET = -3;
  localparam int RELEASE_CASE_BEATS = 10;
  localparam int BEHIND_MIN_BEATS = 2;
  localparam int BEHIND_MAX_BEATS = 4;
  localparam int RELEASE_STEP_MAX_NS = 1000;
  localparam int RELEASE_AFTER_CLOCKS = 200;
  localparam int RELEASE_FROM_NS = 2000;
  localparam int RELEASE_UNTIL_NS = 8000;
  // The rewriter sees a release closed by a step from s+6, so a first beat
  // checked into the last stage on s+5 at the latest is released ahead
  localparam int RELEASE_LAST_ENTRY = 5;
  // A held early frame is checked once the limits follow its boundary, 9
  // clocks after the take
  localparam int LATE_ENTRY_CLOCKS = 9;
  // A forward step holds DetNet first beats in front of the last stage from
  // s+6 until the limits follow it, and they are checked from s+12
  localparam int STEP_HOLD_FIRST = 6;
  localparam int STEP_HOLD_END = 12;
  // Without a step the release closes for the scheduler on the seventh clock
  // after the take, so the rewriter checks a first beat released ahead on that
  // clock at the latest
  localparam int RELEASE_TAKE_ENTRY = 7;
  // Announcement on u-4 below 10 a / 256 past the boundary, in 2^-16 ns;
  // a step derivation starts 3 clocks after the step and ends at s+79; the
  // rewriter sees a boundary count 3 clocks after its take
  localparam longint ANNOUNCE_PHASE_FX = 6400;
  localparam longint RELEASE_PHASE_FX = 32768;
  localparam int STEP_DERIVE_CLOCKS = 3;
  localparam int STEP_OUTCOME_CLOCKS = 79;
  localparam int TAG_SEEN_CLOCKS = 3;
  // A released frame of the largest size, stepped so that it still fits, so
  // that it overruns its shortened cycle, late after u, across a skipped
  // boundary and across a jump. The end is judged with 20 ns of rounding
  // past the cycle, and 60 ns before it for the announcement's 5 clocks.
  localparam int LONG_FIT_NS = 8000;
  localparam int LONG_OVER_STEP_NS = 9500;
  localparam int LONG_SKIP_NS = 12000;
  localparam int LONG_JUMP_NS = 10600;
  localparam int LONG_LATE_OFFSET = 30;
  localparam int LONG_MIN_ABORTS = 4;
  localparam real LONG_OVER_NS = 20.0;
  localparam real LONG_UNDER_NS = 60.0;
  localparam logic [TIME_W+FRAC_W-1:0] ADVANCE_FX = 80'h28000;

  // Clock, reset and node time
  logic clk;
  logic rst_n = 1'b0;
  longint clock_count;
  logic [TIME_W+FRAC_W-1:0] time_fx;
  logic ptp_step;
  logic [TIME_W-1:0] ptp_ns;
  logic [FRAC_W-1:0] ptp_frac;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign ptp_ns   = time_fx[FRAC_W+:TIME_W];
  assign ptp_frac = time_fx[FRAC_W-1:0];

  // Interfaces and units
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_timer_if tmr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_queue_port_if queues (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_commit_if commit_lane (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_depart_if depart (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_port_stat_if stat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_egress_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(OUT_USER_W)
  ) mac (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic swap_event;
  logic swap_break;
  logic resync_event;

  gt_cycle_timer #(
      .PORT(PORT)
  ) u_timer (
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

  gt_egress_scheduler #(
      .PORT(PORT)
  ) u_scheduler (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr        (tmr),
      .queues     (queues),
      .commit_lane(commit_lane),
      .cycle      (cycle),
      .cfg        (cfg),
      .depart     (depart),
      .stat       (stat)
  );

  gt_header_rewriter #(
      .PORT(PORT)
  ) u_rewriter (
      .clk   (clk),
      .rst_n (rst_n),
      .rd    (rd),
      .mac   (mac),
      .depart(depart),
      .cfg   (cfg),
      .stat  (stat)
  );


  logic committed_early[int];

  // Frames of the test
  typedef enum int {
    FATE_QUEUED,
    FATE_SENT,
    FATE_ABORTED,
    FATE_DROPPED,
    FATE_DEMOTED
  } fate_e;

  typedef struct {
    int        length;
    tag_kind_e kind;
    int        offset;
    logic      detnet;
    int        queue;
    longint    target;
    int        be_class;
    fate_e     fate;
    logic      error;
    logic      demoted;
    real       wire_end;
  } frame_t;

  logic [7:0] frame_bytes[int][$];
  frame_t frames[int];
  int next_frame_id;

  // Counters and scenario
  int checks;
  int byte_time_fs;
  real byte_ns;
  int errors;
  int scenario;
  int lead_ns;
  int allow_ns;
  int sent_detnet;
  int sent_best_effort;
  int sent_demoted;
  int aborted_frames;
  int dropped_frames;
  int stat_drops;
  int stat_depart_drops;
  int stat_aborts;
  int stat_sent;
  longint class_bytes[NUM_BE_CLASSES];
  longint wire_bytes;
  real count_start;
  logic count_classes;
  logic be_fill;
  longint last_progress;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // Build frame bytes with its tag field at a chosen offset
  function automatic void ipv4_checksum(int id, int offset);
    int sum;
    frame_bytes[id][offset+10] = 8'h00;
    frame_bytes[id][offset+11] = 8'h00;
    sum = 0;
    for (int i = 0; i < 20; i += 2) begin
      sum += {frame_bytes[id][offset+i], frame_bytes[id][offset+i+1]};
    end
    while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
    frame_bytes[id][offset+10] = 8'(~sum >> 8);
    frame_bytes[id][offset+11] = 8'(~sum);
  endfunction

  function automatic int make_frame(input logic detnet, input int length, input int queue,
                                    input longint target, input int be_class);
    int id;
    frame_t f;
    int pick;
    id = next_frame_id;
    next_frame_id = (next_frame_id + 1) % BUF_CELLS;
    frame_bytes[id] = {};
    for (int i = 0; i < length; i++) begin
      frame_bytes[id].push_back(8'($urandom));
    end
    f.length = length;
    f.detnet = detnet;
    f.queue = queue;
    f.target = target;
    f.be_class = be_class;
    f.fate = FATE_QUEUED;
    f.error = 1'b0;
    f.demoted = 1'b0;
    f.wire_end = 0.0;
    pick = $urandom_range(0, IP_EN ? 2 : 0);
    if (pick == 0) begin
      f.kind   = TAG_MPLS;
      f.offset = $urandom_range(14, (length < 129) ? length - 4 : 125);
    end else if (pick == 1) begin
      f.kind = TAG_IPV4;
      f.offset = $urandom_range(14, (length < 136) ? length - 20 : 116);
      frame_bytes[id][f.offset] = 8'h45;
      ipv4_checksum(id, f.offset);
    end else begin
      f.kind = TAG_IPV6;
      f.offset = $urandom_range(14, (length < 128) ? length - 2 : 126);
      frame_bytes[id][f.offset] = {4'h6, frame_bytes[id][f.offset][3:0]};
    end
    if (!detnet && ($urandom_range(0, 3) == 0)) begin
      f.kind = TAG_NONE;
    end
    if (!detnet && ($urandom_range(0, 40) == 0)) begin
      f.error = 1'b1;
    end
    frames[id] = f;
    return id;
  endfunction

  // Expected bytes at the MAC, written independently of the rewriter's method
  function automatic void expected_bytes(input int id, output logic [7:0] data[$]);
    frame_t f;
    int o;
    logic [2:0] tc;
    logic [5:0] dscp;
    logic marked;
    f = frames[id];
    data = frame_bytes[id];
    o = f.offset;
    marked = f.detnet;
    if (f.demoted) begin
      tc   = cfg.port_cfg[PORT][0].demote_tc;
      dscp = cfg.port_cfg[PORT][0].demote_dscp;
    end else begin
      tc   = 3'(f.queue);
      dscp = cfg.port_cfg[PORT][0].cycle_to_dscp[f.queue];
    end
    if (!marked) begin
      return;
    end
    if (f.kind == TAG_MPLS) begin
      data[o+2] = {data[o+2][7:4], tc, data[o+2][0]};
    end else if (f.kind == TAG_IPV4) begin
      int sum;
      data[o+1] = {dscp, data[o+1][1:0]};
      data[o+10] = 8'h00;
      data[o+11] = 8'h00;
      sum = 0;
      for (int i = 0; i < 20; i += 2) begin
        sum += {data[o+i], data[o+i+1]};
      end
      while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
      data[o+10] = 8'(~sum >> 8);
      data[o+11] = 8'(~sum);
    end else if (f.kind == TAG_IPV6) begin
      data[o]   = {data[o][7:4], dscp[5:2]};
      data[o+1] = {dscp[1:0], data[o+1][5:0]};
    end
  endfunction

  // Queue manager model: heads follow a dequeue from the clock after it
  int queue_frames[QUEUES_PER_PORT][$];
  int flush_wait;
  logic [MAX_N-1:0] flush_mask_q;
  logic flush_demote_q;
  logic [BE_CLASS_W-1:0] flush_class_q;

  function automatic desc_t frame_desc(input int id);
    desc_t d;
    d = '0;
    d.head_cell = CELL_W'(id);
    d.length = LEN_W'(frames[id].length);
    d.tag = TAG_W'(frames[id].target);
    d.tag_loc.kind = frames[id].kind;
    d.tag_loc.offset = TAG_OFFSET_W'(frames[id].offset);
    d.detnet = frames[id].detnet;
    return d;
  endfunction

  task automatic retire_queue(input int q, input logic demote, input int be_class);
    while (queue_frames[q].size() > 0) begin
      int id;
      id = queue_frames[q].pop_front();
      if (demote) begin
        frames[id].demoted = 1'b1;
        frames[id].fate = FATE_DEMOTED;
        queue_frames[NUM_BE_CLASSES+be_class].push_back(id);
      end else begin
        frames[id].fate = FATE_DROPPED;
        dropped_frames++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_wait <= 0;
      queues.flush_done <= 1'b0;
      queues.nonempty <= '0;
    end else begin
      // Dequeue
      if (queues.deq_valid) begin
        int q;
        int id;
        q = int'(queues.deq_queue);
        if (queue_frames[q].size() == 0) begin
          fail($sformatf("dequeue from empty queue %0d", q));
        end else begin
          id = queue_frames[q].pop_front();
          if (queues.deq_op == DEQ_SEND) pace_send(id);
          if (queues.deq_op == DEQ_DROP) begin
            frames[id].fate = FATE_DROPPED;
            dropped_frames++;
          end else if (queues.deq_op == DEQ_DEMOTE) begin
            frames[id].demoted = 1'b1;
            queue_frames[NUM_BE_CLASSES+cfg.port_cfg[PORT][0].demote_class].push_back(id);
          end
        end
      end

      // Flush after a few clocks
      queues.flush_done <= 1'b0;
      if (queues.flush_valid) begin
        flush_wait     <= FLUSH_CLOCKS;
        flush_mask_q   <= queues.flush_mask;
        flush_demote_q <= queues.flush_demote;
        flush_class_q  <= queues.flush_class;
      end else if (flush_wait == 1) begin
        for (int q = 0; q < MAX_N; q++) begin
          if (flush_mask_q[q]) begin
            retire_queue(q, flush_demote_q, int'(flush_class_q));
          end
        end
        queues.flush_done <= 1'b1;
        flush_wait <= 0;
      end else if (flush_wait > 1) begin
        flush_wait <= flush_wait - 1;
      end

      // Show heads from the state after this clock's dequeue on the next clock
      for (int q = 0; q < QUEUES_PER_PORT; q++) begin
        queues.head[q] <= (queue_frames[q].size() > 0) ? frame_desc(queue_frames[q][0]) : '0;
        queues.nonempty[q] <= (queue_frames[q].size() > 0);
      end
    end
  end

  // Read lane model: fixed latency, then one beat a clock while ready
  typedef struct {
    int           id;
    longint       due;
    egress_meta_t meta;
  } read_job_t;

  read_job_t read_jobs[$];
  logic reading;
  int read_beat;
  read_job_t read_job;
  logic commit_ready_q;

  logic commit_hold = 1'b0;
  int early_commits;

  always @(posedge clk) commit_ready_q <= ($urandom_range(0, 9) != 0);
  always_comb begin
    commit_lane.ready = '0;
    commit_lane.ready[PORT] = rst_n && commit_ready_q && !commit_hold;
  end

  always @(posedge clk) begin
    if (rst_n && commit_lane.valid[PORT] && commit_lane.ready[PORT]) begin
      commit_t c;
      int id;
      c  = commit_lane.commit[PORT];
      id = int'(c.desc.head_cell);
      if (c.discard) begin
        frames[id].fate = FATE_DROPPED;
        dropped_frames++;
        pace_drop(id);
      end else begin
        read_job_t job;
        job.id = id;
        job.due = clock_count + READ_LATENCY;
        job.meta.tag_loc = c.desc.tag_loc;
        job.meta.cycle_id = c.cycle_id;
        job.meta.rewrite = c.rewrite;
        read_jobs.push_back(job);
        if ((c.rewrite == REWRITE_CYCLE) && (frames[id].target == timer_bcount + 1)) begin
          early_commits++;
          committed_early[id] = 1'b1;
        end
        checks++;
        if (c.rewrite != (frames[id].detnet ? (frames[id].demoted ? REWRITE_DEMOTED :
                                                REWRITE_CYCLE) : REWRITE_NONE)) begin
          fail($sformatf("frame %0d committed with rewrite %0d", id, c.rewrite));
        end
      end
    end
  end

  always_comb begin
    rd.valid = reading;
    rd.data  = '0;
    rd.keep  = '0;
    rd.last  = 1'b0;
    rd.error = 1'b0;
    rd.meta  = read_job.meta;
    if (reading) begin
      int base;
      int length;
      base   = read_beat * BEAT_BYTES;
      length = frames[read_job.id].length;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (base + i < length) begin
          rd.data[8*i+:8] = frame_bytes[read_job.id][base+i];
          rd.keep[i] = 1'b1;
        end
      end
      rd.last  = (base + BEAT_BYTES >= length);
      rd.error = rd.last && frames[read_job.id].error;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_beat <= 0;
    end else if (reading && rd.ready) begin
      if (rd.last) begin
        reading <= 1'b0;
      end
      read_beat <= read_beat + 1;
    end else if (!reading && (read_jobs.size() > 0) && (read_jobs[0].due <= clock_count)) begin
      read_job  <= read_jobs.pop_front();
      reading   <= 1'b1;
      read_beat <= 0;
    end
  end

  // MAC model: line rate on the wire, takes a new frame only with little backlog
  real wire_free;
  real wire_taken_end;
  real stall_start;
  real stall_end;
  logic mac_in_frame;
  int mac_beat;
  int mac_frame;
  logic [7:0] mac_data[$];

  function automatic real now_ns();
    return real'(clock_count) * CLOCK_NS;
  endfunction

  // Ready follows registered state only, so it never moves on a clock edge
  logic mac_room_q;
  real mac_room_ns = MAC_ROOM_NS;
  logic mac_closed = 1'b0;
  assign mac.tready = rst_n && (mac_in_frame || (mac_room_q && !mac_closed));

  // Boundaries and cycle seen by the scheduler, in test time. Each boundary
  // also gets the clock on which it fell due, the first whose node time is
  // at or past it, found back from its take in the node times of recent clocks.
  localparam int NODE_RING = 64;

  real boundary_at[longint];
  longint due_clock[longint];
  longint take_clock[longint];
  logic bank_at[longint];
  longint timer_bcount;
  logic [TIME_W-1:0] node_ring[NODE_RING];
  int early_deferred[$];

  always @(posedge clk) begin
    node_ring[clock_count%NODE_RING] = ptp_ns;
    if (rst_n && tmr.boundary && tmr.boundary_ready) begin
      longint boundary_ns;
      boundary_at[longint'(tmr.bcount)] = now_ns();
      take_clock[longint'(tmr.bcount)] = clock_count;
      bank_at[longint'(tmr.bcount)] = tmr.bank;
      timer_bcount <= longint'(tmr.bcount);
      boundary_ns = longint'(ptp_ns) - (longint'(ptp_ns) % TC_NS);
      for (longint c = clock_count; c > clock_count - NODE_RING + 1; c--) begin
        if ((longint'(node_ring[c%NODE_RING]) >= boundary_ns) &&
            (longint'(node_ring[(c-1)%NODE_RING]) < boundary_ns)) begin
          due_clock[longint'(tmr.bcount)] = c;
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_in_frame <= 1'b0;
      mac_room_q   <= 1'b0;
    end else if (mac.tvalid && mac.tready) begin
      if (!mac_in_frame) begin
        mac_data  = {};
        mac_frame = -1;
      end
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (mac.tkeep[i]) mac_data.push_back(mac.tdata[8*i+:8]);
      end
      mac_in_frame <= !mac.tlast;
      if (mac.tlast) begin
        mac_frame_done(mac.tuser[0]);
      end
    end
    if (rst_n) begin
      mac_room_q <= ((wire_free - now_ns()) < mac_room_ns) &&
          !((now_ns() >= stall_start) && (now_ns() < stall_end));
    end
  end

  // Match a finished frame with the oldest one the read lane sent
  int mac_order[$];
  int debug_left = 5;

  always @(posedge clk) begin
    if (rst_n && rd.valid && rd.ready && (read_beat == 0)) begin
      mac_order.push_back(read_job.id);
    end
  end

  task automatic mac_frame_done(input logic abort);
    int id;
    logic [7:0] want[$];
    real start;
    checks++;
    // Frames dropped at departure never reach the MAC, so skip them in order
    while (mac_order.size() > 0) begin
      id = mac_order.pop_front();
      if (frames[id].length == mac_data.size()) begin
        expected_bytes(id, want);
        if (want == mac_data) break;
        if (debug_left > 0) begin
          debug_left--;
          $display("frame %0d kind %0d offset %0d detnet %0d queue %0d length %0d", id,
                   frames[id].kind, frames[id].offset, frames[id].detnet, frames[id].queue,
                   frames[id].length);
          for (int i = 0; i < mac_data.size(); i++) begin
            if (want[i] != mac_data[i])
              $display(
                  "  byte %0d want %h got %h orig %h", i, want[i], mac_data[i], frame_bytes[id][i]
              );
          end
        end
      end
      if (!frames[id].detnet || frames[id].demoted) begin
        fail($sformatf("best-effort frame %0d missing at the MAC", id));
      end
      frames[id].fate = FATE_DROPPED;
      dropped_frames++;
      id = -1;
    end
    if (id < 0) begin
      fail($sformatf("MAC frame of %0d bytes matches no expected frame", mac_data.size()));
      return;
    end
    // The wire starts with the first beat, as the egress page's K does
    start = first_taken_at.exists(id) ? real'(first_taken_at[id]) * CLOCK_NS : now_ns();
    if (wire_free > start) start = wire_free;
    if ((start >= stall_start) && (start < stall_end)) start = stall_end;
    wire_free = start + real'(frames[id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
    frames[id].wire_end = wire_free;
    last_progress = clock_count;
    if (abort) begin
      frames[id].fate = FATE_ABORTED;
      aborted_frames++;
      if (!frames[id].error && !(frames[id].detnet && !frames[id].demoted)) begin
        fail($sformatf("best-effort frame %0d aborted without a data error", id));
      end
      return;
    end
    if (frames[id].error) begin
      fail($sformatf("frame %0d with a data error was not aborted", id));
    end
    frames[id].fate = FATE_SENT;
    if (frames[id].detnet && !frames[id].demoted) begin
      sent_detnet++;
      // An early frame can end before its boundary is taken, so its start is
      // judged at the end against the clock its boundary fell due
      if (committed_early.exists(id) && (frames[id].target == timer_bcount + 1)) begin
        early_deferred.push_back(id);
      end else if (frames[id].target != timer_bcount) begin
        fail($sformatf(
             "DetNet frame %0d for boundary count %0d left in %0d",
             id,
             frames[id].target,
             timer_bcount
             ));
      end
    end else if (frames[id].detnet) begin
      sent_demoted++;
    end else begin
      sent_best_effort++;
      if (count_classes) begin
        class_bytes[frames[id].be_class] += frames[id].length;
        wire_bytes += frames[id].length + WIRE_OVERHEAD_BYTES;
      end
    end
  endtask

  // Count the units' own events
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat.drop_valid) stat_drops++;
      if (stat.depart_drop_valid) stat_depart_drops++;
      if (stat.abort_valid) stat_aborts++;
      if (stat.sent_valid) stat_sent++;
    end
  end

  // Count stale and boundary drops, and the discarded commits behind the latter
  int stale_drops;
  int boundary_drops;
  int discard_commits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (stat.drop_valid && (stat.drop_reason == DROP_STALE)) stale_drops++;
      if (stat.drop_valid && (stat.drop_reason == DROP_BOUNDARY)) boundary_drops++;
      if (commit_lane.valid[PORT] && commit_lane.ready[PORT] && commit_lane.commit[PORT].discard) begin
        discard_commits++;
        checks++;
        if (commit_lane.commit[PORT].rewrite != REWRITE_CYCLE) begin
          fail($sformatf("discarded commit of frame %0d with rewrite %0d",
                         commit_lane.commit[PORT].desc.head_cell, commit_lane.commit[PORT].rewrite));
        end
      end
    end
  end

  // Departure monitor
  localparam int FRONT_STAGES = 4;
  localparam int WINDOW_FIRST = 5;
  localparam int WINDOW_LAST = 9;

  // Follow each beat through the rewriter's front stages, which advance exactly when rd.ready is
  // high, so the clock on which a frame's first or last beat enters the last stage is known
  int front_id[FRONT_STAGES];
  logic front_valid[FRONT_STAGES];
  logic front_first[FRONT_STAGES];
  logic front_last[FRONT_STAGES];
  int entered_prev;
  logic last_valid;
  int last_id;
  int buffer_beats;
  int dropped_at_departure[int];
  int passing[$];
  logic mac_first_prev;
  int mac_first_prev_id;
  int mac_current_id;
  longint first_taken_at[int];
  longint last_entered_at[int];
  longint first_entered_at[int];
  longint third_stage_at[int];
  logic started_ahead[int];
  rewrite_e read_rewrite[int];
  longint forward_steps[$];
  longint drain_units;
  int race_with_take;
  int race_alone;
  int window_checks;
  int window_aborts;

  // The release of early frames as the rewriter sees it, registered once more
  logic release_open_q;
  logic [TAG_W-1:0] release_tag_q;

  // An early frame with its first beat in the given stage, released ahead of
  // its boundary while the release is open for its tag
  function automatic logic released_ahead(input int stage);
    int id;
    if (!front_valid[stage] || !front_first[stage]) return 1'b0;
    id = front_id[stage];
    if ((read_rewrite[id] != REWRITE_CYCLE) || !committed_early.exists(id)) return 1'b0;
    return release_open_q && (TAG_W'(frames[id].target) == release_tag_q);
  endfunction

  // An early frame waits with its first beat in the given stage until it is
  // released ahead, or else until the boundary into its cycle is reported and
  // the limits have followed it
  function automatic logic early_held(input int stage);
    int id;
    if (!front_valid[stage] || !front_first[stage]) return 1'b0;
    id = front_id[stage];
    if (read_rewrite[id] != REWRITE_CYCLE) return 1'b0;
    if (released_ahead(stage)) return 1'b0;
    return (TAG_W'(frames[id].target) == TAG_W'(depart.tag_now + 1'b1)) ||
        ((TAG_W'(frames[id].target) == depart.tag_now) && depart.check_hold);
  endfunction

  // Wire time of a frame in sixteenths of a byte time
  function automatic longint wire_units(input int id);
    return longint'(frames[id].length + WIRE_OVERHEAD_BYTES) * 16;
  endfunction

  // Expect an abort when the last beat enters while the limits read 0 after a forward step. A
  // frame released ahead keeps the next cycle's checks to its last beat and is never aborted so.
  function automatic logic window_abort_due(input int id);
    longint entered;
    longint held;
    if (started_ahead.exists(id)) return 1'b0;
    entered = last_entered_at[id];
    held = first_taken_at.exists(id) ? entered - first_taken_at[id] : 0;
    foreach (forward_steps[i]) begin
      if ((entered >= forward_steps[i] + WINDOW_FIRST) &&
          (entered <= forward_steps[i] + WINDOW_LAST)) begin
        // A one-beat frame always ends past a bound of 0, a longer one once the MAC holds part
        if (frames[id].length <= BEAT_BYTES) return 1'b1;
        if ((held > 0) && (wire_units(id) > drain_units * held)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Departure check of the egress page, from the bench's own wire and
  // boundary times. The frame's room is at most the time to the boundary
  // less the guard, so a frame whose wire time left on the MAC, frames ahead
  // not started and own wire time pass that room by more than four clocks of
  // drain must be dropped. Two clocks and 1 ns cover the reporting and
  // rounding. From a PTP step until the next boundary but one the bench's
  // boundary times are not known, and no frame is judged.
  logic drop_due_prev;
  string drop_due_text;
  longint judged_from_bcount;
  int depart_judged;
  int depart_due;
  int depart_due_by_ahead;

  function automatic logic departure_due(input int id);
    real backlog;
    real ahead_ns;
    real wire_ns;
    real room;
    logic due;
    if (timer_bcount < judged_from_bcount) return 1'b0;
    if (!boundary_at.exists(timer_bcount)) return 1'b0;
    backlog = (wire_taken_end > now_ns()) ? wire_taken_end - now_ns() : 0.0;
    ahead_ns = 0.0;
    foreach (passing[i]) ahead_ns += real'(frames[passing[i]].length + WIRE_OVERHEAD_BYTES) * byte_ns;
    wire_ns = real'(frames[id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
    room = to_boundary_ns() - real'(GUARD_NS) - 4.0 * CLOCK_NS;

    // An early frame released ahead is checked against the length of the
    // cycle it waits for, counted from now, up to the clock the limits follow
    // the boundary. Its room is taken as the longer of the two.
    if (committed_early.exists(id)) begin
      if (longint'(frames[id].target) > timer_bcount) room += real'(TC_NS);
      else if (room < real'(TC_NS) - real'(GUARD_NS) - 4.0 * CLOCK_NS) begin
        room = real'(TC_NS) - real'(GUARD_NS) - 4.0 * CLOCK_NS;
      end
    end
    depart_judged++;
    due = backlog + ahead_ns + wire_ns > room + DEPART_TOLERANCE_NS;
    if (due) begin
      checks++;
      depart_due++;
      // Without the frames ahead the frame would pass even the shortest room
      if (backlog + wire_ns + DEPART_ROOM_SHORT_NS <= room - DEPART_TOLERANCE_NS) depart_due_by_ahead++;
      drop_due_text = $sformatf("wire left %0.1f ns, frames ahead %0.1f ns, own %0.1f ns, room %0.1f ns",
                                backlog, ahead_ns, wire_ns, room);
    end
    return due;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < FRONT_STAGES; i++) front_valid[i] = 1'b0;
      drop_due_prev = 1'b0;
      release_open_q = 1'b0;
      release_tag_q = '0;
      entered_prev = -1;
      last_valid = 1'b0;
      buffer_beats = 0;
      passing = {};
      mac_first_prev = 1'b0;
      mac_current_id = -1;
    end else begin
      longint want;
      int entered_now;

      // Check the wire time returned for the frames taken or dropped on the clock before
      want = 0;
      if (mac_first_prev) want += wire_units(mac_first_prev_id);
      if (stat.depart_drop_valid) begin
        if (entered_prev < 0) begin
          fail("departure drop reported with no first beat entering the last stage");
        end else begin
          want += wire_units(entered_prev);
          dropped_at_departure[entered_prev] = 1;
          pace_drop(entered_prev);
          if (read_rewrite[entered_prev] != REWRITE_CYCLE) begin
            fail($sformatf("frame %0d dropped at departure unchecked", entered_prev));
          end
          if (mac_first_prev) race_with_take++;
          else race_alone++;
        end
      end else if (entered_prev >= 0) begin
        passing.push_back(entered_prev);
        if (drop_due_prev) begin
          fail($sformatf("DetNet frame %0d passed the departure check: %s", entered_prev,
                         drop_due_text));
        end
      end
      drop_due_prev = 1'b0;
      checks++;
      if (depart.taken_valid != (mac_first_prev || stat.depart_drop_valid)) begin
        fail($sformatf(
             "taken_valid %0d, expected %0d",
             depart.taken_valid,
             mac_first_prev || stat.depart_drop_valid
             ));
      end else if (depart.taken_valid && (longint'(depart.taken_wire) != want)) begin
        fail($sformatf(
             "taken wire time %0d, expected %0d (MAC took %0d, drop %0d)",
             depart.taken_wire,
             want,
             mac_first_prev ? mac_first_prev_id : -1,
             stat.depart_drop_valid ? entered_prev : -1
             ));
      end

      // Frames reach the MAC in the order they passed the departure check
      mac_first_prev = 1'b0;
      if (mac.tvalid && mac.tready && !mac_in_frame) begin
        if (passing.size() == 0) begin
          fail("MAC took a first beat of no frame that passed the departure check");
          mac_current_id = -1;
        end else begin
          mac_current_id = passing.pop_front();
          pace_take(mac_current_id);
          mac_first_prev = 1'b1;
          mac_first_prev_id = mac_current_id;
          first_taken_at[mac_current_id] = clock_count;

          // The frame leaves the sent frames for the wire time the MAC has left
          if (wire_taken_end < now_ns()) wire_taken_end = now_ns();
          wire_taken_end += real'(frames[mac_current_id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
          pace_pending -= real'(frames[mac_current_id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
        end
      end
      if (mac.tvalid && mac.tready && mac.tlast && (mac_current_id >= 0)) begin
        logic due;
        due = (read_rewrite[mac_current_id] == REWRITE_CYCLE) && window_abort_due(mac_current_id);
        if (due) begin
          window_checks++;
          checks++;
          if (mac.tuser[0]) begin
            window_aborts++;
          end else begin
            fail($sformatf(
                 "DetNet frame %0d not aborted, last beat in on clock %0d, limits at 0",
                 mac_current_id,
                 last_entered_at[mac_current_id]
                 ));
          end
        end
      end

      // Move the stages and note the beat entering the last stage. The
      // pipeline advances while the output buffer holds fewer than two beats.
      // With rd.ready low it still moves its fourth stage into the last one
      // while an early frame is held in the third stage, unless that would
      // put a checked first beat right behind another or into a step hold.
      entered_now = -1;
      begin
        logic advance;
        logic move_fourth;
        advance = buffer_beats < 2;
        checks++;
        if (rd.ready && !advance) fail("read data taken with the rewriter's output buffer full");
        move_fourth = advance && (rd.ready || (early_held(2) && !(front_valid[FRONT_STAGES-1] &&
            front_first[FRONT_STAGES-1] && (read_rewrite[front_id[FRONT_STAGES-1]] == REWRITE_CYCLE) &&
            ((entered_prev >= 0) || (depart.check_hold && !released_ahead(FRONT_STAGES - 1))))));
        if (advance) begin
          if (last_valid && !dropped_at_departure.exists(last_id)) buffer_beats++;
          last_valid = 1'b0;
        end
        if (front_valid[2] && front_first[2] && !third_stage_at.exists(front_id[2])) begin
          third_stage_at[front_id[2]] = clock_count;
        end
        if (move_fourth && front_valid[FRONT_STAGES-1]) begin
          if (front_first[FRONT_STAGES-1]) begin
            entered_now = front_id[FRONT_STAGES-1];
            first_entered_at[entered_now] = clock_count;
            if (released_ahead(FRONT_STAGES - 1)) started_ahead[entered_now] = 1'b1;
            if (read_rewrite[entered_now] == REWRITE_CYCLE) drop_due_prev = departure_due(entered_now);
          end
          if (front_last[FRONT_STAGES-1]) last_entered_at[front_id[FRONT_STAGES-1]] = clock_count;
          last_valid = 1'b1;
          last_id = front_id[FRONT_STAGES-1];
        end
        if (move_fourth) front_valid[FRONT_STAGES-1] = 1'b0;
        if (mac.tvalid && mac.tready) buffer_beats--;
      end
      if (rd.ready) begin
        for (int i = FRONT_STAGES - 1; i > 0; i--) begin
          front_valid[i] = front_valid[i-1];
          front_id[i]    = front_id[i-1];
          front_first[i] = front_first[i-1];
          front_last[i]  = front_last[i-1];
        end
        front_valid[0] = rd.valid;
        front_id[0]    = read_job.id;
        front_first[0] = (read_beat == 0);
        front_last[0]  = rd.last;
        if (rd.valid && (read_beat == 0)) read_rewrite[read_job.id] = read_job.meta.rewrite;
      end
      entered_prev = entered_now;
      release_open_q = depart.release_open;
      release_tag_q = depart.release_tag;
    end
  end

  // Note the clock of each forward step as the timer samples it
  longint step_delta_q;

  always @(posedge clk) begin
    if (rst_n && ptp_step && (step_delta_q > 0)) forward_steps.push_back(clock_count);
    if (rst_n && ptp_step) judged_from_bcount = timer_bcount + 2;
  end

  // Traffic: DetNet frames for the next cycles within a byte share, best effort to saturate
  int   detnet_bytes[longint];
  int   dmax;
  logic traffic_on;

  always @(posedge clk) begin
    if (rst_n && traffic_on && cycle.running[PORT] && ($urandom_range(0, 7) == 0)) begin
      int d;
      longint target;
      int length;
      int queue;
      int id;
      d = $urandom_range(1, dmax);
      target = longint'(cycle.bcount[PORT]) + d;
      queue = (int'(cycle.cycle_id[PORT]) + d) % int'(cycle.n[PORT]);
      length = ($urandom_range(0, 3) == 0) ? $urandom_range(60, 1500) : $urandom_range(60, 200);
      if (!detnet_bytes.exists(target)) detnet_bytes[target] = 0;
      if (detnet_bytes[target] + length + WIRE_OVERHEAD_BYTES <= DETNET_SHARE_BYTES) begin
        detnet_bytes[target] += length + WIRE_OVERHEAD_BYTES;
        id = make_frame(1'b1, length, queue, target, 0);
        queue_frames[queue].push_back(id);
      end
    end
    if (rst_n && be_fill) begin
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        if (queue_frames[NUM_BE_CLASSES+c].size() < 8) begin
          int id;
          id = make_frame(1'b0, $urandom_range(60, 1518), NUM_BE_CLASSES + c, 0, c);
          frames[id].error = 1'b0;
          queue_frames[NUM_BE_CLASSES+c].push_back(id);
        end
      end
    end
    if (rst_n && traffic_on && ($urandom_range(0, 3) == 0)) begin
      int be_total;
      be_total = 0;
      for (int c = 0; c < NUM_BE_CLASSES; c++) be_total += queue_frames[NUM_BE_CLASSES+c].size();
      if (be_total < BE_BACKLOG) begin
        int c;
        int id;
        c = $urandom_range(0, NUM_BE_CLASSES - 1);
        id = make_frame(
          1'b0,
          ($urandom_range(
              0, 1
          ) == 0) ? $urandom_range(
              60, 1518
          ) : $urandom_range(
              60, 300
          ),
          NUM_BE_CLASSES + c,
          0,
          c
        );
        queue_frames[NUM_BE_CLASSES+c].push_back(id);
      end
    end
  end

  // Scenario feeds: one-beat frames of mixed lengths, or four-beat DetNet frames back to back
  logic race_feed;
  logic bound_feed;

  always @(posedge clk) begin
    if (rst_n && race_feed && cycle.running[PORT]) begin
      int queue;
      int length;
      int id;
      queue = int'(cycle.cycle_id[PORT]);
      if ($urandom_range(0, 5) == 0) begin
        length = $urandom_range(SHORT_MIN_LEN, BEAT_BYTES);
        id = make_frame(1'b1, length, queue, longint'(cycle.bcount[PORT]), 0);
        queue_frames[queue].push_back(id);
      end
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        if (queue_frames[NUM_BE_CLASSES+c].size() < 4) begin
          length = $urandom_range(SHORT_MIN_LEN, BEAT_BYTES);
          id = make_frame(1'b0, length, NUM_BE_CLASSES + c, 0, c);
          queue_frames[NUM_BE_CLASSES+c].push_back(id);
        end
      end
    end
    if (rst_n && bound_feed && cycle.running[PORT]) begin
      int queue;
      int length;
      int id;
      queue = int'(cycle.cycle_id[PORT]);
      if (queue_frames[queue].size() < 3) begin
        length = $urandom_range(3 * BEAT_BYTES + 1, 4 * BEAT_BYTES);
        id = make_frame(1'b1, length, queue, longint'(cycle.bcount[PORT]), 0);
        queue_frames[queue].push_back(id);
      end
    end
  end

  // Clock count, node time and watchdog
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (rst_n && (clock_count - last_progress > WATCHDOG_CLOCKS)) begin
      $fatal(1, "TEST FAILED no frame left for %0d clocks", WATCHDOG_CLOCKS);
    end
    if (clock_count > MAX_CLOCKS) begin
      $fatal(1, "TEST FAILED clock bound reached");
    end
  end

  task automatic run_clocks(input int count);
    repeat (count) begin
      @(posedge clk);
      #1;
      time_fx  = time_fx + 80'h28000;
      ptp_step = 1'b0;
    end
  endtask

  task automatic step_time(input longint delta_ns);
    @(posedge clk);
    #1;
    time_fx = time_fx + 80'h28000 + 80'($signed(delta_ns) <<< FRAC_W);
    ptp_step = 1'b1;
    step_delta_q = delta_ns;
    run_clocks(1);
  endtask

  // Time until the next boundary in test time, from the clock the last one was taken
  function automatic real to_boundary_ns();
    return boundary_at[timer_bcount] - 4 * CLOCK_NS + real'(TC_NS) - now_ns();
  endfunction

  // Pacing model of the egress page. The busy time is the wire time the MAC
  // has left plus every frame sent and not yet taken by the MAC, or the
  // allowance term while a frame owns it. A frame sent starts at the later of
  // now plus the allowance and the busy time, and lasts its wire time at the
  // port's byte time. A frame that the busy time does not cover by the
  // allowance, less four clocks, owns the allowance term until its first beat
  // is taken, and the frames sent meanwhile add to it.
  //
  // The scheduler decides the owner case on busy time read up to four clocks
  // of drain high, so near the threshold it may leave the term with the older
  // owner, which reaches the MAC sooner and clears the term sooner. Two terms
  // are kept for this. The high one takes the owner case on the exact busy
  // time and bounds a send from late. The low one takes it only when the
  // stale reading agrees and bounds a send from early.
  logic pace_check;
  real pace_pending;
  real pace_term[2];
  int pace_owner[2];
  int pace_last_id;
  real pace_low;
  real pace_high;
  int pace_sends;
  int pace_paced;
  int pace_owner_splits;

  localparam int PACE_LOW = 0;
  localparam int PACE_HIGH = 1;

  function automatic real pace_backlog_end();
    return ((wire_taken_end > now_ns()) ? wire_taken_end : now_ns()) + pace_pending;
  endfunction

  // Start of a frame sent now by one of the two terms, and that term's update
  function automatic real pace_commit(input int side, input real backlog_end, input real wire_ns);
    real start;
    real stale_ns;
    logic owns;
    start = (backlog_end > now_ns() + real'(allow_ns)) ? backlog_end : now_ns() + real'(allow_ns);
    if ((pace_owner[side] >= 0) && (pace_term[side] > start)) start = pace_term[side];
    stale_ns = (side == PACE_LOW) ? real'(PACE_STALE_CLOCKS) * CLOCK_NS : 0.0;
    owns = now_ns() + real'(allow_ns) > backlog_end + stale_ns - 4.0 * CLOCK_NS;
    if (owns) begin
      if ((pace_owner[side] < 0) || (pace_term[side] < now_ns() + real'(allow_ns))) begin
        pace_term[side] = now_ns() + real'(allow_ns);
      end
      pace_term[side] += wire_ns;
      pace_owner[side] = pace_last_id;
    end else if (pace_owner[side] >= 0) begin
      pace_term[side] += wire_ns;
    end
    return start;
  endfunction

  task automatic pace_send(input int id);
    real backlog_end;
    real start_low;
    real start_high;
    real ahead_low;
    real ahead;
    real finish;
    real wire_ns;
    wire_ns = real'(frames[id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
    backlog_end = pace_backlog_end();
    pace_last_id = id;
    start_low = pace_commit(PACE_LOW, backlog_end, wire_ns);
    start_high = pace_commit(PACE_HIGH, backlog_end, wire_ns);
    if (pace_owner[PACE_LOW] != pace_owner[PACE_HIGH]) pace_owner_splits++;
    finish = start_low + wire_ns;
    pace_pending += wire_ns;
    ahead_low = start_low - now_ns();
    ahead = start_high - now_ns();
    if (!pace_check) return;
    pace_sends++;
    checks++;
    if (ahead_low >= real'(lead_ns) + PACE_ROUNDING_NS) begin
      fail($sformatf("frame %0d sent %0.1f ns ahead of its start, lead time %0d ns", id,
                     ahead_low, lead_ns));
    end
    checks++;
    if (finish > to_boundary_ns() + now_ns() - real'(GUARD_NS) + PACE_ROUNDING_NS) begin
      fail($sformatf("frame %0d ends %0.1f ns before the boundary, guard %0d ns", id,
                     to_boundary_ns() + now_ns() - finish, GUARD_NS));
    end
    // Within a cycle and away from its end the lead time alone paces the
    // sends at saturation. Bursts after an idle wire have a check of their own.
    if (!owner_check && (now_ns() - boundary_at[timer_bcount] >= PACE_FROM_NS) &&
        (to_boundary_ns() >= PACE_UNTIL_NS)) begin
      pace_paced++;
      checks++;
      if (ahead < pace_low) pace_low = ahead;
      if (ahead > pace_high) pace_high = ahead;
      if (ahead < real'(lead_ns) - PACE_TOLERANCE_NS - PACE_ROUNDING_NS) begin
        fail($sformatf("frame %0d sent late, %0.1f ns ahead of its start against a lead of %0d ns",
                       id, ahead, lead_ns));
      end
    end
  endtask

  // Clear a term whose owner the MAC has taken
  function automatic void pace_take(input int id);
    if ((pace_owner[PACE_HIGH] == id) && owner_check && owner_head_waits &&
        (pace_term[PACE_HIGH] - pace_backlog_end() >= OWNER_DECIDES_NS)) begin
      owner_releases++;
    end
    for (int side = 0; side < 2; side++) begin
      if (pace_owner[side] == id) pace_owner[side] = -1;
    end
  endfunction

  // Allowance owner check. With one class backlogged away from the boundary,
  // a head that starts before the lead time by the high term, less the stale
  // busy time, must be sent within a few clocks. The events where the term
  // decides are counted: a take of the owner while the term would hold a
  // waiting head back well past the busy time, and clocks where the low term
  // holds back a head that the busy time alone would let go.
  logic owner_check;
  logic owner_feed;
  logic owner_head_waits;
  int owner_length;
  int owner_fit_clocks;
  int owner_late_id;
  int owner_live_max;
  int owner_releases;
  int owner_holds;

  function automatic real pace_start_now(input int side);
    real start;
    start = pace_backlog_end();
    if (start < now_ns() + real'(allow_ns)) start = now_ns() + real'(allow_ns);
    if ((pace_owner[side] >= 0) && (pace_term[side] > start)) start = pace_term[side];
    return start;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !owner_check) begin
      owner_fit_clocks = 0;
      owner_head_waits = 1'b0;
    end else begin
      int id;
      real base;
      real room;
      real wire_ns;
      logic settled;
      logic fits;
      id = int'(queues.head[NUM_BE_CLASSES+OWNER_CLASS].head_cell);
      base = pace_backlog_end();
      if (base < now_ns() + real'(allow_ns)) base = now_ns() + real'(allow_ns);
      wire_ns = real'(frames[id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
      room = to_boundary_ns() - real'(GUARD_NS) - OWNER_END_SLACK_NS;
      settled = queues.nonempty[NUM_BE_CLASSES+OWNER_CLASS] &&
          (now_ns() - boundary_at[timer_bcount] >= OWNER_SETTLE_NS) &&
          (pace_start_now(PACE_HIGH) - now_ns() + wire_ns <= room);
      fits = settled && (pace_start_now(PACE_HIGH) - now_ns() + PACE_TOLERANCE_NS +
                         PACE_ROUNDING_NS < real'(lead_ns));
      owner_head_waits = settled && (pace_start_now(PACE_HIGH) - now_ns() >= real'(lead_ns));
      if (settled && (base - now_ns() + PACE_TOLERANCE_NS + PACE_ROUNDING_NS < real'(lead_ns)) &&
          (pace_start_now(PACE_LOW) - now_ns() >= real'(lead_ns) + PACE_ROUNDING_NS)) begin
        owner_holds++;
      end
      if (queues.deq_valid || !fits) begin
        owner_fit_clocks = 0;
      end else begin
        owner_fit_clocks++;
        if (owner_fit_clocks > owner_live_max) owner_live_max = owner_fit_clocks;
        checks++;
        if ((owner_fit_clocks > OWNER_LIVE_CLOCKS) && (owner_late_id != id)) begin
          owner_late_id = id;
          fail($sformatf("frame %0d of %0d bytes fits %0.1f ns ahead of its start but was not sent in %0d clocks",
                         id, frames[id].length, pace_start_now(PACE_HIGH) - now_ns(),
                         OWNER_LIVE_CLOCKS));
        end
      end
    end
  end

  // Keep the owner class backlogged with frames of one length
  always @(posedge clk) begin
    if (rst_n && owner_feed && (queue_frames[NUM_BE_CLASSES+OWNER_CLASS].size() < OWNER_BACKLOG)) begin
      int id;
      id = make_frame(1'b0, owner_length, NUM_BE_CLASSES + OWNER_CLASS, 0, OWNER_CLASS);
      frames[id].error = 1'b0;
      queue_frames[NUM_BE_CLASSES+OWNER_CLASS].push_back(id);
    end
  end

  // A frame dropped at departure or discarded leaves the busy time, which
  // keeps what it was before the drop until the frames sent so far are taken
  function automatic void pace_drop(input int id);
    real backlog_end;
    backlog_end = pace_backlog_end();
    for (int side = 0; side < 2; side++) begin
      if ((pace_owner[side] < 0) || (pace_term[side] < backlog_end)) pace_term[side] = backlog_end;
      pace_owner[side] = pace_last_id;
    end
    pace_pending -= real'(frames[id].length + WIRE_OVERHEAD_BYTES) * byte_ns;
  endfunction

  // Send bursts of the owner class, each after the wire has run dry, so that
  // every burst starts a busy stretch with a frame that owns the allowance term
  task automatic owner_bursts(input longint until_count);
    while (timer_bcount < until_count) begin
      int sends;
      sends = pace_sends;
      owner_feed = 1'b1;
      while ((pace_sends < sends + OWNER_BURST) && (timer_bcount < until_count)) run_clocks(1);
      owner_feed = 1'b0;
      while (((queue_frames[NUM_BE_CLASSES+OWNER_CLASS].size() > 0) ||
              (pace_backlog_end() > now_ns())) && (timer_bcount < until_count)) begin
        run_clocks(1);
      end
      run_clocks(EVENT_SETTLE_CLOCKS);
    end
  endtask

  task automatic wait_boundary(input longint count);
    while (timer_bcount < count) run_clocks(1);
  endtask

  // Queue a burst of DetNet frames for the cycle being sent
  task automatic current_burst(input int count, input int length);
    for (int i = 0; i < count; i++) begin
      int id;
      int queue;
      queue = int'(cycle.cycle_id[PORT]);
      id = make_frame(1'b1, length, queue, longint'(cycle.bcount[PORT]), 0);
      queue_frames[queue].push_back(id);
    end
  endtask

  // Step on a chosen clock around a boundary after its early commits, and
  // judge each early frame by the egress page. The boundary falls due on u,
  // the first clock whose node time is at or past it. It is announced on u-5,
  // or on u-4 when the node time on u is less than 10 a / 256 past it, unless
  // a step derivation starts by then (s+3). An early frame is released ahead
  // when its first beat is checked into the last stage by s+5, three clocks
  // after the announcement or the clock after it reaches the third stage,
  // and otherwise waits until the limits follow its boundary. A released
  // frame leaves whole unless it ends past its cycle in the node time after
  // the step, or a later boundary is taken before its last beat.
  int release_trials;
  longint release_next_ns;
  int release_whole;
  int release_aborted;
  int release_suppressed;
  int behind_ahead;
  int behind_held;
  int stat_step_aborts;

  always @(posedge clk) begin
    if (rst_n && stat.abort_valid && (stat.abort_reason == DROP_PTP_STEP)) stat_step_aborts++;
  end

  // Check where an early frame was checked into the last stage. Released
  // ahead, it moves on from the third stage. Held, it is checked on the
  // clock after the limits follow the take, on s+12 instead while a forward
  // step holds it, and never on the clock after another first beat.
  task automatic judge_entry(input int id, input longint arrive, input longint announce,
                             input logic suppressed, input longint step_at, input logic forward,
                             input longint take, input longint entry_before, output logic ahead,
                             output longint entry);
    entry = ((arrive > announce + 2) ? arrive : announce + 2) + 1;
    ahead = !suppressed && (entry <= step_at + RELEASE_LAST_ENTRY) &&
        (entry <= take + RELEASE_TAKE_ENTRY);
    if (!ahead) begin
      entry = arrive + 1;
      if (entry < take + LATE_ENTRY_CLOCKS + 1) entry = take + LATE_ENTRY_CLOCKS + 1;
      if (entry < entry_before + 2) entry = entry_before + 2;
      if (forward && (entry >= step_at + STEP_HOLD_FIRST) && (entry < step_at + STEP_HOLD_END)) begin
        entry = step_at + STEP_HOLD_END;
      end
    end
    checks++;
    if (!first_entered_at.exists(id)) begin
      fail($sformatf("early frame %0d never reached the last stage", id));
    end else if (first_entered_at[id] != entry) begin
      fail($sformatf("early frame %0d checked into the last stage on clock %0d, expected %0d %0s",
                     id, first_entered_at[id], entry, ahead ? "released ahead" : "held"));
    end
  endtask

  task automatic release_trial(input int offset, input logic forward, input int size_ns,
                               input int released_length, input logic with_behind,
                               input logic next_phase_zero);
    longint target;
    int queue;
    int released;
    int behind;
    longint boundary_ns;
    logic [TIME_W+FRAC_W-1:0] boundary_fx;
    longint due;
    longint phase_fx;
    longint announce;
    logic suppressed;
    longint step_at;
    longint delta;
    logic ahead;
    longint entry;
    logic behind_released;
    real cycle_end_ns;
    logic kept;
    logic passed;
    logic must_abort;
    logic must_leave;
    int aborts_before;
    int step_aborts_before;

    // Start well inside a cycle. After a trial whose cycle was kept, the next
    // boundary is one Tc after that trial's in the node time after its step.
    // Otherwise it is the next one on the grid once the node time is inside a cycle.
    if (release_next_ns == 0) begin
      while (((longint'(ptp_ns) % TC_NS) < RELEASE_FROM_NS) ||
             ((longint'(ptp_ns) % TC_NS) > RELEASE_UNTIL_NS)) begin
        run_clocks(1);
      end
      boundary_ns = (longint'(ptp_ns) / TC_NS + 1) * TC_NS;
    end else begin
      boundary_ns = release_next_ns;
      while (boundary_ns - longint'(ptp_ns) < longint'(TC_NS - RELEASE_UNTIL_NS)) begin
        boundary_ns += TC_NS;
      end
      while (boundary_ns - longint'(ptp_ns) > longint'(TC_NS - RELEASE_FROM_NS)) run_clocks(1);
    end

    // Queue the frames for the next cycle while its queue is empty
    last_progress = clock_count;
    target = longint'(cycle.bcount[PORT]) + 1;
    queue = (int'(cycle.cycle_id[PORT]) + 1) % int'(cycle.n[PORT]);
    checks++;
    if (queue_frames[queue].size() != 0) begin
      fail($sformatf("cycle queue %0d holds %0d frames before the trial", queue,
                     queue_frames[queue].size()));
    end
    released = make_frame(1'b1, released_length, queue, target, 0);
    queue_frames[queue].push_back(released);
    behind = -1;
    if (with_behind) begin
      behind = make_frame(1'b1, $urandom_range((BEHIND_MIN_BEATS - 1) * BEAT_BYTES + 1,
                                               BEHIND_MAX_BEATS * BEAT_BYTES), queue, target, 0);
      queue_frames[queue].push_back(behind);
    end

    // Find u and the announcement from the node time, which advances 2.5 ns a clock
    boundary_fx = (TIME_W + FRAC_W)'(boundary_ns) << FRAC_W;
    due = clock_count + longint'((boundary_fx - time_fx + ADVANCE_FX - 1) / ADVANCE_FX);
    phase_fx = longint'(time_fx + (TIME_W + FRAC_W)'(due - clock_count) * ADVANCE_FX - boundary_fx);
    announce = (phase_fx >= ANNOUNCE_PHASE_FX) ? due - 5 : due - 4;
    step_at = due + offset;
    suppressed = (step_at + STEP_DERIVE_CLOCKS <= announce);

    // Size the step so that the node time of the next trial has the phase it needs
    delta = 0;
    for (int adjust = 0; adjust < 5; adjust++) begin
      longint trial_delta;
      longint phase_after;
      trial_delta = forward ? longint'(size_ns + adjust) : -longint'(size_ns + adjust);
      phase_after = (phase_fx + (trial_delta << FRAC_W)) % longint'(ADVANCE_FX);
      if (phase_after < 0) phase_after += longint'(ADVANCE_FX);
      if ((delta == 0) && (phase_after == (next_phase_zero ? 0 : RELEASE_PHASE_FX))) begin
        delta = trial_delta;
      end
    end
    aborts_before = stat_aborts;
    step_aborts_before = stat_step_aborts;

    // The step is seen on the clock after the one on which it is set up
    while (clock_count < step_at - 1) run_clocks(1);
    $display("trial %0d: step %0d ns on u%0s%0d, announcement on u-%0d%0s, boundary count %0d, frame %0d of %0d B%0s",
             release_trials, delta, (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset,
             due - announce, suppressed ? " (suppressed)" : "", target, released,
             released_length, with_behind ? $sformatf(", frame %0d behind", behind) : "");
    step_time(delta);
    wait_boundary(target);
    while (mac_in_frame || (frames[released].fate == FATE_QUEUED) ||
           (with_behind && (frames[behind].fate == FATE_QUEUED))) begin
      run_clocks(1);
    end
    run_clocks(EVENT_SETTLE_CLOCKS);
    release_trials++;

    // The boundary fell due on u of the schedule before the step
    due_clock[target] = due;
    checks++;
    if (!take_clock.exists(target) || !third_stage_at.exists(released)) begin
      fail($sformatf("boundary count %0d or frame %0d was not seen", target, released));
      return;
    end

    // The first frame is released on the announcement unless the step came first
    judge_entry(released, third_stage_at[released], announce, suppressed, step_at, forward,
                take_clock[target], -1, ahead, entry);
    if (suppressed) release_suppressed++;
    checks++;
    if (!first_taken_at.exists(released) || (first_taken_at[released] != entry + 2)) begin
      fail($sformatf("early frame %0d taken on clock %0d, expected %0d", released,
                     first_taken_at.exists(released) ? first_taken_at[released] : -1, entry + 2));
    end

    // Judge its end against its cycle in the node time after the step, or a later boundary
    kept = forward ? (delta < TC_NS - (step_at + STEP_OUTCOME_CLOCKS - due) * 5 / 2) :
        (-delta < TC_NS + (step_at + STEP_OUTCOME_CLOCKS - due) * 5 / 2);
    release_next_ns = kept ? boundary_ns + TC_NS : 0;
    cycle_end_ns = real'(due) * CLOCK_NS + real'(TC_NS) - real'(phase_fx) / 65536.0 - real'(delta);
    passed = take_clock.exists(target + 1) && last_entered_at.exists(released) &&
        (take_clock[target+1] + TAG_SEEN_CLOCKS <= last_entered_at[released]);
    must_abort = ahead && (passed || (kept && (frames[released].wire_end > cycle_end_ns + LONG_OVER_NS)));
    must_leave = kept && !passed &&
        (frames[released].wire_end < cycle_end_ns - LONG_UNDER_NS);
    $display("  taken on u%0s%0d, checked on u%0s%0d, ends %0.1f ns before its cycle ends%0s",
             (first_taken_at[released] < due) ? "-" : "+",
             (first_taken_at[released] < due) ? due - first_taken_at[released] : first_taken_at[released] - due,
             (first_entered_at[released] < due) ? "-" : "+",
             (first_entered_at[released] < due) ? due - first_entered_at[released] : first_entered_at[released] - due,
             cycle_end_ns - frames[released].wire_end,
             !kept ? " (cycle not kept)" : (passed ? " (a later boundary came first)" : ""));
    checks++;
    if (must_abort) begin
      release_aborted++;
      if (frames[released].fate != FATE_ABORTED) begin
        fail($sformatf("released frame %0d not aborted (fate %0d)", released, frames[released].fate));
      end else if (stat_step_aborts != step_aborts_before + 1) begin
        fail($sformatf("released frame %0d aborted with %0d aborts of reason PTP step", released,
                       stat_step_aborts - step_aborts_before));
      end
    end else if (must_leave) begin
      if (frames[released].fate != FATE_SENT) begin
        fail($sformatf("released frame %0d not sent whole after a step on u%0d (fate %0d)",
                       released, offset, frames[released].fate));
      end else begin
        release_whole++;
      end
      checks++;
      if (stat_aborts != aborts_before) begin
        fail($sformatf("%0d time aborts reported in a trial whose frames fit", stat_aborts - aborts_before));
      end
    end else begin
      fail($sformatf("trial of frame %0d too close to its cycle end to judge", released));
    end

    // The frame behind is released ahead or waits for the limits to follow the boundary
    if (with_behind) begin
      checks++;
      if (!third_stage_at.exists(behind)) begin
        fail($sformatf("frame %0d behind the released one never reached the third stage", behind));
        return;
      end
      judge_entry(behind, third_stage_at[behind], announce, suppressed, step_at, forward,
                  take_clock[target], first_entered_at[released], behind_released, entry);
      if (behind_released) behind_ahead++;
      else behind_held++;
      checks++;
      if (frames[behind].fate != FATE_SENT) begin
        fail($sformatf("frame %0d behind the released one not sent (fate %0d)", behind,
                       frames[behind].fate));
      end
    end
  endtask

  // DWRR order and room of the transmit model. Every best-effort class is
  // backlogged with frames of one length while the port is stopped, so the
  // rules of the egress page give the order of service from the heads that
  // fit. A decision is made only once a head is found to fit, and every head
  // of a decision is judged against one room, so in every decision each head
  // fits, and a current cycle queue head no longer than them is served first.
  // The room of the decisions is held to the commits this bench sees: between
  // clocks it falls by the frame of a commit seen on the clock before and
  // otherwise only with the time to the boundary.
  localparam int ROOM_TC_NS = 2000;
  localparam int ROOM_GUARD_NS = 47;
  localparam int ROOM_BACKLOG = 1400;
  localparam int ROOM_CYCLES = 16;
  localparam int ROOM_MIN_DECISIONS = 1000;
  localparam int DEFICIT_MAX = 262143;
  localparam int ROOM_SET_LENGTH[4] = '{109, 77, 548, 77};
  localparam int ROOM_SET_QUANTUM[4][NUM_BE_CLASSES] = '{
      '{54, 80, 232, 145, 125, 234, 46, 157},
      '{144, 97, 32, 34, 155, 180, 65, 54},
      '{1090, 1031, 1087, 1048, 1063, 1090, 1071, 1012},
      '{150, 153, 147, 151, 149, 152, 148, 153}
  };

  logic room_check = 1'b0;
  logic dwrr_check = 1'b0;
  int room_set;
  int room_min_splits;
  int room_length;
  int room_quantum[NUM_BE_CLASSES];
  int room_prev;
  logic room_prev_valid;
  int room_commit_prev;
  int room_fall_bytes;
  int room_checks;
  int room_dips;
  int room_fall_max = 0;
  int ahead_prev;
  int dequeued_prev;
  logic decided_prev;
  int replay_pointer;
  logic replay_turn;
  int replay_deficit[NUM_BE_CLASSES];
  logic replay_send_due;
  int replay_send_queue;
  int replay_decisions;
  int replay_sends;
  int replay_cycle_sends;
  int replay_empty_turns;
  int replay_splits;
  int replay_errors_left;

  // Settings of the port for the room and edge scenarios
  task automatic room_configure(input int bank);
    cfg.port_cfg[PORT][bank].tc_ns = TC_W'(ROOM_TC_NS);
    cfg.port_cfg[PORT][bank].guard_ns = 16'(ROOM_GUARD_NS);
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      cfg.port_cfg[PORT][bank].quantum[c] = QUANTUM_W'(room_quantum[c]);
    end
  endtask

  // Stop the port, apply the settings and start it again
  task automatic room_restart(input int backlog);
    cfg.global_cfg.port_enable[PORT] = 1'b0;
    while (cycle.running[PORT]) run_clocks(1);
    run_clocks(100);
    room_configure(0);
    room_configure(1);
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      for (int i = 0; i < backlog; i++) begin
        int id;
        id = make_frame(1'b0, room_length, NUM_BE_CLASSES + c, 0, c);
        frames[id].error = 1'b0;
        queue_frames[NUM_BE_CLASSES+c].push_back(id);
      end
    end
    run_clocks(4);
    cfg.global_cfg.port_enable[PORT] = 1'b1;
    while (!cycle.running[PORT]) run_clocks(1);
    last_progress = clock_count;
  endtask

  // Fill every class up to a backlog
  task automatic room_top_up(input int backlog);
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      while (queue_frames[NUM_BE_CLASSES+c].size() < backlog) begin
        int id;
        id = make_frame(1'b0, room_length, NUM_BE_CLASSES + c, 0, c);
        frames[id].error = 1'b0;
        queue_frames[NUM_BE_CLASSES+c].push_back(id);
      end
    end
  endtask

  // Room check
  always @(posedge clk) begin
    if (!rst_n || !room_check) begin
      room_prev_valid = 1'b0;
      room_commit_prev = 0;
    end else begin
      int room;
      int commit_bytes;
      room = int'(u_scheduler.la_avail);
      commit_bytes = 0;
      if (queues.deq_valid && (queues.deq_op == DEQ_SEND)) begin
        commit_bytes = int'(queues.head[queues.deq_queue].length) + WIRE_OVERHEAD_BYTES;
      end
      // A room below 0 is clamped, and a boundary takes it there
      if (room_prev_valid && (room >= 0) && (room_prev >= 0)) begin
        room_checks++;
        if (room_prev - room - room_commit_prev > room_fall_max) begin
          room_fall_max = room_prev - room - room_commit_prev;
        end
        if (room_prev - room > room_commit_prev + room_fall_bytes) begin
          room_dips++;
          fail($sformatf("room fell from %0d to %0d bytes with %0d bytes committed the clock before",
                         room_prev, room, room_commit_prev));
        end
      end
      room_prev = room;
      room_prev_valid = 1'b1;
      room_commit_prev = commit_bytes;
    end
  end

  // Replay of the DWRR rules
  task automatic replay_error(input string text);
    if (replay_errors_left > 0) begin
      replay_errors_left--;
      fail(text);
    end else begin
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !dwrr_check) begin
      decided_prev = 1'b0;
      replay_send_due = 1'b0;
    end else begin
      logic decided;
      int decided_class;

      // Check the dequeue of the decision a clock ago
      if (replay_send_due) begin
        checks++;
        if (!queues.deq_valid || (queues.deq_op != DEQ_SEND) ||
            (int'(queues.deq_queue) != replay_send_queue)) begin
          replay_error($sformatf("decision %0d: queue %0d due to send, dequeue valid %0d queue %0d",
                                 replay_decisions, replay_send_queue, queues.deq_valid,
                                 queues.deq_queue));
        end
      end else if (decided_prev) begin
        checks++;
        if (queues.deq_valid) begin
          replay_error($sformatf("decision %0d: nothing due to send, queue %0d dequeued",
                                 replay_decisions, queues.deq_queue));
        end
      end
      replay_send_due = 1'b0;

      decided = u_scheduler.decide_normal;
      decided_class = int'(u_scheduler.be_class);
      if (decided) begin
        int cycle_queue;
        logic cycle_due;
        logic split;
        gt_egress_pkg::be_action_e want_action;
        int want_class;
        replay_decisions++;
        for (int c = 0; c < NUM_BE_CLASSES; c++) begin
          if (queue_frames[NUM_BE_CLASSES+c].size() < 2) begin
            replay_error($sformatf("backlog of class %0d ran out", c));
          end
        end

        // Note a room that fell across the head length from the look-ahead
        // clock to the decision clock. It is only counted, to show that the
        // trials reach the case, and no verdict depends on it.
        split = (ahead_prev >= room_length) && (int'(u_scheduler.u_model.avail_len) < room_length);

        // Serve a current cycle queue head no longer than the best-effort
        // heads unless a decision before has held the queue
        cycle_queue = int'(u_scheduler.cur_id);
        cycle_due = !u_scheduler.held && (queue_frames[cycle_queue].size() > 0) &&
            (frames[queue_frames[cycle_queue][0]].length <= room_length) &&
            (TAG_W'(frames[queue_frames[cycle_queue][0]].target) == u_scheduler.cur_tag);

        // Apply the rules with every class eligible
        want_class = -1;
        if (cycle_due) begin
          want_action = gt_egress_pkg::BE_NONE;
        end else if (replay_turn && (room_length <= replay_deficit[replay_pointer])) begin
          want_action = gt_egress_pkg::BE_SEND_TURN;
          want_class = replay_pointer;
          replay_deficit[replay_pointer] -= room_length;
        end else begin
          want_class = replay_turn ? (replay_pointer + 1) % NUM_BE_CLASSES : replay_pointer;
          replay_deficit[want_class] += room_quantum[want_class];
          if (replay_deficit[want_class] > DEFICIT_MAX) replay_deficit[want_class] = DEFICIT_MAX;
          if (room_length <= replay_deficit[want_class]) begin
            want_action = gt_egress_pkg::BE_SEND_NEW;
            replay_deficit[want_class] -= room_length;
            replay_pointer = want_class;
            replay_turn = 1'b1;
          end else begin
            want_action = gt_egress_pkg::BE_NEW_EMPTY;
            replay_pointer = (want_class + 1) % NUM_BE_CLASSES;
            replay_turn = 1'b0;
          end
        end

        // Count the splits under the head of the queue dequeued by the
        // decision before, and compare with the decision
        if (split && ((cycle_due && (dequeued_prev == cycle_queue)) ||
                      ((want_action == gt_egress_pkg::BE_SEND_TURN) &&
                       (dequeued_prev == NUM_BE_CLASSES + want_class)))) begin
          replay_splits++;
        end
        checks++;
        if ((u_scheduler.be_action != want_action) ||
            ((want_class >= 0) && (decided_class != want_class))) begin
          replay_error($sformatf("decision %0d%0s: %s of class %0d, the rules give %s of %0s",
                                 replay_decisions, split ? " (room split)" : "",
                                 u_scheduler.be_action.name(), decided_class, want_action.name(),
                                 cycle_due ? $sformatf("cycle queue %0d", cycle_queue) :
                                 $sformatf("class %0d", want_class)));
        end
        if (cycle_due) begin
          replay_send_due = 1'b1;
          replay_send_queue = cycle_queue;
          replay_cycle_sends++;
        end else if ((want_action == gt_egress_pkg::BE_SEND_TURN) ||
                     (want_action == gt_egress_pkg::BE_SEND_NEW)) begin
          replay_send_due = 1'b1;
          replay_send_queue = NUM_BE_CLASSES + want_class;
          replay_sends++;
        end else begin
          replay_empty_turns++;
        end
      end
      decided_prev = decided;
      dequeued_prev = queues.deq_valid ? int'(queues.deq_queue) : -1;
      ahead_prev = int'(u_scheduler.avail_len_ahead);
    end
  end

  // Settings of the room scenarios, and the backlog built while the port is stopped
  task automatic room_setup();
    string quanta;
    if (!$value$plusargs("room_set=%d", room_set)) room_set = 0;
    if (!$value$plusargs("min_splits=%d", room_min_splits)) room_min_splits = 0;
    room_length = ROOM_SET_LENGTH[room_set];
    for (int c = 0; c < NUM_BE_CLASSES; c++) room_quantum[c] = ROOM_SET_QUANTUM[room_set][c];
    room_fall_bytes = int'($ceil(3.0 / byte_ns)) + 2;
    replay_pointer = 0;
    replay_turn = 1'b0;
    for (int c = 0; c < NUM_BE_CLASSES; c++) replay_deficit[c] = 0;
    replay_errors_left = 10;
    quanta = "";
    for (int c = 0; c < NUM_BE_CLASSES; c++) quanta = {quanta, $sformatf(" %0d", room_quantum[c])};
    $display("room: frames of %0d bytes, quanta%0s, Tc %0d ns, guard %0d ns, room falls %0d bytes a clock at most",
             room_length, quanta, ROOM_TC_NS, ROOM_GUARD_NS, room_fall_bytes);
    room_restart(ROOM_BACKLOG);
  endtask

  // Summary of the room scenarios
  task automatic room_summary();
    $display("room: %0d clocks checked, %0d dips, largest fall less the commit before %0d bytes",
             room_checks, room_dips, room_fall_max);
    $display("replay: %0d decisions, %0d sends, %0d cycle queue sends, %0d turns without a send, %0d heads due to send met a room split",
             replay_decisions, replay_sends, replay_cycle_sends, replay_empty_turns, replay_splits);
    if (room_min_splits > 0) begin
      checks++;
      if (replay_splits < room_min_splits) begin
        fail($sformatf("only %0d heads due to send met a room split, %0d wanted", replay_splits,
                       room_min_splits));
      end
    end
  endtask

  // Scenario: backlog built while stopped, then the port runs for a number of cycles
  task automatic dwrr_room_run();
    longint until_count;
    room_setup();
    dwrr_check = 1'b1;
    room_check = 1'b1;
    until_count = timer_bcount + ROOM_CYCLES;
    while (timer_bcount < until_count) begin
      run_clocks(1);
    end
    room_check = 1'b0;
    dwrr_check = 1'b0;
    room_summary();
    checks++;
    if (replay_decisions < ROOM_MIN_DECISIONS) begin
      fail($sformatf("only %0d decisions replayed", replay_decisions));
    end
  endtask

  // One room. Decisions resume on an idle wire with the room near the head
  // length. The allowance term then holds the room falling by a clock of wire
  // time on every clock, so at some decision the rooms of the look-ahead clock
  // and of the decision clock lie either side of the length. A trial enables
  // the port, or holds the read lane and lets it go, a swept time before a
  // boundary, and may queue DetNet frames of the same length for the current
  // cycle. The swept times put the room of the second decision near the head
  // length for the settings of the rows in the test list. They are drawn at
  // random, so that a trial starts with or without a turn left over.
  localparam int ONE_ROOM_TRIALS = 128;
  localparam int ONE_ROOM_BACKLOG = 200;
  localparam int ONE_ROOM_QUIET_NS = 1000;
  localparam int ONE_ROOM_DETNET = 4;
  localparam int ONE_ROOM_START_NS = 556;
  localparam int ONE_ROOM_END_NS = 277;
  localparam int ONE_ROOM_SPAN_NS = 8;

  logic one_room_detnet;

  // Time from the node time to the next boundary of the grid
  function automatic longint room_to_grid_ns();
    return longint'(ROOM_TC_NS) - longint'(ptp_ns % ROOM_TC_NS);
  endfunction

  // Run until the first clock on which the next boundary of the grid is at
  // most a given time away
  task automatic room_wait_grid(input real until_ns);
    longint previous_ns;
    do begin
      previous_ns = room_to_grid_ns();
      run_clocks(1);
    end while (!((real'(room_to_grid_ns()) <= until_ns) && (real'(previous_ns) > until_ns)));
  endtask

  task automatic one_room_run(input logic at_start);
    int errors_before;
    int splits_before;
    room_setup();
    if (!$value$plusargs("room_detnet=%d", one_room_detnet)) one_room_detnet = 1'b0;
    dwrr_check = 1'b1;
    room_check = 1'b1;
    wait_boundary(timer_bcount + 1);
    for (int trial = 0; trial < ONE_ROOM_TRIALS; trial++) begin
      real offset_ns;
      errors_before = errors;
      splits_before = replay_splits;
      offset_ns = real'((at_start ? ONE_ROOM_START_NS : ONE_ROOM_END_NS) +
                        $urandom_range(0, ONE_ROOM_SPAN_NS - 1));

      // Stop the port, fill the classes up and enable it the swept time
      // before a boundary of the grid
      if (at_start) begin
        room_check = 1'b0;
        cfg.global_cfg.port_enable[PORT] = 1'b0;
        while (cycle.running[PORT]) run_clocks(1);
        run_clocks(100);
        room_top_up(ONE_ROOM_BACKLOG);
        room_wait_grid(offset_ns);
        cfg.global_cfg.port_enable[PORT] = 1'b1;
        while (!cycle.running[PORT]) run_clocks(1);
        last_progress = clock_count;
        room_check = 1'b1;
        wait_boundary(timer_bcount + 1);

      // Hold the read lane until the wire is idle, queue the DetNet frames
      // and let the lane go the swept time before the boundary
      end else begin
        room_top_up(ONE_ROOM_BACKLOG);
        room_wait_grid(offset_ns + real'(ONE_ROOM_QUIET_NS));
        commit_hold = 1'b1;
        room_wait_grid(offset_ns + 4 * CLOCK_NS);
        if (one_room_detnet) current_burst(ONE_ROOM_DETNET, room_length);
        room_wait_grid(offset_ns);
        commit_hold = 1'b0;
        last_progress = clock_count;
        wait_boundary(timer_bcount + 1);
      end
      $display("trial %0d: %0s %0.1f ns before a boundary, %0d room splits under a head due, %0d errors",
               trial, at_start ? "port enabled" : "read lane let go", offset_ns,
               replay_splits - splits_before, errors - errors_before);
    end
    room_check = 1'b0;
    dwrr_check = 1'b0;
    room_summary();
  endtask

  // Fit at the edge. One DetNet frame for the running cycle of an idle port,
  // enqueued so that its decision falls a few clocks either side of the last
  // one at which it fits. The egress page gives the decision as the second
  // clock after the enqueue, R from remain_commit_ns of the clock 8 before it,
  // which shows the time left at the node time of the clock after it, and the
  // commit when A + W <= R - G and A < P.
  localparam int EDGE_TRIALS = 40;
  localparam int EDGE_MIN_ALLOW_NS = 123;
  localparam int EDGE_MAX_ALLOW_NS = 183;
  localparam int EDGE_MIN_LEN = 60;
  localparam int EDGE_MAX_LEN = 1460;
  localparam int EDGE_SETTLE_CLOCKS = 60;
  localparam int EDGE_FIRST_OFFSET = -2;
  localparam int EDGE_LAST_OFFSET = 2;
  localparam int EDGE_DECIDE_CLOCKS = 2;
  localparam int EDGE_REMAIN_AGE = 8;
  localparam int EDGE_RING = 16;
  localparam longint EDGE_RATE_DIVIDEND = 64'd4096000000;
  localparam longint EDGE_DRAIN_DIVIDEND = 64'd40000000;

  logic [REMAIN_W-1:0] remain_ring[EDGE_RING];
  int edge_watch_id = -1;
  longint edge_sent_clock;

  always @(posedge clk) begin
    remain_ring[clock_count%EDGE_RING] = tmr.remain_commit_ns;
    if (rst_n && (edge_watch_id >= 0) && queues.deq_valid && (queues.deq_op == DEQ_SEND) &&
        !queues.deq_queue[QIDX_W-1] &&
        (int'(queues.head[queues.deq_queue].head_cell) == edge_watch_id)) begin
      edge_sent_clock = clock_count;
    end
  end

  // Time left in whole ns that remain_commit_ns shows on the clock a given
  // number of clocks from now, from the node time of the clock 9 after it
  function automatic longint edge_remain(input longint boundary_ns, input int clocks);
    logic [TIME_W+FRAC_W-1:0] node_fx;
    logic [TIME_W+FRAC_W-1:0] boundary_fx;
    longint left;
    node_fx = time_fx + ADVANCE_FX * (clocks + EDGE_DECIDE_CLOCKS + 1);
    boundary_fx = (TIME_W + FRAC_W)'(boundary_ns) << FRAC_W;
    if (boundary_fx <= node_fx) return 0;
    left = longint'((boundary_fx - node_fx) >> FRAC_W);
    return (left > 65535) ? 65535 : left;
  endfunction

  // Slack of the rule in model units for a frame enqueued a number of clocks from now
  function automatic longint edge_slack(input longint boundary_ns, input int clocks,
                                        input int length, input int allow);
    longint rate;
    longint rate_up;
    longint drain_max;
    longint bound;
    longint allow_u;
    longint guard_u;
    longint lead_u;
    rate = EDGE_RATE_DIVIDEND / byte_time_fs;
    rate_up = rate + ((EDGE_RATE_DIVIDEND % byte_time_fs) != 0);
    drain_max = (EDGE_DRAIN_DIVIDEND + byte_time_fs - 1) / byte_time_fs;
    bound = (edge_remain(boundary_ns, clocks) * rate) / 256 - drain_max;
    if (bound < 0) bound = 0;
    allow_u = (longint'(allow) * rate_up + 255) / 256;
    guard_u = (longint'(ROOM_GUARD_NS) * rate_up + 255) / 256;
    lead_u = (longint'(lead_ns) * rate) / 256;
    if (allow_u >= lead_u) return -1;
    return bound - guard_u - allow_u - longint'(length + WIRE_OVERHEAD_BYTES) * 16;
  endfunction

  task automatic edge_run();
    int fitted;
    int refused;
    int at_edge;
    longint slack_min;
    fitted = 0;
    refused = 0;
    at_edge = 0;
    slack_min = 1 << 30;
    edge_watch_id = -1;
    room_quantum = '{default: 1600};
    room_restart(0);
    wait_boundary(timer_bcount + 2);
    for (int k = 0; k < EDGE_TRIALS; k++) begin
      int length;
      int allow;
      int offset;
      int last_fit;
      longint boundary_ns;
      longint slack;
      longint push_clock;
      longint want_remain;
      logic fits;
      int queue;
      wait_boundary(timer_bcount + 1);
      length = $urandom_range(EDGE_MIN_LEN, EDGE_MAX_LEN);
      allow = $urandom_range(EDGE_MIN_ALLOW_NS, EDGE_MAX_ALLOW_NS);
      offset = EDGE_FIRST_OFFSET + k % (EDGE_LAST_OFFSET - EDGE_FIRST_OFFSET + 1);
      cfg.port_cfg[PORT][0].allowance_ns = 16'(allow);
      cfg.port_cfg[PORT][1].allowance_ns = 16'(allow);
      run_clocks(EDGE_SETTLE_CLOCKS);

      // Find the last clock from now on which an enqueue still fits
      boundary_ns = ((longint'(time_fx >> FRAC_W) / ROOM_TC_NS) + 1) * ROOM_TC_NS;
      last_fit = -1;
      for (int j = 0; j < ROOM_TC_NS; j++) begin
        if (edge_slack(boundary_ns, j, length, allow) >= 0) last_fit = j;
      end
      if (last_fit + offset < 0) begin
        fail($sformatf("trial %0d: no clock left to enqueue", k));
        continue;
      end
      run_clocks(last_fit + offset);

      // Enqueue now and judge by the rule
      slack = edge_slack(boundary_ns, 0, length, allow);
      fits = (slack >= 0);
      push_clock = clock_count;
      want_remain = edge_remain(boundary_ns, 0);
      edge_sent_clock = -1;
      queue = int'(cycle.cycle_id[PORT]);
      edge_watch_id = make_frame(1'b1, length, queue, longint'(cycle.bcount[PORT]), 0);
      queue_frames[queue].push_back(edge_watch_id);
      checks++;
      if (longint'(remain_ring[(push_clock+EDGE_DECIDE_CLOCKS-EDGE_REMAIN_AGE)%EDGE_RING]) !=
          want_remain) begin
        fail($sformatf("trial %0d: remain_commit_ns %0d on clock D-8, %0d ns by the node time", k,
                       remain_ring[(push_clock+EDGE_DECIDE_CLOCKS-EDGE_REMAIN_AGE)%EDGE_RING],
                       want_remain));
      end
      wait_boundary(timer_bcount + 1);
      $display("trial %0d: %0d bytes, allowance %0d ns, enqueued %0d clocks from the last fit, slack %0d, sent %0s",
               k, length, allow, offset, slack, (edge_sent_clock >= 0) ? "yes" : "no");
      checks++;
      if (fits && (edge_sent_clock != push_clock + EDGE_DECIDE_CLOCKS + 1)) begin
        fail($sformatf("trial %0d: frame %0d fits by %0d units, dequeued on clock %0d, due on %0d", k,
                       edge_watch_id, slack, edge_sent_clock,
                       push_clock + EDGE_DECIDE_CLOCKS + 1));
      end else if (!fits && (edge_sent_clock >= 0)) begin
        fail($sformatf("trial %0d: frame %0d short by %0d units, dequeued on clock %0d", k,
                       edge_watch_id, -slack, edge_sent_clock));
      end
      if (fits) fitted++;
      else refused++;
      if (fits && (slack < (EDGE_DRAIN_DIVIDEND + byte_time_fs - 1) / byte_time_fs)) at_edge++;
      if (fits && (slack < slack_min)) slack_min = slack;
      edge_watch_id = -1;
    end
    $display("edge: %0d frames fitted, %0d within a clock of drain of the edge, %0d refused, least slack %0d units",
             fitted, at_edge, refused, slack_min);
    checks++;
    if ((at_edge == 0) || (refused == 0)) fail("the trials did not reach both sides of the edge");
  endtask

  // Port stopped with a committed DetNet frame. One frame of the running
  // cycle is queued right after a boundary, and the port is stopped on a
  // chosen clock from its dequeue to past its last beat, or on the clock the
  // MAC takes its first beat. By the egress page a committed frame still
  // leaves, and only a boundary past its own, K > R in its cycle or a data
  // error may drop or abort it. The start boundary of a restart is a
  // boundary past its own, so a frame still in the rewriter when it is taken
  // must be dropped or aborted, and so must a frame whose commit the read
  // lane holds until its cycle has ended while the port is stopped.
  localparam int STOP_TC_NS = 2000;
  localparam int STOP_LENGTHS = 4;
  localparam int STOP_SWEEP_BYTES[STOP_LENGTHS] = '{4000, 60, 100, 1500};
  localparam int STOP_ISSUE_BYTES = 4000;
  localparam int STOP_LONG_BYTES = 9000;
  localparam int STOP_SHORT_BYTES = 1500;
  localparam int STOP_MAX_OFFSET = 200;
  localparam int STOP_WAIT_CLOCKS = 2000;
  // Stops up to this many clocks after the read lane's last beat reach past
  // the MAC's take of it
  localparam int STOP_PAST_CLOCKS = 8;
  // The rewriter sees a new boundary count two clocks after its take, and
  // checks a last beat as it moves from the fourth stage into the last one
  localparam int STOP_TAG_SEEN_CLOCKS = 2;
  localparam int STOP_CLEAR_CLOCKS = 12;
  // Latest first take of a frame after its dequeue when nothing is ahead:
  // commit, read latency and the rewriter, with room for the lane's ready
  localparam int STOP_REACH_CLOCKS = READ_LATENCY + 24;
  localparam real STOP_FIT_NS = 100.0;
  localparam real STOP_LATE_NS = 50.0;

  // How long the read lane holds the commit
  localparam int HOLD_NONE = 0;
  localparam int HOLD_TO_START = 1;
  localparam int HOLD_PAST_END = 2;

  // Where the stop fell on the frame's way
  localparam int STOP_ON_COMMIT = 0;
  localparam int STOP_BEFORE_CHECK = 1;
  localparam int STOP_BEFORE_TAKE = 2;
  localparam int STOP_ON_WIRE = 3;
  localparam int STOP_ON_LAST = 4;
  localparam int STOP_AFTER = 5;
  localparam int STOP_PLACES = 6;

  string stop_place_name[STOP_PLACES] = '{
      "on the commit clock",
      "before the departure check",
      "before the MAC took the first beat",
      "while the MAC took the beats",
      "on the last beat",
      "after the last beat"
  };

  int stop_id = -1;
  int stop_sent;
  int stop_sent_kind;
  int stop_sent_bytes;
  int stop_aborts;
  int stop_depart_drops;
  int stop_discards;
  drop_reason_e stop_reason;
  longint stop_read_last;
  longint stop_last_at;
  logic stop_last_flag;
  longint stop_node_at[longint];
  int stop_places_seen[STOP_PLACES];
  int stop_trials;
  int stop_whole;
  int stop_tag_aborts;
  int stop_tag_drops;
  int stop_late_drops;

  // Wait for the port as the scheduler publishes it
  task automatic stop_wait_running(input logic running);
    int waited;
    waited = 0;
    while ((cycle.running[PORT] != running) && (waited < STOP_WAIT_CLOCKS)) begin
      run_clocks(1);
      waited++;
    end
    checks++;
    if (cycle.running[PORT] != running) begin
      fail($sformatf("port not %0s after %0d clocks", running ? "running" : "stopped", waited));
    end
  endtask

  // Queue one DetNet frame for the running cycle once the next boundary is
  // published, and wait for its dequeue
  task automatic stop_send(input int length, output int id, output longint target,
                           output longint dequeued);
    int queue;
    int waited;
    wait_boundary(timer_bcount + 1);
    waited = 0;
    while ((longint'(cycle.bcount[PORT]) != timer_bcount) && (waited < STOP_WAIT_CLOCKS)) begin
      run_clocks(1);
      waited++;
    end
    last_progress = clock_count;
    target = timer_bcount;
    queue = int'(cycle.cycle_id[PORT]);
    id = make_frame(1'b1, length, queue, target, 0);
    queue_frames[queue].push_back(id);
    stop_id = id;
    stop_sent = 0;
    stop_sent_kind = -1;
    stop_sent_bytes = -1;
    stop_aborts = 0;
    stop_depart_drops = 0;
    stop_discards = 0;
    stop_reason = DROP_NONE;
    stop_read_last = -1;
    stop_last_at = -1;
    stop_last_flag = 1'b0;

    // Catch the dequeue on its own clock, which is the clock the commit takes effect
    dequeued = -1;
    waited = 0;
    while ((dequeued < 0) && (waited < STOP_WAIT_CLOCKS)) begin
      run_clocks(1);
      waited++;
      if (queues.deq_valid && (int'(queues.deq_queue) == queue)) dequeued = clock_count;
    end
  endtask

  // Stop the port offset clocks after the dequeue, or on the clock the MAC
  // takes the first beat, start it again on the next clock or once the frame
  // is out, and judge the frame by the egress page
  task automatic stop_trial(input int length, input int offset, input logic on_take,
                            input logic restart_now, input int hold,
                            output longint stop_at, output longint read_last);
    int id;
    longint target;
    longint dequeued;
    longint take;
    int waited;
    int place;
    int beats;
    real cycle_end_ns;
    real latest_end_ns;
    logic fits;
    logic expect_drop;
    logic expect_whole;
    string rule;
    string outcome;

    stop_at = -1;
    read_last = -1;
    stop_send(length, id, target, dequeued);
    checks++;
    if (dequeued < 0) begin
      fail($sformatf("DetNet frame %0d of %0d bytes not dequeued", id, length));
      return;
    end
    cycle_end_ns = boundary_at[target] +
        real'(STOP_TC_NS - (stop_node_at[target] % longint'(STOP_TC_NS)));
    if (hold != HOLD_NONE) commit_hold = 1'b1;

    // Stop the port
    if (on_take) begin
      waited = 0;
      while (!(mac.tvalid && mac.tready) && (waited < STOP_WAIT_CLOCKS)) begin
        run_clocks(1);
        waited++;
      end
    end else begin
      run_clocks(offset);
    end
    stop_at = clock_count;
    cfg.global_cfg.port_enable[PORT] = 1'b0;
    if (restart_now) begin
      run_clocks(1);
      cfg.global_cfg.port_enable[PORT] = 1'b1;
    end

    // Keep the commit waiting for the read lane until the start boundary is
    // taken, or until its cycle has ended
    if (hold == HOLD_TO_START) begin
      wait_boundary(target + 1);
      run_clocks(EVENT_SETTLE_CLOCKS);
    end else if (hold == HOLD_PAST_END) begin
      while (now_ns() < cycle_end_ns + STOP_LATE_NS) run_clocks(1);
    end
    commit_hold = 1'b0;

    // Wait until the frame is sent, aborted or dropped, then start the port
    waited = 0;
    while ((stop_sent + stop_aborts + stop_depart_drops + stop_discards == 0) &&
           (waited < STOP_WAIT_CLOCKS)) begin
      run_clocks(1);
      waited++;
    end
    run_clocks(EVENT_SETTLE_CLOCKS);
    cfg.global_cfg.port_enable[PORT] = 1'b1;
    stop_wait_running(1'b1);
    stop_id = -1;
    stop_trials++;
    read_last = stop_read_last;

    // Place the stop on the frame's way
    if (stop_at == dequeued) place = STOP_ON_COMMIT;
    else if (!first_entered_at.exists(id) || (stop_at < first_entered_at[id])) place = STOP_BEFORE_CHECK;
    else if (!first_taken_at.exists(id) || (stop_at < first_taken_at[id])) place = STOP_BEFORE_TAKE;
    else if (stop_at < stop_last_at) place = STOP_ON_WIRE;
    else if (stop_at == stop_last_at) place = STOP_ON_LAST;
    else place = STOP_AFTER;
    stop_places_seen[place]++;

    // The rules: its cycle ends on the grid after the boundary it was sent
    // for, and the start boundary of the restart is the next one taken
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    latest_end_ns = real'(dequeued + STOP_REACH_CLOCKS + beats) * CLOCK_NS +
        real'(length + WIRE_OVERHEAD_BYTES) * byte_ns;
    fits = (latest_end_ns + STOP_FIT_NS <= cycle_end_ns);
    take = take_clock.exists(target + 1) ? take_clock[target+1] : -1;
    expect_drop = 1'b0;
    rule = "";
    if ((hold == HOLD_TO_START) || ((take >= 0) && ((read_last < 0) ||
        (take + STOP_TAG_SEEN_CLOCKS <= read_last + FRONT_STAGES)))) begin
      expect_drop = 1'b1;
      rule = "tag past its boundary";
    end else if (hold == HOLD_PAST_END) begin
      expect_drop = 1'b1;
      rule = "K > R in its cycle";
    end
    expect_whole = !expect_drop && fits && ((take < 0) ||
        (take >= read_last + FRONT_STAGES + STOP_CLEAR_CLOCKS));
    if (stop_sent > 0) outcome = "sent";
    else if (stop_aborts > 0) outcome = "aborted";
    else if (stop_depart_drops > 0) outcome = "dropped at departure";
    else if (stop_discards > 0) outcome = "discarded";
    else outcome = "lost";
    $display("trial %0d: %0d B, stopped %0d clocks after the dequeue, %0s%0s%0s, start boundary %0d clocks after the stop: %0s",
             stop_trials, length, stop_at - dequeued, stop_place_name[place],
             restart_now ? ", restarted at once" : "",
             (hold == HOLD_PAST_END) ? ", commit held past its cycle" : "", take - stop_at, outcome);

    checks++;
    if (expect_drop) begin
      // Dropped or aborted once with reason boundary, and never sent
      if ((stop_sent != 0) || (frames[id].fate == FATE_SENT)) begin
        fail($sformatf("DetNet frame %0d of boundary count %0d sent, against the rule %0s",
                       id, target, rule));
      end else if (stop_aborts + stop_depart_drops + stop_discards != 1) begin
        fail($sformatf("DetNet frame %0d: %0d aborts, %0d departure drops, %0d discards",
                       id, stop_aborts, stop_depart_drops, stop_discards));
      end else if ((stop_last_at >= 0) && !stop_last_flag) begin
        fail($sformatf("DetNet frame %0d reached the MAC without tuser[0]", id));
      end else if (stop_reason != DROP_BOUNDARY) begin
        fail($sformatf("DetNet frame %0d counted as a drop of reason %0d", id, stop_reason));
      end else if (hold == HOLD_PAST_END) begin
        stop_late_drops++;
      end else if (stop_aborts > 0) begin
        stop_tag_aborts++;
      end else begin
        stop_tag_drops++;
      end
    end else if (expect_whole) begin
      // Whole on the MAC and counted as sent, with no drop or abort
      if ((frames[id].fate != FATE_SENT) || (stop_last_at < 0) || stop_last_flag) begin
        fail($sformatf("DetNet frame %0d of %0d B stopped %0s not sent whole: %0s",
                       id, length, stop_place_name[place], outcome));
      end else if ((stop_sent != 1) || (stop_sent_kind != 0) || (stop_sent_bytes != length)) begin
        fail($sformatf("DetNet frame %0d counted %0d times as sent, kind %0d, %0d bytes",
                       id, stop_sent, stop_sent_kind, stop_sent_bytes));
      end else if (stop_aborts + stop_depart_drops + stop_discards != 0) begin
        fail($sformatf("DetNet frame %0d sent with %0d aborts and drops counted", id,
                       stop_aborts + stop_depart_drops + stop_discards));
      end else begin
        stop_whole++;
      end
    end else begin
      fail($sformatf("trial of frame %0d not decided by the rules (cycle ends %0.1f ns after its latest end, start boundary %0d clocks after its last beat was read)",
                     id, cycle_end_ns - latest_end_ns, take - read_last));
    end
  endtask

  // Settings of the port
  task automatic configure(input int bank, input int n);
    cfg.port_cfg[PORT][bank].n = N_W'(n);
    cfg.port_cfg[PORT][bank].tc_ns = TC_W'(TC_NS);
    cfg.port_cfg[PORT][bank].phase_ns = '0;
    cfg.port_cfg[PORT][bank].guard_ns = 16'(GUARD_NS);
    cfg.port_cfg[PORT][bank].allowance_ns = 16'(allow_ns);
    cfg.port_cfg[PORT][bank].lead_ns = 16'(lead_ns);
    cfg.port_cfg[PORT][bank].overhead_bytes = 8'(WIRE_OVERHEAD_BYTES);
    cfg.port_cfg[PORT][bank].byte_time_fs = BYTE_TIME_W'(byte_time_fs);
    cfg.port_cfg[PORT][bank].boundary_demote = 1'b0;
    cfg.port_cfg[PORT][bank].demote_class = 3'd7;
    cfg.port_cfg[PORT][bank].demote_tc = 3'd0;
    cfg.port_cfg[PORT][bank].demote_dscp = 6'd0;
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      cfg.port_cfg[PORT][bank].quantum[c] = QUANTUM_W'(1600 * (1 + c % 2));
    end
    if (scenario == 9) cfg.port_cfg[PORT][bank].quantum[OWNER_CLASS] = QUANTUM_W'(MAX_FRAME_BYTES);
    for (int k = 0; k < MAX_N; k++) begin
      cfg.port_cfg[PORT][bank].cycle_to_dscp[k] = DSCP_W'((k << 2) | 3);
    end
  endtask

  // Final accounting and the boundary check of every DetNet frame sent
  task automatic finish_test();
    int queued;
    longint early_first[longint];
    longint early_offset_min;
    longint early_offset_max;
    logic stepped;
    early_offset_min = 1 << 30;
    early_offset_max = -(1 << 30);
    stepped = (scenario == 2) || (scenario == 5) || (scenario == 6) || (scenario == 8) ||
        (scenario == 11);
    traffic_on = 1'b0;
    run_clocks(8000);

    // Let the MAC finish its frame and take no other, so that every event is in
    // before the counts are compared. A sent event comes a clock after the last beat.
    mac_closed = 1'b1;
    run_clocks(1);
    while (mac_in_frame) run_clocks(1);
    run_clocks(EVENT_SETTLE_CLOCKS);
    queued = 0;
    // The first early frame of a boundary reaches the MAC on the clock the
    // boundary falls due, or one later when the announcement rounds late.
    // Only runs without a PTP step or a read lane held across a boundary are
    // held to this, and never at a swap point, which is not announced.
    foreach (committed_early[id]) begin
      longint b;
      b = frames[id].target;
      if (first_taken_at.exists(id) && due_clock.exists(b)) begin
        if (!early_first.exists(b) || (first_taken_at[id] < early_first[b])) early_first[b] = first_taken_at[id];
      end
    end
    foreach (early_first[b]) begin
      longint offset;
      logic swap_point;
      offset = early_first[b] - due_clock[b];
      swap_point = bank_at.exists(b - 1) && (bank_at[b] != bank_at[b-1]);
      if (offset < early_offset_min) early_offset_min = offset;
      if (offset > early_offset_max) early_offset_max = offset;
      if (!stepped && !swap_point) begin
        checks++;
        if ((offset < 0) || (offset > 1)) begin
          fail($sformatf("first early frame of boundary count %0d taken %0d clocks after it fell due", b,
                         offset));
        end
      end
    end
    if (early_first.size() > 0) begin
      $display("early frames: first of %0d boundaries taken %0d to %0d clocks after the boundary fell due",
               early_first.size(), early_offset_min, early_offset_max);
    end
    foreach (early_deferred[i]) begin
      int id;
      id = early_deferred[i];
      checks++;
      if (!due_clock.exists(frames[id].target)) begin
        fail($sformatf("early DetNet frame %0d for boundary count %0d left before it, never taken",
                       id, frames[id].target));
      end else if (first_taken_at[id] < due_clock[frames[id].target]) begin
        fail($sformatf("early DetNet frame %0d taken on clock %0d, its boundary fell due on %0d", id,
                       first_taken_at[id], due_clock[frames[id].target]));
      end
    end
    foreach (frames[id]) begin
      if (frames[id].fate == FATE_SENT && frames[id].detnet && !frames[id].demoted) begin
        checks++;
        if (boundary_at.exists(
                frames[id].target + 1
            ) && (frames[id].wire_end > boundary_at[frames[id].target+1] - 4 * CLOCK_NS)) begin
          fail($sformatf(
               "DetNet frame %0d ended at %0.1f ns, past its boundary at %0.1f ns",
               id,
               frames[id].wire_end,
               boundary_at[frames[id].target+1] - 4 * CLOCK_NS
               ));
        end
      end
      if (frames[id].fate == FATE_QUEUED || frames[id].fate == FATE_DEMOTED) queued++;
    end
    checks++;
    if (stat_sent != sent_detnet + sent_best_effort + sent_demoted) begin
      fail($sformatf(
           "sent events %0d, frames sent %0d",
           stat_sent,
           sent_detnet + sent_best_effort + sent_demoted
           ));
    end
    $display(
        "frames: DetNet sent %0d, best effort %0d, demoted %0d, aborted %0d, dropped %0d, queued %0d",
        sent_detnet, sent_best_effort, sent_demoted, aborted_frames, dropped_frames, queued);
    $display("events: scheduler drops %0d, departure drops %0d, time aborts %0d", stat_drops,
             stat_depart_drops, stat_aborts);
    $display("DetNet commits for the next cycle before its boundary: %0d", early_commits);
    $display("departure checks judged %0d, drops due %0d, of which %0d by the frames ahead",
             depart_judged, depart_due, depart_due_by_ahead);
    if ((sent_detnet == 0) && (scenario != 4) && (scenario != 7) && (scenario != 9) &&
        (scenario != 12) && (scenario != 15) && (scenario != 18) &&
        !((scenario == 16) && !one_room_detnet))
      fail("no DetNet frame was sent");
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%d", scenario)) scenario = 0;
    if (!$value$plusargs("lead_ns=%d", lead_ns)) lead_ns = (scenario == 9) ? OWNER_LEAD_NS : DEFAULT_LEAD_NS;
    if (!$value$plusargs("allowance_ns=%d", allow_ns)) begin
      allow_ns = (scenario == 9) ? OWNER_ALLOW_NS : DEFAULT_ALLOW_NS;
    end
    rst_n = 1'b0;
    time_fx = 80'd1_700_000_000_000_000_123 << FRAC_W;
    ptp_step = 1'b0;
    clock_count = 0;
    last_progress = 0;
    checks = 0;
    errors = 0;
    next_frame_id = 1;
    traffic_on = 1'b0;
    be_fill = 1'b0;
    count_classes = 1'b0;
    wire_bytes = 0;
    for (int c = 0; c < NUM_BE_CLASSES; c++) class_bytes[c] = 0;
    wire_free = 0.0;
    wire_taken_end = 0.0;
    stall_start = -1.0;
    stall_end = -1.0;
    timer_bcount = 0;
    dmax = 3;
    step_delta_q = 0;
    race_feed = 1'b0;
    bound_feed = 1'b0;
    race_with_take = 0;
    pace_check = 1'b0;
    pace_pending = 0.0;
    pace_term = '{0.0, 0.0};
    pace_owner = '{-1, -1};
    pace_owner_splits = 0;
    owner_check = 1'b0;
    owner_feed = 1'b0;
    judged_from_bcount = 0;
    depart_judged = 0;
    depart_due = 0;
    depart_due_by_ahead = 0;
    owner_length = OWNER_LONG_BYTES;
    owner_late_id = -1;
    owner_live_max = 0;
    owner_releases = 0;
    owner_holds = 0;
    pace_last_id = -1;
    pace_low = 1.0e9;
    pace_high = -1.0e9;
    pace_sends = 0;
    pace_paced = 0;
    race_alone = 0;
    window_checks = 0;
    window_aborts = 0;
    stale_drops = 0;
    early_commits = 0;
    boundary_drops = 0;
    discard_commits = 0;
    release_trials = 0;
    release_next_ns = 0;
    release_whole = 0;
    release_aborted = 0;
    release_suppressed = 0;
    stat_step_aborts = 0;
    behind_ahead = 0;
    behind_held = 0;
    // Drain per clock from the byte time, at least the wire time of a 2.5 ns clock rounded down
    if (!$value$plusargs("byte_time_fs=%d", byte_time_fs)) byte_time_fs = DEFAULT_BYTE_TIME_FS;
    byte_ns = real'(byte_time_fs) / 1.0e6;
    drain_units = longint'(40000000) / byte_time_fs;
    cfg.port_cfg = '0;
    cfg.global_cfg = '0;
    cfg.swap_arm = '0;
    cfg.swap_bcount = '0;
    cfg.init_done = 1'b1;
    cfg.inject_valid = 1'b0;
    cfg.inject_mem = MEM_DATA;
    cfg.inject_double = 1'b0;
    configure(0, 8);
    configure(1, 8);
    run_clocks(4);
    rst_n = 1'b1;
    run_clocks(4);
    cfg.global_cfg.port_enable[PORT] = 1'b1;
    $display("scenario %0d: Tc %0d ns, guard %0d ns, allowance %0d ns, lead time %0d ns, byte time %0d fs",
             scenario, TC_NS, GUARD_NS, allow_ns, lead_ns, byte_time_fs);
    wait_boundary(2);
    traffic_on = 1'b1;
    last_progress = clock_count;

    case (scenario)
      // Steady load
      0: begin
        wait_boundary(12);
      end

      // MAC stall: tready low for 3 us from 4 us before a boundary
      1: begin
        wait_boundary(5);
        stall_start = boundary_at[5] + real'(TC_NS - STALL_LEAD_NS);
        stall_end   = stall_start + real'(STALL_NS);
        $display("MAC stall from %0.1f to %0.1f ns", stall_start, stall_end);
        run_clocks(int'((stall_start - now_ns() - 600.0) / CLOCK_NS));
        current_burst(30, 1400);
        wait_boundary(10);
        checks++;
        if (stat_depart_drops + stat_drops == 0) begin
          fail("the MAC stall caused no departure drop");
        end
      end

      // PTP steps of half a cycle, forward then back, in mid-cycle
      2: begin
        wait_boundary(5);
        run_clocks(TC_NS / 2 * 2 / 5 - 200);
        current_burst(40, 1400);
        run_clocks(200);
        $display("step +%0d ns", TC_NS / 2);
        step_time(TC_NS / 2);
        wait_boundary(8);
        run_clocks(TC_NS * 3 / 4 * 2 / 5 - 200);
        current_burst(40, 1400);
        run_clocks(200);
        $display("step -%0d ns", TC_NS / 2);
        step_time(-TC_NS / 2);
        wait_boundary(12);
      end

      // Swap from N = 8 to N = 4 where both sequences restart at 0
      3: begin
        longint target;
        dmax = 7;
        configure(1, 4);
        wait_boundary(5);
        target = (timer_bcount + 8) - ((timer_bcount + 8 - (longint'(tmr.bcount) -
                                       longint'(tmr.cycle_id))) % 8);
        cfg.swap_bcount[PORT] = BCOUNT_W'(target);
        cfg.swap_arm[PORT] = 1'b1;
        $display("swap armed for boundary count %0d", target);
        wait_boundary(target);
        cfg.swap_arm[PORT] = 1'b0;
        dmax = 3;
        run_clocks(40);
        // A frame decided under the old N reaches queue 5 after the swap
        begin
          int id;
          id = make_frame(1'b1, 100, 5, target + 5, 0);
          queue_frames[5].push_back(id);
        end
        wait_boundary(target + 6);
        checks++;
        for (int q = 4; q < MAX_N; q++) begin
          if (queue_frames[q].size() != 0) begin
            fail($sformatf(
                 "cycle queue %0d still holds %0d frames after N fell to 4",
                 q,
                 queue_frames[q].size()
                 ));
          end
        end
      end
      // DWRR shares with every best-effort class backlogged and no DetNet
      4: begin
        longint total;
        traffic_on = 1'b0;
        be_fill = 1'b1;
        wait_boundary(4);
        count_classes = 1'b1;
        count_start   = now_ns();
        wait_boundary(24);
        count_classes = 1'b0;
        $display("best effort filled %0.2f%% of the wire over %0d cycles, guard %0d ns",
                 100.0 * real'(wire_bytes) * byte_ns / (now_ns() - count_start), 20, GUARD_NS);
        total = 0;
        for (int c = 0; c < NUM_BE_CLASSES; c++) total += class_bytes[c];
        for (int c = 0; c < NUM_BE_CLASSES; c++) begin
          real share;
          real want;
          share = real'(class_bytes[c]) / real'(total);
          want  = real'(1 + c % 2) / 12.0;
          checks++;
          $display("class %0d: %0d bytes, share %0.4f, quantum share %0.4f", c, class_bytes[c],
                   share, want);
          if ((share - want > 0.02 * want) || (want - share > 0.02 * want)) begin
            fail($sformatf("class %0d share %0.4f is not within 2%% of %0.4f", c, share, want));
          end
        end
        be_fill = 1'b0;
      end
      // One-beat frames dropped at departure after a forward step, between best-effort ones
      5: begin
        traffic_on = 1'b0;
        race_feed  = 1'b1;
        for (int k = 0; k < RACE_STEPS; k++) begin
          longint delta;
          wait_boundary(timer_bcount + 1);
          run_clocks(int'(real'(TC_NS) / 2.0 / CLOCK_NS));
          delta = longint'(to_boundary_ns()) - RACE_LAND_NS;
          $display("step +%0d ns, to %0d ns before boundary count %0d", delta, RACE_LAND_NS,
                   timer_bcount + 1);
          step_time(delta);
        end
        wait_boundary(timer_bcount + 2);
        race_feed = 1'b0;
        $display("departure drops: %0d with a MAC take on the same clock, %0d alone",
                 race_with_take, race_alone);
        checks++;
        if (race_with_take == 0) fail("no departure drop met a MAC take on the same clock");
        checks++;
        if (race_alone == 0) fail("no departure drop came without a MAC take");
      end

      // Small forward steps while four-beat DetNet frames leave back to back
      6: begin
        traffic_on = 1'b0;
        bound_feed = 1'b1;
        for (int k = 0; k < BOUND_STEPS; k++) begin
          int delta;
          run_clocks($urandom_range(300, 500));
          delta = $urandom_range(10, 40);
          $display("step %0d of %0d: +%0d ns at %0.1f ns", k + 1, BOUND_STEPS, delta, now_ns());
          step_time(delta);
        end
        run_clocks(100);
        bound_feed = 1'b0;
        $display("frames ending while the limits read 0: %0d, aborted %0d", window_checks,
                 window_aborts);
        checks++;
        if (window_checks < 3) begin
          fail($sformatf("only %0d DetNet frames ended while the limits read 0", window_checks));
        end
      end

      // Best effort at saturation, sends checked against the pacing model over whole cycles
      7: begin
        traffic_on = 1'b0;
        be_fill = 1'b1;
        wait_boundary(4);
        pace_check = 1'b1;
        wait_boundary(4 + PACE_CYCLES);
        pace_check = 1'b0;
        be_fill = 1'b0;
        $display("pacing: %0d sends, %0d paced by the lead time alone, %0.1f to %0.1f ns ahead",
                 pace_sends, pace_paced, pace_low, pace_high);
        $display("pacing: %0d sends left the two allowance terms with different owners",
                 pace_owner_splits);
        checks++;
        if (pace_paced < 100) fail($sformatf("only %0d sends paced by the lead time", pace_paced));
      end

      // Stale heads: frames of the old cycle that reach its queue after the
      // boundary detach, then a DetNet commit held by the read lane across a boundary
      8: begin
        int old_queue;
        longint old_count;
        int stale_ids[$];
        wait_boundary(4);
        run_clocks(100);
        old_queue = int'(cycle.cycle_id[PORT]);
        old_count = longint'(cycle.bcount[PORT]);
        wait_boundary(5);
        run_clocks(FLUSH_CLOCKS + 8);
        for (int i = 0; i < STALE_FRAMES; i++) begin
          int id;
          id = make_frame(1'b1, 100, old_queue, old_count, 0);
          queue_frames[old_queue].push_back(id);
          stale_ids.push_back(id);
        end
        $display("%0d frames of count %0d queued in queue %0d after its detach", STALE_FRAMES,
                 old_count, old_queue);

        // The queue is current again N cycles on, where its heads are stale
        wait_boundary(5 + 8 + 1);
        foreach (stale_ids[i]) begin
          checks++;
          if (frames[stale_ids[i]].fate != FATE_DROPPED) begin
            fail($sformatf("stale frame %0d not dropped (fate %0d)", stale_ids[i],
                           frames[stale_ids[i]].fate));
          end
        end
        checks++;
        if (stale_drops != STALE_FRAMES) begin
          fail($sformatf("%0d stale drops reported for %0d stale heads", stale_drops,
                         STALE_FRAMES));
        end

        // Hold the read lane from a burst before a boundary to after it, on up
        // to three boundaries, until DetNet commits wait across one
        for (int k = 0; (k < 3) && (discard_commits == 0); k++) begin
          run_clocks(int'((to_boundary_ns() - real'(HOLD_BEFORE_NS)) / CLOCK_NS));
          current_burst(30, 64);
          commit_hold = 1'b1;
          wait_boundary(timer_bcount + 1);
          run_clocks(HOLD_AFTER_CLOCKS);
          commit_hold = 1'b0;
          run_clocks(40);
        end
        $display("stale drops %0d, commits discarded %0d, boundary drops %0d", stale_drops,
                 discard_commits, boundary_drops);
        checks++;
        if (discard_commits == 0) fail("no DetNet commit held across the boundary was discarded");
        checks++;
        if (boundary_drops != discard_commits) begin
          fail($sformatf("%0d boundary drops reported for %0d discarded commits", boundary_drops,
                         discard_commits));
        end
      end

      // Allowance owner: long frames, whose term only a take of its owner
      // clears in time, then short ones, whose term stacks over several commits
      9: begin
        int releases_long;
        int holds_long;
        traffic_on = 1'b0;
        wait_boundary(4);
        pace_check  = 1'b1;
        owner_check = 1'b1;
        $display("owner: bursts of %0d frames of %0d bytes", OWNER_BURST, OWNER_LONG_BYTES);
        owner_bursts(4 + OWNER_CYCLES);
        releases_long = owner_releases;
        holds_long = owner_holds;
        owner_length = OWNER_SHORT_BYTES;
        $display("owner: bursts of %0d frames of %0d bytes", OWNER_BURST, OWNER_SHORT_BYTES);
        owner_bursts(4 + 2 * OWNER_CYCLES);
        owner_check = 1'b0;
        pace_check  = 1'b0;
        $display("owner: %0d sends, %0d and %0d takes of an owner holding the head back, %0d and %0d clocks held by the low term alone",
                 pace_sends, releases_long, owner_releases - releases_long, holds_long,
                 owner_holds - holds_long);
        $display("owner: a fitting head waited at most %0d clocks", owner_live_max);
        checks++;
        if (releases_long < OWNER_MIN_EVENTS) begin
          fail($sformatf("only %0d takes of an owner held a long head back", releases_long));
        end
        checks++;
        if (owner_holds - holds_long < OWNER_MIN_EVENTS) begin
          fail($sformatf("the low term alone held a short head back on only %0d clocks",
                         owner_holds - holds_long));
        end
      end

      // Frames ahead in the departure check: on a slow port the MAC holds
      // the first beats of two one-beat DetNet frames, and the third one is
      // checked once the first is taken, with the second not yet started
      // because the MAC takes a frame only when its wire is nearly idle
      10: begin
        traffic_on = 1'b0;
        mac_room_ns = AHEAD_MAC_ROOM_NS;
        for (int k = 0; k < AHEAD_TRIALS; k++) begin
          real stall_ns;
          wait_boundary(timer_bcount + 1);
          run_clocks(int'((to_boundary_ns() - AHEAD_PUSH_NS) / CLOCK_NS));
          stall_ns = AHEAD_STALL_FIRST_NS + real'(k) * AHEAD_STALL_STEP_NS;
          stall_start = now_ns();
          stall_end = now_ns() + stall_ns;
          $display("trial %0d: %0d frames %0.1f ns before boundary count %0d, MAC stall %0.1f ns", k,
                   AHEAD_FRAMES, to_boundary_ns(), timer_bcount + 1, stall_ns);
          current_burst(AHEAD_FRAMES, BEAT_BYTES);
        end
        wait_boundary(timer_bcount + 2);
        $display("frames ahead: %0d departure drops due, %0d decided by the frames ahead, %0d dropped",
                 depart_due, depart_due_by_ahead, stat_depart_drops);
        checks++;
        if (depart_due_by_ahead < AHEAD_MIN_DUE) begin
          fail($sformatf("only %0d departure drops were decided by the frames ahead",
                         depart_due_by_ahead));
        end
      end

      // PTP steps near the boundary with a released early frame on the wire:
      // a step forward and one back on each clock from u-7 to u+7, in both
      // announcement phases, with a first frame of 1 to 15 beats, then long
      // frames that a large step makes overrun, skip or jump
      11: begin
        int trial;
        traffic_on = 1'b0;
        wait_boundary(timer_bcount + 4);
        trial = 0;
        for (int offset = -RELEASE_SPAN; offset <= RELEASE_SPAN; offset++) begin
          for (int pass = 0; pass < 4; pass++) begin
            int beats;
            int length;
            beats = (offset == RELEASE_CASE_OFFSET) ? RELEASE_CASE_BEATS : RELEASE_MIN_BEATS +
                (trial % (RELEASE_MAX_BEATS - RELEASE_MIN_BEATS + 1));
            // The next trial's node time is 0.5 ns past its boundary, or exactly on it
            length = (beats == 1) ? $urandom_range(MIN_FRAME_BYTES, BEAT_BYTES) :
                $urandom_range((beats - 1) * BEAT_BYTES + 1, beats * BEAT_BYTES);
            release_trial(offset, (pass % 2) == 0, $urandom_range(1, RELEASE_STEP_MAX_NS), length,
                          1'b1, ((pass + 1) % 4) >= 2);
            trial++;
          end
        end
        release_trial(-3, 1'b1, LONG_FIT_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        release_trial(-3, 1'b1, LONG_OVER_STEP_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        release_trial(LONG_LATE_OFFSET, 1'b0, LONG_FIT_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        release_trial(LONG_LATE_OFFSET, 1'b1, LONG_OVER_STEP_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        release_trial(-3, 1'b1, LONG_SKIP_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        release_trial(-3, 1'b0, LONG_JUMP_NS, MAX_FRAME_BYTES, 1'b0, 1'b0);
        $display("release: %0d trials, %0d released frames whole, %0d aborted, %0d announcements suppressed, frames behind %0d released ahead and %0d held",
                 release_trials, release_whole, release_aborted, release_suppressed, behind_ahead,
                 behind_held);
        checks++;
        if ((behind_ahead == 0) || (behind_held == 0) || (release_suppressed == 0) ||
            (release_aborted < LONG_MIN_ABORTS)) begin
          fail("the trials did not reach every case");
        end
      end

      // DWRR order with the room of every head checked, one frame length
      12: begin
        traffic_on = 1'b0;
        dwrr_room_run();
      end

      // A DetNet frame decided at the edge of its fit
      13: begin
        traffic_on = 1'b0;
        edge_run();
      end

      // Port stopped on each clock from the commit of a DetNet frame to its
      // last beat, then started again at once with frames still on their way
      14: begin
        traffic_on = 1'b0;
        cfg.global_cfg.port_enable[PORT] = 1'b0;
        stop_wait_running(1'b0);
        for (int bank = 0; bank < 2; bank++) cfg.port_cfg[PORT][bank].tc_ns = TC_W'(STOP_TC_NS);
        cfg.global_cfg.port_enable[PORT] = 1'b1;
        stop_wait_running(1'b1);
        $display("port restarted with Tc %0d ns", STOP_TC_NS);

        // Sweep the stop over the frame's way, for each length
        for (int i = 0; i < STOP_LENGTHS; i++) begin
          for (int offset = 0; offset <= STOP_MAX_OFFSET; offset++) begin
            longint stop_at;
            longint read_last;
            stop_trial(STOP_SWEEP_BYTES[i], offset, 1'b0, 1'b0, HOLD_NONE, stop_at, read_last);
            if ((stop_at < 0) || (read_last < 0) || (stop_at > read_last + STOP_PAST_CLOCKS)) break;
          end
        end

        // Stop on the MAC's take of the first beat, and start again at once
        // with a frame that is still in the rewriter when the start boundary
        // is taken, one that is out by then, and one whose commit waits
        begin
          longint stop_at;
          longint read_last;
          stop_trial(STOP_ISSUE_BYTES, 0, 1'b1, 1'b0, HOLD_NONE, stop_at, read_last);
          stop_trial(STOP_LONG_BYTES, 0, 1'b1, 1'b1, HOLD_NONE, stop_at, read_last);
          stop_trial(STOP_SHORT_BYTES, 0, 1'b1, 1'b1, HOLD_NONE, stop_at, read_last);
          stop_trial(STOP_SHORT_BYTES, 0, 1'b0, 1'b1, HOLD_TO_START, stop_at, read_last);
        end

        // Stopped on the commit clock, with the commit held by the read lane
        // until its cycle has ended, so that it must be dropped at departure
        begin
          longint stop_at;
          longint read_last;
          stop_trial(STOP_SHORT_BYTES, 0, 1'b0, 1'b0, HOLD_PAST_END, stop_at, read_last);
        end
        $display("port stops: %0d trials, %0d sent whole, %0d aborted and %0d dropped after a restart, %0d dropped past the cycle end",
                 stop_trials, stop_whole, stop_tag_aborts, stop_tag_drops, stop_late_drops);
        for (int place = 0; place < STOP_PLACES; place++) begin
          $display("  stopped %0s: %0d trials", stop_place_name[place], stop_places_seen[place]);
        end
        checks++;
        if ((stop_places_seen[STOP_ON_COMMIT] == 0) || (stop_places_seen[STOP_BEFORE_CHECK] == 0) ||
            (stop_places_seen[STOP_BEFORE_TAKE] == 0) || (stop_places_seen[STOP_ON_WIRE] == 0) ||
            (stop_places_seen[STOP_ON_LAST] == 0) || (stop_tag_aborts == 0) ||
            (stop_tag_drops == 0) || (stop_late_drops == 0)) begin
          fail("the trials did not reach every case");
        end
      end

      // One room for every head of a decision, after a start and at the end
      // of a cycle
      15: begin
        traffic_on = 1'b0;
        one_room_run(1'b1);
      end
      16: begin
        traffic_on = 1'b0;
        one_room_run(1'b0);
      end

      // Heads exactly at the room of their decision
      17: begin
        traffic_on = 1'b0;
        exact_fit_run();
      end

      // A class passed over and found by the next decision
      18: begin
        traffic_on = 1'b0;
        credit_run();
      end

      default: begin
        fail($sformatf("unknown scenario %0d", scenario));
      end
    endcase
    finish_test();
  end

  // Credit seen by the next decision. A class passed over in one decision is
  // credited its quantum in that decision, so when the search of the next
  // decision two clocks later finds it, its send test must count that credit.
  // Two best-effort classes or more are backlogged with heads of one length
  // each while the port is stopped. For a class to be passed over and found
  // by the next decision, the room must rise between them, so whenever the
  // replay has seen one to six classes passed over, the guard of both banks
  // is written down from 300 ns to 47 ns for 8 clocks. The interface page
  // lets the active bank be written at any time, and the change takes effect
  // at once.
  //
  // The replay keeps its own pointer, turn and deficits from the rules of the
  // egress page and does not use the room. Every head of a decision meets one
  // room, and a longer head never fits where a shorter one does not, so the
  // eligible classes are the non-empty ones up to some length. The class that
  // a search finds must be shorter than every non-empty class before it,
  // which are all passed over, and the turn holder may lose a turn that its
  // deficit covers only to a shorter head.
  localparam int CREDIT_SETS = 2;
  localparam int CREDIT_TC_NS = 2000;
  localparam int CREDIT_GUARD_LOW_NS = 47;
  localparam int CREDIT_CYCLES = 360;
  localparam int CREDIT_REPORT_CYCLES = 60;
  localparam int CREDIT_BACKLOG = 64;
  localparam int CREDIT_PULSE_CLOCKS = 8;
  localparam int CREDIT_PULSE_GAP = 10;
  localparam int CREDIT_PASSES_MAX = 6;
  localparam int CREDIT_ERRORS_SHOWN = 10;
  localparam int CREDIT_SET_LENGTH[CREDIT_SETS][NUM_BE_CLASSES] = '{
      '{1500, 64, 0, 0, 0, 0, 0, 0},
      '{0, 0, 1000, 0, 480, 0, 64, 0}
  };
  localparam int CREDIT_SET_QUANTUM[CREDIT_SETS][NUM_BE_CLASSES] = '{
      '{200, 32, 64, 64, 64, 64, 64, 64},
      '{64, 64, 170, 64, 96, 64, 32, 64}
  };

  logic credit_check = 1'b0;
  int credit_set;
  int credit_min;
  int credit_length[NUM_BE_CLASSES];
  int credit_quantum[NUM_BE_CLASSES];
  int credit_pointer;
  logic credit_turn;
  int credit_deficit[NUM_BE_CLASSES];
  int credit_given[NUM_BE_CLASSES];
  logic [NUM_BE_CLASSES-1:0] credit_passed;
  int credit_turn_class;
  longint credit_last_clock;
  int credit_head_prev[NUM_BE_CLASSES];
  logic credit_nonempty_prev[NUM_BE_CLASSES];
  logic credit_deq_prev;
  int credit_deq_queue_prev;
  int credit_sent_class[3];
  int credit_passes_seen;
  int credit_pulses;
  int credit_decisions;
  int credit_sends;
  int credit_empty_turns;
  int credit_passes;
  int credit_next_passed;
  int credit_next_turn;
  int credit_due_passed;
  int credit_due_turn;
  int credit_due_missed;
  int credit_departures;
  int credit_shown;

  task automatic credit_error(input string text);
    credit_departures++;
    if (credit_shown < CREDIT_ERRORS_SHOWN) begin
      credit_shown++;
      fail(text);
    end else begin
      errors++;
    end
  endtask

  function automatic int credit_add(input int value, input int amount);
    return (value + amount > DEFICIT_MAX) ? DEFICIT_MAX : value + amount;
  endfunction

  // Replay of the decisions
  always @(posedge clk) begin
    if (!rst_n || !credit_check) begin
      credit_deq_prev = 1'b0;
      credit_last_clock = -1;
      for (int i = 0; i < 3; i++) credit_sent_class[i] = -1;
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        credit_head_prev[c] = int'(queues.head[NUM_BE_CLASSES+c].length);
        credit_nonempty_prev[c] = queues.nonempty[NUM_BE_CLASSES+c];
      end
    end else begin
      int head[NUM_BE_CLASSES];
      logic nonempty[NUM_BE_CLASSES];
      gt_egress_pkg::be_action_e action;
      int found;

      // Take the heads as the decision sees them: the queue dequeued on the
      // clock before shows its new head on this clock, every other one is
      // compared a clock ahead
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        if (credit_deq_prev && (credit_deq_queue_prev == NUM_BE_CLASSES + c)) begin
          head[c] = int'(queues.head[NUM_BE_CLASSES+c].length);
          nonempty[c] = queues.nonempty[NUM_BE_CLASSES+c];
        end else begin
          head[c] = credit_head_prev[c];
          nonempty[c] = credit_nonempty_prev[c];
        end
      end

      // Clear the deficit of a class whose send left its queue empty on the
      // second clock after the decision
      for (int i = 2; i > 0; i--) credit_sent_class[i] = credit_sent_class[i-1];
      credit_sent_class[0] = -1;
      if ((credit_sent_class[2] >= 0) && !queues.nonempty[NUM_BE_CLASSES+credit_sent_class[2]]) begin
        credit_deficit[credit_sent_class[2]] = 0;
      end

      action = u_scheduler.be_action;
      found = int'(u_scheduler.be_class);
      if (u_scheduler.decide_normal && (action != gt_egress_pkg::BE_NONE)) begin
        credit_decisions++;
        checks++;

        // Step 1
        if (action == gt_egress_pkg::BE_SEND_TURN) begin
          if (!credit_turn || (found != credit_pointer) || !nonempty[found] ||
              (head[found] > credit_deficit[found])) begin
            credit_error($sformatf("decision on clock %0d: class %0d sent in a turn, the rules give pointer %0d, turn %0d, its deficit %0d and head %0d",
                                   clock_count, found, credit_pointer, credit_turn,
                                   credit_deficit[found], head[found]));
          end
          credit_deficit[found] -= head[found];
          credit_passed = '0;
          credit_turn_class = -1;
          credit_sends++;
          credit_sent_class[0] = found;

        // Step 2
        end else begin
          int start;
          int previous;
          int credited;
          logic next;
          logic [NUM_BE_CLASSES-1:0] passed;
          gt_egress_pkg::be_action_e want;
          if (!nonempty[found]) begin
            credit_error($sformatf("decision on clock %0d: class %0d found with its queue empty",
                                   clock_count, found));
          end
          if (credit_turn && nonempty[credit_pointer] &&
              (head[credit_pointer] <= credit_deficit[credit_pointer]) &&
              ((found == credit_pointer) || (head[found] >= head[credit_pointer]))) begin
            credit_error($sformatf("decision on clock %0d: class %0d found, class %0d holds the turn with a deficit of %0d for its head of %0d",
                                   clock_count, found, credit_pointer,
                                   credit_deficit[credit_pointer], head[credit_pointer]));
          end

          // Credit every non-empty class before the one found
          start = credit_turn ? (credit_pointer + 1) % NUM_BE_CLASSES : credit_pointer;
          passed = '0;
          for (int i = 0; i < NUM_BE_CLASSES; i++) begin
            int c;
            c = (start + i) % NUM_BE_CLASSES;
            if (c == found) break;
            if (nonempty[c]) begin
              if (head[c] <= head[found]) begin
                credit_error($sformatf("decision on clock %0d: class %0d found, class %0d before it has a head of %0d against %0d",
                                       clock_count, found, c, head[c], head[found]));
              end
              passed[c] = 1'b1;
              credit_given[c] = credit_add(credit_deficit[c], credit_quantum[c]) - credit_deficit[c];
              credit_deficit[c] = credit_add(credit_deficit[c], credit_quantum[c]);
              credit_passes++;
              credit_passes_seen++;
            end
          end

          // Give the found class its turn, and note whether it was credited
          // by the decision two clocks before and that credit decides the send
          next = (clock_count - credit_last_clock == 2) &&
              (credit_passed[found] || (credit_turn_class == found));
          previous = credit_deficit[found];
          credited = next ? credit_given[found] : 0;
          credit_given[found] = credit_add(credit_deficit[found], credit_quantum[found]) - credit_deficit[found];
          credit_deficit[found] = credit_add(credit_deficit[found], credit_quantum[found]);
          want = (head[found] <= credit_deficit[found]) ? gt_egress_pkg::BE_SEND_NEW :
              gt_egress_pkg::BE_NEW_EMPTY;
          if (next) begin
            if (credit_passed[found]) credit_next_passed++;
            else credit_next_turn++;
            if ((want == gt_egress_pkg::BE_SEND_NEW) &&
                (head[found] > credit_add(previous - credited, credit_quantum[found]))) begin
              if (credit_passed[found]) credit_due_passed++;
              else credit_due_turn++;
              if (action != want) credit_due_missed++;
            end
          end
          checks++;
          if (action != want) begin
            credit_error($sformatf("decision on clock %0d: %s of class %0d with a deficit of %0d after its quantum and a head of %0d, the rules give %s%0s",
                                   clock_count, action.name(), found, credit_deficit[found],
                                   head[found], want.name(),
                                   next ? $sformatf(" (%0d of it credited %0s two clocks before)", credited,
                                                    credit_passed[found] ? "in passing over" : "in its turn") : ""));
          end

          // Go on from the decision's own action, so that each departure is
          // reported once
          if (action == gt_egress_pkg::BE_SEND_NEW) begin
            credit_deficit[found] -= head[found];
            credit_pointer = found;
            credit_turn = 1'b1;
            credit_turn_class = -1;
            credit_sends++;
            credit_sent_class[0] = found;
          end else begin
            credit_pointer = (found + 1) % NUM_BE_CLASSES;
            credit_turn = 1'b0;
            credit_turn_class = found;
            credit_empty_turns++;
          end
          credit_passed = passed;
        end
        credit_last_clock = clock_count;
      end

      credit_deq_prev = queues.deq_valid;
      credit_deq_queue_prev = int'(queues.deq_queue);
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        credit_head_prev[c] = int'(queues.head[NUM_BE_CLASSES+c].length);
        credit_nonempty_prev[c] = queues.nonempty[NUM_BE_CLASSES+c];
      end
    end
  end

  // Fill the classes of the set up to the backlog
  task automatic credit_top_up();
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      while ((credit_length[c] > 0) && (queue_frames[NUM_BE_CLASSES+c].size() < CREDIT_BACKLOG)) begin
        int id;
        id = make_frame(1'b0, credit_length[c], NUM_BE_CLASSES + c, 0, c);
        frames[id].error = 1'b0;
        queue_frames[NUM_BE_CLASSES+c].push_back(id);
      end
    end
  endtask

  task automatic credit_guard(input int guard_ns);
    for (int bank = 0; bank < 2; bank++) cfg.port_cfg[PORT][bank].guard_ns = 16'(guard_ns);
  endtask

  function automatic void credit_report(input string when);
    $display("credit %0s: %0d decisions, %0d sends, %0d turns without a send, %0d classes passed over, %0d guard pulses",
             when, credit_decisions, credit_sends, credit_empty_turns, credit_passes, credit_pulses);
    $display("credit %0s: found two clocks after their credit, %0d passed over and %0d by their own turn; the credit decides the send for %0d and %0d, %0d of them not sent; %0d decisions against the rules",
             when, credit_next_passed, credit_next_turn, credit_due_passed, credit_due_turn,
             credit_due_missed, credit_departures);
  endfunction

  task automatic credit_run();
    string settings;
    longint until_count;
    int wait_passes;
    if (!$value$plusargs("credit_set=%d", credit_set)) credit_set = 0;
    if (!$value$plusargs("min_credit_next=%d", credit_min)) credit_min = 0;
    settings = "";
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      credit_length[c] = CREDIT_SET_LENGTH[credit_set][c];
      credit_quantum[c] = CREDIT_SET_QUANTUM[credit_set][c];
      credit_deficit[c] = 0;
      credit_given[c] = 0;
      if (credit_length[c] > 0) begin
        settings = {settings, $sformatf(" class %0d: %0d bytes, quantum %0d;", c, credit_length[c],
                                        credit_quantum[c])};
      end
    end
    $display("credit:%0s Tc %0d ns, guard %0d ns with pulses to %0d ns", settings, CREDIT_TC_NS,
             GUARD_NS, CREDIT_GUARD_LOW_NS);
    credit_pointer = 0;
    credit_turn = 1'b0;
    credit_passed = '0;
    credit_turn_class = -1;

    // Stop the port, apply the settings and start it with the backlog
    cfg.global_cfg.port_enable[PORT] = 1'b0;
    while (cycle.running[PORT]) run_clocks(1);
    run_clocks(100);
    for (int bank = 0; bank < 2; bank++) begin
      cfg.port_cfg[PORT][bank].tc_ns = TC_W'(CREDIT_TC_NS);
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        cfg.port_cfg[PORT][bank].quantum[c] = QUANTUM_W'(credit_quantum[c]);
      end
    end
    credit_top_up();
    run_clocks(4);
    cfg.global_cfg.port_enable[PORT] = 1'b1;
    while (!cycle.running[PORT]) run_clocks(1);
    last_progress = clock_count;
    credit_check = 1'b1;

    // Pulse the guard down once some classes have been passed over
    until_count = timer_bcount + CREDIT_CYCLES;
    wait_passes = $urandom_range(1, CREDIT_PASSES_MAX);
    credit_passes_seen = 0;
    while (timer_bcount < until_count) begin
      longint bcount;
      bcount = timer_bcount;
      credit_top_up();
      run_clocks(1);
      if (credit_passes_seen >= wait_passes) begin
        credit_guard(CREDIT_GUARD_LOW_NS);
        credit_pulses++;
        run_clocks(CREDIT_PULSE_CLOCKS);
        credit_guard(GUARD_NS);
        run_clocks(CREDIT_PULSE_GAP);
        wait_passes = $urandom_range(1, CREDIT_PASSES_MAX);
        credit_passes_seen = 0;
      end
      if ((timer_bcount != bcount) && (timer_bcount < until_count) &&
          ((until_count - timer_bcount) % CREDIT_REPORT_CYCLES == 0)) begin
        credit_report($sformatf("after %0d cycles", CREDIT_CYCLES - (until_count - timer_bcount)));
      end
    end
    credit_check = 1'b0;
    credit_report("at the end");
    checks++;
    if (credit_due_passed < credit_min) begin
      fail($sformatf("a credit for passing over decided the send of the next decision %0d times, %0d wanted",
                     credit_due_passed, credit_min));
    end
  endtask

  // Note the node time of every take, and the events of the frame on trial of
  // a port stop. This process comes last, so that the random streams of the
  // processes above are those they had without it.
  always @(posedge clk) begin
    if (rst_n && tmr.boundary && tmr.boundary_ready) begin
      stop_node_at[longint'(tmr.bcount)] = longint'(ptp_ns);
    end
    if (rst_n && (stop_id >= 0)) begin
      if (stat.sent_valid) begin
        stop_sent++;
        stop_sent_kind  = int'(stat.sent_kind);
        stop_sent_bytes = int'(stat.sent_bytes);
      end
      if (stat.abort_valid) begin
        stop_aborts++;
        stop_reason = stat.abort_reason;
      end
      if (stat.depart_drop_valid) begin
        stop_depart_drops++;
        stop_reason = stat.depart_drop_reason;
      end
      if (stat.drop_valid) begin
        stop_discards++;
        stop_reason = stat.drop_reason;
      end
      if (rd.valid && rd.ready && rd.last && (read_job.id == stop_id)) stop_read_last = clock_count;
      if (mac.tvalid && mac.tready && mac.tlast) begin
        stop_last_at   = clock_count;
        stop_last_flag = mac.tuser[0];
      end
    end
  end

  // Exact fit. Best effort fills every cycle with long frames until none of
  // them fits the room, and the wire then stays busy for several hundred ns
  // with no commit, so the room of the look-ahead repeats every second clock.
  // The filler, class 4, keeps a 60-byte head with a small quantum and takes
  // a turn in every decision, so that another head is always eligible. On one of those
  // turns a head of the room's length is queued for the decision two clocks
  // later, taken in turn by the cycles: a best-effort head with a small
  // quantum, a short best-effort frame whose next head is sized from the
  // room as it leaves, a DetNet head for the current cycle, and a short
  // DetNet frame followed the same way. Every decision is replayed by the
  // rules of the egress page against the room of the look-ahead, and a head
  // exactly at the room counts when judging it a byte short would change
  // what the decision does.
  localparam int EXACT_CYCLES = 240;
  localparam int EXACT_KINDS = 4;
  localparam int EXACT_BULK_BACKLOG = 4;
  localparam int EXACT_BULK_MIN = 1000;
  localparam int EXACT_BULK_MAX = 1500;
  localparam int EXACT_SHORT = 60;
  localparam int EXACT_ROOM_MIN = 150;
  localparam int EXACT_ROOM_MAX = 1500;
  // The lead time stops decisions while the busy time is above it. A short
  // frame sent ahead of the pending head adds its wire time, up to 11 clocks
  // at 24 Gb/s, so the head is queued only once the filler has had a turn
  // every second clock for longer than that.
  localparam int EXACT_STEADY_CLOCKS = 24;
  localparam int EXACT_FILLER = 4;
  localparam int EXACT_TURN_CLASS = 5;
  localparam int EXACT_SEND_CLASS = 6;
  localparam int EXACT_QUANTUM[NUM_BE_CLASSES] = '{3000, 3000, 3000, 3000, 3, 40, 3000, 3000};
  localparam string EXACT_KIND_NAME[EXACT_KINDS] = '{
      "best-effort head", "best-effort pending head", "DetNet head", "DetNet pending head"
  };

  typedef struct {
    logic act;
    logic stale;
    logic cycle_send;
    logic hold;
    gt_egress_pkg::be_action_e be_action;
    int be_class;
    int deficit;
    logic [NUM_BE_CLASSES-1:0] credited;
  } exact_pick_t;

  logic exact_check = 1'b0;
  int exact_min;
  int exact_pointer;
  logic exact_turn;
  int exact_deficit[NUM_BE_CLASSES];
  logic exact_held;
  int exact_cycle_queue;
  logic [TAG_W-1:0] exact_cur_tag;
  logic exact_view_nonempty[QUEUES_PER_PORT];
  int exact_view_length[QUEUES_PER_PORT];
  logic [TAG_W-1:0] exact_view_tag[QUEUES_PER_PORT];
  logic exact_prev_nonempty[QUEUES_PER_PORT];
  int exact_prev_length[QUEUES_PER_PORT];
  logic [TAG_W-1:0] exact_prev_tag[QUEUES_PER_PORT];
  int exact_pending;
  logic exact_decided_prev;
  int exact_due_queue;
  deq_op_e exact_due_op;
  int exact_clear_class[$];
  int exact_clear_wait[$];
  int exact_lazy_queue;
  int exact_steady;
  int exact_decisions;
  int exact_heads;
  int exact_pending_seen;
  int exact_ahead_seen;
  int exact_cycle_seen;
  int exact_errors_left;

  function automatic logic exact_fits(input int queue, input int room, input int flip);
    if (!exact_view_nonempty[queue]) return 1'b0;
    return (exact_view_length[queue] <= room) != (queue == flip);
  endfunction

  function automatic int exact_credit(input int deficit, input int be_class);
    return (deficit + EXACT_QUANTUM[be_class] > DEFICIT_MAX) ? DEFICIT_MAX :
        deficit + EXACT_QUANTUM[be_class];
  endfunction

  // Order of service of the egress page for the heads in view, with the
  // length compare of one queue turned round when flip names it
  function automatic exact_pick_t exact_rules(input int room, input int flip);
    exact_pick_t pick;
    int cycle_queue;
    int turn_queue;
    int start;
    pick.act = 1'b0;
    pick.stale = 1'b0;
    pick.cycle_send = 1'b0;
    pick.hold = 1'b0;
    pick.be_action = gt_egress_pkg::BE_NONE;
    pick.be_class = -1;
    pick.deficit = 0;
    pick.credited = '0;

    // Current cycle queue first
    cycle_queue = exact_cycle_queue;
    if (exact_view_nonempty[cycle_queue] && (exact_view_tag[cycle_queue] != exact_cur_tag)) begin
      pick.act = 1'b1;
      pick.stale = 1'b1;
      return pick;
    end
    if (exact_view_nonempty[cycle_queue] && !exact_held) begin
      pick.act = 1'b1;
      if (exact_fits(cycle_queue, room, flip)) begin
        pick.cycle_send = 1'b1;
        return pick;
      end
      pick.hold = 1'b1;
    end

    // Turn kept by the class that holds it
    turn_queue = NUM_BE_CLASSES + exact_pointer;
    if (exact_turn && exact_fits(turn_queue, room, flip) &&
        (exact_view_length[turn_queue] <= exact_deficit[exact_pointer])) begin
      pick.act = 1'b1;
      pick.be_action = gt_egress_pkg::BE_SEND_TURN;
      pick.be_class = exact_pointer;
      return pick;
    end

    // Search for a new turn, crediting the classes passed over
    start = exact_turn ? (exact_pointer + 1) % NUM_BE_CLASSES : exact_pointer;
    for (int i = 0; i < NUM_BE_CLASSES; i++) begin
      int k;
      k = (start + i) % NUM_BE_CLASSES;
      if (exact_fits(NUM_BE_CLASSES + k, room, flip)) begin
        pick.act = 1'b1;
        pick.be_class = k;
        pick.deficit = exact_credit(exact_deficit[k], k);
        pick.be_action = (exact_view_length[NUM_BE_CLASSES+k] <= pick.deficit) ?
            gt_egress_pkg::BE_SEND_NEW : gt_egress_pkg::BE_NEW_EMPTY;
        return pick;
      end
      if (exact_view_nonempty[NUM_BE_CLASSES+k]) pick.credited[k] = 1'b1;
    end
    pick.credited = '0;
    return pick;
  endfunction

  function automatic logic exact_differs(input exact_pick_t a, input exact_pick_t b);
    return (a.act != b.act) || (a.stale != b.stale) || (a.cycle_send != b.cycle_send) ||
        (a.hold != b.hold) || (a.be_action != b.be_action) || (a.be_class != b.be_class);
  endfunction

  task automatic exact_error(input string text);
    if (exact_errors_left > 0) begin
      exact_errors_left--;
      fail(text);
    end else begin
      errors++;
    end
  endtask

  // Replay of every decision
  always @(posedge clk) begin
    if (!rst_n || !exact_check) begin
      exact_decided_prev = 1'b0;
      exact_pending = -1;
      exact_clear_class = {};
      exact_clear_wait = {};
    end else begin
      logic decided;

      // Check the dequeue of the decision a clock ago, and that no other is made
      if (exact_decided_prev && (exact_due_queue >= 0)) begin
        checks++;
        if (!queues.deq_valid || (queues.deq_op != exact_due_op) ||
            (int'(queues.deq_queue) != exact_due_queue)) begin
          exact_error($sformatf("queue %0d due to be dequeued, dequeue valid %0d queue %0d",
                                exact_due_queue, queues.deq_valid, queues.deq_queue));
        end
      end else if (queues.deq_valid) begin
        exact_error($sformatf("queue %0d dequeued, none due", queues.deq_queue));
      end

      // Clear a deficit when the send left the queue empty on the second clock
      for (int i = exact_clear_wait.size() - 1; i >= 0; i--) begin
        exact_clear_wait[i]--;
        if (exact_clear_wait[i] == 0) begin
          if (!queues.nonempty[NUM_BE_CLASSES+exact_clear_class[i]]) begin
            exact_deficit[exact_clear_class[i]] = 0;
          end
          exact_clear_class.delete(i);
          exact_clear_wait.delete(i);
        end
      end

      decided = u_scheduler.decide_normal;
      if (decided) begin
        int room;
        exact_pick_t pick;
        logic at_room;
        exact_decisions++;
        room = int'(u_scheduler.la_avail);
        exact_cycle_queue = int'(cycle.cycle_id[PORT]);
        exact_cur_tag = TAG_W'(cycle.bcount[PORT]);

        // Heads as judged: the pending queue's on this clock, the others a clock before
        for (int q = 0; q < QUEUES_PER_PORT; q++) begin
          if (q == exact_pending) begin
            exact_view_nonempty[q] = queues.nonempty[q];
            exact_view_length[q] = queues.nonempty[q] ? int'(queues.head[q].length) : 0;
            exact_view_tag[q] = queues.nonempty[q] ? queues.head[q].tag : '0;
          end else begin
            exact_view_nonempty[q] = exact_prev_nonempty[q];
            exact_view_length[q] = exact_prev_length[q];
            exact_view_tag[q] = exact_prev_tag[q];
          end
        end
        pick = exact_rules(room, -1);

        // Count the heads exactly at the room whose verdict decides
        at_room = 1'b0;
        for (int q = 0; q < QUEUES_PER_PORT; q++) begin
          exact_pick_t short_pick;
          if ((q != exact_cycle_queue) && (q < NUM_BE_CLASSES)) continue;
          if (!exact_view_nonempty[q] || (exact_view_length[q] != room)) continue;
          at_room = 1'b1;
          short_pick = exact_rules(room, q);
          if (!short_pick.act || !exact_differs(pick, short_pick)) continue;
          if (q == exact_pending) exact_pending_seen++;
          else if (q == exact_cycle_queue) exact_cycle_seen++;
          else exact_ahead_seen++;
        end
        if (at_room) exact_heads++;

        // Compare with the decision
        checks++;
        if (!pick.act) begin
          exact_error($sformatf("decision %0d made with no head eligible, room %0d", exact_decisions,
                                room));
        end else if ((u_scheduler.be_action != pick.be_action) ||
                     ((pick.be_class >= 0) && (int'(u_scheduler.be_class) != pick.be_class))) begin
          exact_error($sformatf("decision %0d, room %0d: %s of class %0d, the rules give %s of class %0d%0s",
                                exact_decisions, room, u_scheduler.be_action.name(),
                                u_scheduler.be_class, pick.be_action.name(), pick.be_class,
                                pick.cycle_send ? " and a cycle queue send" : ""));
        end

        // Move the replay on
        exact_due_queue = -1;
        if (pick.stale) begin
          exact_due_queue = exact_cycle_queue;
          exact_due_op = DEQ_DROP;
        end else if (pick.cycle_send) begin
          exact_due_queue = exact_cycle_queue;
          exact_due_op = DEQ_SEND;
        end
        if (pick.hold) exact_held = 1'b1;
        for (int k = 0; k < NUM_BE_CLASSES; k++) begin
          if (pick.credited[k]) exact_deficit[k] = exact_credit(exact_deficit[k], k);
        end
        if (pick.be_action == gt_egress_pkg::BE_SEND_TURN) begin
          exact_deficit[pick.be_class] -= exact_view_length[NUM_BE_CLASSES+pick.be_class];
        end else if (pick.be_action == gt_egress_pkg::BE_SEND_NEW) begin
          exact_deficit[pick.be_class] = pick.deficit - exact_view_length[NUM_BE_CLASSES+pick.be_class];
          exact_pointer = pick.be_class;
          exact_turn = 1'b1;
        end else if (pick.be_action == gt_egress_pkg::BE_NEW_EMPTY) begin
          exact_deficit[pick.be_class] = pick.deficit;
          exact_pointer = (pick.be_class + 1) % NUM_BE_CLASSES;
          exact_turn = 1'b0;
        end
        if ((pick.be_action == gt_egress_pkg::BE_SEND_TURN) ||
            (pick.be_action == gt_egress_pkg::BE_SEND_NEW)) begin
          exact_due_queue = NUM_BE_CLASSES + pick.be_class;
          exact_due_op = DEQ_SEND;
          exact_clear_class.push_back(pick.be_class);
          exact_clear_wait.push_back(2);
        end
      end

      // A boundary clears the hold
      if (tmr.boundary && tmr.boundary_ready) exact_held = 1'b0;

      for (int q = 0; q < QUEUES_PER_PORT; q++) begin
        exact_prev_nonempty[q] = queues.nonempty[q];
        exact_prev_length[q] = queues.nonempty[q] ? int'(queues.head[q].length) : 0;
        exact_prev_tag[q] = queues.nonempty[q] ? queues.head[q].tag : '0;
      end
      exact_pending = queues.deq_valid ? int'(queues.deq_queue) : -1;
      exact_decided_prev = decided;
    end
  end

  // Queue a frame of one class or of the current cycle
  function automatic void exact_queue(input int queue, input int length);
    int id;
    if (queue < NUM_BE_CLASSES) begin
      id = make_frame(1'b1, length, queue, longint'(cycle.bcount[PORT]), 0);
    end else begin
      id = make_frame(1'b0, length, queue, 0, queue - NUM_BE_CLASSES);
      frames[id].error = 1'b0;
    end
    queue_frames[queue].push_back(id);
  endfunction

  // Keep the long frames and the filler class backlogged
  function automatic void exact_feed();
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      if ((c == EXACT_TURN_CLASS) || (c == EXACT_SEND_CLASS)) continue;
      while (queue_frames[NUM_BE_CLASSES+c].size() < EXACT_BULK_BACKLOG) begin
        exact_queue(NUM_BE_CLASSES + c, (c == EXACT_FILLER) ? EXACT_SHORT :
                    $urandom_range(EXACT_BULK_MIN, EXACT_BULK_MAX));
      end
    end
  endfunction

  // Size the next head of a queue from the room of the look-ahead as the
  // queue's last frame leaves, so that it shows on the next decision clock
  function automatic void exact_follow();
    int room;
    if ((exact_lazy_queue < 0) || !queues.deq_valid || (int'(queues.deq_queue) != exact_lazy_queue)) return;
    room = int'(u_scheduler.avail_len_ahead);
    if ((queue_frames[exact_lazy_queue].size() == 1) && (room >= EXACT_SHORT) &&
        (room <= EXACT_ROOM_MAX)) begin
      exact_queue(exact_lazy_queue, room);
    end
    exact_lazy_queue = -1;
  endfunction

  // A turn of the filler class after a run of decisions two clocks apart,
  // with the long frames out of the room and the queues of the kind empty
  function automatic logic exact_ready(input int kind);
    int room;
    int cycle_queue;
    if (!u_scheduler.decide_normal || (u_scheduler.be_action != gt_egress_pkg::BE_NEW_EMPTY)) return 1'b0;
    if (exact_steady < EXACT_STEADY_CLOCKS) return 1'b0;
    room = int'(u_scheduler.la_avail);
    if ((room < EXACT_ROOM_MIN) || (room > EXACT_ROOM_MAX)) return 1'b0;
    cycle_queue = int'(cycle.cycle_id[PORT]);
    if ((queue_frames[cycle_queue].size() > 0) || exact_held) return 1'b0;
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      int queue;
      queue = NUM_BE_CLASSES + c;
      if (c == EXACT_FILLER) continue;
      if (((c == EXACT_TURN_CLASS) && (kind == 0)) || ((c == EXACT_SEND_CLASS) && (kind == 1))) begin
        if (queue_frames[queue].size() > 0) return 1'b0;
      end else if ((queue_frames[queue].size() > 0) && (frames[queue_frames[queue][0]].length <= room)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic exact_fit_run();
    int missed;
    if (!$value$plusargs("min_exact=%d", exact_min)) exact_min = 1;
    for (int c = 0; c < NUM_BE_CLASSES; c++) room_quantum[c] = EXACT_QUANTUM[c];
    room_fall_bytes = int'($ceil(3.0 / byte_ns)) + 2;
    exact_pointer = 0;
    exact_turn = 1'b0;
    for (int c = 0; c < NUM_BE_CLASSES; c++) exact_deficit[c] = 0;
    exact_held = 1'b0;
    exact_lazy_queue = -1;
    exact_steady = 0;
    exact_decisions = 0;
    exact_heads = 0;
    exact_pending_seen = 0;
    exact_ahead_seen = 0;
    exact_cycle_seen = 0;
    exact_errors_left = 10;
    missed = 0;
    $display("exact fit: Tc %0d ns, guard %0d ns, long frames of %0d to %0d bytes, %0d cycles",
             ROOM_TC_NS, ROOM_GUARD_NS, EXACT_BULK_MIN, EXACT_BULK_MAX, EXACT_CYCLES);
    room_restart(0);
    exact_check = 1'b1;
    room_check = 1'b1;
    wait_boundary(timer_bcount + 1);
    for (int trial = 0; trial < EXACT_CYCLES; trial++) begin
      longint bcount;
      int kind;
      int room;
      int errors_before;
      int seen_before;
      kind = trial % EXACT_KINDS;
      bcount = timer_bcount;
      room = -1;
      errors_before = errors;
      seen_before = exact_pending_seen + exact_ahead_seen + exact_cycle_seen;
      while (timer_bcount == bcount) begin
        exact_feed();
        run_clocks(1);
        exact_follow();
        if (u_scheduler.decide_normal || exact_decided_prev) exact_steady++;
        else exact_steady = 0;

        // Queue the head of this cycle's kind
        if ((room < 0) && exact_ready(kind)) begin
          room = int'(u_scheduler.la_avail);
          case (kind)
            0: exact_queue(NUM_BE_CLASSES + EXACT_TURN_CLASS, room);
            1: begin
              exact_queue(NUM_BE_CLASSES + EXACT_SEND_CLASS, EXACT_SHORT);
              exact_lazy_queue = NUM_BE_CLASSES + EXACT_SEND_CLASS;
            end
            2: exact_queue(int'(cycle.cycle_id[PORT]), room);
            default: begin
              exact_queue(int'(cycle.cycle_id[PORT]), EXACT_SHORT);
              exact_lazy_queue = int'(cycle.cycle_id[PORT]);
            end
          endcase
        end
      end
      exact_lazy_queue = -1;
      if (room < 0) missed++;
      $display("cycle %0d: %0s, room %0d bytes, %0d heads at the room decided, %0d errors", trial,
               EXACT_KIND_NAME[kind], room,
               exact_pending_seen + exact_ahead_seen + exact_cycle_seen - seen_before,
               errors - errors_before);
    end
    exact_check = 1'b0;
    room_check = 1'b0;
    $display("room: %0d clocks checked, %0d dips, largest fall less the commit before %0d bytes",
             room_checks, room_dips, room_fall_max);
    $display("exact fit: %0d decisions replayed, %0d with a head at the room, %0d cycles without a head queued",
             exact_decisions, exact_heads, missed);
    $display("exact fit: heads at the room that decided: %0d pending, %0d best effort in the look-ahead, %0d current cycle queue",
             exact_pending_seen, exact_ahead_seen, exact_cycle_seen);
    checks++;
    if ((exact_pending_seen < exact_min) || (exact_ahead_seen < exact_min) ||
        (exact_cycle_seen < exact_min)) begin
      fail($sformatf("fewer than %0d heads at the room decided in one of the three kinds", exact_min));
    end
  endtask

endmodule
