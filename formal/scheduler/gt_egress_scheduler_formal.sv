// Egress scheduler proof harness

module gt_egress_scheduler_formal
  import gt_pkg::*;
  import gt_egress_pkg::*;
#(
    parameter int BOUND_EXTRA = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              tmr_running,
    input logic                              tmr_boundary,
    input logic        [        CYCLE_W-1:0] tmr_cycle_id,
    input logic        [       BCOUNT_W-1:0] tmr_bcount,
    input logic        [            N_W-1:0] tmr_n,
    input logic                              tmr_bank,
    input logic                              tmr_resync,
    input logic        [          MAX_N-1:0] tmr_flush_mask,
    input logic        [       REMAIN_W-1:0] tmr_remain_ns,
    input logic        [       REMAIN_W-1:0] tmr_remain_now_ns,
    input logic        [       REMAIN_W-1:0] tmr_remain_commit_ns,
    input logic                              tmr_ahead,
    input logic                              tmr_ahead_bank,
    input logic        [       REMAIN_W-1:0] tmr_ahead_len_ns,
    input logic                              tmr_step,
    input logic signed [         TIME_W-1:0] tmr_step_delta_ns,
    input logic        [QUEUES_PER_PORT-1:0] nonempty,
    input desc_t       [QUEUES_PER_PORT-1:0] head,
    input logic                              flush_done,
    input logic                              commit_ready,
    input logic                              log_ready,
    input port_cfg_t   [                1:0] bank_cfg,
    input logic                              pick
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
  gt_cfg_if cfg (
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

  // Drive the unit's inputs from the harness
  assign tmr.running = tmr_running;
  assign tmr.boundary = tmr_boundary;
  assign tmr.cycle_id = tmr_cycle_id;
  assign tmr.bcount = tmr_bcount;
  assign tmr.n = tmr_n;
  assign tmr.bank = tmr_bank;
  assign tmr.resync = tmr_resync;
  assign tmr.flush_mask = tmr_flush_mask;
  assign tmr.remain_ns = tmr_remain_ns;
  assign tmr.remain_now_ns = tmr_remain_now_ns;
  assign tmr.remain_commit_ns = tmr_remain_commit_ns;
  assign tmr.ahead = tmr_ahead;
  assign tmr.ahead_bank = tmr_ahead_bank;
  assign tmr.ahead_len_ns = tmr_ahead_len_ns;
  assign tmr.step = tmr_step;
  assign tmr.step_delta_ns = tmr_step_delta_ns;
  assign queues.nonempty = nonempty;
  assign queues.head = head;
  assign queues.flush_done = flush_done;
  assign commit_lane.ready = {{(NUM_PORTS - 1) {1'b0}}, commit_ready};
  assign depart.log_ready = log_ready;
  assign depart.mac_backlog = '0;
  assign depart.taken_valid = 1'b0;
  assign depart.taken_wire = '0;
  assign depart.taken_frames = '0;
  assign depart.taken_drop = 1'b0;

  always_comb begin
    cfg.port_cfg = '0;
    cfg.port_cfg[0] = bank_cfg;
  end
  assign cfg.global_cfg = '0;
  assign cfg.swap_arm = '0;
  assign cfg.swap_bcount = '0;
  assign cfg.init_done = 1'b1;
  assign cfg.iface_enable = '0;
  assign cfg.iface_tag_mode = '0;
  assign cfg.inject_valid = 1'b0;
  assign cfg.inject_mem = MEM_DATA;
  assign cfg.inject_double = 1'b0;

  gt_egress_scheduler #(
      .PORT(0)
  ) u_dut (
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

`ifdef FORMAL
  localparam int AGE_W = 8;
  localparam int DEF_W = QUANTUM_W + 2;

  logic                        started = 1'b0;
  logic                        deq_past_valid;
  logic  [         QIDX_W-1:0] deq_past_queue_1;
  logic                        flush_open;
  logic                        flush_closing;
  logic                        rst_n_q;
  logic  [QUEUES_PER_PORT-1:0] nonempty_q;
  desc_t [QUEUES_PER_PORT-1:0] head_q;
  logic                        push_fire;
  logic                        pop_fire;
  logic  [                2:0] count_model;
  logic                        held;
  logic                        done;
  logic  [                2:0] ahead;
  logic  [          AGE_W-1:0] age;
  logic  [          AGE_W-1:0] stalls;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Queue manager: a head changes only on the clock after its dequeue, when its queue was empty,
  // or around a flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_past_valid <= '0;
      flush_open     <= 1'b0;
      flush_closing  <= 1'b0;
    end else begin
      deq_past_valid <= queues.deq_valid;
      flush_closing  <= flush_open && flush_done;
      if (queues.flush_valid) begin
        flush_open <= 1'b1;
      end else if (flush_done) begin
        flush_open <= 1'b0;
      end
    end
    deq_past_queue_1 <= queues.deq_queue;
    rst_n_q <= rst_n;
    nonempty_q <= nonempty;
    head_q <= head;
  end

  always_comb begin
    if (started && rst_n) begin
      assume (!flush_done || flush_open);
      assume (!(flush_done && queues.flush_valid));
    end
    for (int q = 0; q < QUEUES_PER_PORT; q++) begin
      if (started && rst_n && rst_n_q && nonempty_q[q] &&
          !(deq_past_valid && (deq_past_queue_1 == QIDX_W'(q))) &&
          !((q < MAX_N) && (flush_open || flush_closing))) begin
        assume (nonempty[q] && (head[q] == head_q[q]));
      end
    end
  end

  // A DetNet frame of a cycle queue is sent only in that queue's cycle with a current tag, or
  // early from the next cycle queue with the next tag
  always_comb begin
    if (rst_n && queues.deq_valid && !queues.deq_queue[QIDX_W-1]) begin
      if (u_dut.sent_early_q) begin
        assert (queues.deq_queue[CYCLE_W-1:0] == u_dut.next_id);
        assert (queues.deq_op == DEQ_SEND);
        assert (head[queues.deq_queue].tag == u_dut.cur_tag + 1'b1);
      end else begin
        assert (queues.deq_queue[CYCLE_W-1:0] == u_dut.cur_id);
        if (queues.deq_op == DEQ_SEND) begin
          assert (head[queues.deq_queue].tag == u_dut.cur_tag);
        end
      end
    end
    if (rst_n && commit_lane.valid[0] && (commit_lane.commit[0].rewrite == REWRITE_CYCLE) &&
        !commit_lane.commit[0].discard) begin
      assert ((commit_lane.commit[0].desc.tag == u_dut.cur_tag) ||
              (u_dut.u_commit.pop_entry.early &&
               (commit_lane.commit[0].desc.tag == u_dut.cur_tag + 1'b1)));
    end
  end

  // Once a frame is committed early, nothing but the next cycle queue is dequeued until the
  // boundary
  always_comb begin
    if (rst_n && queues.deq_valid && u_dut.early_open) begin
      assert (u_dut.sent_early_q);
    end
  end

  // Follow one commit, picked at will, from its push to its handshake with the read lane
  assign push_fire = u_dut.u_commit.push_valid;
  assign pop_fire  = commit_lane.valid[0] && commit_lane.ready[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_model <= '0;
      held        <= 1'b0;
      done        <= 1'b0;
      ahead       <= '0;
      age         <= '0;
      stalls      <= '0;
    end else begin
      count_model <= count_model + 3'(push_fire) - 3'(pop_fire);
      if (push_fire && pick && !held && !done) begin
        held   <= 1'b1;
        ahead  <= count_model - 3'(pop_fire);
        age    <= '0;
        stalls <= '0;
      end else if (held) begin
        age <= age + 1'b1;
        if (commit_lane.valid[0] && !commit_lane.ready[0]) begin
          stalls <= stalls + 1'b1;
        end
        if (pop_fire) begin
          if (ahead == '0) begin
            held <= 1'b0;
            done <= 1'b1;
          end else begin
            ahead <= ahead - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && held) begin
      assert (commit_lane.valid[0]);
      assert (ahead < 3'd3);
      assert (age <= stalls + AGE_W'(BOUND_EXTRA));
    end
    if (rst_n) begin
      assert (count_model == 3'(u_dut.commit_count));
    end
  end

  // DWRR: the turn never rests on a class passed over, and the look-ahead judges each class it
  // can find by the deficit plus quantum that the class holds when the decision is made
  logic [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum_q;
  logic [NUM_BE_CLASSES-1:0][    DEF_W-1:0] view_q;
  logic [NUM_BE_CLASSES-1:0]                view_kept;
  logic [NUM_BE_CLASSES-1:0]                view_due;
  logic [NUM_BE_CLASSES-1:0]                credit_found;

  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      // Skip the class of the latest decision, whose flags are compared on the decision clock
      view_kept[c] = rst_n && !((u_dut.u_dwrr.be_action_q != BE_NONE) &&
          (u_dut.u_dwrr.be_class_q == BE_CLASS_W'(c)));
      if (!u_dut.u_dwrr.passed_q[c]) begin
        // Skip the clear of a drained class. Its queue is empty on this clock, so the look-ahead
        // flags of the class are 0 and its view reaches no decision.
        if (u_dut.u_dwrr.drained_check && (u_dut.u_dwrr.drained_class == BE_CLASS_W'(c)) &&
            !nonempty[NUM_BE_CLASSES+c]) begin
          view_kept[c] = 1'b0;
        end
        // Skip the clock after a new quantum of a class not credited. Its deficit plus quantum
        // takes the new quantum a clock late, so the look-ahead still compares with the old one.
        if (u_dut.quantum[c] != quantum_q[c]) begin
          view_kept[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    quantum_q <= u_dut.quantum;
    view_q    <= u_dut.u_dwrr.ahead_deficit_plus;
    view_due  <= view_kept;
  end

  always_comb begin
    if (rst_n) begin
      assert (!u_dut.u_dwrr.turn || !u_dut.u_dwrr.passed_q[u_dut.u_dwrr.pointer]);
    end
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      if (rst_n && u_dut.decide && view_due[c]) begin
        assert (u_dut.u_dwrr.deficit_plus[c] == view_q[c]);
      end
    end
  end

  // Find a class passed over in the previous decision whose credit lets its head go
  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      credit_found[c] = u_dut.u_dwrr.passed_q[c] && u_dut.u_dwrr.ahead_within_plus[c] &&
          (DEF_W'(u_dut.u_dwrr.ahead_len[c]) > u_dut.u_dwrr.deficit_plus[c]) &&
          ((u_dut.u_dwrr.search_open == {1'b1, BE_CLASS_W'(c)}) ||
           (u_dut.u_dwrr.search_with == {1'b1, BE_CLASS_W'(c)}));
    end
  end

  // Reach what the proofs are about
  always_comb begin
    if (rst_n) begin
      cover (queues.deq_valid && !queues.deq_queue[QIDX_W-1] && (queues.deq_op == DEQ_SEND));
      cover (queues.deq_valid && u_dut.sent_early_q);
      cover (held && (ahead == 3'd2) && (stalls != '0));
      cover (done);
      cover (credit_found != '0);
    end
  end
`endif

endmodule
