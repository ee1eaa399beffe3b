// Top-level checks

module gt_tcqf_top_checker
  import gt_pkg::*;
#(
    parameter int ACCT_W = CELL_CNT_W + 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            init_done,
    input logic [NUM_PIPES-1:0]                            s_tvalid,
    input logic [NUM_PIPES-1:0]                            s_tready,
    input logic [NUM_PIPES-1:0][DATA_W+KEEP_W+IN_USER_W:0] s_beat,
    input logic [NUM_PIPES-1:0]                            lane_tvalid,
    input logic [NUM_PIPES-1:0]                            lane_tready,

    // Buffer manager cell reports
    input logic [ NUM_PIPES-1:0][    1:0] alloc_cells,
    input logic [ 2*NUM_PIPES:0]          free_valid,
    input logic [ 2*NUM_PIPES:0][    2:0] free_cells,
    input logic [NUM_GROUPS-1:0][ROW_W:0] group_free,

    // Admission accounts and verdicts
    input logic signed  [   ACCT_W-1:0]                                 inflight,
    input logic         [NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used,
    input logic signed  [   ACCT_W-1:0]                                 shared_used,
    input logic         [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used,
    input logic         [NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_used,
    input logic         [NUM_PIPES-1:0]                                 drop_valid,
    input logic         [NUM_PIPES-1:0][        PORT_W-1:0]             drop_port,
    input drop_reason_e [NUM_PIPES-1:0]                                 drop_reason,
    input logic         [NUM_PIPES-1:0][         LEN_W-1:0]             drop_bytes,

    // Demotion checks
    input logic                  move_req,
    input logic                  move_to_reclaim,
    input logic [CELL_CNT_W-1:0] move_cells,
    input logic                  move_deny,

    // Pool settings
    input logic [NUM_PORTS-1:0][RESERVE_W-1:0] reserve_cells,
    input logic [RESERVE_W-1:0]                shared_cells,

    // Queue manager
    input logic [NUM_QUEUES-1:0][CELL_CNT_W-1:0] queue_cells,

    // Errors that no traffic may cause
    input logic queue_lost,
    input logic queue_overrun,
    input logic pairing_error
);

  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int SUM_W = ACCT_W + 8;

  typedef logic signed [SUM_W-1:0] sum_t;

  sum_t                                     reported;
  sum_t                                     reported_q;
  sum_t                                     free_sum;
  sum_t                                     held_sum;
  sum_t                                     class_sum;
  sum_t                                     move_open_q;
  sum_t                                     denied_cells_q;
  sum_t [NUM_PORTS-1:0]                     refused_reserve;
  sum_t                                     refused_shared;
  sum_t [NUM_PIPES-1:0]                     charged_cells;
  sum_t [NUM_PORTS-1:0]                     cycle_queued;
  logic [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] class_queued_ok;

  // Ingress closed in reset and until initialization ends
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_tready == '0)
  else $error("ingress tready high in reset");

  a_tready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> s_tready == '0)
  else $error("ingress tready high before initialization ended");

  a_no_beat_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (lane_tvalid & lane_tready) == '0)
  else $error("ingress beat taken inside the subsystem before initialization ended");

  // A beat moves inside on exactly the clocks the port transfers it, so a hold loses none
  a_pipe_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_tvalid & lane_tready) == (s_tvalid & s_tready))
  else
    $error(
        "ingress transfer inside differs from the port: inside %b, port %b",
        lane_tvalid & lane_tready,
        s_tvalid & s_tready
    );

  a_pipe_valid_from_port :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_tvalid & ~s_tvalid) == '0)
  else $error("ingress beat offered inside that the port does not offer");

  // The source keeps a beat until the port takes it
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    m_source_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_tvalid[pipe] && !s_tready[pipe] |=> s_tvalid[pipe] && $stable(
        s_beat[pipe]
    ))
    else $error("ingress source on pipe %0d withdrew or changed a waiting beat", pipe);
  end

  // Errors that only a design fault raises
  a_no_lost_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_lost)
  else $error("queue manager lost a descriptor");

  a_no_block_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overrun)
  else $error("descriptor block lost to a full block free list");

  a_no_pairing_error :
  assert property (@(posedge clk) disable iff (!rst_n) !pairing_error)
  else $error("admission paired a decision and a stored frame of different frames");

  // Net cells reported allocated this clock
  always_comb begin
    reported = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      reported = reported + sum_t'(alloc_cells[k]);
    end
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (free_valid[src]) begin
        reported = reported - sum_t'(free_cells[src]);
      end
    end
  end

  // Admission books a report two clocks later, and a checked demotion twice for one clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported_q     <= '0;
      move_open_q    <= '0;
      denied_cells_q <= '0;
    end else begin
      reported_q     <= reported;
      move_open_q    <= (move_req && !move_to_reclaim) ? sum_t'(move_cells) : '0;
      denied_cells_q <= sum_t'(move_cells);
    end
  end

  // Add up free cells and the accounts of admitted and undecided frames
  always_comb begin
    free_sum  = '0;
    class_sum = '0;
    held_sum  = sum_t'(inflight) + sum_t'(shared_used);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      free_sum = free_sum + sum_t'(group_free[g]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_sum = held_sum + sum_t'($signed(reserve_used[p])) + sum_t'($signed(reclaim_used[p]));
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        class_sum = class_sum + sum_t'($signed(class_used[p][c]));
      end
    end
  end

  // Free + queued + in flight = total, on every clock after initialization
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
      free_sum + held_sum - move_open_q + reported + reported_q == sum_t'(BUF_CELLS))
  else
    $error(
        "cells not conserved: free %0d + accounts %0d - open move %0d + unbooked %0d != %0d",
        free_sum,
        held_sum,
        move_open_q,
        reported + reported_q,
        BUF_CELLS
    );

  a_classes_make_shared :
  assert property (@(posedge clk) disable iff (!rst_n) class_sum == sum_t'(shared_used))
  else $error("best-effort class use %0d differs from shared use %0d", class_sum, shared_used);

  // A refused frame was charged at most ceil(beats / 4) + 1 cells, which covers both its
  // placement and its length-only count, so the bounds below allow that much per refusal
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_charge
    logic [LEN_W-1:0] beats;
    logic [LEN_W-1:0] whole_cells;
    assign beats = (drop_bytes[k] + LEN_W'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES);
    assign whole_cells = (beats + LEN_W'(BEATS_PER_CELL - 1)) >> $clog2(BEATS_PER_CELL);
    assign charged_cells[k] = sum_t'(whole_cells) + sum_t'(1);
  end

  // Cells charged this clock to frames that are refused, given back on the next
  always_comb begin
    refused_reserve = '0;
    refused_shared  = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (drop_valid[k] && (drop_reason[k] == DROP_RESERVE_FULL)) begin
        refused_reserve[drop_port[k]] = refused_reserve[drop_port[k]] + charged_cells[k];
      end
      if (drop_valid[k] && ((drop_reason[k] == DROP_POOL_FULL) ||
                            (drop_reason[k] == DROP_CLASS_THRESHOLD))) begin
        refused_shared = refused_shared + charged_cells[k];
      end
    end
  end

  // Best effort never holds a reserved cell
  a_shared_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_t'(shared_used) - refused_shared - (move_deny ? denied_cells_q : sum_t'(0)) <= sum_t'(shared_cells))
  else $error("shared pool use %0d over its %0d cells", shared_used, shared_cells);

  a_shared_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used >= 0)
  else $error("shared pool use negative");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_reserve_within :
    assert property (@(posedge clk) disable iff (!rst_n) sum_t'($signed(
        reserve_used[p]
    )) - refused_reserve[p] <= sum_t'(reserve_cells[p]))
    else
      $error("port %0d reserve use %0d over its %0d cells", p, reserve_used[p], reserve_cells[p]);

    a_accounts_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        !reserve_used[p][ACCT_W-1] && !reclaim_used[p][ACCT_W-1])
    else $error("port %0d reserve or reclaim account negative", p);

    // Queued cells never exceed the account of their kind
    always_comb begin
      cycle_queued[p] = '0;
      for (int c = 0; c < MAX_N; c++) begin
        cycle_queued[p] = cycle_queued[p] + sum_t'(queue_cells[p*QUEUES_PER_PORT+c]);
      end
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        class_queued_ok[p][c] = sum_t'(queue_cells[p*QUEUES_PER_PORT+MAX_N+c]) <=
            sum_t'($signed(class_used[p][c]));
      end
    end

    a_cycle_queues_charged :
    assert property (@(posedge clk) disable iff (!rst_n) cycle_queued[p] <= sum_t'($signed(
        reserve_used[p]
    )))
    else
      $error(
          "port %0d cycle queues hold %0d cells, reserve use %0d",
          p,
          cycle_queued[p],
          reserve_used[p]
      );

    a_class_queues_charged :
    assert property (@(posedge clk) disable iff (!rst_n) &class_queued_ok[p])
    else $error("port %0d best-effort queue holds more cells than its class use", p);
  end

