// Buffer manager checks

module gt_buffer_manager_checker
  import gt_pkg::*;
#(
    parameter int NUM_SRC = 2 * NUM_PIPES + 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [POS_W-1:0] write_pos,

    // Bank and link ports of each group
    input logic [NUM_GROUPS-1:0]                     bank_write_valid,
    input logic [NUM_GROUPS-1:0][BEATS_PER_CELL-1:0] bank_read_valid,
    input logic [NUM_GROUPS-1:0]                     reader_link,
    input logic [NUM_GROUPS-1:0]                     walk_link_valid,

    // Handshakes
    input logic [NUM_PIPES-1:0]             in_valid,
    input logic [NUM_PIPES-1:0]             in_ready,
    input logic [NUM_PIPES-1:0]             in_last,
    input logic [NUM_PIPES-1:0]             frame_valid,
    input logic [NUM_PIPES-1:0]             verdict_valid,
    input logic [NUM_PORTS-1:0]             commit_ready,
    input logic                             reclaim_ready,
    input logic [NUM_PORTS-1:0]             out_valid,
    input logic [NUM_PORTS-1:0]             out_ready,
    input logic [NUM_PORTS-1:0]             out_last,
    input logic [NUM_PORTS-1:0][DATA_W-1:0] out_data,

    // Cell events
    input logic [ NUM_PIPES-1:0][    1:0] alloc_cells,
    input logic [   NUM_SRC-1:0]          free_valid,
    input logic [   NUM_SRC-1:0][    2:0] free_cells,
    input logic [NUM_GROUPS-1:0][ROW_W:0] group_free,
    input logic [           7:0]          ecc_fatal,

    // Cell ownership: takes by the write lanes, refills of their pools, accepted frees
    input logic [ NUM_PIPES-1:0]             lane_take,
    input logic [ NUM_PIPES-1:0][CELL_W-1:0] lane_take_cell,
    input logic [NUM_GROUPS-1:0]             refill,
    input logic [NUM_GROUPS-1:0][ ROW_W-1:0] refill_row,
    input logic [   NUM_SRC-1:0]             free_take,
    input logic [   NUM_SRC-1:0][CELL_W-1:0] free_cell
);

  // Bank access by the rotation
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_read_off_write_pos :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_read_valid[g][write_pos])
    else $error("group %0d read at the write position %0d", g, write_pos);

    a_link_port_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(reader_link[g] && walk_link_valid[g]))
    else $error("group %0d link port taken by the read lane and the walker", g);

    a_write_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bank_write_valid[g]))
    else $error("group %0d write enable unknown", g);

    a_free_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(group_free[g]) <= GROUP_ROWS)
    else $error("group %0d free count %0d above its rows", g, group_free[g]);
  end

  // No bank gets two accesses in one clock: each group has one writer at the write position and
  // one reader, which never reads that position
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_bank_once
    a_bank_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(bank_write_valid[g] && bank_read_valid[g][write_pos]))
    else $error("group %0d bank %0d written and read on one clock", g, write_pos);
  end

  // Every cell is in exactly one place: the free list, a write-lane pool, or in use
  logic pooled[BUF_CELLS];
  logic in_use[BUF_CELLS];
  logic owner_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pooled <= '{default: 1'b0};
      in_use <= '{default: 1'b0};
      owner_lost <= 1'b0;
    end else begin
      if (ecc_fatal != '0) begin
        owner_lost <= 1'b1;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (refill[g]) begin
          pooled[{GROUP_W'(g), refill_row[g]}] <= 1'b1;
        end
      end
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (lane_take[w]) begin
          pooled[lane_take_cell[w]] <= 1'b0;
          in_use[lane_take_cell[w]] <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (free_take[s]) begin
          in_use[free_cell[s]] <= 1'b0;
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_refill_owner
    a_refill_free_cell :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     refill[g] |-> !pooled[{GROUP_W'(g), refill_row[g]}] &&
                                   !in_use[{GROUP_W'(g), refill_row[g]}])
    else
      $error(
          "group %0d free list hands out row %0d, which a pool holds or a frame uses",
          g,
          refill_row[g]
      );
  end

  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_take_owner
    a_take_pooled_cell :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     lane_take[w] |-> pooled[lane_take_cell[w]] && !in_use[lane_take_cell[w]])
    else $error("lane %0d takes cell %0h, which is not free in its pool", w, lane_take_cell[w]);

    for (genvar k = 0; k < w; k++) begin : g_pair
      a_take_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lane_take[w] && lane_take[k] && (lane_take_cell[w] == lane_take_cell[k])))
      else $error("lanes %0d and %0d take cell %0h on one clock", k, w, lane_take_cell[w]);
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_free_owner
    a_free_used_cell :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     free_take[s] |-> in_use[free_cell[s]])
    else $error("source %0d frees cell %0h, which no frame uses", s, free_cell[s]);

    for (genvar k = 0; k < s; k++) begin : g_pair
      a_free_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(free_take[s] && free_take[k] && (free_cell[s] == free_cell[k])))
      else $error("sources %0d and %0d free cell %0h on one clock", k, s, free_cell[s]);
    end
  end

  // Nothing accepted before initialization ends
  a_closed_in_init :
  assert property (@(posedge clk) !init_done |-> (in_ready == '0) && (commit_ready == '0) &&
                   !reclaim_ready)
  else $error("a port accepted before initialization ended");

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without reset");

  // Stored frame exactly LAT_WFRAME clocks after its last beat
  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_pipe
    logic [LAT_WFRAME-1:0] last_fire;
    longint stored;
    longint decided;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_fire <= '0;
        stored    <= 0;
        decided   <= 0;
      end else begin
        last_fire <= {last_fire[LAT_WFRAME-2:0], in_valid[w] && in_ready[w] && in_last[w]};
        stored    <= stored + longint'(frame_valid[w]);
        decided   <= decided + longint'(verdict_valid[w]);
      end
    end

    a_wframe_timing :
    assert property (@(posedge clk) disable iff (!rst_n) frame_valid[w] == last_fire[LAT_WFRAME-1])
    else $error("lane %0d stored-frame record out of step with its last beat", w);

    a_verdict_after_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
                     verdict_valid[w] |-> (decided < stored + longint'(frame_valid[w])))
    else $error("lane %0d verdict with no stored frame", w);
  end

  // Egress beats held until taken, and none missing inside a frame
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic in_frame;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame <= 1'b0;
      end else if (out_valid[p] && out_ready[p]) begin
        in_frame <= !out_last[p];
      end
    end

    a_no_gap_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> out_valid[p])
    else $error("port %0d has no beat inside a frame", p);

    a_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[p] && !out_ready[p] |=> out_valid[p] && $stable(
        out_data[p]
    ) && $stable(
        out_last[p]
    ))
    else $error("port %0d beat changed before it was taken", p);
  end

  // Every cell is free or reported held, unless a pointer was lost
  longint held;
  longint held_now;
  logic   pointer_lost;

  always_comb begin
    held_now = held;
    for (int w = 0; w < NUM_PIPES; w++) begin
      held_now += longint'(alloc_cells[w]);
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      if (free_valid[s]) begin
        held_now -= longint'(free_cells[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
      pointer_lost <= 1'b0;
    end else begin
      held <= held_now;
      if (ecc_fatal != '0) begin
        pointer_lost <= 1'b1;
      end
    end
  end

  longint free_total;

  always_comb begin
    free_total = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      free_total += longint'(group_free[g]);
    end
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done || pointer_lost || (ecc_fatal != '0))
                   free_total + held_now == longint'(BUF_CELLS))
  else $error("cells not conserved: %0d free, %0d held", free_total, held_now);

endmodule

bind gt_buffer_manager gt_buffer_manager_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .write_pos(write_pos),
    .bank_write_valid(bank_write_valid),
    .bank_read_valid(bank_read_valid),
    .reader_link(reader_link),
    .walk_link_valid(walk_link_valid),
    .in_valid({ingress[3].tvalid, ingress[2].tvalid, ingress[1].tvalid, ingress[0].tvalid}),
    .in_ready({ingress[3].tready, ingress[2].tready, ingress[1].tready, ingress[0].tready}),
    .in_last({ingress[3].tlast, ingress[2].tlast, ingress[1].tlast, ingress[0].tlast}),
    .frame_valid(store.frame_valid),
    .verdict_valid(store.verdict_valid),
    .commit_ready(commit.ready),
    .reclaim_ready(reclaim.ready),
    .out_valid({egress[3].valid, egress[2].valid, egress[1].valid, egress[0].valid}),
    .out_ready({egress[3].ready, egress[2].ready, egress[1].ready, egress[0].ready}),
    .out_last({egress[3].last, egress[2].last, egress[1].last, egress[0].last}),
    .out_data({egress[3].data, egress[2].data, egress[1].data, egress[0].data}),
    .alloc_cells(cells.alloc_cells),
    .free_valid(cells.free_valid),
    .free_cells(cells.free_cells),
    .group_free(cells.group_free),
    .ecc_fatal(ecc_fatal),
    .lane_take({
      g_write[3].u_lane.take_cell,
      g_write[2].u_lane.take_cell,
      g_write[1].u_lane.take_cell,
      g_write[0].u_lane.take_cell
    }),
    .lane_take_cell({
      {g_write[3].u_lane.slot_group, g_write[3].u_lane.take_row},
      {g_write[2].u_lane.slot_group, g_write[2].u_lane.take_row},
      {g_write[1].u_lane.slot_group, g_write[1].u_lane.take_row},
      {g_write[0].u_lane.slot_group, g_write[0].u_lane.take_row}
    }),
    .refill(list_pop_valid & list_pop_ready),
    .refill_row(list_pop_row),
    .free_take(src_valid & src_ready),
    .free_cell(src_cell)
);
