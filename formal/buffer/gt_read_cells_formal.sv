// Read lane cell ownership proof harness

module gt_read_cells_formal
  import gt_pkg::*;
#(
    parameter int NUM_CTX   = 2,
    parameter int MAX_BEATS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Tracked cell and the link table, chosen once
    input logic [   CELL_W-1:0]            track_cell,
    input logic [BUF_CELLS-1:0][ROW_W-1:0] link_rows,

    input logic                                           commit_valid,
    input commit_t                                        commit_in,
    input logic    [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] read_code,
    input logic                                           discard_ready,
    input logic                                           free_ready,
    input logic                                           out_ready
);

  logic [3:0] phase;
  logic commit_ready;
  logic [BEATS_PER_CELL-1:0] read_valid;
  logic [BEATS_PER_CELL-1:0][ROW_W-1:0] read_row;
  logic link_read_valid;
  logic [ROW_W-1:0] link_read_row;
  logic [CELL_W-1:0] link_read_cell;
  logic discard_valid;
  desc_t discard_desc;
  acct_t discard_acct;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  acct_t free_acct;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic [GROUP_W-1:0] link_group_q;
  logic [ROW_W-1:0] link_row_q;

  gt_egress_if egress (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign egress.ready = out_ready;

  // Count the rotation as the buffer manager does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // Answer a link read a clock later from the group owned at the read, as the link RAM does
  always_ff @(posedge clk) begin
    link_group_q <= GROUP_W'(2) + phase[3:2];
    link_row_q   <= link_read_row;
  end

  assign link_read_cell = {link_group_q + 1'b1, link_rows[{link_group_q, link_row_q}]};

  gt_read_lane #(
      .LANE(0),
      .NUM_CTX(NUM_CTX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .init_done(init_done),
      .commit_valid(commit_valid),
      .commit_in(commit_in),
      .commit_ready(commit_ready),
      .read_valid(read_valid),
      .read_row(read_row),
      .read_code(read_code),
      .link_read_valid(link_read_valid),
      .link_read_row(link_read_row),
      .link_read_cell(link_read_cell),
      .link_read_fatal(1'b0),
      .discard_valid(discard_valid),
      .discard_desc(discard_desc),
      .discard_acct(discard_acct),
      .discard_ready(discard_ready),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_acct(free_acct),
      .free_ready(free_ready),
      .egress(egress),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable)
  );

`ifdef FORMAL
  typedef enum logic [1:0] {
    CELL_OUT,
    CELL_READ,
    CELL_DISCARD
  } cell_state_e;

  logic started = 1'b0;
  logic [CELL_W-1:0] track_q;
  logic [BUF_CELLS-1:0][ROW_W-1:0] link_q;
  cell_state_e state;
  logic commit_fire;
  logic free_fire;
  logic in_chain;
  logic [BEAT_CNT_W-1:0] beats;
  logic [FRAME_CELLS_W-1:0] cells;
  logic [POS_W-1:0] start;
  logic [2:0] head_beats;
  logic lane_idle;
  logic init_q;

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

  // Commit frames laid out as a write lane places them, up to four cells in consecutive groups
  assign beats = BEAT_CNT_W'((32'(commit_in.desc.length) + BEAT_BYTES - 1) / BEAT_BYTES);
  assign cells = commit_in.desc.cells;
  assign start = commit_in.desc.start_pos;
  assign head_beats = 3'(commit_in.desc.first_beats_m1) + 3'd1;

  always_comb begin
    if (started && rst_n && commit_valid) begin
      assume (beats != '0 && beats <= BEAT_CNT_W'(MAX_BEATS));
      if (beats < BEAT_CNT_W'(BEATS_PER_CELL)) begin
        assume (32'(head_beats) == 32'(beats));
        assume (32'(start) + 32'(beats) <= BEATS_PER_CELL);
        assume (cells == FRAME_CELLS_W'(1));
      end else begin
        assume (32'(head_beats) == BEATS_PER_CELL - 32'(start));
        assume (32'(cells) == 1 + (32'(beats) - 32'(head_beats) + BEATS_PER_CELL - 1) /
                BEATS_PER_CELL);
      end
    end
  end

  // Find the tracked cell in the committed frame's chain
  always_comb begin
    logic [CELL_W-1:0] cursor;
    cursor   = commit_in.desc.head_cell;
    in_chain = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (k < 32'(cells) && cursor == track_cell) begin
        in_chain = 1'b1;
      end
      cursor = {cursor[CELL_W-1-:GROUP_W] + 1'b1, link_rows[cursor]};
    end
  end

  assign commit_fire = commit_valid && commit_ready;
  assign free_fire   = free_valid && free_ready;

  // Hand the lane the tracked cell only while it holds it nowhere else
  always_comb begin
    if (started && rst_n) begin
      if (commit_valid && in_chain) begin
        assume (state == CELL_OUT);
      end
      if (init_q) begin
        assume (init_done);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CELL_OUT;
    end else begin
      if (commit_fire && in_chain) begin
        state <= commit_in.discard ? CELL_DISCARD : CELL_READ;
      end
      if (free_fire && (free_cell == track_cell)) begin
        state <= CELL_OUT;
      end
    end
  end

  // The lane holds nothing when it has no frame, no commit and no free left
  assign lane_idle = (u_dut.ctx_count == '0) && !u_dut.commit_pop_valid &&
      !u_dut.free_stage_valid && !free_valid;

  always_comb begin
    if (started && rst_n) begin
      if (free_fire && (free_cell == track_cell)) begin
        assert (state == CELL_READ);
      end
      if (state == CELL_READ) begin
        assert (!lane_idle);
      end
    end
  end

  // Hold the tracked cell in exactly one queued commit, context, staged free or queued free while
  // it is read, and keep every link read in step with its context
  localparam int COMMIT_DEPTH = 2;
  localparam int FREE_DEPTH = 16;
  localparam int CTX_W = $clog2(NUM_CTX);
  logic [COMMIT_DEPTH-1:0] in_commit;
  logic [COMMIT_DEPTH-1:0] in_discard;
  logic [COMMIT_DEPTH-1:0] commit_ok;
  logic [NUM_CTX-1:0] in_context;
  logic in_stage;
  logic [FREE_DEPTH-1:0] in_queue;
  logic [NUM_CTX-1:0] ctx_live;
  logic [GROUP_W-1:0] read_group;

  assign read_group = GROUP_W'(2) + phase[3:2];

  always_comb begin
    for (int i = 0; i < COMMIT_DEPTH; i++) begin
      commit_t entry;
      logic [CELL_W-1:0] cursor;
      entry = commit_t'(u_dut.u_commit_fifo.g_flop.memory[1'(u_dut.u_commit_fifo.g_flop.read_ptr +
                                                              1'(i))]);
      cursor = entry.desc.head_cell;
      commit_ok[i] = (i >= 32'(u_dut.commit_fill)) ||
          ((entry.desc.cells != '0) && (32'(entry.desc.cells) <= 3));
      in_commit[i] = 1'b0;
      in_discard[i] = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if ((i < 32'(u_dut.commit_fill)) && (k < 32'(entry.desc.cells)) && (cursor == track_cell))
        begin
          in_commit[i]  = !entry.discard;
          in_discard[i] = entry.discard;
        end
        cursor = {cursor[CELL_W-1-:GROUP_W] + 1'b1, link_rows[cursor]};
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [CELL_W-1:0] cursor;
      cursor = u_dut.ctx[c].cell_id;
      in_context[c] = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (u_dut.ctx[c].valid && !u_dut.ctx[c].fetch_done &&
            (k < 32'(u_dut.ctx[c].cells) - 32'(u_dut.ctx[c].index)) && (cursor == track_cell)) begin
          in_context[c] = 1'b1;
        end
        cursor = {cursor[CELL_W-1-:GROUP_W] + 1'b1, link_rows[cursor]};
      end
    end
    in_stage = u_dut.free_stage_valid && (u_dut.free_push_entry.cell_id == track_cell);
    for (int i = 0; i < FREE_DEPTH; i++) begin
      logic [3:0] slot;
      slot = 4'(u_dut.u_free_fifo.g_flop.read_ptr + 4'(i));
      in_queue[i] = (i < 32'(u_dut.free_fill)) &&
          (u_dut.u_free_fifo.g_flop.memory[slot][$bits(acct_t)+:CELL_W] == track_cell);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_live[c] = (CTX_W'(c - u_dut.head) < CTX_W'(u_dut.ctx_count)) || (u_dut.ctx_count == 2'(NUM_CTX));
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ($countones({in_commit, in_context, in_stage, in_queue}) == 32'(state == CELL_READ));
      if (in_discard != '0) begin
        assert (state == CELL_DISCARD);
      end
      assert (32'(u_dut.commit_fill) <= COMMIT_DEPTH);
      assert (commit_ok == '1);
      assert (u_dut.u_commit_fifo.g_flop.write_ptr ==
              1'(u_dut.u_commit_fifo.g_flop.read_ptr + 1'(u_dut.commit_fill)));
      assert (32'(u_dut.free_fill) <= FREE_DEPTH);
      assert (u_dut.u_free_fifo.g_flop.write_ptr ==
              4'(u_dut.u_free_fifo.g_flop.read_ptr + 4'(u_dut.free_fill)));
      assert (32'(u_dut.ctx_count) <= NUM_CTX);
      assert (u_dut.tail == CTX_W'(u_dut.head + CTX_W'(u_dut.ctx_count)));
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (u_dut.ctx[c].valid == ctx_live[c]);
        if (u_dut.ctx[c].valid) begin
          assert (u_dut.ctx[c].cells != '0 && 32'(u_dut.ctx[c].cells) <= 3);
          assert (u_dut.ctx[c].index < u_dut.ctx[c].cells);
          assert (!u_dut.ctx[c].garbage && !u_dut.ctx[c].link_bad);
          if (u_dut.ctx[c].link_ok) begin
            assert (u_dut.ctx[c].link_req);
            assert (u_dut.ctx[c].next_cell == {u_dut.ctx[c].cell_id[CELL_W-1-:GROUP_W] + 1'b1,
                                               link_rows[u_dut.ctx[c].cell_id]});
          end
          if (u_dut.ctx[c].link_req) begin
            assert (u_dut.ctx[c].index != u_dut.ctx[c].cells - 1'b1);
          end
          if (u_dut.ctx[c].fetch_done) begin
            assert (u_dut.ctx[c].index == u_dut.ctx[c].cells - 1'b1);
          end
        end
      end
      if (u_dut.link_issue_valid) begin
        assert (u_dut.ctx[u_dut.link_issue_ctx].valid);
        assert (u_dut.ctx[u_dut.link_issue_ctx].link_req && !u_dut.ctx[u_dut.link_issue_ctx].link_ok);
        assert (u_dut.ctx[u_dut.link_issue_ctx].cell_id == {read_group, u_dut.link_issue_row});
      end
      if (u_dut.link_q_valid) begin
        assert (u_dut.ctx[u_dut.link_q_ctx].valid);
        assert (u_dut.ctx[u_dut.link_q_ctx].link_req && !u_dut.ctx[u_dut.link_q_ctx].link_ok);
        assert (u_dut.ctx[u_dut.link_q_ctx].cell_id == {link_group_q, link_row_q});
      end
    end
  end

  // Reach a free of the tracked cell
  always_comb begin
    if (started && rst_n) begin
      cover (free_fire && (free_cell == track_cell) && (state == CELL_READ));
    end
  end
`endif

endmodule
