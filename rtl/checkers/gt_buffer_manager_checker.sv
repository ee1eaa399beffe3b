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

    // Accesses each lane and the walker ask for
    input logic [ NUM_PIPES-1:0]                     lane_write_valid,
    input logic [ NUM_PORTS-1:0][BEATS_PER_CELL-1:0] lane_read_valid,
    input logic [ NUM_PORTS-1:0]                     lane_link_valid,
    input logic [NUM_GROUPS-1:0]                     walker_link_valid,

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
    input logic [   NUM_SRC-1:0][CELL_W-1:0] free_cell,

    // Cell owners: the lane a refill goes to, links planned by the write lanes, placement records,
    // commits and drops
    input logic [   NUM_GROUPS-1:0][      GROUP_W-1:0] refill_lane,
    input logic [   NUM_GROUPS-1:0]                    link_write,
    input logic [   NUM_GROUPS-1:0][        ROW_W-1:0] link_row,
    input logic [   NUM_GROUPS-1:0][       CELL_W-1:0] link_cell,
    input logic [    NUM_PIPES-1:0]                    place_valid,
    input logic [    NUM_PIPES-1:0]                    place_release,
    input logic [    NUM_PIPES-1:0][       CELL_W-1:0] place_head,
    input logic [    NUM_PIPES-1:0][FRAME_CELLS_W-1:0] place_cells,
    input logic [    NUM_PORTS-1:0]                    commit_valid,
    input logic [    NUM_PORTS-1:0][       CELL_W-1:0] commit_head,
    input logic [    NUM_PORTS-1:0][FRAME_CELLS_W-1:0] commit_cells,
    input logic [    NUM_PORTS-1:0]                    commit_discard,
    input logic                                        reclaim_valid,
    input logic [       CELL_W-1:0]                    reclaim_head,
    input logic [FRAME_CELLS_W-1:0]                    reclaim_cells,

    // Read lanes and the walker holding nothing: no frame, commit or free left
    input logic [NUM_PORTS-1:0] read_idle,
    input logic [NUM_PORTS-1:0] commit_queued,
    input logic                 walker_idle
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

  // Every lane reaches only the group the rotation gives it in the current window, so no two lanes
  // meet on a bank and the walker reads a link only where the read lane leaves the port idle
  logic [        3:0] rotation_count;
  logic [GROUP_W-1:0] rotation_window;
  logic [  POS_W-1:0] rotation_pos;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotation_count <= '0;
    end else begin
      rotation_count <= rotation_count + 1'b1;
    end
  end

  assign rotation_window = rotation_count[3:2];
  assign rotation_pos = rotation_count[1:0];

  a_write_pos_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) write_pos == rotation_pos)
  else $error("write position %0d, rotation position %0d", write_pos, rotation_pos);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_rotation
    a_bank_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_write_valid[g] == lane_write_valid[GROUP_W'(g)-rotation_window])
    else $error("group %0d written by a lane that does not own it", g);

    a_bank_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_read_valid[g] == lane_read_valid[GROUP_W'(g)-rotation_window-GROUP_W'(2)])
    else $error("group %0d read by a lane that does not own it", g);

    a_link_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
                     reader_link[g] == lane_link_valid[GROUP_W'(g)-rotation_window-GROUP_W'(2)])
    else $error("group %0d link read by a lane that does not own it", g);

    a_walker_link_port :
    assert property (@(posedge clk) disable iff (!rst_n) walk_link_valid[g] == walker_link_valid[g])
    else $error("group %0d link read of the walker not on its port", g);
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

  // Every cell has one owner: its free list, the pool of one write lane, that lane while its frame
  // is undecided or being written, the queues once placed, then one read lane or the reclaim walker.
  // A frame's cells are found by the links its write lane planned, so the links are checked too.
  typedef enum logic [2:0] {
    OWN_FREE,
    OWN_POOL,
    OWN_LANE,
    OWN_QUEUE,
    OWN_READ,
    OWN_RECLAIM
  } owner_e;

  owner_e own_state[BUF_CELLS];
  logic [1:0] own_index[BUF_CELLS];
  logic [CELL_W-1:0] link_of[BUF_CELLS];

  logic [NUM_PORTS-1:0] commit_fire;
  logic reclaim_fire;
  logic [NUM_PIPES-1:0] place_owned;
  logic [NUM_PORTS-1:0] commit_owned;
  logic reclaim_owned;
  logic [NUM_SRC-1:0] free_owned;

  assign commit_fire  = commit_valid & commit_ready;
  assign reclaim_fire = reclaim_valid && reclaim_ready;

  // Follow a frame's links and tell whether every cell has the given owner, each cell once
  function automatic logic chain_owned(input logic [CELL_W-1:0] head,
                                       input logic [FRAME_CELLS_W-1:0] count, input owner_e state,
                                       input logic [1:0] index, input logic any_index);
    logic [CELL_W-1:0] cursor;
    logic [MAX_FRAME_CELLS-1:0][CELL_W-1:0] seen;
    logic ok;
    cursor = head;
    ok = (count != '0) && (32'(count) <= MAX_FRAME_CELLS);
    for (int k = 0; k < MAX_FRAME_CELLS; k++) begin
      if (ok && (k < 32'(count))) begin
        ok = (own_state[cursor] == state) && (any_index || (own_index[cursor] == index));
        for (int j = 0; j < k; j++) begin
          if (seen[j] == cursor) begin
            ok = 1'b0;
          end
        end
        seen[k] = cursor;
        cursor  = link_of[cursor];
      end
    end
    return ok;
  endfunction

  always_comb begin
    for (int w = 0; w < NUM_PIPES; w++) begin
      place_owned[w] = 1'b1;
      if (place_valid[w] && !place_release[w]) begin
        place_owned[w] = chain_owned(place_head[w], place_cells[w], OWN_LANE, 2'(w), 1'b0);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      commit_owned[p] = 1'b1;
      if (commit_fire[p]) begin
        commit_owned[p] = chain_owned(commit_head[p], commit_cells[p], OWN_QUEUE, '0, 1'b1);
      end
    end
    reclaim_owned = 1'b1;
    if (reclaim_fire) begin
      reclaim_owned = chain_owned(reclaim_head, reclaim_cells, OWN_QUEUE, '0, 1'b1);
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      free_owned[s] = 1'b1;
      if (free_take[s]) begin
        if (s < NUM_PORTS) begin
          free_owned[s] = (own_state[free_cell[s]] == OWN_READ) &&
              (own_index[free_cell[s]] == 2'(s));
        end else if (s < 2 * NUM_PORTS) begin
          free_owned[s] = (own_state[free_cell[s]] == OWN_LANE) &&
              (own_index[free_cell[s]] == 2'(s - NUM_PORTS));
        end else begin
          free_owned[s] = (own_state[free_cell[s]] == OWN_RECLAIM);
        end
      end
    end
  end

  // Move cells to their new owners
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_state <= '{default: OWN_FREE};
      own_index <= '{default: '0};
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (refill[g]) begin
          own_state[{GROUP_W'(g), refill_row[g]}] <= OWN_POOL;
          own_index[{GROUP_W'(g), refill_row[g]}] <= refill_lane[g];
        end
      end
      for (int w = 0; w < NUM_PIPES; w++) begin
        if (lane_take[w]) begin
          own_state[lane_take_cell[w]] <= OWN_LANE;
        end
        if (place_valid[w] && !place_release[w]) begin
          logic [CELL_W-1:0] cursor;
          cursor = place_head[w];
          for (int k = 0; k < MAX_FRAME_CELLS; k++) begin
            if (k < 32'(place_cells[w])) begin
              own_state[cursor] <= OWN_QUEUE;
              cursor = link_of[cursor];
            end
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_fire[p]) begin
          logic [CELL_W-1:0] cursor;
          cursor = commit_head[p];
          for (int k = 0; k < MAX_FRAME_CELLS; k++) begin
            if (k < 32'(commit_cells[p])) begin
              own_state[cursor] <= commit_discard[p] ? OWN_RECLAIM : OWN_READ;
              own_index[cursor] <= 2'(p);
              cursor = link_of[cursor];
            end
          end
        end
      end
      if (reclaim_fire) begin
        logic [CELL_W-1:0] cursor;
        cursor = reclaim_head;
        for (int k = 0; k < MAX_FRAME_CELLS; k++) begin
          if (k < 32'(reclaim_cells)) begin
            own_state[cursor] <= OWN_RECLAIM;
            cursor = link_of[cursor];
          end
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (free_take[s]) begin
          own_state[free_cell[s]] <= OWN_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (link_write[g]) begin
        link_of[{GROUP_W'(g), link_row[g]}] <= link_cell[g];
      end
    end
  end

  // Count the cells each read lane and the walker own
  int read_held[NUM_PORTS];
  int reclaim_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held <= '{default: 0};
      reclaim_held <= 0;
    end else begin
      automatic int read_next[NUM_PORTS] = read_held;
      automatic int reclaim_next = reclaim_held;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_fire[p]) begin
          if (commit_discard[p]) begin
            reclaim_next += int'(commit_cells[p]);
          end else begin
            read_next[p] += int'(commit_cells[p]);
          end
        end
      end
      if (reclaim_fire) begin
        reclaim_next += int'(reclaim_cells);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (free_take[s] && (own_state[free_cell[s]] == OWN_READ)) begin
          read_next[own_index[free_cell[s]]] -= 1;
        end
        if (free_take[s] && (own_state[free_cell[s]] == OWN_RECLAIM)) begin
          reclaim_next -= 1;
        end
      end
      read_held <= read_next;
      reclaim_held <= reclaim_next;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_read_holds
    a_read_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     read_idle[p] |-> (read_held[p] == 0))
    else $error("read lane %0d is idle but still owns %0d cells", p, read_held[p]);
  end

  a_walker_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                   walker_idle && (commit_queued == '0) |-> (reclaim_held == 0))
  else $error("reclaim walker is idle but still owns %0d cells", reclaim_held);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_refill_own
    a_refill_owner :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     refill[g] |-> own_state[{GROUP_W'(g), refill_row[g]}] == OWN_FREE)
    else $error("group %0d free list hands out row %0d, which it does not own", g, refill_row[g]);
  end

  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_lane_own
    a_take_owner :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     lane_take[w] |-> (own_state[lane_take_cell[w]] == OWN_POOL) &&
                                      (own_index[lane_take_cell[w]] == 2'(w)))
    else $error("lane %0d takes cell %0h from another owner", w, lane_take_cell[w]);

    a_place_owner :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     place_owned[w])
    else $error("lane %0d places a frame whose linked cells it does not own", w);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_commit_own
    a_commit_owner :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     commit_owned[p])
    else $error("port %0d commit names cells that no queued frame owns", p);
  end

  a_reclaim_owner :
  assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                   reclaim_owned)
  else $error("reclaim names cells that no queued frame owns");

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_free_own
    a_free_owner :
    assert property (@(posedge clk) disable iff (!rst_n || owner_lost || (ecc_fatal != '0))
                     free_owned[s])
    else $error("source %0d frees cell %0h, which it does not own", s, free_cell[s]);
  end

  // Nothing accepted before initialization ends
  // The unit's reset register holds no known value until the first clock of reset has passed,
  // so this check starts on the clock after that.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_closed_in_init :
  assert property (@(posedge clk) reset_seen && !init_done |-> (in_ready == '0) &&
                   (commit_ready == '0) && !reclaim_ready)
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
    .rst_n(unit_rst_n),
    .init_done(init_done),
    .write_pos(write_pos),
    .bank_write_valid(bank_write_valid),
    .bank_read_valid(bank_read_valid),
    .reader_link(reader_link),
    .walk_link_valid(walk_link_valid),
    .lane_write_valid({
      g_write[3].u_lane.write_valid,
      g_write[2].u_lane.write_valid,
      g_write[1].u_lane.write_valid,
      g_write[0].u_lane.write_valid
    }),
    .lane_read_valid({
      g_read[3].u_lane.read_valid,
      g_read[2].u_lane.read_valid,
      g_read[1].u_lane.read_valid,
      g_read[0].u_lane.read_valid
    }),
    .lane_link_valid({
      g_read[3].u_lane.link_read_valid,
      g_read[2].u_lane.link_read_valid,
      g_read[1].u_lane.link_read_valid,
      g_read[0].u_lane.link_read_valid
    }),
    .walker_link_valid(u_walker.link_read_valid),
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
    .free_cell(src_cell),
    .refill_lane(group_writer),
    .link_write(bank_link_write),
    .link_row(bank_write_row),
    .link_cell({
      lane_link_cell[group_writer[3]],
      lane_link_cell[group_writer[2]],
      lane_link_cell[group_writer[1]],
      lane_link_cell[group_writer[0]]
    }),
    .place_valid(store.place_valid),
    .place_release(store.place_release),
    .place_head({
      store.place[3].head_cell,
      store.place[2].head_cell,
      store.place[1].head_cell,
      store.place[0].head_cell
    }),
    .place_cells({
      store.place[3].cells, store.place[2].cells, store.place[1].cells, store.place[0].cells
    }),
    .commit_valid(commit.valid),
    .commit_head({
      commit.commit[3].desc.head_cell,
      commit.commit[2].desc.head_cell,
      commit.commit[1].desc.head_cell,
      commit.commit[0].desc.head_cell
    }),
    .commit_cells({
      commit.commit[3].desc.cells,
      commit.commit[2].desc.cells,
      commit.commit[1].desc.cells,
      commit.commit[0].desc.cells
    }),
    .commit_discard({
      commit.commit[3].discard,
      commit.commit[2].discard,
      commit.commit[1].discard,
      commit.commit[0].discard
    }),
    .reclaim_valid(reclaim.valid),
    .reclaim_head(reclaim.desc.head_cell),
    .reclaim_cells(reclaim.desc.cells),
    .read_idle({
      (g_read[3].u_lane.ctx_count == '0) && !g_read[3].u_lane.commit_pop_valid &&
          !g_read[3].u_lane.free_stage_valid && !src_valid[3],
      (g_read[2].u_lane.ctx_count == '0) && !g_read[2].u_lane.commit_pop_valid &&
          !g_read[2].u_lane.free_stage_valid && !src_valid[2],
      (g_read[1].u_lane.ctx_count == '0) && !g_read[1].u_lane.commit_pop_valid &&
          !g_read[1].u_lane.free_stage_valid && !src_valid[1],
      (g_read[0].u_lane.ctx_count == '0) && !g_read[0].u_lane.commit_pop_valid &&
          !g_read[0].u_lane.free_stage_valid && !src_valid[0]
    }),
    .commit_queued({
      g_read[3].u_lane.commit_pop_valid || g_read[3].u_lane.discard_valid,
      g_read[2].u_lane.commit_pop_valid || g_read[2].u_lane.discard_valid,
      g_read[1].u_lane.commit_pop_valid || g_read[1].u_lane.discard_valid,
      g_read[0].u_lane.commit_pop_valid || g_read[0].u_lane.discard_valid
    }),
    .walker_idle(!u_walker.walk[0].valid && !u_walker.walk[1].valid && !u_walker.walk[2].valid &&
                 !u_walker.walk[3].valid && !src_valid[SRC_RECLAIM])
);
