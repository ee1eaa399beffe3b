// Admission checker

module gt_admission_checker
  import gt_pkg::*;
#(
    parameter int ACCT_W = CELL_CNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Interfaces, flattened
    input logic [ NUM_PIPES-1:0]                    verdict_valid,
    input logic [ NUM_PIPES-1:0]                    release_frame,
    input logic [ NUM_PIPES-1:0][              1:0] alloc_cells,
    input logic [ 2*NUM_PIPES:0]                    free_valid,
    input logic [ 2*NUM_PIPES:0][              2:0] free_cells,
    input logic                                     move_req,
    input logic                                     move_to_reclaim,
    input logic [CELL_CNT_W-1:0]                    move_cells,
    input logic                                     move_grant,
    input logic                                     move_deny,
    input logic [ NUM_PIPES-1:0]                    enq_valid,
    input logic [ NUM_PIPES-1:0]                    enq_due,
    input logic [ NUM_PIPES-1:0]                    place_held,
    input logic [ NUM_PIPES-1:0][FRAME_CELLS_W-1:0] charged_cells,
    input logic [ NUM_PIPES-1:0][FRAME_CELLS_W-1:0] placed_cells,

    input logic        [NUM_PIPES-1:0]                                 drop_valid,
    input logic        [NUM_PIPES-1:0]                                 admit_valid,
    input logic signed [   ACCT_W-1:0]                                 inflight_cells,
    input logic        [NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used,
    input logic signed [   ACCT_W-1:0]                                 shared_used,
    input logic        [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used,
    input logic        [NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_cells
);

  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int LEDGER_W = ACCT_W + 8;

  logic signed [LEDGER_W-1:0] ledger_q;
  logic signed [LEDGER_W-1:0] ledger_delta;
  logic signed [LEDGER_W-1:0] accounts_sum;
  logic signed [LEDGER_W-1:0] class_sum;
  logic signed [LEDGER_W-1:0] move_open_q;

  // Follow allocations less frees, as reported
  always_comb begin
    ledger_delta = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      ledger_delta = ledger_delta + LEDGER_W'(alloc_cells[k]);
    end
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (free_valid[src]) begin
        ledger_delta = ledger_delta - LEDGER_W'(free_cells[src]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_q <= '0;
      move_open_q <= '0;
    end else begin
      ledger_q <= ledger_q + ledger_delta;
      move_open_q <= (move_req && !move_to_reclaim) ? LEDGER_W'(move_cells) : '0;
    end
  end

  // Add up every account
  always_comb begin
    accounts_sum = LEDGER_W'(inflight_cells) + LEDGER_W'(shared_used);
    class_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      accounts_sum = accounts_sum + LEDGER_W'($signed(reserve_used[p])) +
          LEDGER_W'($signed(reclaim_cells[p]));
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        class_sum = class_sum + LEDGER_W'($signed(class_used[p][b]));
      end
    end
  end

  // Every cell is charged to one account, a demotion twice for the clock after its check
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (accounts_sum == $past(
      ledger_q
  ) + move_open_q))
  else $error("accounts do not add up to the allocated cells");

  a_classes_make_shared :
  assert property (@(posedge clk) disable iff (!rst_n) class_sum == LEDGER_W'(shared_used))
  else $error("class usage does not add up to the shared pool");

  // Verdicts
  localparam int ENQ_WAIT = LAT_ENQUEUE - LAT_DECISION - 2;

  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_lane
    logic [ENQ_WAIT-1:0] admitted;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        admitted <= '0;
      end else begin
        admitted <= {admitted[ENQ_WAIT-2:0], admit_valid[k]};
      end
    end

    a_admit_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(admit_valid[k] && drop_valid[k]))
    else $error("lane %0d admitted and dropped", k);

    a_enqueue_is_admit :
    assert property (@(posedge clk) disable iff (!rst_n) enq_valid[k] == admitted[ENQ_WAIT-1])
    else $error("lane %0d enqueue not LAT_ENQUEUE clocks after its admission", k);

    a_record_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) enq_due[k] |-> place_held[k])
    else $error("lane %0d enqueue due with no placement record", k);

    a_placed_within_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
        enq_valid[k] |-> (placed_cells[k] <= charged_cells[k]))
    else $error("lane %0d frame took %0d cells, charged %0d", k, placed_cells[k], charged_cells[k]);

    a_admit_has_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
        admit_valid[k] |-> (verdict_valid[k] && !release_frame[k]))
    else $error("lane %0d admitted without a keeping verdict", k);

    a_drop_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_valid[k] |-> (verdict_valid[k] && release_frame[k]))
    else $error("lane %0d dropped without a release", k);
  end

  // Move answers
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(move_grant && move_deny))
  else $error("demotion granted and denied");

  a_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      move_req && !move_to_reclaim && rst_n
  ) == (move_grant || move_deny))
  else $error("demotion answer missing or unasked");

endmodule

bind gt_admission gt_admission_checker #(
    .ACCT_W(ACCT_W)
) u_admission_checker (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_valid(store.verdict_valid),
    .release_frame(store.release_frame),
    .alloc_cells(cell_event.alloc_cells),
    .free_valid(cell_event.free_valid),
    .free_cells(cell_event.free_cells),
    .move_req(acct_move.req),
    .move_to_reclaim(acct_move.to_reclaim),
    .move_cells(acct_move.cells),
    .move_grant(acct_move.grant),
    .move_deny(acct_move.deny),
    .enq_valid(enq.valid),
    .enq_due(enq_due),
    .place_held(place_held),
    .charged_cells({
      u_enqueue.hold_out[3].cells,
      u_enqueue.hold_out[2].cells,
      u_enqueue.hold_out[1].cells,
      u_enqueue.hold_out[0].cells
    }),
    .placed_cells({
      u_enqueue.place_head[3].cells,
      u_enqueue.place_head[2].cells,
      u_enqueue.place_head[1].cells,
      u_enqueue.place_head[0].cells
    }),
    .drop_valid(drop_valid),
    .admit_valid(admit_valid),
    .inflight_cells(inflight_cells),
    .reserve_used(reserve_used),
    .shared_used(shared_used),
    .class_used(class_used),
    .reclaim_cells(reclaim_cells)
);
