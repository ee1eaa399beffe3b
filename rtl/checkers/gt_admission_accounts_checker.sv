// Admission account ledger checker

module gt_admission_accounts_checker
  import gt_pkg::*;
#(
    parameter int ACCT_W = CELL_CNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input logic         [NUM_PIPES-1:0] dec_valid,
    input decision_t    [NUM_PIPES-1:0] dec,
    input logic         [NUM_PIPES-1:0] frame_valid,
    input logic         [NUM_PORTS-1:0] port_enable,
    input logic         [NUM_PIPES-1:0] admit_valid,
    input logic         [NUM_PIPES-1:0] drop_valid,
    input drop_reason_e [NUM_PIPES-1:0] drop_reason,

    // Cell events
    input logic  [NUM_PIPES-1:0][1:0] alloc_cells,
    input logic  [2*NUM_PIPES:0]      free_valid,
    input acct_t [2*NUM_PIPES:0]      free_acct,
    input logic  [2*NUM_PIPES:0][2:0] free_cells,

    // Account moves
    input logic                  move_req,
    input logic                  move_to_reclaim,
    input logic [    PORT_W-1:0] move_port,
    input logic [BE_CLASS_W-1:0] move_cls,
    input logic                  move_from_shared,
    input logic [CELL_CNT_W-1:0] move_cells,
    input logic                  move_grant,
    input logic                  move_deny,

    // Enqueues
    input logic  [NUM_PIPES-1:0] enq_valid,
    input qid_t  [NUM_PIPES-1:0] enq_qid,
    input desc_t [NUM_PIPES-1:0] enq_desc,

    // Accounts
    input logic [   ACCT_W-1:0]                                 inflight_cells,
    input logic [NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used,
    input logic [   ACCT_W-1:0]                                 shared_used,
    input logic [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used,
    input logic [NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_cells
);

  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int DELAY = LAT_DECISION - LAT_WFRAME;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic [ACCT_W-1:0] value_t;

  // One charge, refund or enqueue correction on a frame's account
  typedef struct packed {
    logic              valid;
    logic              detnet;
    logic [PORT_W-1:0] port;
    logic [2:0]        index;
    value_t            cells;
  } entry_t;

  logic   [ NUM_PIPES-1:0][         DELAY-1:0] frame_delay_q;
  logic   [ NUM_PORTS-1:0]                     enable_q;
  entry_t [ NUM_PIPES-1:0]                     request;
  entry_t [ NUM_PIPES-1:0]                     check_q;
  entry_t [ NUM_PIPES-1:0]                     verdict_q;
  entry_t [ NUM_PIPES-1:0]                     excess;
  logic                                        demote_q;
  logic   [    PORT_W-1:0]                     move_port_q;
  logic   [BE_CLASS_W-1:0]                     move_cls_q;
  value_t                                      move_cells_q;
  value_t                                      move_value;
  logic   [ NUM_PIPES-1:0]                     answered;

  // Account changes of one clock's events, applied on the next clock
  value_t                                      charge_inflight;
  value_t [ NUM_PORTS-1:0]                     charge_reserve;
  value_t                                      charge_shared;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] charge_class;
  value_t                                      charge_inflight_q;
  value_t [ NUM_PORTS-1:0]                     charge_reserve_q;
  value_t                                      charge_shared_q;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] charge_class_q;
  value_t                                      event_inflight;
  value_t [ NUM_PORTS-1:0]                     event_reserve;
  value_t                                      event_shared;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] event_class;
  value_t [ NUM_PORTS-1:0]                     event_reclaim;
  value_t                                      event_inflight_q;
  value_t [ NUM_PORTS-1:0]                     event_reserve_q;
  value_t                                      event_shared_q;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] event_class_q;
  value_t [ NUM_PORTS-1:0]                     event_reclaim_q;
  value_t                                      returned_inflight;
  value_t [ NUM_PORTS-1:0]                     returned_reserve;
  value_t                                      returned_shared;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] returned_class;
  value_t                                      returned_inflight_q;
  value_t [ NUM_PORTS-1:0]                     returned_reserve_q;
  value_t                                      returned_shared_q;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] returned_class_q;

  // Ledger of every account
  value_t                                      inflight_q;
  value_t [ NUM_PORTS-1:0]                     reserve_q;
  value_t                                      shared_q;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] class_q;
  value_t [ NUM_PORTS-1:0]                     reclaim_q;
  value_t                                      inflight_d;
  value_t [ NUM_PORTS-1:0]                     reserve_d;
  value_t                                      shared_d;
  value_t [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] class_d;
  value_t [ NUM_PORTS-1:0]                     reclaim_d;

  // Return the cells of a frame by its length alone, ceil((B + 3) / 4) for B beats over three
  function automatic value_t length_cells(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] beats;
    logic [LEN_W:0] cells;
    beats = ((LEN_W + 1)'(length) + (LEN_W + 1)'(BEAT_BYTES - 1)) >> BEAT_SHIFT;
    cells = (beats + (LEN_W + 1)'(3 + BEATS_PER_CELL - 1)) >> $clog2(BEATS_PER_CELL);
    if (beats <= (LEN_W + 1)'(3)) begin
      return value_t'(1);
    end
    return value_t'(cells);
  endfunction

  // Tell whether a refusal comes from the account checks
  function automatic logic account_refusal(input drop_reason_e reason);
    return (reason == DROP_RESERVE_FULL) || (reason == DROP_POOL_FULL) ||
        (reason == DROP_CLASS_THRESHOLD);
  endfunction

  // Answer a charged request with an admission or a refusal for its accounts, and no other request
  always_comb begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      answered[k] = verdict_q[k].valid ?
          (admit_valid[k] != drop_valid[k]) && (!drop_valid[k] || account_refusal(drop_reason[k])) :
          !admit_valid[k] && !(drop_valid[k] && account_refusal(drop_reason[k]));
    end
  end

  assign move_value = value_t'(move_cells);

  // Pair each decision with the frame end of its lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_delay_q <= '0;
    end else begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        frame_delay_q[k] <= {frame_delay_q[k][DELAY-2:0], frame_valid[k]};
      end
    end
  end

  always_ff @(posedge clk) begin
    enable_q <= port_enable;
  end

  // Build the charge of each request that reaches the account checks
  always_comb begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      request[k].valid = dec_valid[k] && frame_delay_q[k][DELAY-1] && (dec[k].drop == DROP_NONE) &&
          enable_q[dec[k].port];
      request[k].detnet = dec[k].detnet;
      request[k].port = dec[k].port;
      request[k].index = dec[k].index;
      request[k].cells = length_cells(dec[k].length);
    end
  end

  // Take back at enqueue what the charge held beyond the cells placed
  always_comb begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      excess[k].valid  = enq_valid[k];
      excess[k].detnet = enq_desc[k].detnet;
      excess[k].port   = enq_qid[k].port;
      excess[k].index  = enq_qid[k].index;
      excess[k].cells  = length_cells(enq_desc[k].length) - value_t'(enq_desc[k].cells);
    end
  end

  // Add or take the cells of the entries on one account to start: DetNet on a port, best effort on
  // a port and class, either kind on the whole pool, or best effort on the whole pool
  function automatic value_t entry_sum(
      input value_t start, input entry_t [NUM_PIPES-1:0] entries, input logic [NUM_PIPES-1:0] taken,
      input logic take, input logic any_kind, input logic detnet, input logic whole_pool,
      input logic [PORT_W-1:0] port, input logic [2:0] index);
    value_t sum;
    sum = start;
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (taken[k] && entries[k].valid && (any_kind || (entries[k].detnet == detnet)) &&
          (whole_pool || ((entries[k].port == port) && (detnet || (entries[k].index == index))))) begin
        sum = take ? sum - entries[k].cells : sum + entries[k].cells;
      end
    end
    return sum;
  endfunction

  // Take the cells freed from one account from start
  function automatic value_t free_sum(input value_t start, input acct_kind_e kind,
                                      input logic whole_pool, input logic [PORT_W-1:0] port,
                                      input logic [BE_CLASS_W-1:0] cls);
    value_t sum;
    sum = start;
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (free_valid[src] && (free_acct[src].kind == kind) &&
          (whole_pool || ((free_acct[src].port == port) &&
                          ((kind != ACCT_SHARED) || (free_acct[src].cls == cls))))) begin
        sum = sum - value_t'(free_cells[src]);
      end
    end
    return sum;
  endfunction

  // Sum the charges of the requests of this clock on each account
  always_comb begin
    logic [NUM_PIPES-1:0] every;
    every = '1;
    charge_inflight = entry_sum('0, request, every, 1'b0, 1'b1, 1'b0, 1'b1, '0, '0);
    charge_shared = entry_sum('0, request, every, 1'b0, 1'b0, 1'b0, 1'b1, '0, '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      charge_reserve[p] = entry_sum('0, request, every, 1'b0, 1'b0, 1'b1, 1'b0, PORT_W'(p), '0);
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        charge_class[p][b] =
            entry_sum('0, request, every, 1'b0, 1'b0, 1'b0, 1'b0, PORT_W'(p), 3'(b));
      end
    end
  end

  // Sum allocations, frees and reclaim moves of this clock on each account
  always_comb begin
    logic reclaim_move;
    reclaim_move = move_req && move_to_reclaim;
    event_inflight = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      event_inflight = event_inflight + value_t'(alloc_cells[k]);
    end
    event_inflight = free_sum(event_inflight, ACCT_INFLIGHT, 1'b1, '0, '0);
    event_shared = free_sum('0, ACCT_SHARED, 1'b1, '0, '0) -
        ((reclaim_move && move_from_shared) ? move_value : '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      event_reserve[p] = free_sum('0, ACCT_RESERVE, 1'b0, PORT_W'(p), '0) -
          ((reclaim_move && !move_from_shared && (move_port == PORT_W'(p))) ? move_value : '0);
      event_reclaim[p] = free_sum('0, ACCT_RECLAIM, 1'b0, PORT_W'(p), '0) +
          ((reclaim_move && (move_port == PORT_W'(p))) ? move_value : '0);
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        event_class[p][b] = free_sum('0, ACCT_SHARED, 1'b0, PORT_W'(p), BE_CLASS_W'(b)) -
            ((reclaim_move && move_from_shared && (move_port == PORT_W'(p)) &&
              (move_cls == BE_CLASS_W'(b))) ? move_value : '0);
      end
    end
  end

  // Sum the enqueue corrections of this clock on each account
  always_comb begin
    logic [NUM_PIPES-1:0] every;
    every = '1;
    returned_inflight = entry_sum('0, excess, every, 1'b0, 1'b1, 1'b0, 1'b1, '0, '0);
    returned_shared = entry_sum('0, excess, every, 1'b0, 1'b0, 1'b0, 1'b1, '0, '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      returned_reserve[p] = entry_sum('0, excess, every, 1'b0, 1'b0, 1'b1, 1'b0, PORT_W'(p), '0);
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        returned_class[p][b] =
            entry_sum('0, excess, every, 1'b0, 1'b0, 1'b0, 1'b0, PORT_W'(p), 3'(b));
      end
    end
  end

  // Delay charges and events to the clock their accounts change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= '0;
      verdict_q <= '0;
      demote_q <= 1'b0;
      charge_inflight_q <= '0;
      charge_reserve_q <= '0;
      charge_shared_q <= '0;
      charge_class_q <= '0;
      event_inflight_q <= '0;
      event_reserve_q <= '0;
      event_shared_q <= '0;
      event_class_q <= '0;
      event_reclaim_q <= '0;
      returned_inflight_q <= '0;
      returned_reserve_q <= '0;
      returned_shared_q <= '0;
      returned_class_q <= '0;
    end else begin
      check_q <= request;
      verdict_q <= check_q;
      demote_q <= move_req && !move_to_reclaim;
      charge_inflight_q <= charge_inflight;
      charge_reserve_q <= charge_reserve;
      charge_shared_q <= charge_shared;
      charge_class_q <= charge_class;
      event_inflight_q <= event_inflight;
      event_reserve_q <= event_reserve;
      event_shared_q <= event_shared;
      event_class_q <= event_class;
      event_reclaim_q <= event_reclaim;
      returned_inflight_q <= returned_inflight;
      returned_reserve_q <= returned_reserve;
      returned_shared_q <= returned_shared;
      returned_class_q <= returned_class;
    end
  end

  always_ff @(posedge clk) begin
    move_port_q  <= move_port;
    move_cls_q   <= move_cls;
    move_cells_q <= move_value;
  end

  // Apply charges, then what returns to each account (refunds of refused requests, enqueue
  // corrections and demotion answers), then events. The terms are grouped as admission groups its
  // own update, which keeps the proof of the ledger to one step of induction.
  always_comb begin
    logic [NUM_PIPES-1:0] refused;
    refused = ~admit_valid;

    inflight_d = inflight_q - charge_inflight_q +
        (entry_sum('0, verdict_q, refused, 1'b0, 1'b1, 1'b0, 1'b1, '0, '0) + returned_inflight_q) +
        event_inflight_q;
    shared_d = shared_q + charge_shared_q +
        ((move_req && !move_to_reclaim) ? move_value : '0) -
        (entry_sum('0, verdict_q, refused, 1'b0, 1'b0, 1'b0, 1'b1, '0, '0) + returned_shared_q +
         ((demote_q && move_deny) ? move_cells_q : '0)) + event_shared_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reserve_d[p] = reserve_q[p] + charge_reserve_q[p] -
          (entry_sum('0, verdict_q, refused, 1'b0, 1'b0, 1'b1, 1'b0, PORT_W'(p), '0) +
           returned_reserve_q[p] +
           ((demote_q && move_grant && (move_port_q == PORT_W'(p))) ? move_cells_q : '0)) +
          event_reserve_q[p];
      reclaim_d[p] = reclaim_q[p] + event_reclaim_q[p];
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        class_d[p][b] = class_q[p][b] + charge_class_q[p][b] +
            ((move_req && !move_to_reclaim && (move_port == PORT_W'(p)) &&
              (move_cls == BE_CLASS_W'(b))) ? move_value : '0) -
            (entry_sum('0, verdict_q, refused, 1'b0, 1'b0, 1'b0, 1'b0, PORT_W'(p), 3'(b)) +
             returned_class_q[p][b] +
             ((demote_q && move_deny && (move_port_q == PORT_W'(p)) &&
               (move_cls_q == BE_CLASS_W'(b))) ? move_cells_q : '0)) + event_class_q[p][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
      reserve_q <= '0;
      shared_q <= '0;
      class_q <= '0;
      reclaim_q <= '0;
    end else begin
      inflight_q <= inflight_d;
      reserve_q <= reserve_d;
      shared_q <= shared_d;
      class_q <= class_d;
      reclaim_q <= reclaim_d;
    end
  end

`ifdef FORMAL
  // Compare every account with the ledger, under labels a proof can pick
  always_comb begin
    if (rst_n) begin
      f_inflight_ledger : assert (inflight_cells == inflight_q);
      f_shared_ledger : assert (shared_used == shared_q);
      f_demotion_answered :
      assert (((move_grant || move_deny) == demote_q) && !(move_grant && move_deny));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_formal_port
    always_comb begin
      if (rst_n) begin
        f_reserve_ledger : assert (reserve_used[p] == reserve_q[p]);
        f_reclaim_ledger : assert (reclaim_cells[p] == reclaim_q[p]);
      end
    end

    for (genvar b = 0; b < NUM_BE_CLASSES; b++) begin : g_class
      always_comb begin
        if (rst_n) begin
          f_class_ledger : assert (class_used[p][b] == class_q[p][b]);
        end
      end
    end
  end

  // Admit only a charged request, and answer every charged request, and only those, with an
  // admission or a refusal for its accounts
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_formal_lane
    always_comb begin
      if (rst_n) begin
        f_admit_charged : assert (!admit_valid[k] || verdict_q[k].valid);
        f_charged_answered : assert (answered[k]);
      end
    end
  end
`else
  a_inflight_ledger :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_cells == inflight_q)
  else $error("in-flight account %0d, ledger %0d", inflight_cells, inflight_q);

  a_shared_ledger :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used == shared_q)
  else $error("shared account %0d, ledger %0d", shared_used, shared_q);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_reserve_ledger :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_used[p] == reserve_q[p])
    else $error("port %0d reserve account %0d, ledger %0d", p, reserve_used[p], reserve_q[p]);

    a_reclaim_ledger :
    assert property (@(posedge clk) disable iff (!rst_n) reclaim_cells[p] == reclaim_q[p])
    else $error("port %0d reclaim account %0d, ledger %0d", p, reclaim_cells[p], reclaim_q[p]);

    for (genvar b = 0; b < NUM_BE_CLASSES; b++) begin : g_class
      a_class_ledger :
      assert property (@(posedge clk) disable iff (!rst_n) class_used[p][b] == class_q[p][b])
      else
        $error("port %0d class %0d account %0d, ledger %0d", p, b, class_used[p][b], class_q[p][b]);
    end
  end

  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_lane
    a_admit_charged :
    assert property (@(posedge clk) disable iff (!rst_n) admit_valid[k] |-> verdict_q[k].valid)
    else $error("lane %0d admitted a frame that was never charged", k);

    a_charged_answered :
    assert property (@(posedge clk) disable iff (!rst_n) answered[k])
    else
      $error(
          "lane %0d answered %0b/%0b, charged %0b",
          k,
          admit_valid[k],
          drop_valid[k],
          verdict_q[k].valid
      );
  end

  a_demotion_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((move_grant || move_deny) == demote_q) && !(move_grant && move_deny))
  else $error("demotion answered %0b/%0b, asked %0b", move_grant, move_deny, demote_q);
`endif

endmodule

bind gt_admission gt_admission_accounts_checker #(
    .ACCT_W(ACCT_W)
) u_admission_accounts_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid({decision[3].valid, decision[2].valid, decision[1].valid, decision[0].valid}),
    .dec({decision[3].decision, decision[2].decision, decision[1].decision, decision[0].decision}),
    .frame_valid(store.frame_valid),
    .port_enable(cfg.global_cfg.port_enable),
    .admit_valid(admit_valid),
    .drop_valid(drop_valid),
    .drop_reason(drop_reason),
    .alloc_cells(cell_event.alloc_cells),
    .free_valid(cell_event.free_valid),
    .free_acct(cell_event.free_acct),
    .free_cells(cell_event.free_cells),
    .move_req(acct_move.req),
    .move_to_reclaim(acct_move.to_reclaim),
    .move_port(acct_move.port),
    .move_cls(acct_move.cls),
    .move_from_shared(acct_move.from_shared),
    .move_cells(acct_move.cells),
    .move_grant(acct_move.grant),
    .move_deny(acct_move.deny),
    .enq_valid(enq.valid),
    .enq_qid(enq.qid),
    .enq_desc(enq.desc),
    .inflight_cells(inflight_cells),
    .reserve_used(reserve_used),
    .shared_used(shared_used),
    .class_used(class_used),
    .reclaim_cells(reclaim_cells)
);
