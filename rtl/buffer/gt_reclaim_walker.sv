// Reclaim walker for dropped frames

module gt_reclaim_walker
  import gt_pkg::*;
#(
    parameter int NUM_WALK   = 4,
    parameter int FREE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    gt_reclaim_if.buffer reclaim,

    // Frames discarded by the read lanes, freed with their own account
    input  logic  [NUM_PORTS-1:0] discard_valid,
    input  desc_t [NUM_PORTS-1:0] discard_desc,
    input  acct_t [NUM_PORTS-1:0] discard_acct,
    output logic  [NUM_PORTS-1:0] discard_ready,

    // Link reads on ports the read lanes leave idle, decoded link one clock later
    input  logic [NUM_GROUPS-1:0]             link_idle,
    output logic [NUM_GROUPS-1:0]             link_read_valid,
    output logic [NUM_GROUPS-1:0][ ROW_W-1:0] link_read_row,
    input  logic [NUM_GROUPS-1:0][CELL_W-1:0] link_read_cell,
    input  logic [NUM_GROUPS-1:0]             link_read_fatal,

    // Freed cells
    output logic               free_valid,
    output logic  [CELL_W-1:0] free_cell,
    output acct_t              free_acct,
    input  logic               free_ready
);

  localparam int WALK_W = (NUM_WALK > 1) ? $clog2(NUM_WALK) : 1;
  localparam int NUM_REQ = NUM_PORTS + 1;
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int REQ_RECLAIM = NUM_PORTS;

  typedef struct packed {
    logic                     valid;
    logic                     link_req;
    logic                     link_ok;
    logic                     link_bad;
    logic [CELL_W-1:0]        cell_id;
    logic [CELL_W-1:0]        next_cell;
    logic [FRAME_CELLS_W-1:0] left;
    acct_t                    acct;
  } walk_t;

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    acct_t             acct;
  } free_entry_t;

  walk_t walk[NUM_WALK];
  walk_t walk_next[NUM_WALK];

  logic take;
  logic [WALK_W-1:0] take_walk;
  // Requests padded to a power of two, so a rotated index never leaves the array
  localparam int PAD_REQ = 1 << REQ_W;
  logic [PAD_REQ-1:0] req_valid;
  desc_t [PAD_REQ-1:0] req_desc;
  acct_t [PAD_REQ-1:0] req_acct;
  logic req_grant;
  logic discard_waiting;
  logic [REQ_W-1:0] req_pick;
  logic [REQ_W-1:0] req_priority;
  logic [NUM_GROUPS-1:0][WALK_W-1:0] read_walk;
  logic [NUM_GROUPS-1:0] pend_valid;
  logic [NUM_GROUPS-1:0][WALK_W-1:0] pend_walk;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] pend_row;
  logic [NUM_GROUPS-1:0] cand_valid;
  logic [NUM_GROUPS-1:0][WALK_W-1:0] cand_walk;
  logic [NUM_GROUPS-1:0] read_q_valid;
  logic [NUM_GROUPS-1:0][WALK_W-1:0] read_q_walk;
  logic advance;
  logic [WALK_W-1:0] advance_walk;
  logic free_push_ready;
  free_entry_t free_push_entry;
  logic [$bits(free_entry_t)-1:0] free_pop_data;
  free_entry_t free_pop_entry;

  // The free queue's fill level is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FREE_DEPTH + 1)-1:0] free_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a dropped frame into a free walker
  always_comb begin
    take = 1'b0;
    take_walk = '0;
    for (int k = NUM_WALK - 1; k >= 0; k--) begin
      if (!walk[k].valid) begin
        take = 1'b1;
        take_walk = WALK_W'(k);
      end
    end
  end

  // Gather dropped and discarded frames
  always_comb begin
    req_valid = '0;
    req_desc  = '0;
    req_acct  = '0;
    for (int r = 0; r < NUM_PORTS; r++) begin
      req_valid[r] = discard_valid[r];
      req_desc[r]  = discard_desc[r];
      req_acct[r]  = discard_acct[r];
    end
    req_valid[REQ_RECLAIM] = reclaim.valid;
    req_desc[REQ_RECLAIM]  = reclaim.desc;
    req_acct[REQ_RECLAIM]  = '{kind: ACCT_RECLAIM, port: reclaim.port, cls: '0};
  end

  // Serve one request a clock, top priority rotating every clock
  // Ready towards the queue manager never depends on its valid. The reclaim port wins on its
  // turn or when no read lane had a discard waiting last clock.
  assign reclaim.ready = rst_n && init_done && take &&
      ((req_priority == REQ_W'(REQ_RECLAIM)) || !discard_waiting);

  // Judge waiting discards a clock late, so reclaim.ready comes from registers only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_waiting <= 1'b0;
    end else begin
      discard_waiting <= (discard_valid != '0);
    end
  end

  always_comb begin
    logic [REQ_W-1:0] index;
    req_grant = 1'b0;
    req_pick  = '0;
    index     = '0;
    if (reclaim.valid && reclaim.ready) begin
      req_grant = 1'b1;
      req_pick  = REQ_W'(REQ_RECLAIM);
    end else if (init_done && take) begin
      for (int k = NUM_REQ - 1; k >= 0; k--) begin
        index = (32'(req_priority) + k >= NUM_REQ) ? REQ_W'(32'(req_priority) + k - NUM_REQ) :
            REQ_W'(32'(req_priority) + k);
        if (index != REQ_W'(REQ_RECLAIM) && req_valid[index]) begin
          req_grant = 1'b1;
          req_pick  = index;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_priority <= '0;
    end else begin
      req_priority <= (req_priority == REQ_W'(NUM_REQ - 1)) ? '0 : req_priority + 1'b1;
    end
  end

  for (genvar r = 0; r < NUM_PORTS; r++) begin : g_discard_ready
    assign discard_ready[r] = req_grant && (req_pick == REQ_W'(r));
  end

  // Queue one link read per group, lowest walker first
  // The request is registered and served on the next clock the read lane leaves the port idle,
  // so the read lane's own arbitration never reaches the walker's choice.
  always_comb begin
    logic [WALK_W-1:0] pick;
    logic found;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      pick  = '0;
      found = 1'b0;
      for (int k = NUM_WALK - 1; k >= 0; k--) begin
        if (walk[k].valid && !walk[k].link_req && (walk[k].left != FRAME_CELLS_W'(1)) &&
            (walk[k].cell_id[CELL_W-1-:GROUP_W] == GROUP_W'(g)) &&
            !(pend_valid[g] && pend_walk[g] == WALK_W'(k))) begin
          pick  = WALK_W'(k);
          found = 1'b1;
        end
      end
      cand_valid[g] = found;
      cand_walk[g]  = pick;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_link
    assign link_read_valid[g] = pend_valid[g] && link_idle[g];
    assign link_read_row[g] = pend_row[g];
    assign read_walk[g] = pend_walk[g];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid   <= '0;
      read_q_valid <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!pend_valid[g] || link_read_valid[g]) begin
          pend_valid[g] <= cand_valid[g];
        end
      end
      read_q_valid <= link_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!pend_valid[g] || link_read_valid[g]) begin
        pend_walk[g] <= cand_walk[g];
        pend_row[g]  <= walk[cand_walk[g]].cell_id[ROW_W-1:0];
      end
    end
    read_q_walk <= read_walk;
  end

  // Free one cell a clock, stepping its walker to the next
  always_comb begin
    advance = 1'b0;
    advance_walk = '0;
    for (int k = NUM_WALK - 1; k >= 0; k--) begin
      if (walk[k].valid && ((walk[k].left == FRAME_CELLS_W'(1)) || walk[k].link_ok) &&
          free_push_ready) begin
        advance = 1'b1;
        advance_walk = WALK_W'(k);
      end
    end
  end

  assign free_push_entry = '{cell_id: walk[advance_walk].cell_id, acct: walk[advance_walk].acct};

  gt_fifo #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(advance),
      .push_ready(free_push_ready),
      .push_data(free_push_entry),
      .pop_valid(free_valid),
      .pop_ready(free_ready),
      .pop_data(free_pop_data),
      .count(free_fill)
  );

  assign free_pop_entry = free_entry_t'(free_pop_data);
  assign free_cell = free_pop_entry.cell_id;
  assign free_acct = free_pop_entry.acct;

  // Step every walker
  always_comb begin
    walk_t next;
    for (int k = 0; k < NUM_WALK; k++) begin
      next = walk[k];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (link_read_valid[g] && read_walk[g] == WALK_W'(k)) begin
          next.link_req = 1'b1;
        end
        if (read_q_valid[g] && read_q_walk[g] == WALK_W'(k)) begin
          next.link_ok   = 1'b1;
          next.link_bad  = link_read_fatal[g];
          next.next_cell = link_read_cell[g];
        end
      end
      // A broken chain ends the walk, leaving its cells lost until reset
      if (advance && advance_walk == WALK_W'(k)) begin
        next.valid    = (walk[k].left != FRAME_CELLS_W'(1)) && !walk[k].link_bad;
        next.cell_id  = walk[k].next_cell;
        next.left     = walk[k].left - 1'b1;
        next.link_req = 1'b0;
        next.link_ok  = 1'b0;
        next.link_bad = 1'b0;
      end
      if (req_grant && take_walk == WALK_W'(k)) begin
        next.valid    = (req_desc[req_pick].cells != '0);
        next.link_req = 1'b0;
        next.link_ok  = 1'b0;
        next.link_bad = 1'b0;
        next.cell_id  = req_desc[req_pick].head_cell;
        next.left     = req_desc[req_pick].cells;
        next.acct     = req_acct[req_pick];
      end
      walk_next[k] = next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_WALK; k++) begin
        walk[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_WALK; k++) begin
        walk[k] <= walk_next[k];
      end
    end
  end

endmodule
