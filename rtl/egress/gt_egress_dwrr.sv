// Egress scheduler DWRR search and deficits

module gt_egress_dwrr
  import gt_pkg::*;
  import gt_egress_pkg::*;
#(
    parameter int AVAIL_W = LEN_W + 3,
    parameter int DEF_W   = QUANTUM_W + 2
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
           gt_queue_port_if.sched                                     queues,
    input  logic                  [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum,
    input  logic signed           [       AVAIL_W-1:0]                avail_len_ahead,
    input  logic                                                      pend_valid,
    input  logic                  [        QIDX_W-1:0]                pend_queue,
    input  logic                  [    BE_CLASS_W-1:0]                la_pend_class,
    input  logic                  [         LEN_W-1:0]                pend_len,
    input  logic                                                      decide_normal,
    input  logic                                                      cycle_stale,
    input  logic                                                      cycle_send,
    input  be_action_e                                                be_action,
    input  logic                  [    BE_CLASS_W-1:0]                be_class,
    input  logic                  [NUM_BE_CLASSES-1:0]                choice_passed,
    input  logic                                                      sent_q,
    input  logic                  [        QIDX_W-1:0]                sent_queue_q,
    input  logic                  [         LEN_W-1:0]                sent_len_q,
    output logic                                                      la_pend_be,
    output logic                                                      la_turn_send,
    output logic                                                      la_turn_pend,
    output logic                                                      la_open_found,
    output logic                  [    BE_CLASS_W-1:0]                la_open_class,
    output logic                                                      la_open_plus,
    output logic                                                      la_with_found,
    output logic                  [    BE_CLASS_W-1:0]                la_with_class,
    output logic                                                      la_with_pend,
    output logic                                                      la_with_plus,
    output logic                  [NUM_BE_CLASSES-1:0]                la_open_passed,
    output logic                  [NUM_BE_CLASSES-1:0]                la_with_passed,
    output logic                  [    BE_CLASS_W-1:0]                pointer,
    output logic                                                      pend_within,
    output logic                                                      pend_within_plus
);

  // Search a clock before the decision
  logic                                       pend_be;
  logic       [    BE_CLASS_W-1:0]            pend_class;
  logic       [NUM_BE_CLASSES-1:0]            pend_mask;
  logic       [NUM_BE_CLASSES-1:0][LEN_W-1:0] ahead_len;
  logic       [NUM_BE_CLASSES-1:0]            ahead_fits;
  logic       [NUM_BE_CLASSES-1:0][DEF_W-1:0] ahead_deficit_plus;
  logic       [NUM_BE_CLASSES-1:0]            ahead_within;
  logic       [NUM_BE_CLASSES-1:0]            ahead_within_plus;
  logic       [NUM_BE_CLASSES-1:0]            ahead_waiting;
  logic       [    BE_CLASS_W-1:0]            search_start;
  logic       [      BE_CLASS_W:0]            search_open;
  logic       [      BE_CLASS_W:0]            search_with;

  // Turn and deficits
  logic                                       turn;
  be_action_e                                 be_action_q;
  logic       [    BE_CLASS_W-1:0]            be_class_q;
  logic       [NUM_BE_CLASSES-1:0]            passed_q;
  logic                                       drained_check;
  logic       [    BE_CLASS_W-1:0]            drained_class;
  logic       [NUM_BE_CLASSES-1:0][DEF_W-1:0] deficit;
  logic       [NUM_BE_CLASSES-1:0][DEF_W-1:0] deficit_plus;
  logic       [         DEF_W-1:0]            pend_deficit;
  logic       [         DEF_W-1:0]            pend_deficit_plus;

  // Mark the class of the latest decision, whose flags are left open
  assign pend_be    = pend_valid && pend_queue[QIDX_W-1];
  assign pend_class = pend_queue[BE_CLASS_W-1:0];
  assign pend_mask  = pend_be ? (NUM_BE_CLASSES'(1) << pend_class) : '0;

  // Judge a class passed over in the previous decision with the credit that lands at the end of
  // this clock. The turn never rests on such a class, because a decision that passes classes over
  // either gives the turn to the class it finds or ends it.
  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      ahead_len[c] = queues.head[NUM_BE_CLASSES+c].length;
      ahead_fits[c] = queues.nonempty[NUM_BE_CLASSES+c] &&
          ($signed(AVAIL_W'(ahead_len[c])) <= avail_len_ahead);
      ahead_deficit_plus[c] = passed_q[c] ? credit(deficit_plus[c], quantum[c]) : deficit_plus[c];
      ahead_within[c] = ({{(DEF_W - LEN_W) {1'b0}}, ahead_len[c]} <= deficit[c]);
      ahead_within_plus[c] = queues.nonempty[NUM_BE_CLASSES+c] &&
          ({{(DEF_W - LEN_W) {1'b0}}, ahead_len[c]} <= ahead_deficit_plus[c]);
    end
  end

  assign search_start = pointer + BE_CLASS_W'(turn);
  assign search_open  = first_in_turn(ahead_fits & ~pend_mask, search_start);
  assign search_with  = first_in_turn((ahead_fits & ~pend_mask) | pend_mask, search_start);

  // Classes that hold frames but whose head does not fit. The pending class is never among those
  // a search passes over, because the previous decision left it last in the search order.
  always_comb begin
    for (int c = 0; c < NUM_BE_CLASSES; c++) begin
      ahead_waiting[c] = queues.nonempty[NUM_BE_CLASSES+c] && !ahead_fits[c] && !pend_mask[c];
    end
  end

  // Classes ahead of the first eligible one in the search order, worked out beside the search
  function automatic logic [NUM_BE_CLASSES-1:0] passed_over(
      input logic [NUM_BE_CLASSES-1:0] waiting, input logic [NUM_BE_CLASSES-1:0] eligible,
      input logic [BE_CLASS_W-1:0] start);
    logic [NUM_BE_CLASSES-1:0] passed;
    logic [BE_CLASS_W-1:0] candidate;
    logic seen;
    passed = '0;
    seen   = 1'b0;
    for (int i = 0; i < NUM_BE_CLASSES; i++) begin
      candidate = start + BE_CLASS_W'(i);
      passed[candidate] = waiting[candidate] && !seen;
      seen = seen || eligible[candidate];
    end
    return (eligible != '0) ? passed : '0;
  endfunction

  // First class of the mask in the order start, start + 1, and so on
  function automatic logic [BE_CLASS_W:0] first_in_turn(input logic [NUM_BE_CLASSES-1:0] mask,
                                                        input logic [BE_CLASS_W-1:0] start);
    logic [BE_CLASS_W-1:0] candidate;
    logic [  BE_CLASS_W:0] found;
    found = '0;
    for (int i = NUM_BE_CLASSES - 1; i >= 0; i--) begin
      candidate = start + BE_CLASS_W'(i);
      if (mask[candidate]) begin
        found = {1'b1, candidate};
      end
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_pend_be     <= 1'b0;
      la_turn_send   <= 1'b0;
      la_turn_pend   <= 1'b0;
      la_open_found  <= 1'b0;
      la_open_class  <= '0;
      la_open_plus   <= 1'b0;
      la_with_found  <= 1'b0;
      la_with_class  <= '0;
      la_with_pend   <= 1'b0;
      la_with_plus   <= 1'b0;
      la_open_passed <= '0;
      la_with_passed <= '0;
    end else begin
      la_pend_be <= pend_be;
      la_turn_send <= turn && !pend_mask[pointer] && ahead_fits[pointer] && ahead_within[pointer];
      la_turn_pend <= turn && pend_mask[pointer];
      la_open_found <= search_open[BE_CLASS_W];
      la_open_class <= search_open[BE_CLASS_W-1:0];
      la_open_plus <= ahead_within_plus[search_open[BE_CLASS_W-1:0]];
      la_with_found <= search_with[BE_CLASS_W];
      la_with_class <= search_with[BE_CLASS_W-1:0];
      la_with_pend <= pend_mask[search_with[BE_CLASS_W-1:0]];
      la_with_plus <= ahead_within_plus[search_with[BE_CLASS_W-1:0]];
      la_open_passed <= passed_over(ahead_waiting, ahead_fits & ~pend_mask, search_start);
      la_with_passed <= passed_over(
          ahead_waiting, (ahead_fits & ~pend_mask) | pend_mask, search_start
      );
    end
  end

  // Compare the pending head with its deficits
  assign pend_deficit = deficit[la_pend_class];
  assign pend_deficit_plus = deficit_plus[la_pend_class];
  assign pend_within = (|pend_deficit[DEF_W-1:LEN_W]) || (pend_len <= pend_deficit[LEN_W-1:0]);
  assign pend_within_plus = (|pend_deficit_plus[DEF_W-1:LEN_W]) ||
      (pend_len <= pend_deficit_plus[LEN_W-1:0]);

  // Move the turn after a best-effort decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_action_q <= BE_NONE;
      be_class_q  <= '0;
      passed_q    <= '0;
      pointer     <= '0;
      turn        <= 1'b0;
    end else begin
      be_action_q <= (decide_normal && !cycle_stale && !cycle_send) ? be_action : BE_NONE;
      be_class_q  <= be_class;
      passed_q    <= (decide_normal && !cycle_stale && !cycle_send) ? choice_passed : '0;
      if (decide_normal && !cycle_stale && !cycle_send) begin
        case (be_action)
          BE_SEND_NEW: begin
            pointer <= be_class;
            turn    <= 1'b1;
          end
          BE_NEW_EMPTY: begin
            pointer <= be_class + 1'b1;
            turn    <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Update deficits a clock after the decision, and clear one on the clock a send is seen to
  // have left its queue empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_check <= 1'b0;
      drained_class <= '0;
    end else begin
      drained_check <= sent_q && sent_queue_q[QIDX_W-1];
      drained_class <= sent_queue_q[BE_CLASS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit      <= '0;
      deficit_plus <= '0;
    end else begin
      for (int c = 0; c < NUM_BE_CLASSES; c++) begin
        if ((be_action_q != BE_NONE) && (be_class_q == BE_CLASS_W'(c))) begin
          case (be_action_q)
            BE_SEND_TURN: begin
              deficit[c] <= deficit[c] - DEF_W'(sent_len_q);
              deficit_plus[c] <= credit(deficit[c] - DEF_W'(sent_len_q), quantum[c]);
            end
            BE_SEND_NEW: begin
              deficit[c] <= deficit_plus[c] - DEF_W'(sent_len_q);
              deficit_plus[c] <= credit(deficit_plus[c] - DEF_W'(sent_len_q), quantum[c]);
            end
            default: begin
              deficit[c] <= deficit_plus[c];
              deficit_plus[c] <= credit(deficit_plus[c], quantum[c]);
            end
          endcase
        end else if (passed_q[c]) begin
          // Credit a class passed over for time with the quantum of the turn it missed
          deficit[c] <= deficit_plus[c];
          deficit_plus[c] <= credit(deficit_plus[c], quantum[c]);
        end else if (drained_check && (drained_class == BE_CLASS_W'(c)) &&
                     !queues.nonempty[NUM_BE_CLASSES+c]) begin
          deficit[c] <= '0;
          deficit_plus[c] <= DEF_W'(quantum[c]);
        end else begin
          deficit_plus[c] <= credit(deficit[c], quantum[c]);
        end
      end
    end
  end

  // Add a quantum, holding at the largest deficit
  function automatic logic [DEF_W-1:0] credit(input logic [DEF_W-1:0] value,
                                              input logic [QUANTUM_W-1:0] amount);
    logic [DEF_W:0] sum;
    sum = {1'b0, value} + (DEF_W + 1)'(amount);
    return sum[DEF_W] ? '1 : sum[DEF_W-1:0];
  endfunction

endmodule
