// Block take arbiter

module gt_qm_write_arbiter
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [NUM_QUEUE_LISTS-1:0]                      waiting,
    input  logic [NUM_QUEUE_LISTS-1:0]                      urgent,
    input  logic [NUM_QUEUE_LISTS-1:0]                      detach,
    input  logic [         TAKE_W-1:0]                      room,
    output logic [      NUM_TAKES-1:0]                      take_valid,
    output logic [      NUM_TAKES-1:0][NUM_QUEUE_LISTS-1:0] take_list,
    output logic [NUM_QUEUE_LISTS-1:0]                      take
);

  localparam int NUM_FAST = NUM_PORTS * QUEUES_PER_PORT;
  localparam int SLOW_PER_PORT = LISTS_PER_PORT - QUEUES_PER_PORT;
  localparam int NUM_CANDIDATES = FAST_TAKES + 2;
  localparam int SLOW_CANDIDATE = FAST_TAKES;
  localparam int SPARE_CANDIDATE = FAST_TAKES + 1;
  localparam int FAST_IDX_W = $clog2(NUM_FAST);
  localparam int SLOW_IDX_W = $clog2(NUM_SLOW_LISTS);

  logic [      NUM_FAST-1:0]                      fast_urgent;
  logic [      NUM_FAST-1:0]                      fast_spare;
  logic [NUM_SLOW_LISTS-1:0]                      slow_waiting;
  logic [    FAST_TAKES-1:0][       NUM_FAST-1:0] urgent_pick;
  logic [    FAST_TAKES-1:0]                      urgent_valid;
  logic                                           slow_valid;
  logic [NUM_SLOW_LISTS-1:0]                      slow_grant;
  logic                                           spare_valid;
  logic [      NUM_FAST-1:0]                      spare_grant;
  // The takes carry one-hot grants, so the indices are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    SLOW_IDX_W-1:0]                      slow_index;
  logic [    FAST_IDX_W-1:0]                      spare_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CANDIDATES-1:0]                      candidate_valid;
  logic [NUM_CANDIDATES-1:0]                      candidate_kept;
  logic [NUM_CANDIDATES-1:0][NUM_QUEUE_LISTS-1:0] candidate_list;
  logic                                           slow_taken;
  logic                                           spare_taken;

  // Sort the lists: visible queues are fast, drop and stale queues are slow
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sort
    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_fast
      localparam int L = p * LISTS_PER_PORT + i;
      localparam int F = p * QUEUES_PER_PORT + i;
      assign fast_urgent[F] = urgent[L] && !detach[L];
      assign fast_spare[F]  = waiting[L] && !urgent[L] && !detach[L];
      for (genvar k = 0; k < NUM_CANDIDATES; k++) begin : g_candidate
        if (k < FAST_TAKES) begin : g_urgent
          assign candidate_list[k][L] = urgent_pick[k][F];
        end else if (k == SPARE_CANDIDATE) begin : g_spare
          assign candidate_list[k][L] = spare_grant[F];
        end else begin : g_none
          assign candidate_list[k][L] = 1'b0;
        end
      end
    end
    for (genvar i = 0; i < SLOW_PER_PORT; i++) begin : g_slow
      localparam int L = p * LISTS_PER_PORT + QUEUES_PER_PORT + i;
      localparam int S = p * SLOW_PER_PORT + i;
      assign slow_waiting[S] = waiting[L] && !detach[L];
      for (genvar k = 0; k < NUM_CANDIDATES; k++) begin : g_candidate
        if (k == SLOW_CANDIDATE) begin : g_slow_take
          assign candidate_list[k][L] = slow_grant[S];
        end else begin : g_none
          assign candidate_list[k][L] = 1'b0;
        end
      end
    end
  end

  // Take the four lowest urgent lists, at most four can be urgent on one clock
  always_comb begin
    logic [NUM_FAST-1:0] left;
    left = fast_urgent;
    urgent_pick = '0;
    urgent_valid = '0;
    for (int k = 0; k < FAST_TAKES; k++) begin
      urgent_pick[k] = left & (~left + 1'b1);
      urgent_valid[k] = |left;
      left = left & ~urgent_pick[k];
    end
  end

  // Serve the slow lists in turn, each within NUM_SLOW_LISTS clocks
  gt_qm_rr_arbiter #(
      .NUM(NUM_SLOW_LISTS)
  ) u_slow_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(slow_waiting),
      .advance(slow_taken),
      .grant_valid(slow_valid),
      .grant(slow_grant),
      .grant_index(slow_index)
  );

  // Drain one other waiting visible queue a clock
  gt_qm_rr_arbiter #(
      .NUM(NUM_FAST)
  ) u_spare_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(fast_spare),
      .advance(spare_taken),
      .grant_valid(spare_valid),
      .grant(spare_grant),
      .grant_index(spare_index)
  );

  // Keep candidates in priority order up to the room and the number of takes
  assign candidate_valid = {spare_valid, slow_valid, urgent_valid};

  always_comb begin
    logic [TAKE_W-1:0] used;
    used = '0;
    candidate_kept = '0;
    for (int k = 0; k < NUM_CANDIDATES; k++) begin
      if (candidate_valid[k] && (used < room) && (used < TAKE_W'(NUM_TAKES))) begin
        candidate_kept[k] = 1'b1;
        used = used + 1'b1;
      end
    end
  end
  assign slow_taken  = candidate_kept[SLOW_CANDIDATE];
  assign spare_taken = candidate_kept[SPARE_CANDIDATE];

  // Pack the kept candidates onto the takes in order
  always_comb begin
    logic [TAKE_W-1:0] slot;
    slot = '0;
    take_valid = '0;
    take_list = '0;
    for (int k = 0; k < NUM_CANDIDATES; k++) begin
      if (candidate_kept[k]) begin
        for (int j = 0; j < NUM_TAKES; j++) begin
          if (slot == TAKE_W'(j)) begin
            take_valid[j] = 1'b1;
            take_list[j]  = candidate_list[k];
          end
        end
        slot = slot + 1'b1;
      end
    end
  end

  always_comb begin
    take = '0;
    for (int j = 0; j < NUM_TAKES; j++) begin
      take = take | take_list[j];
    end
  end

endmodule
