// Reclaim walker cell ownership proof harness

module gt_reclaim_cells_formal
  import gt_pkg::*;
#(
    parameter int MAX_CELLS = 3,
    parameter int WALKS     = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Tracked cell and the link table, chosen once
    input logic [   CELL_W-1:0]            track_cell,
    input logic [BUF_CELLS-1:0][ROW_W-1:0] link_rows,

    input logic                                         reclaim_valid,
    input logic  [       CELL_W-1:0]                    reclaim_head,
    input logic  [FRAME_CELLS_W-1:0]                    reclaim_cells,
    input logic  [       PORT_W-1:0]                    reclaim_port,
    input logic  [    NUM_PORTS-1:0]                    discard_valid,
    input logic  [    NUM_PORTS-1:0][       CELL_W-1:0] discard_head,
    input logic  [    NUM_PORTS-1:0][FRAME_CELLS_W-1:0] discard_cells,
    input acct_t [    NUM_PORTS-1:0]                    discard_acct,
    input logic  [   NUM_GROUPS-1:0]                    link_idle,
    input logic                                         free_ready
);

  localparam int NUM_REQ = NUM_PORTS + 1;

  desc_t [NUM_PORTS-1:0] discard_desc;
  logic [NUM_PORTS-1:0] discard_ready;
  logic [NUM_GROUPS-1:0] link_read_valid;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] link_read_row;
  logic [NUM_GROUPS-1:0][CELL_W-1:0] link_read_cell;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] link_row_q;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  acct_t free_acct;

  gt_reclaim_if reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign reclaim.valid = reclaim_valid;
  assign reclaim.port  = reclaim_port;

  always_comb begin
    reclaim.desc = '0;
    reclaim.desc.head_cell = reclaim_head;
    reclaim.desc.cells = reclaim_cells;
    for (int r = 0; r < NUM_PORTS; r++) begin
      discard_desc[r] = '0;
      discard_desc[r].head_cell = discard_head[r];
      discard_desc[r].cells = discard_cells[r];
    end
  end

  // Answer each link read a clock later, as the link RAM of the group does
  always_ff @(posedge clk) begin
    link_row_q <= link_read_row;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_link
    assign link_read_cell[g] = {GROUP_W'(g + 1), link_rows[{GROUP_W'(g), link_row_q[g]}]};
  end

  gt_reclaim_walker #(
      .NUM_WALK(WALKS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .reclaim(reclaim),
      .discard_valid(discard_valid),
      .discard_desc(discard_desc),
      .discard_acct(discard_acct),
      .discard_ready(discard_ready),
      .link_idle(link_idle),
      .link_read_valid(link_read_valid),
      .link_read_row(link_read_row),
      .link_read_cell(link_read_cell),
      .link_read_fatal('0),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_acct(free_acct),
      .free_ready(free_ready)
  );

`ifdef FORMAL
  logic started = 1'b0;
  logic [CELL_W-1:0] track_q;
  logic [BUF_CELLS-1:0][ROW_W-1:0] link_q;
  logic init_q;
  logic held;
  logic held_head;
  logic [NUM_REQ-1:0] req_valid;
  logic [NUM_REQ-1:0] req_fire;
  logic [NUM_REQ-1:0][CELL_W-1:0] req_head;
  logic [NUM_REQ-1:0][FRAME_CELLS_W-1:0] req_cells;
  logic [NUM_REQ-1:0] in_chain;
  logic free_fire;
  logic walker_idle;

  // Start in reset, keep the tracked cell and the links
  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_q <= track_cell;
    link_q  <= link_rows;
    init_q  <= rst_n && init_done;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (track_cell == track_q);
      assume (link_rows == link_q);
    end
  end

  // Gather the requests: the discards of the four read lanes, then the reclaim port
  always_comb begin
    for (int r = 0; r < NUM_PORTS; r++) begin
      req_valid[r] = discard_valid[r];
      req_fire[r]  = discard_valid[r] && discard_ready[r];
      req_head[r]  = discard_head[r];
      req_cells[r] = discard_cells[r];
    end
    req_valid[NUM_PORTS] = reclaim_valid;
    req_fire[NUM_PORTS]  = reclaim_valid && reclaim.ready;
    req_head[NUM_PORTS]  = reclaim_head;
    req_cells[NUM_PORTS] = reclaim_cells;
  end

  // Find the tracked cell in each request's chain of cells in consecutive groups
  always_comb begin
    for (int q = 0; q < NUM_REQ; q++) begin
      logic [CELL_W-1:0] cursor;
      cursor = req_head[q];
      in_chain[q] = 1'b0;
      for (int k = 0; k < MAX_CELLS; k++) begin
        if (k < 32'(req_cells[q]) && cursor == track_cell) begin
          in_chain[q] = 1'b1;
        end
        cursor = {cursor[CELL_W-1-:GROUP_W] + 1'b1, link_rows[cursor]};
      end
    end
  end

  // Frames of one to MAX_CELLS cells, and the tracked cell in one frame at a time
  always_comb begin
    if (started && rst_n) begin
      for (int q = 0; q < NUM_REQ; q++) begin
        if (req_valid[q]) begin
          assume (req_cells[q] != '0 && 32'(req_cells[q]) <= MAX_CELLS);
          if (in_chain[q]) begin
            assume (!held);
          end
        end
      end
      if (init_q) begin
        assume (init_done);
      end
    end
  end

  assign free_fire = free_valid && free_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_head <= 1'b0;
    end else begin
      if ((req_fire & in_chain) != '0) begin
        held <= 1'b1;
        held_head <= 1'b0;
        for (int q = 0; q < NUM_REQ; q++) begin
          if (req_fire[q] && req_head[q] == track_cell) begin
            held_head <= 1'b1;
          end
        end
      end
      if (free_fire && (free_cell == track_cell)) begin
        held <= 1'b0;
      end
    end
  end

  // The walker holds nothing when no walk is active and no free is left
  always_comb begin
    walker_idle = !free_valid;
    for (int k = 0; k < WALKS; k++) begin
      if (u_dut.walk[k].valid) begin
        walker_idle = 1'b0;
      end
    end
  end

  // Free the tracked cell only while it is held, once, and never drop it
  always_comb begin
    if (started && rst_n) begin
      if (free_fire && (free_cell == track_cell)) begin
        assert (held);
      end
      if (held) begin
        assert (!walker_idle);
      end
      assert ($countones(req_fire) <= 1);
    end
  end

  // Hold the tracked cell in exactly one walk or queued free while it is held, and keep every
  // link read in step with its walk
  localparam int FREE_DEPTH = 4;
  logic [WALKS-1:0] in_walk;
  logic [FREE_DEPTH-1:0] in_queue;

  always_comb begin
    for (int k = 0; k < WALKS; k++) begin
      logic [CELL_W-1:0] cursor;
      cursor = u_dut.walk[k].cell_id;
      in_walk[k] = 1'b0;
      for (int j = 0; j < MAX_CELLS; j++) begin
        if (u_dut.walk[k].valid && (j < 32'(u_dut.walk[k].left)) && (cursor == track_cell)) begin
          in_walk[k] = 1'b1;
        end
        cursor = {cursor[CELL_W-1-:GROUP_W] + 1'b1, link_rows[cursor]};
      end
    end
    for (int i = 0; i < FREE_DEPTH; i++) begin
      logic [1:0] slot;
      slot = 2'(u_dut.u_free_fifo.g_flop.read_ptr + 2'(i));
      in_queue[i] = (i < 32'(u_dut.free_fill)) &&
          (u_dut.u_free_fifo.g_flop.memory[slot][$bits(acct_t)+:CELL_W] == track_cell);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ($countones({in_walk, in_queue}) == 32'(held));
      assert (32'(u_dut.free_fill) <= FREE_DEPTH);
      assert (u_dut.u_free_fifo.g_flop.write_ptr ==
              2'(u_dut.u_free_fifo.g_flop.read_ptr + 2'(u_dut.free_fill)));
      for (int k = 0; k < WALKS; k++) begin
        if (u_dut.walk[k].valid) begin
          assert (u_dut.walk[k].left != '0 && 32'(u_dut.walk[k].left) <= MAX_CELLS);
          assert (!u_dut.walk[k].link_bad);
          if (u_dut.walk[k].link_ok) begin
            assert (u_dut.walk[k].link_req);
            assert (u_dut.walk[k].next_cell == {u_dut.walk[k].cell_id[CELL_W-1-:GROUP_W] + 1'b1,
                                                link_rows[u_dut.walk[k].cell_id]});
          end
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (u_dut.pend_valid[g]) begin
          assert (u_dut.walk[u_dut.pend_walk[g]].valid);
          assert (!u_dut.walk[u_dut.pend_walk[g]].link_req);
          assert (!u_dut.walk[u_dut.pend_walk[g]].link_ok);
          assert (u_dut.walk[u_dut.pend_walk[g]].left != FRAME_CELLS_W'(1));
          assert (u_dut.walk[u_dut.pend_walk[g]].cell_id == {GROUP_W'(g), u_dut.pend_row[g]});
        end
        if (u_dut.read_q_valid[g]) begin
          assert (u_dut.walk[u_dut.read_q_walk[g]].valid);
          assert (u_dut.walk[u_dut.read_q_walk[g]].link_req);
          assert (!u_dut.walk[u_dut.read_q_walk[g]].link_ok);
          assert (u_dut.walk[u_dut.read_q_walk[g]].cell_id == {GROUP_W'(g), link_row_q[g]});
        end
      end
    end
  end

  // Reach a free of the tracked cell that was not the head of its frame
  always_comb begin
    if (started && rst_n) begin
      cover (free_fire && (free_cell == track_cell) && held && !held_head);
    end
  end
  // Read a link only where the read lane leaves the port idle, and nothing from the second clock of
  // a reset on
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  always_comb begin
    if (started) begin
      f_link_idle : assert ((link_read_valid & ~link_idle) == '0);
      if (!rst_n && reset_q) begin
        f_link_quiet : assert (link_read_valid == '0);
      end
    end
  end
`endif

endmodule