endmodule

bind gt_tcqf_top gt_tcqf_top_checker u_tcqf_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(cfg.init_done),
    .s_tvalid({s3_tvalid, s2_tvalid, s1_tvalid, s0_tvalid}),
    .s_tready({s3_tready, s2_tready, s1_tready, s0_tready}),
    .s_beat({
      {s3_tdata, s3_tkeep, s3_tlast, s3_tuser},
      {s2_tdata, s2_tkeep, s2_tlast, s2_tuser},
      {s1_tdata, s1_tkeep, s1_tlast, s1_tuser},
      {s0_tdata, s0_tkeep, s0_tlast, s0_tuser}
    }),
    .lane_tvalid({ingress[3].tvalid, ingress[2].tvalid, ingress[1].tvalid, ingress[0].tvalid}),
    .lane_tready({ingress[3].tready, ingress[2].tready, ingress[1].tready, ingress[0].tready}),
    .alloc_cells(cell_event.alloc_cells),
    .free_valid(cell_event.free_valid),
    .free_cells(cell_event.free_cells),
    .group_free(cell_event.group_free),
    .inflight(occupancy.inflight),
    .reserve_used(occupancy.reserve_used),
    .shared_used(occupancy.shared_used),
    .class_used(occupancy.class_used),
    .reclaim_used(occupancy.reclaim_used),
    .drop_valid(admit_drop_valid),
    .drop_port(admit_drop_port),
    .drop_reason(admit_drop_reason),
    .drop_bytes(admit_drop_bytes),
    .move_req(acct_move.req),
    .move_to_reclaim(acct_move.to_reclaim),
    .move_cells(acct_move.cells),
    .move_deny(acct_move.deny),
    .reserve_cells(cfg.global_cfg.reserve_cells),
    .shared_cells(cfg.global_cfg.shared_cells),
    .queue_cells(occupancy.queue_cells),
    .queue_lost(queue_lost),
    .queue_overrun(queue_overrun),
    .pairing_error(pairing_error)
);
