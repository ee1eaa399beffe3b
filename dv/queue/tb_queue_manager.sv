// Queue manager unit testbench

module tb_queue_manager;
  import gt_pkg::*;
  import gt_qm_pkg::*;

  // Block counts of the specification: tail blocks owned when empty, and the blocks beyond one per
  // eight descriptors (a partly read block per list, two per slot, the return queue)
  localparam int OWNED_BLOCKS = 72;
  localparam int BLOCK_SLACK = 72 + 8 + 4 + 52;
  localparam int MAX_BLOCKS_USED = BUF_CELLS / 8 + OWNED_BLOCKS + BLOCK_SLACK;
  localparam int UNSENT_BOUND = 66;
  localparam int HIDDEN_LIMIT = 64;
  localparam int MAX_CLOCKS = 400_000;
  localparam int STALL_CLOCKS = 20_000;
  localparam int DEMOTE_CLASS = 6;
  localparam int FLUSH_BOUND = 400;
  localparam int HELD_LIMIT = 12000;

  // A detached list on its way through the port's slot
  typedef struct {
    int port;
    int queue;
    bit demote;
    int cls;
    int ids[$];
    int racing[$];
    bit open;
  } list_t;

  typedef struct {
    bit      valid;
    int      queue;
    deq_op_e op;
    int      id;
  } deq_t;

  typedef struct {
    bit       valid;
    bit [7:0] mask;
    bit       demote;
    int       cls;
  } flush_t;

  logic clk;
  logic rst_n;

  gt_enq_if enq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_queue_port_if port_if[NUM_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_acct_move_if acct_move (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_reclaim_if reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic         [NUM_QUEUES-1:0][COUNT_W-1:0] queue_frames;
  logic         [NUM_QUEUES-1:0][COUNT_W-1:0] queue_cells;
  logic         [NUM_QUEUES-1:0][BYTES_W-1:0] queue_bytes;
  logic         [ NUM_PORTS-1:0]              peak_valid;
  logic         [ NUM_PORTS-1:0][CYCLE_W-1:0] peak_cycle;
  logic         [ NUM_PORTS-1:0][COUNT_W-1:0] peak_cells;
  logic         [ NUM_PORTS-1:0]              stale_drop_valid;
  logic         [ NUM_PORTS-1:0][  LEN_W-1:0] stale_drop_bytes;
  logic                                       list_drop_valid;
  logic         [    PORT_W-1:0]              list_drop_port;
  drop_reason_e                               list_drop_reason;
  logic         [   COUNT_W-1:0]              list_drop_frames;
  logic         [   BYTES_W-1:0]              list_drop_bytes;
  logic                                       demote_valid;
  logic         [    PORT_W-1:0]              demote_port;
  logic         [   COUNT_W-1:0]              demote_frames;
  logic         [   BYTES_W-1:0]              demote_bytes;
  logic                                       reclaim_valid;
  logic         [    PORT_W-1:0]              reclaim_port;
  logic         [     LEN_W-1:0]              reclaim_bytes;
  logic         [     BLOCK_W:0]              blocks_used;
  logic                                       tail_overflow;
  logic                                       ecc_single;
  logic                                       ecc_double;
  logic                                       fatal;

  gt_queue_manager u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq             (enq),
      .port_if         (port_if),
      .acct_move       (acct_move),
      .reclaim         (reclaim),
      .cycle           (cycle),
      .cfg             (cfg),
      .queue_frames    (queue_frames),
      .queue_cells     (queue_cells),
      .queue_bytes     (queue_bytes),
      .peak_valid      (peak_valid),
      .peak_cycle      (peak_cycle),
      .peak_cells      (peak_cells),
      .stale_drop_valid(stale_drop_valid),
      .stale_drop_bytes(stale_drop_bytes),
      .list_drop_valid (list_drop_valid),
      .list_drop_port  (list_drop_port),
      .list_drop_reason(list_drop_reason),
      .list_drop_frames(list_drop_frames),
      .list_drop_bytes (list_drop_bytes),
      .demote_valid    (demote_valid),
      .demote_port     (demote_port),
      .demote_frames   (demote_frames),
      .demote_bytes    (demote_bytes),
      .reclaim_valid   (reclaim_valid),
      .reclaim_port    (reclaim_port),
      .reclaim_bytes   (reclaim_bytes),
      .blocks_used     (blocks_used),
      .tail_overflow   (tail_overflow),
      .ecc_single      (ecc_single),
      .ecc_double      (ecc_double),
      .fatal           (fatal)
  );

  // Port lanes driven from flat arrays
  logic    [NUM_PORTS-1:0][QUEUES_PER_PORT-1:0] dut_nonempty;
  desc_t   [NUM_PORTS-1:0][QUEUES_PER_PORT-1:0] dut_head;
  logic    [NUM_PORTS-1:0]                      dut_flush_done;
  logic    [NUM_PORTS-1:0]                      drv_deq_valid;
  logic    [NUM_PORTS-1:0][         QIDX_W-1:0] drv_deq_queue;
  deq_op_e [NUM_PORTS-1:0]                      drv_deq_op;
  logic    [NUM_PORTS-1:0]                      reg_deq_valid;
  logic    [NUM_PORTS-1:0][         QIDX_W-1:0] reg_deq_queue;
  deq_op_e [NUM_PORTS-1:0]                      reg_deq_op;
  logic    [NUM_PORTS-1:0]                      drv_flush_valid;
  logic    [NUM_PORTS-1:0][          MAX_N-1:0] drv_flush_mask;
  logic    [NUM_PORTS-1:0]                      drv_flush_demote;
  logic    [NUM_PORTS-1:0][     BE_CLASS_W-1:0] drv_flush_class;
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign dut_nonempty[port] = port_if[port].nonempty;
    assign dut_head[port] = port_if[port].head;
    assign dut_flush_done[port] = port_if[port].flush_done;
    assign port_if[port].deq_valid = reg_deq_valid[port];
    assign port_if[port].deq_queue = reg_deq_queue[port];
    assign port_if[port].deq_op = reg_deq_op[port];
    assign port_if[port].flush_valid = drv_flush_valid[port];
    assign port_if[port].flush_mask = drv_flush_mask[port];
    assign port_if[port].flush_demote = drv_flush_demote[port];
    assign port_if[port].flush_class = drv_flush_class[port];
  end

  string                  test_name;
  int                     clock;
  int                     checks;
  int                     errors;
  int                     last_progress;
  int                     next_id;

  // Descriptors by id, and ids by head cell
  desc_t                  desc_of           [int];
  int                     id_of_cell        [int];
  int                     outstanding;

  // Model queues: direct enqueues and merged lists of each visible queue
  int                     direct            [NUM_QUEUES] [$];
  int                     merged            [NUM_QUEUES] [$];
  int                     hidden_for        [NUM_QUEUES];
  int                     strict_id         [NUM_QUEUES];

  // Per port: dropped heads, lists bound for the drop queue, stale heads, open lists
  int                     drop_heads        [ NUM_PORTS] [$];
  list_t                  drop_lists        [ NUM_PORTS] [$];
  int                     stale             [ NUM_PORTS] [$];
  list_t                  lists             [ NUM_PORTS] [$];
  longint                 drop_cells        [ NUM_PORTS];
  longint                 reclaim_moved     [ NUM_PORTS];
  int                     granted_lists;
  int                     denied_lists;
  int                     dropped_lists;
  int                     demote_events;
  int                     list_drop_events;
  int                     stale_drop_events;
  int                     deq_drops;
  int                     sent;
  int                     reclaimed;
  int                     race_joined;
  int                     race_stayed;

  // Stimulus of the current clock and of the last one
  logic   [NUM_PIPES-1:0] cur_enq_valid;
  logic   [NUM_PIPES-1:0] cur_enq_racing;
  logic   [NUM_PIPES-1:0] prev_enq_racing;
  qid_t   [NUM_PIPES-1:0] cur_enq_qid;
  desc_t  [NUM_PIPES-1:0] cur_enq_desc;
  deq_t                   cur_deq           [ NUM_PORTS];
  flush_t                 cur_flush         [ NUM_PORTS];
  logic   [NUM_PIPES-1:0] prev_enq_valid;
  qid_t   [NUM_PIPES-1:0] prev_enq_qid;
  desc_t  [NUM_PIPES-1:0] prev_enq_desc;
  deq_t                   prev_deq          [ NUM_PORTS];
  flush_t                 prev_flush        [ NUM_PORTS];

  // Scheduler and buffer side state
  bit                     flush_busy        [ NUM_PORTS];
  int                     flush_start       [ NUM_PORTS];
  int                     flush_worst;
  bit     [          7:0] flush_mask_busy   [ NUM_PORTS];
  int                     last_deq_clock    [NUM_QUEUES];
  int                     last_port_deq     [ NUM_PORTS];
  bit                     answer_pending;
  bit                     answer_grant;
  int                     grant_pct;
  int                     ready_pct;

  // Knobs of the traffic
  int                     enq_pct;
  int                     deq_pct;
  int                     be_enq_pct;
  int                     drop_pct;
  int                     demote_pct;
  bit                     race_flush;
  bit                     allow_deq;
  int                     deq_only_queue;
  int                     quiet_port;

  // Longest stale list demoted per port
  int                     stale_peak        [ NUM_PORTS];

  // ECC events, counted instead of failing while an injection test expects them
  bit                     ecc_expected;
  int                     ecc_single_seen;
  int                     ecc_double_seen;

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

  function automatic int qnum(int port, int index);
    return port * QUEUES_PER_PORT + index;
  endfunction

  function automatic int list_bytes(int ids[$]);
    int total;
    total = 0;
    foreach (ids[i]) total += int'(desc_of[ids[i]].length);
    return total;
  endfunction

  function automatic int list_cells(int ids[$]);
    int total;
    total = 0;
    foreach (ids[i]) total += int'(desc_of[ids[i]].cells);
    return total;
  endfunction

  function automatic int total_held();
    int total;
    total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) total += direct[q].size() + merged[q].size();
    return total;
  endfunction

  // Take an id from the front of one of the queue's streams
  function automatic bit take_front(int q, int id);
    if (direct[q].size() > 0 && direct[q][0] == id) begin
      void'(direct[q].pop_front());
      return 1'b1;
    end
    if (merged[q].size() > 0 && merged[q][0] == id) begin
      void'(merged[q].pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_front(int q, int id);
    return (direct[q].size() > 0 && direct[q][0] == id) || (merged[q].size() > 0 && merged[q][0] == id);
  endfunction

  function automatic bit masked(int q);
    int port;
    int index;
    port  = q / QUEUES_PER_PORT;
    index = q % QUEUES_PER_PORT;
    if (index >= MAX_N) return 1'b0;
    foreach (lists[port][i]) begin
      if (lists[port][i].queue == index && lists[port][i].racing.size() > 0) return 1'b1;
    end
    return flush_busy[port] && flush_mask_busy[port][index];
  endfunction

  // Compare heads with the model, once a clock
  function automatic void compare_heads();
    int port;
    int index;
    int id;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      port  = q / QUEUES_PER_PORT;
      index = q % QUEUES_PER_PORT;
      if (strict_id[q] >= 0) begin
        check(dut_nonempty[port][index] && dut_head[port][index] == desc_of[strict_id[q]],
              $sformatf(
              "queue %0d: descriptor %0d enqueued into an empty queue is not the head two clocks later",
              q,
              strict_id[q]
              ));
        strict_id[q] = -1;
      end
      if (masked(q)) continue;
      if (dut_nonempty[port][index]) begin
        hidden_for[q] = 0;
        id = id_of_cell.exists(int'(dut_head[port][index].head_cell)) ?
            id_of_cell[int'(dut_head[port][index].head_cell)] : -1;
        check(id >= 0 && is_front(q, id) && dut_head[port][index] == desc_of[id], $sformatf(
              "queue %0d: head %0d (cell %0d) is not the next of the queue (direct %0d, merged %0d)",
              q,
              id,
              dut_head[port][index].head_cell,
              direct[q].size() > 0 ? direct[q][0] : -1,
              merged[q].size() > 0 ? merged[q][0] : -1
              ));
      end else if (direct[q].size() > 0) begin
        hidden_for[q]++;
        if (hidden_for[q] == HIDDEN_LIMIT) begin
          fail($sformatf(
               "queue %0d: %0d descriptors held but nonempty low for %0d clocks",
               q,
               direct[q].size(),
               HIDDEN_LIMIT
               ));
        end
      end else begin
        hidden_for[q] = 0;
      end
    end
  endfunction

  // Apply the stimulus of the last clock to the model
  function automatic void apply_prev();
    int q;
    int id;
    list_t list;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (prev_deq[port].valid) begin
        q  = qnum(port, prev_deq[port].queue);
        id = prev_deq[port].id;
        if (!take_front(q, id)) begin
          fail($sformatf("queue %0d: dequeued descriptor %0d is not at its front", q, id));
        end
        case (prev_deq[port].op)
          DEQ_SEND: begin
            sent++;
            outstanding--;
            desc_of.delete(id);
            id_of_cell.delete(int'(cell_of(id)));
          end
          DEQ_DROP: begin
            drop_heads[port].push_back(id);
            drop_cells[port] += desc_of[id].cells;
            deq_drops++;
          end
          default: stale[port].push_back(id);
        endcase
      end
    end

    // Enqueues in lane order
    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      if (!prev_enq_valid[lane]) continue;
      q  = int'(prev_enq_qid[lane]);
      id = id_of_cell[int'(prev_enq_desc[lane].head_cell)];
      if (direct[q].size() == 0 && merged[q].size() == 0 && strict_id[q] < 0 && !masked(
              q
          ) && !prev_enq_racing[lane] && !pending_merge(
              q
          )) begin
        strict_id[q] = id;
      end
      direct[q].push_back(id);

      // An enqueue racing a detach may still join the list
      if (prev_enq_racing[lane]) begin
        foreach (lists[q/QUEUES_PER_PORT][i]) begin
          if (lists[q/QUEUES_PER_PORT][i].queue == q % QUEUES_PER_PORT && lists[q/QUEUES_PER_PORT][i].open) begin
            lists[q/QUEUES_PER_PORT][i].racing.push_back(id);
          end
        end
      end
    end

    // Detach the queues of a flush, one list each
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!prev_flush[port].valid) continue;
      for (int index = 0; index < MAX_N; index++) begin
        if (!prev_flush[port].mask[index]) continue;
        q = qnum(port, index);
        list.port = port;
        list.queue = index;
        list.demote = prev_flush[port].demote;
        list.cls = prev_flush[port].cls;
        list.ids = direct[q];
        list.racing.delete();
        list.open = 1'b1;
        direct[q].delete();
        if (list.demote) begin
          if (list.ids.size() > 0) lists[port].push_back(list);
        end else if (list.ids.size() > 0) begin
          drop_lists[port].push_back(list);
          drop_cells[port] += list_cells(list.ids);
          dropped_lists++;
        end
      end
    end
  endfunction

  function automatic bit pending_merge(int q);
    int port;
    port = q / QUEUES_PER_PORT;
    foreach (lists[port][i]) begin
      if (q % QUEUES_PER_PORT == 8 + lists[port][i].cls) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [CELL_W-1:0] cell_of(int id);
    return CELL_W'(id);
  endfunction

  // Answer the queue manager's account moves as admission would
  function automatic void serve_move();
    int port;
    int cls;
    int cells;
    int found;
    int need;
    int taken;
    list_t list;
    answer_pending = 1'b0;
    if (!acct_move.req) return;
    port  = int'(acct_move.port);
    cls   = int'(acct_move.cls);
    cells = int'(acct_move.cells);
    check(!acct_move.from_shared, "account move from the shared pool");
    if (acct_move.to_reclaim) begin
      reclaim_moved[port] += cells;
      return;
    end

    // A flush list of this class, with as many racing enqueues as the cells say
    found = -1;
    foreach (lists[port][i]) begin
      if (found < 0 && lists[port][i].cls == cls) begin
        need  = cells - list_cells(lists[port][i].ids);
        taken = 0;
        while (need > 0 && taken < lists[port][i].racing.size()) begin
          need -= int'(desc_of[lists[port][i].racing[taken]].cells);
          taken++;
        end
        if (need == 0) begin
          found = i;
          list  = lists[port][i];
          race_joined += taken;
          race_stayed += list.racing.size() - taken;
          for (int r = 0; r < taken; r++) begin
            list.ids.push_back(list.racing[r]);
            if (!take_front(qnum(port, list.queue), list.racing[r])) begin
              fail($sformatf(
                   "racing descriptor %0d is not at the front of queue %0d",
                   list.racing[r],
                   list.queue
                   ));
            end
          end
        end
      end
    end
    if (found >= 0) begin
      lists[port].delete(found);
    end else if (cls == DEMOTE_CLASS) begin
      // Otherwise the stale heads, a prefix of them
      need = cells;
      list.ids.delete();
      list.port  = port;
      list.cls   = cls;
      list.queue = -1;
      while (need > 0 && stale[port].size() > 0) begin
        need -= int'(desc_of[stale[port][0]].cells);
        list.ids.push_back(stale[port].pop_front());
      end
      if (need != 0)
        fail($sformatf("demotion of %0d cells on port %0d matches no stale prefix", cells, port));
      if (list.ids.size() > stale_peak[port]) stale_peak[port] = list.ids.size();
    end else begin
      fail($sformatf(
           "demotion of %0d cells to class %0d on port %0d matches no detached list",
           cells,
           cls,
           port
           ));
      foreach (lists[port][i]) begin
        $display("  open list of queue %0d class %0d: %0d descriptors, %0d cells, %0d racing",
                 lists[port][i].queue, lists[port][i].cls, lists[port][i].ids.size(), list_cells(
                 lists[port][i].ids), lists[port][i].racing.size());
        foreach (lists[port][i].racing[r]) $write(" %0d", desc_of[lists[port][i].racing[r]].cells);
        $display("");
      end
      return;
    end

    // Grant or deny, and route the list
    answer_pending = 1'b1;
    answer_grant   = $urandom_range(99) < grant_pct;
    if (answer_grant) begin
      granted_lists++;
      foreach (list.ids[i]) merged[qnum(port, 8+cls)].push_back(list.ids[i]);
    end else begin
      denied_lists++;
      drop_lists[port].push_back(list);
      drop_cells[port] += list_cells(list.ids);
    end
  endfunction

  // Check one frame handed to the buffer manager
  function automatic void serve_reclaim();
    int port;
    int id;
    bit found;
    check(reclaim_valid == (reclaim.valid && reclaim.ready),
          "reclaim_valid does not match the handshake");
    if (!(reclaim.valid && reclaim.ready)) return;
    port = int'(reclaim.port);
    check(reclaim_port == reclaim.port && reclaim_bytes == reclaim.desc.length,
          "reclaim_port or reclaim_bytes differ from the frame");
    id = id_of_cell.exists(int'(reclaim.desc.head_cell)) ?
        id_of_cell[int'(reclaim.desc.head_cell)] : -1;
    found = 1'b0;
    if (id >= 0 && reclaim.desc == desc_of[id]) begin
      if (drop_heads[port].size() > 0 && drop_heads[port][0] == id) begin
        void'(drop_heads[port].pop_front());
        found = 1'b1;
      end
      foreach (drop_lists[port][i]) begin
        if (!found && drop_lists[port][i].ids.size() > 0 && drop_lists[port][i].ids[0] == id) begin
          void'(drop_lists[port][i].ids.pop_front());
          found = 1'b1;
        end
      end
    end
    check(found, $sformatf(
          "reclaimed frame %0d (cell %0d) of port %0d is not next in a drop list",
          id,
          reclaim.desc.head_cell,
          port
          ));
    if (found) begin
      reclaimed++;
      outstanding--;
      desc_of.delete(id);
      id_of_cell.delete(int'(reclaim.desc.head_cell));
      last_progress = clock;
    end
  endfunction

  // Observe, check and advance the model, once a clock
  always @(posedge clk) begin
    clock <= clock + 1;
    if (rst_n) begin
      compare_heads();
      apply_prev();
      serve_move();
      serve_reclaim();
      check(!tail_overflow, "tail_overflow: a descriptor was lost");
      if (ecc_expected) begin
        check(!$isunknown({ecc_single, ecc_double, fatal}), "ECC outputs unknown");
        if (ecc_single) ecc_single_seen++;
        if (ecc_double) ecc_double_seen++;
      end else begin
        check(!ecc_single && !ecc_double && !fatal, "ECC event without injection");
      end
      check(int'(blocks_used) <= MAX_BLOCKS_USED, $sformatf(
            "blocks_used %0d over %0d", blocks_used, MAX_BLOCKS_USED));
      check(int'(blocks_used) <= OWNED_BLOCKS + outstanding / 8 + BLOCK_SLACK, $sformatf(
            "blocks_used %0d with %0d descriptors held (more than one block per eight)",
            blocks_used,
            outstanding
            ));
      if (demote_valid) demote_events++;
      if (list_drop_valid) list_drop_events++;
      stale_drop_events += $countones(stale_drop_valid);
      prev_enq_valid <= cur_enq_valid;
      prev_enq_racing <= cur_enq_racing;
      prev_enq_qid <= cur_enq_qid;
      prev_enq_desc <= cur_enq_desc;
      prev_deq <= cur_deq;
      prev_flush <= cur_flush;
    end
  end

  // A port dequeues at most once every two clocks
  function automatic bit port_ready(int port);
    return last_port_deq[port] < clock - 1;
  endfunction

  // Pick a queue of the port to dequeue, or -1
  function automatic int pick_dequeue(int port);
    int start;
    int index;
    int q;
    start = $urandom_range(QUEUES_PER_PORT - 1);
    if (!port_ready(port)) return -1;
    for (int step = 0; step < QUEUES_PER_PORT; step++) begin
      index = (start + step) % QUEUES_PER_PORT;
      q = qnum(port, index);
      if (deq_only_queue >= 0 && index != deq_only_queue) continue;
      if (dut_nonempty[port][index] && last_deq_clock[q] < clock - 1 && !masked(q)) return index;
    end
    return -1;
  endfunction

  // Make one descriptor with a fresh head cell
  function automatic desc_t new_desc();
    desc_t desc;
    int id;
    while (desc_of.exists(next_id)) next_id = (next_id + 1) % BUF_CELLS;
    id = next_id;
    next_id = (next_id + 1) % BUF_CELLS;
    desc = desc_t'({$urandom(), $urandom()});
    desc.head_cell = cell_of(id);
    desc.cells = FRAME_CELLS_W'(1 + $urandom_range(MAX_FRAME_CELLS - 1));
    desc.length = LEN_W'(MIN_FRAME_BYTES + $urandom_range(MAX_FRAME_BYTES - MIN_FRAME_BYTES));
    if (desc_of.exists(id)) begin
      $display("TEST FAILED testbench ran out of head cells");
      $fatal(1, "head cells");
    end
    desc_of[id] = desc;
    id_of_cell[int'(desc.head_cell)] = id;
    outstanding++;
    return desc;
  endfunction

  // Present one enqueue on a lane
  function automatic void enqueue(int lane, int port, bit best_effort, int index);
    cur_enq_valid[lane] = 1'b1;
    cur_enq_racing[lane] = !best_effort && flush_busy[port] && flush_mask_busy[port][index];
    cur_enq_qid[lane].port = PORT_W'(port);
    cur_enq_qid[lane].best_effort = best_effort;
    cur_enq_qid[lane].index = 3'(index);
    cur_enq_desc[lane] = new_desc();
    cur_enq_desc[lane].detnet = !best_effort;
    desc_of[int'(cur_enq_desc[lane].head_cell)] = cur_enq_desc[lane];
  endfunction

  function automatic void flush(int port, bit [7:0] mask, bit demote, int cls);
    cur_flush[port] = '{1'b1, mask, demote, cls};
    flush_busy[port] = 1'b1;
    flush_mask_busy[port] = mask;
    flush_start[port] = clock;
  endfunction

  // Clear this clock's stimulus and pick up flush_done
  function automatic void begin_clock();
    cur_enq_valid  = '0;
    cur_enq_racing = '0;
    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      cur_enq_qid[lane]  = qid_t'($urandom());
      cur_enq_desc[lane] = desc_t'({$urandom(), $urandom()});
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      cur_deq[port]   = '{1'b0, 0, DEQ_SEND, -1};
      cur_flush[port] = '{1'b0, 8'h00, 1'b0, 0};
      if (dut_flush_done[port] && flush_busy[port]) begin
        flush_busy[port] = 1'b0;
        if (clock - flush_start[port] > flush_worst) flush_worst = clock - flush_start[port];
      end
      if (flush_busy[port] && clock - flush_start[port] == FLUSH_BOUND) begin
        fail($sformatf(
             "port %0d: flush of clock %0d not done after %0d clocks",
             port,
             flush_start[port],
             FLUSH_BOUND
             ));
      end
    end
  endfunction

  // Dequeue by the traffic knobs
  function automatic void random_dequeues();
    int index;
    int roll;
    deq_op_e op;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!allow_deq || port == quiet_port || $urandom_range(99) >= deq_pct) continue;
      index = pick_dequeue(port);
      if (index < 0) continue;
      if (!id_of_cell.exists(int'(dut_head[port][index].head_cell))) continue;
      op   = DEQ_SEND;
      roll = $urandom_range(99);
      if (index < MAX_N && roll < drop_pct) op = DEQ_DROP;
      else if (index < MAX_N && roll < drop_pct + demote_pct) op = DEQ_DEMOTE;
      cur_deq[port] = '{1'b1, index, op, id_of_cell[int'(dut_head[port][index].head_cell)]};
      last_deq_clock[qnum(port, index)] = clock;
      last_port_deq[port] = clock;
    end
  endfunction

  // Enqueue by the traffic knobs, keeping out of queues being detached
  function automatic void random_enqueues();
    int port;
    int index;
    bit best_effort;
    for (int lane = 0; lane < NUM_PIPES; lane++) begin
      if ($urandom_range(99) >= enq_pct || outstanding > HELD_LIMIT) continue;
      port = $urandom_range(NUM_PORTS - 1);
      if (port == quiet_port) continue;
      best_effort = $urandom_range(99) < be_enq_pct;
      index = $urandom_range(7);
      if (!race_flush && !best_effort && masked(qnum(port, index))) continue;
      enqueue(lane, port, best_effort, index);
    end
  endfunction

  // Drive the stimulus of this clock
  function automatic void drive();
    enq.valid <= cur_enq_valid;
    enq.qid   <= cur_enq_qid;
    enq.desc  <= cur_enq_desc;
    for (int port = 0; port < NUM_PORTS; port++) begin
      drv_deq_valid[port] <= cur_deq[port].valid;
      drv_deq_queue[port] <= QIDX_W'(cur_deq[port].queue);
      drv_deq_op[port] <= cur_deq[port].op;
      drv_flush_valid[port] <= cur_flush[port].valid;
      drv_flush_mask[port] <= cur_flush[port].mask;
      drv_flush_demote[port] <= cur_flush[port].demote;
      drv_flush_class[port] <= BE_CLASS_W'(cur_flush[port].cls);
    end
    acct_move.grant <= answer_pending && answer_grant;
    acct_move.deny  <= answer_pending && !answer_grant;
    reclaim.ready   <= $urandom_range(99) < ready_pct;
  endfunction

  // Register the dequeues as a scheduler does, so they reach the queue manager a clock later
  always @(posedge clk) begin
    reg_deq_valid <= rst_n ? drv_deq_valid : '0;
    reg_deq_queue <= drv_deq_queue;
    reg_deq_op    <= drv_deq_op;
  end

  // Stop a run that hangs or runs away
  always @(posedge clk) begin
    if (clock > MAX_CLOCKS || (rst_n && last_progress >= 0 && clock - last_progress > STALL_CLOCKS)) begin
      $display("TEST FAILED watchdog at clock %0d, last progress at %0d", clock, last_progress);
      $fatal(1, "watchdog");
    end
  end

  // Mark progress whenever the scheduler side moves
  always @(posedge clk) begin
    if (rst_n && (|drv_deq_valid || |enq.valid)) last_progress <= clock;
  end

  task automatic run_clock();
    @(negedge clk);
    begin_clock();
  endtask

  task automatic finish_clock();
    drive();
  endtask

  // Random traffic with boundaries every period clocks on every port
  task automatic traffic(int clocks, int period, int demote_pct_flush, bit multi_mask);
    bit [7:0] mask;
    int current[NUM_PORTS];
    foreach (current[p]) current[p] = $urandom_range(7);
    for (int step = 0; step < clocks; step++) begin
      run_clock();
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (period > 0 && (step + port * 7) % period == 0 && !flush_busy[port]) begin
          mask = 8'(1) << current[port];
          if (multi_mask && $urandom_range(3) == 0) mask = 8'($urandom()) | mask;
          flush(port, mask, $urandom_range(99) < demote_pct_flush && !multi_mask, $urandom_range(
                DEMOTE_CLASS - 1));
          current[port] = (current[port] + 1) % MAX_N;
        end
      end
      random_dequeues();
      random_enqueues();
      finish_clock();
      if (step % 5000 == 0) begin
        $display("progress: clock %0d, held %0d, sent %0d, reclaimed %0d, blocks %0d", clock,
                 outstanding, sent, reclaimed, blocks_used);
      end
    end
  endtask

  // Stop new work, let lists merge, then empty every queue and check what is left
  task automatic drain();
    int idle;
    enq_pct = 0;
    deq_pct = 100;
    drop_pct = 0;
    demote_pct = 0;
    allow_deq = 1'b0;
    deq_only_queue = -1;
    ready_pct = 100;
    repeat (400) begin
      run_clock();
      finish_clock();
    end

    // Counts of the visible queues once quiet
    for (int q = 0; q < NUM_QUEUES; q++) begin
      check(int'(queue_frames[q]) == direct[q].size() + merged[q].size(), $sformatf(
            "queue %0d: queue_frames %0d, model %0d",
            q,
            queue_frames[q],
            direct[q].size() + merged[q].size()
            ));
      // Compare modulo the counter widths, because the testbench's cell counts are not bounded by a real buffer
      check(queue_cells[q] == COUNT_W'(list_cells(direct[q]) + list_cells(merged[q])), $sformatf(
            "queue %0d: queue_cells %0d, model %0d",
            q,
            queue_cells[q],
            list_cells(direct[q]) + list_cells(merged[q])
            ));
      check(queue_bytes[q] == BYTES_W'(list_bytes(direct[q]) + list_bytes(merged[q])), $sformatf(
            "queue %0d: queue_bytes %0d, model %0d",
            q,
            queue_bytes[q],
            list_bytes(direct[q]) + list_bytes(merged[q])
            ));
    end
    allow_deq = 1'b1;
    idle = 0;
    while (idle < 200) begin
      run_clock();
      random_dequeues();
      finish_clock();
      if (outstanding == 0) idle++;
      if (clock - last_progress > 5000) break;
    end
    $display("progress: drained at clock %0d, %0d descriptors left, blocks %0d", clock,
             outstanding, blocks_used);
    check(outstanding == 0, $sformatf("%0d descriptors never left the queue manager", outstanding));
    check(int'(blocks_used) == OWNED_BLOCKS, $sformatf(
          "blocks_used %0d when empty, expected %0d", blocks_used, OWNED_BLOCKS));
    foreach (lists[p])
      check(lists[p].size() == 0, $sformatf(
            "port %0d: %0d demotions never asked", p, lists[p].size()));
    foreach (stale[p])
      check(stale[p].size() == 0, $sformatf(
            "port %0d: %0d stale heads never demoted", p, stale[p].size()));
    foreach (drop_cells[p]) begin
      check(reclaim_moved[p] == drop_cells[p], $sformatf(
            "port %0d: %0d cells moved to reclaim, %0d dropped", p, reclaim_moved[p], drop_cells[p]
            ));
    end
    check(demote_events == granted_lists, $sformatf(
          "%0d demote events, %0d lists granted", demote_events, granted_lists));
    check(stale_drop_events == deq_drops, $sformatf(
          "%0d stale drop events, %0d dropped heads", stale_drop_events, deq_drops));
  endtask

  // Design review case 7: four lanes fill four tail blocks on the same clock, again and again
  task automatic test_aligned_bursts();
    for (int layout = 0; layout < 2; layout++) begin
      $display("progress: aligned bursts, %s", layout == 0 ? "four ports" : "one port");
      allow_deq = 1'b1;
      deq_pct   = 100;
      for (int step = 0; step < 3000; step++) begin
        run_clock();
        random_dequeues();
        for (int lane = 0; lane < NUM_PIPES; lane++) begin
          if (layout == 0) enqueue(lane, lane, 1'b0, 2);
          else enqueue(lane, 1, 1'b1, lane + 1);
        end
        finish_clock();
      end
      drain();
    end
  endtask

  // Model of a writer that takes one waiting block a clock, fullest active block first and lowest
  // queue on a tie, used only to aim the adversary
  int adv_active [NUM_QUEUES];
  bit adv_waiting[NUM_QUEUES];
  int adv_count  [NUM_QUEUES];
  int adv_take;

  // Place a lane in the model's tail blocks
  function automatic void adversary_place(int q);
    adv_count[q]++;
    if (adv_count[q] <= 8) return;
    adv_active[q]++;
    if (adv_active[q] == 8 && !adv_waiting[q]) begin
      adv_waiting[q] = 1'b1;
      adv_active[q]  = 0;
    end else if (adv_active[q] > 8) begin
      adv_active[q] = 8;
    end
  endfunction

  // Write one waiting block a clock, fullest active block first and lowest queue on a tie, chosen
  // on one clock from the state before its lanes and taken on the next
  function automatic int adversary_choice(int skip);
    int best;
    best = -1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (adv_waiting[q] && q != adv_take && q != skip &&
          (best < 0 || adv_active[q] > adv_active[best]))
        best = q;
    end
    return best;
  endfunction

  function automatic void adversary_give();
    if (adv_take < 0) return;
    adv_waiting[adv_take] = 1'b0;
    if (adv_active[adv_take] >= 8) begin
      adv_waiting[adv_take] = 1'b1;
      adv_active[adv_take] -= 8;
    end
  endfunction

  // Present this clock's lanes and move the model on by one clock
  function automatic void adversary_step(int lane_queue[NUM_PIPES], int lanes);
    int pick;
    pick = adversary_choice(-1);
    adversary_give();
    for (int k = 0; k < lanes; k++) begin
      enqueue(k, lane_queue[k] / QUEUES_PER_PORT, (lane_queue[k] % QUEUES_PER_PORT) >= 8,
              lane_queue[k] % 8);
      adversary_place(lane_queue[k]);
    end
    adv_take = pick;
  endfunction

  // Fill many tail blocks at once, then aim four lanes on two clocks running at a waiting queue
  // that this writer reaches only after both have landed
  task automatic test_adversary();
    int best;
    int lane;
    int q;
    int lane_queue[NUM_PIPES];
    int target;
    allow_deq = 1'b0;
    adv_take  = -1;
    target    = -1;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      adv_active[i]  = 0;
      adv_waiting[i] = 1'b0;
      adv_count[i]   = 0;
    end
    for (int round = 0; round < 6; round++) begin
      $display("progress: adversary round %0d, held %0d", round, outstanding);

      // Bring every visible queue to one descriptor short of a full tail block
      for (int step = 0; step < 400; step++) begin
        run_clock();
        lane = 0;
        for (int i = 0; i < NUM_QUEUES && lane < NUM_PIPES; i++) begin
          if (!adv_waiting[i] && (adv_count[i] < 8 || adv_active[i] < 7)) begin
            lane_queue[lane] = i;
            lane++;
          end
        end
        adversary_step(lane_queue, lane);
        finish_clock();
      end

      // Close four blocks a clock, then chase the queues the writer has not reached
      for (int step = 0; step < 700; step++) begin
        run_clock();
        // Hit the last target again while its block still waits, or the fullest one not chosen yet
        if (target >= 0 && adv_waiting[target] && target != adv_take) best = target;
        else best = adversary_choice(adversary_choice(-1));
        target = -1;
        lane   = 0;
        if (step >= 16 && best >= 0 && $urandom_range(3) != 0) begin
          target = best;
          for (int k = 0; k < NUM_PIPES; k++) begin
            lane_queue[lane] = best;
            lane++;
          end
        end else begin
          for (int i = 0; i < NUM_QUEUES && lane < NUM_PIPES; i++) begin
            q = (i + $urandom_range(NUM_QUEUES - 1)) % NUM_QUEUES;
            if (!adv_waiting[q] && adv_count[q] >= 8 &&
                (adv_active[q] == 7 || $urandom_range(7) == 0)) begin
              lane_queue[lane] = q;
              lane++;
            end
          end
        end
        adversary_step(lane_queue, lane);
        finish_clock();
      end

      // Empty the queues before the next round
      allow_deq = 1'b1;
      deq_pct   = 100;
      for (int step = 0; step < 3000; step++) begin
        run_clock();
        random_dequeues();
        finish_clock();
      end
      allow_deq = 1'b0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        adv_active[i]  = 0;
        adv_waiting[i] = 1'b0;
        adv_count[i]   = direct[i].size();
      end
      adv_take = -1;
    end
    drain();
  endtask

  // A detach racing enqueues into the same queue
  task automatic test_detach_race();
    int target;
    bit flushed;
    grant_pct = 100;
    allow_deq = 1'b1;
    deq_pct = 100;
    race_flush = 1'b1;
    for (int round = 0; round < 300; round++) begin
      target  = $urandom_range(7);
      flushed = 1'b0;
      for (int step = 0; step < 40; step++) begin
        run_clock();
        // Detach only a queue that holds frames, so that the list is asked for
        if (step >= 10 && !flush_busy[round%NUM_PORTS] && !flushed && direct[qnum(
                round%NUM_PORTS, target
            )].size() > 2) begin
          flush(round % NUM_PORTS, 8'(1) << target, 1'b1, $urandom_range(DEMOTE_CLASS - 1));
          flushed = 1'b1;
        end
        if (!masked(qnum(round % NUM_PORTS, target)) || !pending_race(round % NUM_PORTS))
          random_dequeues();
        for (int lane = 0; lane < NUM_PIPES; lane++) begin
          if ($urandom_range(99) < 25 && outstanding < HELD_LIMIT)
            enqueue(lane, round % NUM_PORTS, 1'b0, target);
        end
        finish_clock();
      end
      if (round % 50 == 0) $display("progress: race round %0d, held %0d", round, outstanding);
    end
    race_flush = 1'b0;
    drain();
    $display("progress: racing enqueues %0d joined the list, %0d stayed in the queue", race_joined,
             race_stayed);
    check(race_joined + race_stayed > 0, "coverage: no enqueue raced a detach");
  endtask

  function automatic bit pending_race(int port);
    return lists[port].size() > 0;
  endfunction

  // Demotions refused by a full shared pool go to the drop queue
  task automatic test_demote_denied();
    grant_pct = 0;
    enq_pct = 50;
    be_enq_pct = 20;
    deq_pct = 50;
    drop_pct = 10;
    demote_pct = 20;
    allow_deq = 1'b1;
    ready_pct = 60;
    traffic(15000, 60, 100, 1'b0);
    grant_pct = 50;
    traffic(15000, 60, 100, 1'b0);
    drain();
  endtask

  // Design review case 15: one frame a cycle and one demoted frame a boundary into a slow class
  task automatic test_demote_blocks();
    int period;
    int cycle_id;
    period = 12;
    cycle_id = 0;
    grant_pct = 100;
    allow_deq = 1'b1;
    deq_only_queue = 8 + 3;
    for (int boundary = 0; boundary < 3000; boundary++) begin
      for (int step = 0; step < period; step++) begin
        run_clock();
        if (step == 0) enqueue(0, 0, 1'b0, cycle_id);
        if (step == 2) enqueue(1, 0, 1'b1, 3);
        if (step == period - 1 && !flush_busy[0]) flush(0, 8'(1) << cycle_id, 1'b1, 3);
        // PAUSE holds the MAC for the first 2,200 cycles, so the class queue only grows
        deq_pct = (step == 5 && boundary >= 2200 && boundary % 3 != 0) ? 100 : 0;
        random_dequeues();
        finish_clock();
      end
      cycle_id = (cycle_id + 1) % MAX_N;
      if (boundary % 500 == 0) begin
        $display("progress: boundary %0d, class queue holds %0d, blocks %0d", boundary,
                 direct[qnum(0, 11)].size() + merged[qnum(0, 11)].size(), blocks_used);
      end
    end
    drain();
  endtask

  // Dropped heads and dropped lists reach the buffer manager exactly once
  task automatic test_reclaim();
    grant_pct = 30;
    enq_pct = 60;
    be_enq_pct = 10;
    deq_pct = 70;
    drop_pct = 50;
    demote_pct = 10;
    allow_deq = 1'b1;
    ready_pct = 50;
    traffic(20000, 40, 30, 1'b1);
    drain();
  endtask

  task automatic test_random();
    grant_pct = 70;
    enq_pct = 70;
    be_enq_pct = 40;
    deq_pct = 80;
    drop_pct = 10;
    demote_pct = 10;
    allow_deq = 1'b1;
    ready_pct = 70;
    deq_pct = 20;
    traffic(15000, 50, 50, 1'b0);
    deq_pct = 90;
    traffic(25000, 50, 50, 1'b0);
    drain();
  endtask

  // Reset in mid-traffic, then an enqueue in the first clock the unit runs after it
  task automatic test_reset();
    grant_pct = 70;
    enq_pct = 70;
    be_enq_pct = 40;
    deq_pct = 60;
    drop_pct = 10;
    demote_pct = 10;
    allow_deq = 1'b1;
    ready_pct = 70;
    for (int round = 0; round < 4; round++) begin
      $display("progress: reset round %0d", round);
      traffic(3000 + $urandom_range(2000), 50, 50, 1'b0);
      run_clock();
      finish_clock();
      rst_n = 1'b0;
      repeat (3) begin
        run_clock();
        finish_clock();
      end
      model_reset();
      run_clock();
      rst_n = 1'b1;
      finish_clock();

      // Enqueue on the first clock after the unit leaves reset, one clock after rst_n
      run_clock();
      enqueue(0, round, 1'b0, round);
      enqueue(1, round, 1'b1, round);
      finish_clock();
    end
    traffic(3000, 50, 50, 1'b0);
    drain();
  endtask

  // Demote the head of a cycle queue of the port other than the one given, if one can go now
  function automatic bit demote_head(int port, int skip);
    int start;
    int index;
    int q;
    start = $urandom_range(MAX_N - 1);
    if (!port_ready(port)) return 1'b0;
    for (int step = 0; step < MAX_N; step++) begin
      index = (start + step) % MAX_N;
      q = qnum(port, index);
      if (index == skip || !dut_nonempty[port][index] || last_deq_clock[q] >= clock - 1 || masked(q))
        continue;
      if (!id_of_cell.exists(int'(dut_head[port][index].head_cell))) continue;
      cur_deq[port] = '{1'b1, index, DEQ_DEMOTE, id_of_cell[int'(dut_head[port][index].head_cell)]};
      last_deq_clock[q] = clock;
      last_port_deq[port] = clock;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The stale queue of the last port is the highest list of the take arbiter. Fill it with one
  // demoted head a clock while the port's slot merges a long list, so that it holds many blocks
  // while the other ports keep their own queues, drop queues and stale queues waiting.
  task automatic test_top_list();
    int port;
    int long_queue;
    int idle;
    port = NUM_PORTS - 1;
    grant_pct = 100;
    enq_pct = 60;
    be_enq_pct = 30;
    drop_pct = 25;
    demote_pct = 25;
    for (int round = 0; round < 4; round++) begin
      long_queue = round % MAX_N;
      $display("progress: top list round %0d, port %0d queue %0d", round, port, long_queue);

      // Fill one cycle queue of the port with a long list and the others with heads to demote
      quiet_port = port;
      allow_deq = 1'b0;
      ready_pct = 100;
      for (int step = 0; step < 120; step++) begin
        run_clock();
        for (int lane = 0; lane < NUM_PIPES - 1; lane++) enqueue(lane, port, 1'b0, long_queue);
        enqueue(NUM_PIPES - 1, port, 1'b0, (long_queue + 1 + step % (MAX_N - 1)) % MAX_N);
        finish_clock();
      end

      // Demote the long list, then demote one head a clock under traffic on the other ports
      run_clock();
      flush(port, 8'(1) << long_queue, 1'b1, round % DEMOTE_CLASS);
      finish_clock();
      allow_deq = 1'b1;
      deq_pct = 90;
      ready_pct = 40;
      idle = 0;
      for (int step = 0; step < 1500 && idle < 20; step++) begin
        run_clock();
        random_dequeues();
        random_enqueues();
        if (!flush_busy[port]) begin
          if (demote_head(port, long_queue)) idle = 0;
          else idle++;
        end
        finish_clock();
        if (step % 100 == 0) begin
          $display("progress: clock %0d, port %0d class queue %0d holds %0d, blocks %0d", clock,
                   port, round % DEMOTE_CLASS, queue_frames[qnum(port, 8+round%DEMOTE_CLASS)],
                   blocks_used);
        end
      end

      // Let the stale list merge, then empty every queue
      quiet_port = -1;
      enq_pct = 0;
      drop_pct = 0;
      demote_pct = 0;
      ready_pct = 100;
      deq_pct = 100;
      for (int step = 0; step < 3000 && outstanding > 0; step++) begin
        run_clock();
        random_dequeues();
        finish_clock();
      end
      enq_pct = 60;
      drop_pct = 25;
      demote_pct = 25;
      $display("progress: round %0d done, held %0d, longest stale list of port %0d: %0d", round,
               outstanding, port, stale_peak[port]);
    end
    drain();

    // A stale list longer than three blocks kept a block of the queue waiting for the RAM
    check(stale_peak[port] > 3 * 8, $sformatf(
          "coverage: longest stale list of port %0d held %0d descriptors", port, stale_peak[port]));
  endtask

  // Land a stale queue's detach on the clock its first tail block waits for the RAM. Each port
  // merges a demoted list while its stale queue collects fifteen heads (a full head block and
  // seven in the tail), and the sixteenth head is demoted near the end of the merge, at an offset
  // swept over the rounds, so the detach that follows the merge meets the waiting block.
  task automatic test_detach_waiting();
    int length[NUM_PORTS];
    int long_queue[NUM_PORTS];
    int cls[NUM_PORTS];
    int target[NUM_PORTS];
    int base[NUM_PORTS];
    int demoted[NUM_PORTS];
    int aim[NUM_PORTS];
    int delay[NUM_PORTS];
    int remaining;
    int longest;
    int idle;
    bit pending;
    grant_pct = 100;
    ready_pct = 100;
    drop_pct = 0;
    demote_pct = 0;
    for (int round = 0; round < 156; round++) begin
      longest = 0;
      foreach (length[p]) begin
        long_queue[p] = $urandom_range(MAX_N - 1);
        length[p] = 64 + $urandom_range(32);
        cls[p] = $urandom_range(DEMOTE_CLASS - 1);
        target[p] = qnum(p, 8 + cls[p]);
        demoted[p] = 0;
        aim[p] = (round + 5 * p) % 13;
        delay[p] = (round / 13 + p) % 4;
        if (length[p] + 21 > longest) longest = length[p] + 21;
      end

      // Fill each port's long queue on its own lane, then three heads into each other cycle queue
      allow_deq = 1'b0;
      for (int step = 0; step < longest; step++) begin
        run_clock();
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (step < length[p]) enqueue(p, p, 1'b0, long_queue[p]);
          else if (step < length[p] + 21)
            enqueue(p, p, 1'b0, (long_queue[p] + 1 + (step - length[p]) % (MAX_N - 1)) % MAX_N);
        end
        finish_clock();
      end

      // Demote the long lists
      run_clock();
      for (int p = 0; p < NUM_PORTS; p++) begin
        base[p] = int'(queue_frames[target[p]]);
        flush(p, 8'(1) << long_queue[p], 1'b1, cls[p]);
      end
      finish_clock();

      // Demote fifteen heads once the flush is done, then the sixteenth as the merge ends
      for (int step = 0; step < 400; step++) begin
        run_clock();
        pending = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          remaining = length[p] - (int'(queue_frames[target[p]]) - base[p]);
          if (flush_busy[p] || demoted[p] < 15) begin
            if (!flush_busy[p] && demote_head(p, long_queue[p])) demoted[p]++;
            pending = 1'b1;
          end else if (demoted[p] == 15) begin
            if (remaining <= aim[p] && delay[p] == 0) begin
              if (demote_head(p, long_queue[p])) demoted[p]++;
            end else if (remaining <= aim[p]) begin
              delay[p]--;
            end
            pending = 1'b1;
          end
        end
        finish_clock();
        if (!pending) break;
      end

      // Send every frame and check that every block came back
      allow_deq = 1'b1;
      deq_pct = 100;
      idle = 0;
      for (int step = 0; step < 3000 && idle < 100; step++) begin
        run_clock();
        random_dequeues();
        finish_clock();
        if (outstanding == 0) idle++;
      end
      check(outstanding == 0, $sformatf("round %0d: %0d descriptors never left", round, outstanding));
      check(int'(blocks_used) == OWNED_BLOCKS, $sformatf(
            "round %0d: blocks_used %0d when empty, expected %0d", round, blocks_used, OWNED_BLOCKS
            ));
      if (round % 13 == 0) $display("progress: detach round %0d, clock %0d", round, clock);
    end
    drain();
  endtask

  // Count detaches of a stale list that meet a head redirected into it on the same clock
  int stale_detach_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_detach_waiting <= 0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (u_dut.detach[port*LISTS_PER_PORT+STALE_INDEX] &&
            u_dut.lane_valid[port*LISTS_PER_PORT+STALE_INDEX][REDIRECT_LANE])
          stale_detach_waiting <= stale_detach_waiting + 1;
      end
    end
  end

  // Detach a stale list on the clock a head is redirected into it. Each port merges a long demoted
  // list while its stale list collects 23 heads (two full blocks in the chain and seven in the
  // tail), and the 24th head is demoted near the end of the merge, at an offset swept over the
  // rounds, so the detach that follows the merge meets the redirect.
  task automatic test_stale_detach_waiting();
    int length[NUM_PORTS];
    int long_queue[NUM_PORTS];
    int cls[NUM_PORTS];
    int target[NUM_PORTS];
    int base[NUM_PORTS];
    int demoted[NUM_PORTS];
    int aim[NUM_PORTS];
    int delay[NUM_PORTS];
    int remaining;
    int longest;
    int idle;
    bit pending;
    grant_pct  = 100;
    ready_pct  = 100;
    drop_pct   = 0;
    demote_pct = 0;
    for (int round = 0; round < 64; round++) begin
      longest = 0;
      foreach (length[p]) begin
        long_queue[p] = $urandom_range(MAX_N - 1);
        length[p] = 96 + $urandom_range(32);
        cls[p] = $urandom_range(DEMOTE_CLASS - 1);
        target[p] = qnum(p, 8 + cls[p]);
        demoted[p] = 0;
        aim[p] = (round + 5 * p) % 16;
        delay[p] = (round / 16 + p) % 4;
        if (length[p] + 28 > longest) longest = length[p] + 28;
      end

      // Fill each port's long queue on its own lane, then four heads into each other cycle queue
      allow_deq = 1'b0;
      for (int step = 0; step < longest; step++) begin
        run_clock();
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (step < length[p]) enqueue(p, p, 1'b0, long_queue[p]);
          else if (step < length[p] + 28)
            enqueue(p, p, 1'b0, (long_queue[p] + 1 + (step - length[p]) % (MAX_N - 1)) % MAX_N);
        end
        finish_clock();
      end

      // Demote the long lists
      run_clock();
      for (int p = 0; p < NUM_PORTS; p++) begin
        base[p] = int'(queue_frames[target[p]]);
        flush(p, 8'(1) << long_queue[p], 1'b1, cls[p]);
      end
      finish_clock();

      // Demote 23 heads once the flush is done, then the 24th as the merge ends
      for (int step = 0; step < 600; step++) begin
        run_clock();
        pending = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          remaining = length[p] - (int'(queue_frames[target[p]]) - base[p]);
          if (flush_busy[p] || demoted[p] < 23) begin
            if (!flush_busy[p] && demote_head(p, long_queue[p])) demoted[p]++;
            pending = 1'b1;
          end else if (demoted[p] == 23) begin
            if (remaining <= aim[p] && delay[p] == 0) begin
              if (demote_head(p, long_queue[p])) demoted[p]++;
            end else if (remaining <= aim[p]) begin
              delay[p]--;
            end
            pending = 1'b1;
          end
        end
        finish_clock();
        if (!pending) break;
      end

      // Send every frame and check that every block came back
      allow_deq = 1'b1;
      deq_pct = 100;
      idle = 0;
      for (int step = 0; step < 3000 && idle < 100; step++) begin
        run_clock();
        random_dequeues();
        finish_clock();
        if (outstanding == 0) idle++;
      end
      check(outstanding == 0,
            $sformatf("round %0d: %0d descriptors never left", round, outstanding));
      check(int'(blocks_used) == OWNED_BLOCKS, $sformatf(
            "round %0d: blocks_used %0d when empty, expected %0d", round, blocks_used, OWNED_BLOCKS
            ));
      if (round % 8 == 0) begin
        $display("progress: stale detach round %0d, clock %0d, detaches meeting a redirect %0d",
                 round, clock, stale_detach_waiting);
      end
    end
    drain();

    // The sweep must have landed a detach on a redirected head at least once
    $display("progress: stale detaches meeting a redirect: %0d", stale_detach_waiting);
    check(stale_detach_waiting > 0, "coverage: no stale list was detached as a head was redirected");
  endtask

  // Visible queue to list number
  function automatic int list_of_queue(int q);
    return (q / QUEUES_PER_PORT) * LISTS_PER_PORT + q % QUEUES_PER_PORT;
  endfunction

  // Present one enqueue into visible queue q
  function automatic void enqueue_queue(int lane, int q);
    enqueue(lane, q / QUEUES_PER_PORT, (q % QUEUES_PER_PORT) >= 8, q % 8);
  endfunction

  // Drop one head of a cycle queue of every port, a different queue on each clock
  function automatic void drop_heads_round(int step);
    int index;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!port_ready(port)) continue;
      for (int k = 0; k < MAX_N; k++) begin
        index = (step + k) % MAX_N;
        if (dut_nonempty[port][index] && last_deq_clock[qnum(port, index)] < clock - 1 &&
            id_of_cell.exists(int'(dut_head[port][index].head_cell))) begin
          cur_deq[port] = '{1'b1, index, DEQ_DROP, id_of_cell[int'(dut_head[port][index].head_cell)]};
          last_deq_clock[qnum(port, index)] = clock;
          last_port_deq[port] = clock;
          break;
        end
      end
    end
  endfunction

  // The write-back backlog of the specification: every visible tail block and every drop list's
  // tail block holds seven descriptors, then every enqueue lane completes a block on every clock
  // and every port drops a head into its drop list every second clock, while reclaim is held
  task automatic test_wb_worst();
    int placed[NUM_QUEUES];
    int dropped[NUM_PORTS];
    int order[$];
    int peak;
    int count;
    int next;
    allow_deq = 1'b0;
    ready_pct = 0;
    peak = 0;
    foreach (placed[q]) placed[q] = 0;
    foreach (dropped[p]) dropped[p] = 0;

    // Bring every visible queue to 15 descriptors, seven of them in its tail block
    $display("progress: filling the visible queues");
    for (int round = 0; round < 15; round++) begin
      for (int q = 0; q < NUM_QUEUES; q += NUM_PIPES) begin
        run_clock();
        for (int lane = 0; lane < NUM_PIPES; lane++) begin
          enqueue_queue(lane, q + lane);
          placed[q+lane]++;
        end
        finish_clock();
      end
    end

    // Drop seven heads of each port into its drop list, one every second clock
    $display("progress: filling the drop lists");
    for (int step = 0; step < 40; step++) begin
      run_clock();
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (dropped[port] < 7 && port_ready(port)) begin
          drop_one(port, step);
          dropped[port]++;
        end
      end
      finish_clock();
    end
    repeat (70) begin
      run_clock();
      finish_clock();
    end

    // Complete four blocks a clock with the lanes, and a drop list's block every second clock
    $display("progress: completing blocks, %0d unsent", u_dut.u_store.unsent_q);
    for (int q = 0; q < NUM_QUEUES; q++) order.push_back(q);
    order.shuffle();
    next = 0;
    for (int step = 0; step < 40; step++) begin
      run_clock();
      for (int lane = 0; lane < NUM_PIPES && next < order.size(); lane++) begin
        enqueue_queue(lane, order[next]);
        placed[order[next]]++;
        next++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_ready(port)) begin
          drop_one(port, step);
          dropped[port]++;
        end
      end
      finish_clock();
      count = int'(u_dut.u_store.unsent_q);
      if (count > peak) peak = count;
    end
    repeat (80) begin
      run_clock();
      finish_clock();
      count = int'(u_dut.u_store.unsent_q);
      if (count > peak) peak = count;
    end
    $display("progress: write-back peak %0d unsent blocks, bound %0d, %0d entries", peak,
             UNSENT_BOUND, WB_DEPTH);
    check(peak <= UNSENT_BOUND, $sformatf("write-back buffer peak %0d over its bound %0d", peak,
                                          UNSENT_BOUND));
    check(peak >= 48, $sformatf("write-back buffer peak %0d: the sequence did not build up", peak));
    ready_pct = 100;
    drain();
  endtask

  // Drop the head of a cycle queue of the port
  function automatic void drop_one(int port, int step);
    int index;
    for (int k = 0; k < MAX_N; k++) begin
      index = (step + k) % MAX_N;
      if (dut_nonempty[port][index] && last_deq_clock[qnum(port, index)] < clock - 1 &&
          id_of_cell.exists(int'(dut_head[port][index].head_cell))) begin
        cur_deq[port] = '{1'b1, index, DEQ_DROP, id_of_cell[int'(dut_head[port][index].head_cell)]};
        last_deq_clock[qnum(port, index)] = clock;
        last_port_deq[port] = clock;
        return;
      end
    end
  endfunction

  // Dequeue queue q now if its port and the queue allow it
  function automatic bit dequeue_now(int q, deq_op_e op);
    int port;
    int index;
    port  = q / QUEUES_PER_PORT;
    index = q % QUEUES_PER_PORT;
    if (!port_ready(port) || !dut_nonempty[port][index] || last_deq_clock[q] >= clock - 1 ||
        masked(q) || !id_of_cell.exists(int'(dut_head[port][index].head_cell)))
      return 1'b0;
    cur_deq[port] = '{1'b1, index, op, id_of_cell[int'(dut_head[port][index].head_cell)]};
    last_deq_clock[q] = clock;
    last_port_deq[port] = clock;
    return 1'b1;
  endfunction

  // Design review (queue manager storage) case 15: short queues holding seven descriptors each
  // fill their tail blocks on one clock, one queue of each port and then four queues of one port,
  // while each port dequeues every second clock. The checker asserts on every clock that no queue
  // holding frames reads as empty.
  task automatic test_short_four();
    int qs[NUM_PIPES];
    int turn;
    grant_pct = 100;
    allow_deq = 1'b0;
    for (int layout = 0; layout < 2; layout++) begin
      $display("progress: short queues, %s", layout == 0 ? "four ports" : "one port");
      for (int round = 0; round < 64; round++) begin
        for (int k = 0; k < NUM_PIPES; k++) begin
          qs[k] = (layout == 0) ? qnum(k, (round + 5 * k) % QUEUES_PER_PORT) :
              qnum(round % NUM_PORTS, (round + 4 * k) % QUEUES_PER_PORT);
        end

        // Seven descriptors in each, and a pause for the heads to load
        for (int n = 0; n < 7 + 8 * (round % 2); n++) begin
          run_clock();
          for (int k = 0; k < NUM_PIPES; k++) enqueue_queue(k, qs[k]);
          finish_clock();
        end
        repeat (4) begin
          run_clock();
          finish_clock();
        end

        // Fill all four tail blocks on one clock and dequeue from the next clock on
        run_clock();
        for (int k = 0; k < NUM_PIPES; k++) enqueue_queue(k, qs[k]);
        finish_clock();
        turn = round;
        for (int step = 0; step < 80; step++) begin
          run_clock();
          for (int k = 0; k < NUM_PIPES; k++) begin
            if (dequeue_now(qs[(turn+k)%NUM_PIPES], DEQ_SEND)) begin
              if (layout == 1) break;
            end
          end
          if (layout == 1 && step % 4 == 3) turn++;
          finish_clock();
        end
      end
    end
    drain();
  endtask

  // Count detaches that meet a block read in flight for their queue
  int detach_in_flight;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_inflight
    always @(posedge clk) begin
      if (!rst_n) begin
        detach_in_flight <= 0;
      end else if (u_dut.detach[(q/QUEUES_PER_PORT)*LISTS_PER_PORT+q%QUEUES_PER_PORT] &&
                   (u_dut.g_port[q/QUEUES_PER_PORT].g_queue[q%QUEUES_PER_PORT].u_queue.st.inflight !=
                    '0)) begin
        detach_in_flight <= detach_in_flight + 1;
      end
    end
  end

  // Design review (queue manager storage) case 15: a detach while the queue's block read is in
  // flight. Each round loads a cycle queue with chain blocks in the RAM, dequeues it until its
  // first cached block is used up, and flushes it at an offset swept over the rounds.
  task automatic test_detach_read();
    int port;
    int index;
    int q;
    int dequeued;
    grant_pct = 50;
    for (int round = 0; round < 96; round++) begin
      port = round % NUM_PORTS;
      index = (round / NUM_PORTS) % MAX_N;
      q = qnum(port, index);
      allow_deq = 1'b0;
      for (int n = 0; n < 14; n++) begin
        run_clock();
        for (int k = 0; k < NUM_PIPES; k++) enqueue(k, port, 1'b0, index);
        finish_clock();
      end
      repeat (12) begin
        run_clock();
        finish_clock();
      end
      dequeued = 0;
      for (int step = 0; step < 60; step++) begin
        run_clock();
        if (dequeued < 8 + (round % 3) && dequeue_now(q, DEQ_SEND)) dequeued++;
        if (dequeued == 8 + (round % 3) && step >= 16 + (round / 3) % 8 && !flush_busy[port] &&
            last_deq_clock[q] < clock - 1) begin
          flush(port, 8'(1) << index, round % 2 == 0, $urandom_range(DEMOTE_CLASS - 1));
          dequeued++;
        end
        finish_clock();
      end
      allow_deq = 1'b1;
      deq_pct = 100;
      repeat (300) begin
        run_clock();
        random_dequeues();
        finish_clock();
      end
    end
    drain();
    $display("progress: detaches with a block read in flight: %0d", detach_in_flight);
    check(detach_in_flight > 0, "coverage: no detach met a block read in flight");
  endtask

  // A demotion of a partly dequeued list: the class queue receives exactly the frames left, in
  // order, and every block comes back
  task automatic test_demote_partial();
    int port;
    int index;
    int q;
    int length;
    int taken;
    int cls;
    int held_before;
    grant_pct = 100;
    for (int round = 0; round < 60; round++) begin
      port = round % NUM_PORTS;
      index = round % MAX_N;
      q = qnum(port, index);
      cls = round % DEMOTE_CLASS;
      length = 9 + (round * 7) % 40;
      taken = 1 + round % 11;
      allow_deq = 1'b0;
      for (int n = 0; n < length; n++) begin
        run_clock();
        enqueue(n % NUM_PIPES, port, 1'b0, index);
        finish_clock();
      end
      repeat (12) begin
        run_clock();
        finish_clock();
      end
      for (int n = 0; n < taken; n++) begin
        run_clock();
        while (!dequeue_now(q, DEQ_SEND)) begin
          finish_clock();
          run_clock();
        end
        finish_clock();
      end
      run_clock();
      finish_clock();
      held_before = int'(queue_frames[qnum(port, 8 + cls)]);
      run_clock();
      flush(port, 8'(1) << index, 1'b1, cls);
      finish_clock();
      for (int step = 0; step < 400 && flush_busy[port]; step++) begin
        run_clock();
        finish_clock();
      end
      repeat (200) begin
        run_clock();
        finish_clock();
      end
      check(int'(queue_frames[qnum(port, 8 + cls)]) == held_before + length - taken, $sformatf(
            "round %0d: class queue holds %0d frames, expected %0d", round,
            queue_frames[qnum(port, 8 + cls)], held_before + length - taken));
      allow_deq = 1'b1;
      deq_pct = 100;
      repeat (200) begin
        run_clock();
        random_dequeues();
        finish_clock();
      end
    end
    drain();
  endtask

  // The worst legal read pattern of the urgency proof: every visible queue keeps blocks in the RAM
  // behind a full cache, and every port dequeues every second clock, spread over its queues in
  // turn, with stale removals, demotions and merges. The checker asserts on every clock that no
  // queue holding frames reads as empty, and the lowest promised count of a queue waiting for a read
  // is checked against the proof's bound of 18.
  int least_promise;

  always @(posedge clk) begin
    if (!rst_n) begin
      least_promise <= 99;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (u_dut.rd_want[q] && int'(u_dut.rd_promise[q]) < least_promise)
          least_promise <= int'(u_dut.rd_promise[q]);
      end
    end
  end

  task automatic test_urgency();
    int turn[NUM_PORTS];
    int q;
    int roll;
    grant_pct = 70;
    allow_deq = 1'b0;
    $display("progress: loading every visible queue with 56 descriptors");
    for (int round = 0; round < 56; round++) begin
      for (int base = 0; base < NUM_QUEUES; base += NUM_PIPES) begin
        run_clock();
        for (int k = 0; k < NUM_PIPES; k++) enqueue_queue(k, base + k);
        finish_clock();
      end
    end
    repeat (100) begin
      run_clock();
      finish_clock();
    end
    foreach (turn[p]) turn[p] = p * 5;
    least_promise = 99;
    enq_pct = 35;
    be_enq_pct = 50;
    for (int step = 0; step < 12000; step++) begin
      run_clock();
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (step % 400 == 100 + 50 * port && !flush_busy[port]) begin
          flush(port, 8'(1) << ((step / 400 + port) % MAX_N), 1'b1, $urandom_range(DEMOTE_CLASS - 1));
        end
        for (int k = 0; k < QUEUES_PER_PORT; k++) begin
          q = qnum(port, (turn[port] + k) % QUEUES_PER_PORT);
          roll = $urandom_range(99);
          if (dequeue_now(q, (q % QUEUES_PER_PORT < MAX_N && roll < 10) ? DEQ_DROP :
                             (q % QUEUES_PER_PORT < MAX_N && roll < 20) ? DEQ_DEMOTE : DEQ_SEND)) begin
            turn[port] = (turn[port] + k + 1) % QUEUES_PER_PORT;
            break;
          end
        end
      end
      random_enqueues();
      finish_clock();
      if (step % 2000 == 0)
        $display("progress: clock %0d, held %0d, least promised count waiting for a read %0d", clock,
                 outstanding, least_promise);
    end
    $display("progress: least promised count of a queue waiting for a read %0d, bound 18",
             least_promise);
    check(least_promise >= 18, $sformatf("a queue waited for a read with %0d promised descriptors",
                                         least_promise));
    drain();
  endtask

  // Design review (queue manager storage) case 27: a single and a double error in each RAM kind
  // that holds descriptor blocks. Each case starts from reset. The flipped code bits 0 and 1 are
  // bits 0 and 1 of the injected block's first descriptor, which a double error leaves flipped.
  // Head RAM: the second cached block of a queue, whose first descriptor the queue reads from the
  //   head RAM word; the error counts once however often the word is read.
  // Write-back RAM: the fifth block of a queue, sent to the block RAM with a valid code, so the
  //   block read finds no error in it.
  // Block RAM: the fifth block, found when the queue reads it back.
  // Redirect fill: a drop list's block completed by dropped heads, coded and written a clock late,
  //   with its entry sent on that clock. Reclaim is held until the block is written, and its
  //   staging buffer takes the block's first two descriptors from the tail beforehand, so even a
  //   double error leaves the reclaimed descriptors unchanged.
  int late_sends;

  always @(posedge clk) begin
    if (!rst_n) late_sends <= 0;
    else if (u_dut.u_store.u_wb_ram.bypass_q) late_sends <= late_sends + 1;
  end

  task automatic test_ecc();
    mem_sel_e mems[4] = '{MEM_HEAD, MEM_WRITEBACK, MEM_BLOCK, MEM_WRITEBACK};
    string names[4] = '{"head RAM", "write-back RAM", "block RAM", "write-back RAM by a redirect"};
    int port;
    int index;
    int q;
    int held_blocks;
    int target;
    int want_single;
    int want_double;
    bit double_bit;
    grant_pct = 100;
    allow_deq = 1'b0;
    for (int kind = 0; kind < 4; kind++) begin
      for (int bits = 1; bits <= 2; bits++) begin
        double_bit = (bits == 2);
        port  = (2 * kind + bits) % NUM_PORTS;
        index = (kind + 3 * bits) % (kind == 3 ? MAX_N : QUEUES_PER_PORT);
        q = qnum(port, index);
        $display("progress: %0d-bit error in the %s, queue %0d", bits, names[kind], q);

        // Start from reset, so the fatal state and the counts of the last case are gone
        run_clock();
        finish_clock();
        rst_n = 1'b0;
        repeat (3) begin
          run_clock();
          finish_clock();
        end
        model_reset();
        ecc_expected = 1'b1;
        ecc_single_seen = 0;
        ecc_double_seen = 0;
        run_clock();
        rst_n = 1'b1;
        finish_clock();

        // Blocks written before the injection: one cached block for the head RAM, four otherwise
        held_blocks = (kind == 0) ? 1 : (kind == 3) ? 2 : 4;
        ready_pct = (kind == 3) ? 0 : 100;
        for (int n = 0; n < 8 * held_blocks; n++) begin
          run_clock();
          enqueue_queue(0, q);
          finish_clock();
        end
        repeat (10) begin
          run_clock();
          finish_clock();
        end
        check(int'(queue_frames[q]) == 8 * held_blocks, $sformatf(
              "queue %0d holds %0d frames before the injection, expected %0d", q, queue_frames[q],
              8 * held_blocks));

        // Arm the injection for one clock, then fill the block that takes it
        run_clock();
        cfg.inject_valid = 1'b1;
        cfg.inject_mem = mems[kind];
        cfg.inject_double = double_bit;
        finish_clock();
        run_clock();
        cfg.inject_valid = 1'b0;
        finish_clock();
        target = -1;
        if (kind < 3) begin
          for (int n = 0; n < 8; n++) begin
            run_clock();
            enqueue_queue(0, q);
            if (n == 0) target = id_of_cell[int'(cur_enq_desc[0].head_cell)];
            finish_clock();
          end
        end else begin
          for (int n = 0; n < 8;) begin
            run_clock();
            if (dequeue_now(q, DEQ_DROP)) n++;
            finish_clock();
          end
          repeat (20) begin
            run_clock();
            finish_clock();
          end
          check(late_sends > 0, "coverage: no redirect entry was sent on the clock of its late write");
          ready_pct = 100;
        end

        // A double error leaves bits 0 and 1 of the block's first descriptor flipped
        if (double_bit && target >= 0) desc_of[target] = desc_t'(DESC_W'(desc_of[target]) ^ DESC_W'(3));

        // Dequeue every descriptor, the heads are compared with the model on every clock
        for (int step = 0; step < 2000 && outstanding > 0; step++) begin
          run_clock();
          void'(dequeue_now(q, DEQ_SEND));
          finish_clock();
        end
        repeat (20) begin
          run_clock();
          finish_clock();
        end

        // Every error counts once, where it arose
        want_single = double_bit ? 0 : 1;
        want_double = double_bit ? 1 : 0;
        check(outstanding == 0, $sformatf("%0d descriptors left after the %s case", outstanding,
                                          names[kind]));
        check(int'(blocks_used) == OWNED_BLOCKS, $sformatf(
              "blocks_used %0d after the %s case, expected %0d", blocks_used, names[kind],
              OWNED_BLOCKS));
        check(ecc_single_seen == want_single && ecc_double_seen == want_double, $sformatf(
              "%0d-bit error in the %s: %0d single and %0d double events, expected %0d and %0d",
              bits, names[kind], ecc_single_seen, ecc_double_seen, want_single, want_double));
        check(fatal == double_bit, $sformatf("%0d-bit error in the %s: fatal %0b", bits, names[kind],
                                             fatal));
      end
    end

    // End clean: reset, then traffic without injection must raise no event
    run_clock();
    finish_clock();
    rst_n = 1'b0;
    repeat (3) begin
      run_clock();
      finish_clock();
    end
    model_reset();
    ecc_expected = 1'b0;
    run_clock();
    rst_n = 1'b1;
    finish_clock();
    enq_pct = 60;
    deq_pct = 60;
    allow_deq = 1'b1;
    traffic(3000, 0, 0, 1'b0);
    drain();
  endtask

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      direct[q].delete();
      merged[q].delete();
      hidden_for[q] = 0;
      strict_id[q] = -1;
      last_deq_clock[q] = -10;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      last_port_deq[port] = -10;
      drop_heads[port].delete();
      drop_lists[port].delete();
      stale[port].delete();
      lists[port].delete();
      drop_cells[port] = 0;
      reclaim_moved[port] = 0;
      flush_busy[port] = 1'b0;
      flush_mask_busy[port] = '0;
      prev_deq[port].valid = 1'b0;
      prev_flush[port].valid = 1'b0;
    end
    prev_enq_valid = '0;
    desc_of.delete();
    id_of_cell.delete();
    outstanding = 0;
    granted_lists = 0;
    denied_lists = 0;
    dropped_lists = 0;
    demote_events = 0;
    list_drop_events = 0;
    stale_drop_events = 0;
    deq_drops = 0;
    answer_pending = 1'b0;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clock = 0;
    checks = 0;
    errors = 0;
    sent = 0;
    reclaimed = 0;
    next_id = 1;
    flush_worst = 0;
    race_joined = 0;
    race_stayed = 0;
    last_progress = -1;
    grant_pct = 100;
    ready_pct = 100;
    enq_pct = 0;
    deq_pct = 0;
    be_enq_pct = 0;
    drop_pct = 0;
    demote_pct = 0;
    race_flush = 1'b0;
    allow_deq = 1'b0;
    deq_only_queue = -1;
    quiet_port = -1;
    foreach (stale_peak[p]) stale_peak[p] = 0;
    ecc_expected = 1'b0;
    ecc_single_seen = 0;
    ecc_double_seen = 0;
    model_reset();
    cfg.port_cfg = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port_cfg[port][0].demote_class = BE_CLASS_W'(DEMOTE_CLASS);
      cfg.port_cfg[port][1].demote_class = BE_CLASS_W'(DEMOTE_CLASS);
      cfg.port_cfg[port][0].n = N_W'(MAX_N);
    end
    cfg.global_cfg = '0;
    cfg.swap_arm = '0;
    cfg.swap_bcount = '0;
    cfg.init_done = 1'b1;
    cfg.iface_enable = '0;
    cfg.iface_tag_mode = '0;
    cfg.inject_valid = 1'b0;
    cfg.inject_mem = MEM_DATA;
    cfg.inject_double = 1'b0;
    cycle.running = '1;
    cycle.boundary = '0;
    cycle.cycle_id = '0;
    cycle.bcount = '0;
    cycle.n = {NUM_PORTS{N_W'(MAX_N)}};
    cycle.bank = '0;
    begin_clock();
    drive();
    $display("progress: test %s, seed %0d", test_name, seed);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    last_progress = clock;
    case (test_name)
      "random": test_random();
      "aligned_bursts": test_aligned_bursts();
      "detach_race": test_detach_race();
      "demote_denied": test_demote_denied();
      "demote_blocks": test_demote_blocks();
      "reclaim": test_reclaim();
      "reset": test_reset();
      "adversary": test_adversary();
      "top_list": test_top_list();
      "detach_waiting": test_detach_waiting();
      "stale_detach_waiting": test_stale_detach_waiting();
      "wb_worst": test_wb_worst();
      "short_four": test_short_four();
      "detach_read": test_detach_read();
      "demote_partial": test_demote_partial();
      "urgency": test_urgency();
      "ecc": test_ecc();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("progress: sent %0d, reclaimed %0d, lists granted %0d, denied %0d, dropped %0d", sent,
             reclaimed, granted_lists, denied_lists, dropped_lists);
    $display("progress: longest flush %0d clocks", flush_worst);
    check(sent + reclaimed > 0, "no descriptor left the queue manager");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
