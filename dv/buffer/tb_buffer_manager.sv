// Buffer manager unit testbench

module tb_buffer_manager;
  import gt_pkg::*;
  import bm_tb_pkg::*;

  localparam int TOTAL_CELLS = BUF_CELLS;
  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int SRC_RECLAIM = 2 * NUM_PIPES;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // Hold reset for reset_left clocks. It changes on the falling edge, away from the sampling edge,
  // and the last rising edge in reset is the one where reset_left reads 1.
  int reset_left = 9;

  always @(posedge clk) begin
    if (reset_left > 0) reset_left <= reset_left - 1;
  end

  always @(negedge clk) rst_n <= (reset_left == 0);
  initial rst_n = 1'b0;

  // Interfaces
  gt_axis_if pipe_if[NUM_PIPES] (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_egress_if egress_if[NUM_PORTS] (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_store_if store_if (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_cell_event_if cell_if (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_commit_if commit_if (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_reclaim_if reclaim_if (
      .clk(clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg_if (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Flat copies of the arrayed interfaces, so one process can loop over lanes
  logic [NUM_PIPES-1:0]   in_tvalid;
  logic [NUM_PIPES-1:0]   in_tready;
  logic [DATA_W-1:0]      in_tdata  [NUM_PIPES];
  logic [KEEP_W-1:0]      in_tkeep  [NUM_PIPES];
  logic [NUM_PIPES-1:0]   in_tlast;
  logic [IN_USER_W-1:0]   in_tuser  [NUM_PIPES];

  logic [NUM_PORTS-1:0]   out_valid;
  logic [NUM_PORTS-1:0]   out_ready;
  logic [DATA_W-1:0]      out_data  [NUM_PORTS];
  logic [KEEP_W-1:0]      out_keep  [NUM_PORTS];
  logic [NUM_PORTS-1:0]   out_last;
  logic [NUM_PORTS-1:0]   out_error;
  egress_meta_t           out_meta  [NUM_PORTS];

  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_pipe
    assign pipe_if[w].tvalid = in_tvalid[w];
    assign pipe_if[w].tdata  = in_tdata[w];
    assign pipe_if[w].tkeep  = in_tkeep[w];
    assign pipe_if[w].tlast  = in_tlast[w];
    assign pipe_if[w].tuser  = in_tuser[w];
    assign in_tready[w]      = pipe_if[w].tready;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign egress_if[p].ready = out_ready[p];
    assign out_valid[p]       = egress_if[p].valid;
    assign out_data[p]        = egress_if[p].data;
    assign out_keep[p]        = egress_if[p].keep;
    assign out_last[p]        = egress_if[p].last;
    assign out_error[p]       = egress_if[p].error;
    assign out_meta[p]        = egress_if[p].meta;
  end

  // Test knobs
  string  test_name;
  int     num_frames;
  longint max_clocks;
  int     stall_limit;
  int     free_count_lag;
  bit     verbose;
  string  length_profile;
  longint unsigned data_seed;

  int     in_gap_pct;
  int     out_ready_pct;
  int     release_pct;
  int     discard_pct;
  int     reclaim_pct;
  int     commit_gap_pct;
  int     verdict_min;
  int     verdict_max;
  bit     hold_commits;
  bit     hold_reclaim;
  bit     in_hold_mid_frame;
  bit     aim_enable;
  int     aim_offset[NUM_PIPES];
  bit     traffic_enable;
  bit     check_conservation;

  // Results
  int     checks;
  int     errors;
  int     frames_made;
  int     frames_accepted;
  int     frames_stored;
  int     frames_sent;
  int     frames_released;
  int     frames_discarded;
  int     frames_reclaimed;
  longint last_progress;
  longint in_beats[NUM_PIPES];
  longint in_stall_clocks[NUM_PIPES];
  longint out_beats[NUM_PORTS];
  longint commit_wait_clocks[NUM_PORTS];

  bm_accounts accounts;


  // Frames on their way through the testbench
  bm_frame gen_q[NUM_PIPES][$];
  bm_frame current[NUM_PIPES];
  int      current_beat[NUM_PIPES];
  bm_frame stored_q[NUM_PIPES][$];
  bm_frame verdict_q[NUM_PIPES][$];
  bm_frame place_q[NUM_PIPES][$];
  bm_frame admitted_q[NUM_PORTS][$];
  bm_frame reclaim_q[$];
  bm_frame expect_q[NUM_PORTS][$];
  bm_frame presented_commit[NUM_PORTS];
  bm_frame presented_reclaim;
  int      egress_beat[NUM_PORTS];
  bm_frame free_wait[NUM_FREE_SRC][$];
  bm_frame head_owner[int];
  logic [NUM_PORTS-1:0] hold_port;
  int      commit_queue[NUM_PORTS];
  longint  idle_commit_clk[NUM_PORTS];
  int      start_spacing[NUM_PIPES];
  longint  last_start[NUM_PIPES];
  bit      init_seen;
  bit      beat_at_reset_end;
  longint  init_done_clk;
  longint  reset_end_clk;
  int      reset_clocks;

  // Device under test
`include "bm_dut.svh"

  // Report a mismatch and keep count
  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Ingress drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      in_tvalid <= '0;
      for (int w = 0; w < NUM_PIPES; w++) begin
        current[w] = null;
        current_beat[w] = 0;

        // Offer a beat on the first clock after reset
        if (reset_left == 1 && beat_at_reset_end && gen_q[w].size() > 0) begin
          logic [DATA_W-1:0] data;
          logic [KEEP_W-1:0] keep;
          logic              last;
          current[w] = gen_q[w].pop_front();
          current[w].beat(0, data, keep, last);
          in_tvalid[w] <= 1'b1;
          in_tdata[w]  <= data;
          in_tkeep[w]  <= keep;
          in_tlast[w]  <= last;
          in_tuser[w]  <= current[w].tuser;
        end
      end
    end else begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        logic [DATA_W-1:0] data;
        logic [KEEP_W-1:0] keep;
        logic              last;
        bit                present;

        // Take an accepted beat
        if (in_tvalid[w] && in_tready[w]) begin
          in_beats[w]++;
          last_progress = cycle;
          if (current_beat[w] == 0) begin
            current[w].first_clk = cycle;
            frames_accepted++;
          end
          current_beat[w]++;
          if (current_beat[w] == current[w].beats) begin
            current[w].last_clk = cycle;
            stored_q[w].push_back(current[w]);
            plan_verdict(w, current[w]);
            current[w] = null;
            current_beat[w] = 0;
          end
        end else if (in_tvalid[w]) begin
          in_stall_clocks[w]++;
        end

        // Hold a beat until it is taken
        if (!(in_tvalid[w] && !in_tready[w])) begin
          if (current[w] == null && traffic_enable && gen_q[w].size() > 0) begin
            bm_frame next;
            next = gen_q[w][0];
            if ((!aim_enable || next.aim_phase < 0 ||
                 ((cycle + 1 + aim_offset[w]) % 16) == next.aim_phase) &&
                cycle + 1 - last_start[w] >= start_spacing[w]) begin
              last_start[w] = cycle + 1;
              current[w] = gen_q[w].pop_front();
              current_beat[w] = 0;
            end
          end
          present = (current[w] != null);
          if (present && in_gap_pct > 0 && (current_beat[w] == 0 || in_hold_mid_frame)) begin
            if (current[w].aim_phase < 0 && chance(in_gap_pct)) present = 0;
          end
          if (present) begin
            current[w].beat(current_beat[w], data, keep, last);
            in_tvalid[w] <= 1'b1;
            in_tdata[w]  <= data;
            in_tkeep[w]  <= keep;
            in_tlast[w]  <= last;
            in_tuser[w]  <= current[w].tuser;
          end else begin
            in_tvalid[w] <= 1'b0;
            in_tdata[w]  <= {DATA_W / 32{$urandom}};
            in_tkeep[w]  <= '0;
            in_tlast[w]  <= 1'b0;
          end
        end
      end
    end
  end

  // Admission: match frame ends, return verdicts in order, and take placement records
  always @(posedge clk) begin
    if (!rst_n) begin
      store_if.verdict_valid <= '0;
      store_if.release_frame <= '0;
      store_if.verdict_queue <= '0;
    end else begin
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (store_if.frame_valid[w]) begin
          bm_frame frame;
          check(stored_q[w].size() > 0, $sformatf("lane %0d reports a frame that was never sent", w));
          if (stored_q[w].size() > 0) begin
            frame = stored_q[w].pop_front();
            frame.stored_clk = cycle;
            frames_stored++;
            last_progress = cycle;
            check(cycle - frame.last_clk == STORE_LATENCY,
                  $sformatf("%s reported %0d clocks after its last beat, expected %0d", frame.name(),
                            cycle - frame.last_clk, STORE_LATENCY));
            frame.stored = 1;
          end
        end

        // Take the placement record of the oldest frame that expects one
        if (store_if.place_valid[w]) begin
          bm_frame frame;
          check(place_q[w].size() > 0, $sformatf("lane %0d returns a placement record nobody expects", w));
          if (place_q[w].size() > 0) begin
            frame = place_q[w].pop_front();
            check(store_if.place_release[w] == (frame.route == ROUTE_RELEASE),
                  $sformatf("%s record release flag %b", frame.name(), store_if.place_release[w]));
            take_record(frame, store_if.place[w]);
          end
        end

        // Give the verdict that is due
        store_if.verdict_valid[w] <= 1'b0;
        store_if.release_frame[w] <= 1'b0;
        if (verdict_q[w].size() > 0 && verdict_q[w][0].verdict_due <= cycle && verdict_q[w][0].stored) begin
          bm_frame frame;
          frame = verdict_q[w].pop_front();
          store_if.verdict_valid[w] <= 1'b1;
          store_if.release_frame[w] <= (frame.route == ROUTE_RELEASE);
          store_if.verdict_queue[w] <= frame.queue;
          frame.verdict_given = 1;
          frame.verdict_clk = cycle + 1;
          if (frame.route != ROUTE_RELEASE || frame.beats > 3) place_q[w].push_back(frame);
          else begin
            frames_released++;
            frame.handed_over = 1;
          end
        end
      end
    end
  end

  // Check a placement record against the frame and move its cells to their account
  function automatic void take_record(bm_frame frame, wframe_t report);
    int first_beats;
    frame.wframe = report;
    frame.place_clk = cycle;
    last_progress = cycle;
    first_beats = int'(report.first_beats_m1) + 1;
    check(cycle - frame.verdict_clk <= PLACE_LIMIT,
          $sformatf("%s placed %0d clocks after its verdict, limit %0d", frame.name(),
                    cycle - frame.verdict_clk, PLACE_LIMIT));
    check(first_beats <= frame.beats && int'(report.start_pos) + first_beats <= BEATS_PER_CELL,
          $sformatf("%s first cell at position %0d holds %0d beats", frame.name(), report.start_pos,
                    first_beats));
    if (frame.beats <= 3)
      check(first_beats == frame.beats && report.cells == 1,
            $sformatf("%s is short but took %0d cells with %0d beats in the first", frame.name(),
                      report.cells, first_beats));
    else
      check(first_beats == BEATS_PER_CELL - int'(report.start_pos),
            $sformatf("%s long frame head at position %0d holds %0d beats", frame.name(),
                      report.start_pos, first_beats));
    check(int'(report.cells) == expected_cells(frame.beats, first_beats),
          $sformatf("%s reported %0d cells, %0d beats with %0d in the first cell need %0d",
                    frame.name(), report.cells, frame.beats, first_beats,
                    expected_cells(frame.beats, first_beats)));
    check(int'(report.cells) <= length_cells(frame.beats),
          $sformatf("%s took %0d cells, more than its length gives", frame.name(), report.cells));
    check_head_unique(frame);
    note_placement(frame);
    decide(frame);
  endfunction

  // Placement rule, applied independently: a short frame's start phase against the last three of
  // its queue from its lane, in verdict order
  int shorts_placed;
  int short_repeats;
  int queue_shorts[NUM_PIPES][NUM_QUEUES];
  int queue_repeats[NUM_PIPES][NUM_QUEUES];
  int queue_history[NUM_PIPES][NUM_QUEUES][$];

  function automatic void note_placement(bm_frame frame);
    int start_phase;
    int q;
    if (frame.beats > 3 || frame.route == ROUTE_RELEASE) return;
    start_phase = 4 * ((group_of(frame) - frame.pipe) & 3) + int'(frame.wframe.start_pos);
    q = int'(frame.queue);
    shorts_placed++;
    queue_shorts[frame.pipe][q]++;
    foreach (queue_history[frame.pipe][q][i]) begin
      if (queue_history[frame.pipe][q][i] == start_phase) begin
        short_repeats++;
        queue_repeats[frame.pipe][q]++;
        frame.forced = 1;
        break;
      end
    end
    queue_history[frame.pipe][q].push_front(start_phase);
    if (queue_history[frame.pipe][q].size() > 3) void'(queue_history[frame.pipe][q].pop_back());
  endfunction

  // Cells the length alone gives, the most a frame may take
  function automatic int length_cells(int beats);
    return (beats <= 3) ? 1 : (beats + 2 * BEATS_PER_CELL - 2) / BEATS_PER_CELL;
  endfunction

  // A giant keeps at most MAX_FRAME_CELLS cells
  function automatic int expected_cells(int beats, int first_beats);
    int cells;
    cells = cells_for(beats, first_beats);
    return (cells > MAX_FRAME_CELLS) ? MAX_FRAME_CELLS : cells;
  endfunction

  // Plan a frame's verdict, in frame order and at most one a clock. It is driven on clock
  // verdict_due and seen by the lane on the next, which is never before the stored-frame record.
  function automatic void plan_verdict(int w, bm_frame frame);
    int offset;
    offset = (verdict_max > verdict_min) ? $urandom_range(verdict_max, verdict_min) : verdict_min;
    if (offset < STORE_LATENCY) offset = STORE_LATENCY;
    frame.verdict_due = frame.last_clk + offset - 1;
    if (verdict_q[w].size() > 0 && verdict_q[w][$].verdict_due >= frame.verdict_due)
      frame.verdict_due = verdict_q[w][$].verdict_due + 1;
    verdict_q[w].push_back(frame);
  endfunction

  // Catch a head cell given out again before its frame was handed to a reader or released
  function automatic void check_head_unique(bm_frame frame);
    int head;
    head = int'(frame.wframe.head_cell);
    if (head_owner.exists(head)) begin
      check(head_owner[head].handed_over,
            $sformatf("%s head cell %0d is still held by %s, which was never committed, reclaimed or released",
                      frame.name(), head, head_owner[head].name()));
    end
    head_owner[head] = frame;
  endfunction

  function automatic void forget_head(bm_frame frame);
    int head;
    head = int'(frame.wframe.head_cell);
    if (head_owner.exists(head) && head_owner[head] == frame) head_owner.delete(head);
  endfunction

  // Move the frame's cells from in flight to the account chosen for it
  function automatic void decide(bm_frame frame);
    int cells;
    acct_t acct;
    cells = int'(frame.wframe.cells);
    accounts.inflight[frame.pipe] -= cells;
    check(accounts.inflight[frame.pipe] >= 0,
          $sformatf("%s decided with %0d cells that lane %0d never reported allocating", frame.name(),
                    -accounts.inflight[frame.pipe], frame.pipe));
    if (frame.route == ROUTE_RELEASE) begin
      frames_released++;
      accounts.held[ACCT_INFLIGHT][frame.pipe][0] += cells;
      frame.free_left = cells;
      frame.handed_over = 1;
      free_wait[NUM_PORTS+frame.pipe].push_back(frame);
      return;
    end
    acct.port = PORT_W'(frame.port);
    acct.cls  = BE_CLASS_W'($urandom_range(NUM_BE_CLASSES - 1));
    if (frame.route == ROUTE_RECLAIM) begin
      acct.kind = ACCT_RECLAIM;
      acct.cls = '0;
      reclaim_q.push_back(frame);
    end else begin
      acct.kind = chance(50) ? ACCT_RESERVE : ACCT_SHARED;
      if (acct.kind == ACCT_RESERVE) acct.cls = '0;
      admitted_q[frame.port].push_back(frame);
    end
    frame.commit.acct = acct;
    accounts.held[acct.kind][acct.port][acct.cls] += cells;
  endfunction


  // Build the commit that a scheduler would send
  function automatic commit_t make_commit(bm_frame frame);
    commit_t commit;
    commit = frame.commit;
    commit.desc.head_cell      = frame.wframe.head_cell;
    commit.desc.start_pos      = frame.wframe.start_pos;
    commit.desc.first_beats_m1 = frame.wframe.first_beats_m1;
    commit.desc.cells          = frame.wframe.cells;
    commit.desc.length         = LEN_W'(frame.length);
    commit.desc.tag            = TAG_W'($urandom);
    commit.desc.tag_loc.kind   = tag_kind_e'($urandom_range(3));
    commit.desc.tag_loc.offset = TAG_OFFSET_W'($urandom);
    commit.desc.detnet         = (commit.acct.kind == ACCT_RESERVE);
    commit.cycle_id            = CYCLE_W'($urandom);
    commit.rewrite             = rewrite_e'($urandom_range(2));
    commit.discard             = (frame.route == ROUTE_DISCARD);
    return commit;
  endfunction

  // Schedulers: commit admitted frames per port
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_if.valid <= '0;
      for (int p = 0; p < NUM_PORTS; p++) presented_commit[p] = null;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_if.valid[p] && !commit_if.ready[p]) commit_wait_clocks[p]++;
        if (commit_if.valid[p] && commit_if.ready[p]) begin
          bm_frame frame;
          frame = presented_commit[p];
          frame.commit_clk = cycle;
          frame.handed_over = 1;
          if (verbose)
            $display("[%0d] port %0d takes the commit of %s, head cell %0d, %0d cells, discard %b, account %0d/%0d/%0d",
                     cycle, p, frame.name(), frame.wframe.head_cell, frame.wframe.cells,
                     frame.commit.discard, frame.commit.acct.kind, frame.commit.acct.port,
                     frame.commit.acct.cls);
          last_progress = cycle;
          if (frame.route == ROUTE_DISCARD) frames_discarded++;
          else begin
            if (free_wait[p].size() == 0 && expect_q[p].size() == 0 && out_ready_pct == 100)
              idle_commit_clk[p] = cycle;
            expect_q[p].push_back(frame);
          end
          frame.free_left = int'(frame.wframe.cells);

          // A discarded frame's cells are freed by the reclaim walker
          if (frame.route == ROUTE_DISCARD) free_wait[SRC_RECLAIM].push_back(frame);
          else free_wait[p].push_back(frame);
          presented_commit[p] = null;
        end
        if (!(commit_if.valid[p] && !commit_if.ready[p])) begin
          int pick;
          pick = 0;
          if (commit_queue[p] >= 0) begin
            pick = -1;
            foreach (admitted_q[p][i]) begin
              if (int'(admitted_q[p][i].queue) == commit_queue[p]) begin
                pick = i;
                break;
              end
            end
          end
          if (!hold_commits && !hold_port[p] && pick >= 0 && admitted_q[p].size() > pick &&
              cycle + 1 >= admitted_q[p][pick].place_clk + COMMIT_MIN_DELAY && !chance(commit_gap_pct)) begin
            presented_commit[p] = admitted_q[p][pick];
            admitted_q[p].delete(pick);
            presented_commit[p].commit = make_commit(presented_commit[p]);
            commit_if.valid[p]  <= 1'b1;
            commit_if.commit[p] <= presented_commit[p].commit;
          end else begin
            commit_if.valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // Queue manager reclaim
  always @(posedge clk) begin
    if (!rst_n) begin
      reclaim_if.valid <= 1'b0;
      presented_reclaim = null;
    end else begin
      if (reclaim_if.valid && reclaim_if.ready) begin
        frames_reclaimed++;
        last_progress = cycle;
        presented_reclaim.free_left = int'(presented_reclaim.wframe.cells);
        presented_reclaim.handed_over = 1;
        free_wait[SRC_RECLAIM].push_back(presented_reclaim);
        presented_reclaim = null;
      end
      if (!(reclaim_if.valid && !reclaim_if.ready)) begin
        if (!hold_reclaim && reclaim_q.size() > 0 &&
            cycle + 1 >= reclaim_q[0].last_clk + COMMIT_MIN_DELAY && !chance(commit_gap_pct)) begin
          presented_reclaim = reclaim_q.pop_front();
          presented_reclaim.commit = make_commit(presented_reclaim);
          reclaim_if.valid <= 1'b1;
          reclaim_if.desc  <= presented_reclaim.commit.desc;
          reclaim_if.port  <= PORT_W'(presented_reclaim.port);
        end else begin
          reclaim_if.valid <= 1'b0;
        end
      end
    end
  end


  // Rewriters: random ready, compare every beat with the model
  logic [NUM_PORTS-1:0] out_held;
  logic [DATA_W-1:0]    out_held_data[NUM_PORTS];
  logic [KEEP_W-1:0]    out_held_keep[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_held_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= '0;
      out_held  <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        egress_beat[p] = 0;
        idle_commit_clk[p] = -1;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Keep an offered beat until it is taken
        if (out_held[p]) begin
          check(out_valid[p] && out_data[p] == out_held_data[p] && out_keep[p] == out_held_keep[p] &&
                out_last[p] == out_held_last[p],
                $sformatf("port %0d dropped or changed a beat that was not taken", p));
        end
        out_held[p]      <= out_valid[p] && !out_ready[p];
        out_held_data[p] <= out_data[p];
        out_held_keep[p] <= out_keep[p];
        out_held_last[p] <= out_last[p];

        // A started frame never pauses
        if (egress_beat[p] > 0)
          check(out_valid[p] === 1'b1,
                $sformatf("port %0d valid low inside %s before beat %0d", p, expect_q[p][0].name(),
                          egress_beat[p]));

        // First beat within the latency bound after a commit to an idle lane
        if (idle_commit_clk[p] >= 0 && out_valid[p] && out_ready[p]) begin
          check(cycle - idle_commit_clk[p] <= FIRST_BEAT_MAX,
                $sformatf("port %0d first beat %0d clocks after the commit to an idle lane", p,
                          cycle - idle_commit_clk[p]));
          idle_commit_clk[p] = -1;
        end
        if (out_valid[p] && out_ready[p]) begin
          out_beats[p]++;
          last_progress = cycle;
          take_egress_beat(p);
        end
        out_ready[p] <= chance(out_ready_pct);
      end
    end
  end

  function automatic void take_egress_beat(int p);
    bm_frame frame;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
    bit data_ok;
    check(expect_q[p].size() > 0, $sformatf("port %0d sends a beat with no frame committed", p));
    if (expect_q[p].size() == 0) return;
    frame = expect_q[p][0];
    if (egress_beat[p] == 0) frame.egress_first_clk = cycle;
    frame.beat(egress_beat[p], data, keep, last);
    data_ok = 1;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (keep[k] && out_data[p][8*k+:8] !== data[8*k+:8]) data_ok = 0;
    end
    if (frame.link_broken && egress_beat[p] > int'(frame.wframe.first_beats_m1)) begin
      check(out_error[p] === 1'b1,
            $sformatf("port %0d %s beat %0d lies behind a broken link but error is low", p,
                      frame.name(), egress_beat[p]));
    end else if (frame.expect_error.exists(egress_beat[p])) begin
      check(out_error[p] === 1'b1,
            $sformatf("port %0d %s beat %0d carries an uncorrectable error but error is low", p,
                      frame.name(), egress_beat[p]));
    end else if (!frame.error_tolerant) begin
      check(out_error[p] === 1'b0,
            $sformatf("port %0d %s beat %0d flagged as an error (head cell %0d from position %0d holds %0d beats)",
                      p, frame.name(), egress_beat[p], frame.wframe.head_cell, frame.wframe.start_pos,
                      int'(frame.wframe.first_beats_m1) + 1));
      check(data_ok, $sformatf("port %0d %s beat %0d data differs: seen %h expected %h", p,
                               frame.name(), egress_beat[p], out_data[p], data));
    end
    check(out_keep[p] === keep, $sformatf("port %0d %s beat %0d keep %h, expected %h", p,
                                           frame.name(), egress_beat[p], out_keep[p], keep));
    check(out_last[p] === last, $sformatf("port %0d %s beat %0d last %b, expected %b", p,
                                           frame.name(), egress_beat[p], out_last[p], last));
    check(out_meta[p].tag_loc == frame.commit.desc.tag_loc && out_meta[p].cycle_id ==
          frame.commit.cycle_id && out_meta[p].rewrite == frame.commit.rewrite,
          $sformatf("port %0d %s beat %0d meta differs from the commit", p, frame.name(),
                    egress_beat[p]));
    egress_beat[p]++;
    if (egress_beat[p] == frame.beats) begin
      void'(expect_q[p].pop_front());
      egress_beat[p] = 0;
      frames_sent++;
      egress_done(p, frame);
    end
  endfunction

  // Time frames and count bank reads at egress
  longint port_first_beat_clk[NUM_PORTS];
  longint port_last_beat_clk[NUM_PORTS];
  longint port_wire_milli[NUM_PORTS];
  int     port_frames_out[NUM_PORTS];

  longint bank_beats[NUM_PORTS][NUM_GROUPS * BEATS_PER_CELL];

  function automatic void egress_done(int p, bm_frame frame);
    if (frame.beats <= int'(frame.wframe.first_beats_m1) + 1)
      for (int b = 0; b < frame.beats; b++)
        bank_beats[p][BEATS_PER_CELL*group_of(frame)+int'(frame.wframe.start_pos)+b]++;
    if (port_frames_out[p] == 0) port_first_beat_clk[p] = frame.egress_first_clk;
    port_last_beat_clk[p] = cycle;
    port_wire_milli[p] += wire_milliclocks(frame.length);
    port_frames_out[p]++;
  endfunction

  // Cell events: allocations, frees and conservation
  int held_history[$];

  always @(posedge clk) begin
    if (rst_n && init_seen) begin
      int alloc;
      int freed;
      alloc = 0;
      freed = 0;
      for (int w = 0; w < NUM_PIPES; w++) begin
        check(cell_if.alloc_cells[w] <= 1,
              $sformatf("lane %0d reports %0d cells taken on one clock", w, cell_if.alloc_cells[w]));
        alloc += int'(cell_if.alloc_cells[w]);
        accounts.inflight[w] += int'(cell_if.alloc_cells[w]);
      end
      for (int s = 0; s < NUM_FREE_SRC; s++) begin
        if (cell_if.free_valid[s]) begin
          int cells;
          acct_t acct;
          cells = int'(cell_if.free_cells[s]);
          acct = cell_if.free_acct[s];
          check(cells == 1, $sformatf("source %0d reports %0d cells freed on one clock", s, cells));
          freed += cells;
          take_free(s, acct, cells);
        end
      end
      accounts.total_alloc += alloc;
      accounts.total_free += freed;
      check(accounts.cells_held() >= 0 && accounts.cells_held() <= TOTAL_CELLS,
            $sformatf("cells held %0d out of range", accounts.cells_held()));
      held_history.push_front(accounts.cells_held());
      if (held_history.size() > 8) void'(held_history.pop_back());
      if (check_conservation && held_history.size() > free_count_lag) begin
        int dut_free;
        dut_free = dut_free_total();
        check(dut_free + held_history[free_count_lag] == TOTAL_CELLS,
              $sformatf("free %0d + held %0d != %0d cells", dut_free, held_history[free_count_lag],
                        TOTAL_CELLS));
      end
    end else begin
      held_history.delete();
    end
  end

  function automatic bit acct_matches(int source, bm_frame frame, acct_t acct);
    if (source >= NUM_PORTS && source < SRC_RECLAIM)
      return (acct.kind == ACCT_INFLIGHT && int'(acct.port) == frame.port &&
              acct.cls == frame_class(frame));
    return (acct == frame.commit.acct);
  endfunction

  function automatic logic [BE_CLASS_W-1:0] frame_class(bm_frame frame);
    in_user_t user;
    user = frame.tuser;
    return user.cls[BE_CLASS_W-1:0];
  endfunction

  // Give a free report to the oldest frames of its source that share its account
  function automatic void take_free(int source, acct_t acct, int cells);
    int left;
    left = cells;
    for (int i = 0; i < free_wait[source].size() && left > 0; i++) begin
      bm_frame frame;
      int take;
      frame = free_wait[source][i];
      if (!acct_matches(source, frame, acct)) continue;
      take = (left < frame.free_left) ? left : frame.free_left;
      frame.free_left -= take;
      left -= take;
      if (source >= NUM_PORTS && source < SRC_RECLAIM)
        accounts.held[ACCT_INFLIGHT][frame.pipe][0] -= take;
      else accounts.held[frame.commit.acct.kind][frame.commit.acct.port][frame.commit.acct.cls] -= take;
      if (frame.free_left == 0) begin
        forget_head(frame);
        free_wait[source].delete(i);
        i--;
      end
    end
    check(left == 0, $sformatf("source %0d frees %0d cells of account %0d/%0d/%0d, %0d more than its frames hold",
                               source, cells, acct.kind, acct.port, acct.cls, left));
  endfunction

  // Initialization and ready during reset
  // The unit enters and leaves reset one clock after rst_n, so these checks follow a delayed copy.
  bit unit_rst_n = 1'b0;

  always @(posedge clk) begin
    unit_rst_n <= rst_n;
    if (!unit_rst_n) begin
      init_seen <= 1'b0;
      reset_clocks++;

      // Flops hold random values until the unit's first reset edge, the second one, has passed
      if (reset_clocks > 1 && cycle >= 2) begin
        for (int w = 0; w < NUM_PIPES; w++)
          check(in_tready[w] !== 1'b1, $sformatf("pipe %0d ready in reset", w));
        for (int p = 0; p < NUM_PORTS; p++) begin
          check(commit_if.ready[p] !== 1'b1, $sformatf("commit %0d ready in reset", p));
          check(out_valid[p] !== 1'b1, $sformatf("port %0d valid in reset", p));
        end
        check(reclaim_if.ready !== 1'b1, "reclaim ready in reset");
        check(dut_init_done !== 1'b1, "initialization shown done in reset");
      end
    end else begin
      reset_clocks = 0;
      if (!init_seen) begin
        for (int w = 0; w < NUM_PIPES; w++)
          check(!(in_tready[w] === 1'b1 && dut_init_done !== 1'b1),
                $sformatf("pipe %0d ready before initialization is done", w));
        for (int p = 0; p < NUM_PORTS; p++)
          check(!(commit_if.ready[p] === 1'b1 && dut_init_done !== 1'b1),
                $sformatf("commit %0d ready before initialization is done", p));
      end
      if (dut_init_done === 1'b1 && !init_seen) begin
        init_seen <= 1'b1;
        init_done_clk = cycle;
      end
    end
  end

  // Frame generation
  function automatic bm_frame make_frame(int pipe, int port, int length, route_e route);
    bm_frame frame;
    in_user_t user;
    frame = new(frames_made, pipe, port, length, data_seed);
    frames_made++;
    user.port  = PORT_W'(port);
    user.iface = IF_W'($urandom);
    user.flow  = FLOW_W'($urandom);
    user.cls   = CLASS_W'($urandom_range(9));
    frame.tuser = user;
    frame.route = route;
    return frame;
  endfunction

  function automatic route_e random_route();
    int draw;
    draw = $urandom_range(99);
    if (draw < release_pct) return ROUTE_RELEASE;
    draw -= release_pct;
    if (draw < discard_pct) return ROUTE_DISCARD;
    draw -= discard_pct;
    if (draw < reclaim_pct) return ROUTE_RECLAIM;
    return ROUTE_SEND;
  endfunction

  function automatic int random_length();
    int draw;
    if (length_profile == "small") return $urandom_range(MIN_FRAME_BYTES, 4 * BEAT_BYTES);
    draw = $urandom_range(99);
    if (draw < 40) return $urandom_range(MIN_FRAME_BYTES, 256);
    if (draw < 75) return $urandom_range(257, 1518);
    if (draw < 90) return $urandom_range(1519, 4096);
    return $urandom_range(4097, MAX_FRAME_BYTES);
  endfunction

  // Everything the testbench launched has left or been freed
  function automatic bit all_done();
    for (int w = 0; w < NUM_PIPES; w++) begin
      if (gen_q[w].size() || current[w] != null || stored_q[w].size() || verdict_q[w].size() ||
          place_q[w].size() || free_wait[NUM_PORTS+w].size())
        return 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (admitted_q[p].size() || expect_q[p].size() || free_wait[p].size() ||
          presented_commit[p] != null)
        return 0;
    end
    return (reclaim_q.size() == 0 && free_wait[SRC_RECLAIM].size() == 0 && presented_reclaim == null);
  endfunction

  function automatic int queued_frames();
    int sum;
    sum = 0;
    for (int w = 0; w < NUM_PIPES; w++) sum += gen_q[w].size();
    return sum;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_clocks) begin
      $display("TEST FAILED watchdog: %0d clocks passed", cycle);
      $fatal(1, "watchdog: clock bound %0d reached", max_clocks);
    end
    if (traffic_enable && !all_done() && cycle - last_progress > stall_limit) begin
      $display("TEST FAILED watchdog: no progress for %0d clocks", stall_limit);
      dump_state();
      $fatal(1, "watchdog: no progress since clock %0d", last_progress);
    end
  end

  function automatic void dump_state();
    for (int w = 0; w < NUM_PIPES; w++)
      $display("  pipe %0d: queued %0d, sending %s beat %0d, in lane %0d, awaiting verdict %0d, release %0d, valid %b ready %b",
               w, gen_q[w].size(), current[w] == null ? "none" : current[w].name(), current_beat[w],
               stored_q[w].size(), verdict_q[w].size(), free_wait[NUM_PORTS+w].size(), in_tvalid[w],
               in_tready[w]);
    for (int p = 0; p < NUM_PORTS; p++)
      $display("  port %0d: admitted %0d, to egress %0d, to free %0d, commit ready %b", p,
               admitted_q[p].size(), expect_q[p].size(), free_wait[p].size(), commit_if.ready[p]);
    for (int s = 0; s < NUM_FREE_SRC; s++)
      for (int i = 0; i < free_wait[s].size(); i++)
        $display("  source %0d owes %0d cells of %s, last beat on clock %0d, stored on %0d", s,
                 free_wait[s][i].free_left, free_wait[s][i].name(), free_wait[s][i].last_clk,
                 free_wait[s][i].stored_clk);
    $display("  reclaim %0d, to free %0d, cells held %0d, DUT free %0d", reclaim_q.size(),
             free_wait[SRC_RECLAIM].size(), accounts.cells_held(), dut_free_total());
  endfunction

  // Reset, clear the model while reset is low, and let the caller queue frames before it ends
  task automatic start_reset(int clocks);
    reset_left <= clocks + 1;
    @(posedge clk);
    @(posedge clk);
    accounts.clear();
    head_owner.delete();
    for (int w = 0; w < NUM_PIPES; w++) begin
      gen_q[w].delete();
      stored_q[w].delete();
      verdict_q[w].delete();
      place_q[w].delete();
      foreach (queue_history[w][q]) queue_history[w][q].delete();
    end
    foreach (free_wait[s]) free_wait[s].delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      admitted_q[p].delete();
      expect_q[p].delete();
    end
    reclaim_q.delete();
    check_conservation = 1;
  endtask

  task automatic finish_reset();
    while (rst_n !== 1'b1) @(posedge clk);
    reset_end_clk = cycle;
    beat_at_reset_end = 0;
  endtask

  task automatic apply_reset(int clocks);
    start_reset(clocks);
    finish_reset();
  endtask

  task automatic wait_init();
    longint start;
    start = cycle;
    while (!init_seen) begin
      @(posedge clk);
      if (cycle - start > INIT_CLOCKS_MAX) begin
        $display("TEST FAILED initialization not done after %0d clocks", INIT_CLOCKS_MAX);
        $fatal(1, "initialization did not finish");
      end
    end
    $display("[%0d] initialization done %0d clocks after reset", cycle, init_done_clk - reset_end_clk);
    last_progress = cycle;
  endtask

  // Wait until every frame has left and the buffer is whole again
  task automatic drain(string phase, longint limit);
    longint start;
    longint next_report;
    start = cycle;
    next_report = cycle + 5000;
    traffic_enable = 1;
    hold_commits = 0;
    hold_reclaim = 0;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle >= next_report) begin
        $display("[%0d] %s: %0d of %0d frames stored, %0d sent, %0d released, %0d discarded, %0d reclaimed",
                 cycle, phase, frames_stored, frames_made, frames_sent, frames_released,
                 frames_discarded, frames_reclaimed);
        next_report += 5000;
      end
      if (cycle - start > limit) begin
        $display("TEST FAILED %s did not drain in %0d clocks", phase, limit);
        dump_state();
        $fatal(1, "drain timeout");
      end
    end
    repeat (64) @(posedge clk);
    check(accounts.cells_held() == 0, $sformatf("%s: %0d cells still held after drain", phase,
                                                accounts.cells_held()));
    check(dut_free_total() == TOTAL_CELLS, $sformatf("%s: DUT shows %0d free cells of %0d after drain",
                                                     phase, dut_free_total(), TOTAL_CELLS));
    foreach (accounts.inflight[w])
      check(accounts.inflight[w] == 0, $sformatf("%s: lane %0d allocated %0d cells never decided",
                                                 phase, w, accounts.inflight[w]));
    foreach (accounts.held[k, p, c])
      check(accounts.held[k][p][c] == 0, $sformatf("%s: account %0d/%0d/%0d holds %0d cells", phase,
                                                   k, p, c, accounts.held[k][p][c]));
    $display("[%0d] %s drained: %0d frames sent, %0d released, %0d discarded, %0d reclaimed", cycle,
             phase, frames_sent, frames_released, frames_discarded, frames_reclaimed);
  endtask

`include "bm_tests.svh"

  // Test selection
  initial begin
    beat_at_reset_end = 0;
    accounts = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", num_frames)) num_frames = 0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 20_000;
    if (!$value$plusargs("free_count_lag=%d", free_count_lag)) free_count_lag = 0;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("lengths=%s", length_profile)) length_profile = "mixed";
    data_seed = {$urandom, $urandom};
    in_gap_pct = 0;
    out_ready_pct = 100;
    release_pct = 0;
    discard_pct = 0;
    reclaim_pct = 0;
    commit_gap_pct = 0;
    verdict_min = LAT_DECISION + 2;
    verdict_max = LAT_DECISION + 2;
    hold_commits = 0;
    hold_reclaim = 0;
    hold_port = '0;
    foreach (commit_queue[p]) commit_queue[p] = -1;
    foreach (start_spacing[w]) start_spacing[w] = 0;
    foreach (last_start[w]) last_start[w] = 0;
    in_hold_mid_frame = 0;
    aim_enable = 0;
    traffic_enable = 0;
    check_conservation = 1;
    cfg_defaults();
    $display("[0] test %s", test_name);

    apply_reset(8);
    wait_init();
    run_test(test_name);

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
