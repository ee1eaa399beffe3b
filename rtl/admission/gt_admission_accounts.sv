// Admission accounts

module gt_admission_accounts
  import gt_pkg::*;
  import gt_admission_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gt_cell_event_if.admission cell_event,
    gt_acct_move_if.admission acct_move,
    input logic move_check,
    input logic [ACCT_W-1:0] move_cells,
    input logic [NUM_PORTS-1:0][ACCT_W-1:0] s1_charge_reserve_q,
    input logic [ACCT_W-1:0] s1_charge_shared_q,
    input logic [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] s1_charge_class_q,
    input logic [ACCT_W-1:0] s1_charge_total_q,
    input logic [NUM_PIPES-1:0] s2_refund_q,
    input logic [NUM_PIPES-1:0] s2_detnet_q,
    input logic [NUM_PIPES-1:0][ACCT_W-1:0] s2_cells_q,
    input logic [NUM_PIPES-1:0][NUM_PORTS-1:0] s2_reserve_hot_q,
    input logic [NUM_PIPES-1:0][NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] s2_class_hot_q,
    input logic answer_grant_q,
    input logic answer_deny_q,
    input logic [PORT_W-1:0] answer_port_q,
    input logic [BE_CLASS_W-1:0] answer_cls_q,
    input logic [ACCT_W-1:0] answer_cells_q,
    input acct_value_t [NUM_PIPES-1:0] excess_q,
    input logic [NUM_PIPES-1:0] excess_shared_q,
    input logic [NUM_PIPES-1:0][NUM_PORTS-1:0] excess_reserve_hot_q,
    input logic [NUM_PIPES-1:0][NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] excess_class_hot_q,
    output logic signed [ACCT_W-1:0] inflight_q,
    output acct_value_t [NUM_PORTS-1:0] reserve_q,
    output logic signed [ACCT_W-1:0] shared_q,
    output acct_value_t [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] class_q,
    output acct_value_t [NUM_PORTS-1:0] reclaim_q
);

  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;

  // Deltas from the previous clock
  logic signed [   ACCT_W-1:0]                                 delta_inflight_q;
  acct_value_t [NUM_PORTS-1:0]                                 delta_reserve_q;
  logic signed [   ACCT_W-1:0]                                 delta_shared_q;
  acct_value_t [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]             delta_class_q;
  acct_value_t [NUM_PORTS-1:0]                                 delta_reclaim_q;
  logic signed [   ACCT_W-1:0]                                 delta_inflight;
  acct_value_t [NUM_PORTS-1:0]                                 delta_reserve;
  logic signed [   ACCT_W-1:0]                                 delta_shared;
  acct_value_t [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]             delta_class;
  acct_value_t [NUM_PORTS-1:0]                                 delta_reclaim;

  // Refunds
  logic        [NUM_PIPES-1:0][        ACCT_W-1:0]             lane_refund;
  logic        [   ACCT_W-1:0]                                 refund_total;
  logic        [NUM_PORTS-1:0][        ACCT_W-1:0]             refund_reserve;
  logic        [   ACCT_W-1:0]                                 refund_shared;
  logic        [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] refund_class;

  // Gather allocations, frees and moves for the next update, one parallel sum per account
  always_comb begin
    delta_inflight = '0;
    delta_reserve = '0;
    delta_shared = '0;
    delta_class = '0;
    delta_reclaim = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      delta_inflight = delta_inflight + $signed(ACCT_W'(cell_event.alloc_cells[k]));
    end
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_INFLIGHT)) begin
        delta_inflight = delta_inflight - $signed(ACCT_W'(cell_event.free_cells[src]));
      end
      if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_SHARED)) begin
        delta_shared = delta_shared - $signed(ACCT_W'(cell_event.free_cells[src]));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int src = 0; src < NUM_FREE_SRC; src++) begin
        if (cell_event.free_valid[src] && (cell_event.free_acct[src].port == PORT_W'(p))) begin
          if (cell_event.free_acct[src].kind == ACCT_RESERVE) begin
            delta_reserve[p] = delta_reserve[p] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
          if (cell_event.free_acct[src].kind == ACCT_RECLAIM) begin
            delta_reclaim[p] = delta_reclaim[p] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
        end
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        for (int src = 0; src < NUM_FREE_SRC; src++) begin
          if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_SHARED) &&
              (cell_event.free_acct[src].port == PORT_W'(p)) &&
              (cell_event.free_acct[src].cls == BE_CLASS_W'(b))) begin
            delta_class[p][b] = delta_class[p][b] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
        end
      end

      // Reclaim moves leave the reserve or the shared pool
      if (acct_move.port == PORT_W'(p)) begin

        if (acct_move.req && acct_move.to_reclaim) begin
          delta_reclaim[p] = delta_reclaim[p] + $signed(move_cells);
          if (!acct_move.from_shared) begin
            delta_reserve[p] = delta_reserve[p] - $signed(move_cells);
          end
        end
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          if ((acct_move.cls == BE_CLASS_W'(b)) && acct_move.req && acct_move.to_reclaim &&
              acct_move.from_shared) begin
            delta_class[p][b] = delta_class[p][b] - $signed(move_cells);
          end
        end
      end
    end
    if (acct_move.req && acct_move.to_reclaim && acct_move.from_shared) begin
      delta_shared = delta_shared - $signed(move_cells);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_inflight_q <= '0;
      delta_reserve_q <= '0;
      delta_shared_q <= '0;
      delta_class_q <= '0;
      delta_reclaim_q <= '0;
    end else begin
      delta_inflight_q <= delta_inflight;
      delta_reserve_q <= delta_reserve;
      delta_shared_q <= delta_shared;
      delta_class_q <= delta_class;
      delta_reclaim_q <= delta_reclaim;
    end
  end

  // Sum refunds of last clock's refusals, enqueue excess and the demotion answered this clock.
  // Enqueue excess and a checked demotion are settled here from registered values rather than
  // through the deltas, because they are known too late in their clock to feed the delta sums.
  // Both routes reach the accounts at the end of the following clock.
  always_comb begin
    refund_total   = '0;
    refund_reserve = '0;
    refund_shared  = '0;
    refund_class   = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      lane_refund[k] = s2_refund_q[k] ? s2_cells_q[k] : '0;
      refund_total   = refund_total + lane_refund[k];
      if (!s2_detnet_q[k]) begin
        refund_shared = refund_shared + lane_refund[k];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (s2_reserve_hot_q[k][p]) begin
          refund_reserve[p] = refund_reserve[p] + lane_refund[k];
        end
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        for (int k = 0; k < NUM_PIPES; k++) begin
          if (s2_class_hot_q[k][p][b]) begin
            refund_class[p][b] = refund_class[p][b] + lane_refund[k];
          end
        end
      end
    end

    // Give back what enqueues held beyond the cells taken
    for (int k = 0; k < NUM_PIPES; k++) begin
      refund_total = refund_total + excess_q[k];
      if (excess_shared_q[k]) begin
        refund_shared = refund_shared + excess_q[k];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (excess_reserve_hot_q[k][p]) begin
          refund_reserve[p] = refund_reserve[p] + excess_q[k];
        end
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          if (excess_class_hot_q[k][p][b]) begin
            refund_class[p][b] = refund_class[p][b] + excess_q[k];
          end
        end
      end
    end

    // Take a granted demotion from the reserve, refund a denied one
    if (answer_deny_q) begin
      refund_shared = refund_shared + answer_cells_q;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (answer_grant_q && (answer_port_q == PORT_W'(p))) begin
        refund_reserve[p] = refund_reserve[p] + answer_cells_q;
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        if (answer_deny_q && (answer_port_q == PORT_W'(p)) && (answer_cls_q == BE_CLASS_W'(b))) begin
          refund_class[p][b] = refund_class[p][b] + answer_cells_q;
        end
      end
    end
  end

  // Update accounts: this clock's charges, refunds of last clock's refusals, and the deltas
  always_ff @(posedge clk) begin
    logic signed [ACCT_W-1:0] move_charge;
    move_charge = move_check ? $signed(move_cells) : '0;
    if (!rst_n) begin
      inflight_q <= '0;
      reserve_q <= '0;
      shared_q <= '0;
      class_q <= '0;
      reclaim_q <= '0;
    end else begin
      inflight_q <= inflight_q - $signed(
          s1_charge_total_q
      ) + $signed(
          refund_total
      ) + delta_inflight_q;
      shared_q <= shared_q + $signed(
          s1_charge_shared_q
      ) + move_charge - $signed(
          refund_shared
      ) + delta_shared_q;
      for (int p = 0; p < NUM_PORTS; p++) begin
        reserve_q[p] <= reserve_q[p] + $signed(
            s1_charge_reserve_q[p]
        ) - $signed(
            refund_reserve[p]
        ) + delta_reserve_q[p];
        reclaim_q[p] <= reclaim_q[p] + delta_reclaim_q[p];
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          class_q[p][b] <= class_q[p][b] + $signed(s1_charge_class_q[p][b]) +
              ((move_check && (acct_move.port == PORT_W'(p)) && (acct_move.cls == BE_CLASS_W'(b))) ?
               $signed(move_cells) : '0) - $signed(refund_class[p][b]) + delta_class_q[p][b];
        end
      end
    end
  end

endmodule
