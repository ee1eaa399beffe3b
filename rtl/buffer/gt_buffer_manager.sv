// Buffer manager

module gt_buffer_manager
  import gt_pkg::*;
#(
    parameter  int POOL_DEPTH  = 8,
    parameter  int INIT_CLOCKS = 32,
    localparam int NUM_SRC     = 2 * NUM_PIPES + 1,
    localparam int POOL_CNT_W  = $clog2(POOL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    gt_axis_if.dst          ingress[NUM_PIPES],
    gt_store_if.buffer      store,
    gt_cell_event_if.buffer cells,
    gt_commit_if.buffer     commit,
    gt_egress_if.buffer     egress [NUM_PORTS],
    gt_reclaim_if.buffer    reclaim,
    gt_cfg_if.unit          cfg,

    output logic                 init_done,
    output logic [         11:0] ecc_corrected,
    output logic [NUM_PORTS-1:0] ecc_uncorrectable,
    output logic [          7:0] ecc_fatal
);

  localparam int SRC_RECLAIM = 2 * NUM_PIPES;
  localparam int ARM_DATA = 0;
  localparam int ARM_LINK = 1;
  localparam int ARM_FREE = 2;
  localparam int INIT_W = $clog2(INIT_CLOCKS + 1);

  // Frames a read lane fetches ahead, sized from the worst spread of one queue's short frames
  localparam int READ_CONTEXTS = 32;

  typedef logic [GROUP_W-1:0] group_t;

  // Unit reset
  logic unit_rst_n;
  logic [NUM_PIPES-1:0] write_rst_n;
  logic [NUM_PORTS-1:0] read_rst_n;
  logic [NUM_GROUPS-1:0] list_rst_n;

  // Rotation
  logic [3:0] phase;
  logic [GROUP_W-1:0] window;
  logic [POS_W-1:0] write_pos;
  logic [INIT_W-1:0] init_count;
  logic cells_low;

  // Write lanes
  logic [NUM_PIPES-1:0] lane_refill_ready;
  logic [NUM_PIPES-1:0] lane_refill_valid;
  logic [NUM_PIPES-1:0][ROW_W-1:0] lane_refill_row;
  logic [NUM_PIPES-1:0] lane_write_valid;
  logic [NUM_PIPES-1:0][ROW_W-1:0] lane_write_row;
  logic [NUM_PIPES-1:0][BEAT_STORE_W-1:0] lane_write_code;
  logic [NUM_PIPES-1:0] lane_link_valid;
  logic [NUM_PIPES-1:0][CELL_W-1:0] lane_link_cell;
  logic [NUM_PIPES-1:0] lane_alloc;
  logic [NUM_PIPES-1:0][NUM_GROUPS-1:0][POOL_CNT_W-1:0] lane_pool_count_next;

  // Read lanes
  logic [NUM_PORTS-1:0][BEATS_PER_CELL-1:0] rd_valid;
  logic [NUM_PORTS-1:0][BEATS_PER_CELL-1:0][ROW_W-1:0] rd_row;
  logic [NUM_PORTS-1:0][BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] rd_code;
  logic [NUM_PORTS-1:0] rd_link_valid;
  logic [NUM_PORTS-1:0][ROW_W-1:0] rd_link_row;
  logic [NUM_PORTS-1:0][CELL_W-1:0] rd_link_cell;
  logic [NUM_PORTS-1:0] rd_link_fatal;
  logic [NUM_PORTS-1:0] rd_ecc_corrected;
  logic [NUM_PORTS-1:0] rd_ecc_uncorrectable;
  group_t [NUM_PORTS-1:0] rd_group_q;
  logic [NUM_PORTS-1:0][BEATS_PER_CELL-1:0][NUM_GROUPS-1:0] rd_pick_q;

  // Groups
  logic [NUM_GROUPS-1:0] bank_write_valid;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] bank_write_row;
  logic [NUM_GROUPS-1:0][BEAT_STORE_W-1:0] bank_write_code;
  logic [NUM_GROUPS-1:0][BEATS_PER_CELL-1:0] bank_read_valid;
  logic [NUM_GROUPS-1:0][BEATS_PER_CELL-1:0][ROW_W-1:0] bank_read_row;
  logic [NUM_GROUPS-1:0][BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] bank_read_code;
  logic [NUM_GROUPS-1:0] bank_link_write;
  logic [NUM_GROUPS-1:0][1:0] bank_link_flip;
  logic [NUM_GROUPS-1:0] bank_link_read;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] bank_link_row;
  logic [NUM_GROUPS-1:0][CELL_W-1:0] bank_link_cell;
  logic [NUM_GROUPS-1:0] bank_link_single;
  logic [NUM_GROUPS-1:0] bank_link_double;
  logic [NUM_GROUPS-1:0] bank_link_read_q;
  logic [NUM_GROUPS-1:0] reader_link;
  group_t [NUM_GROUPS-1:0] group_writer;
  group_t [NUM_GROUPS-1:0] group_reader;

  // Reclaim walker
  logic [NUM_PORTS-1:0] discard_valid;
  desc_t [NUM_PORTS-1:0] discard_desc;
  acct_t [NUM_PORTS-1:0] discard_acct;
  logic [NUM_PORTS-1:0] discard_ready;
  logic [NUM_GROUPS-1:0] walk_link_valid;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] walk_link_row;

  // Free lists
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0][CELL_W-1:0] src_cell;
  acct_t [NUM_SRC-1:0] src_acct;
  logic [NUM_SRC-1:0] src_ready;
  logic [NUM_GROUPS-1:0][NUM_SRC-1:0] list_push_valid;
  logic [NUM_GROUPS-1:0][NUM_SRC-1:0][ROW_W-1:0] list_push_row;
  logic [NUM_GROUPS-1:0][NUM_SRC-1:0] list_push_ready;
  logic [NUM_GROUPS-1:0] list_pop_valid;
  logic [NUM_GROUPS-1:0][ROW_W-1:0] list_pop_row;
  logic [NUM_GROUPS-1:0] list_pop_ready;
  logic [NUM_GROUPS-1:0] list_ram_write;
  logic [NUM_GROUPS-1:0][1:0] list_flip;
  logic [NUM_GROUPS-1:0][ROW_W:0] list_free_count;
  logic [NUM_GROUPS-1:0][ROW_W:0] list_free_count_next;
  logic [NUM_GROUPS-1:0][ROW_W:0] group_free_next;
  logic [NUM_GROUPS-1:0] list_corrected;
  logic [NUM_GROUPS-1:0] list_fatal;

  // Error injection
  logic [2:0] inject_armed;
  logic [2:0] inject_double;
  logic [NUM_GROUPS-1:0][1:0] data_flip;

  // Register the reset at the unit boundary
  // Every block of the unit is reset and gated by these copies, so no logic cone or output starts
  // at the rst_n port. The unit enters and leaves reset one clock after rst_n. Each lane and free
  // list has its own copy to keep the fan-out of each one within its block.
  always_ff @(posedge clk) begin
    unit_rst_n  <= rst_n;
    write_rst_n <= {NUM_PIPES{rst_n}};
    read_rst_n  <= {NUM_PORTS{rst_n}};
    list_rst_n  <= {NUM_GROUPS{rst_n}};
  end

  // Count clocks in windows of four
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign window = phase[3:2];
  assign write_pos = phase[1:0];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_owner
    assign group_writer[g] = GROUP_W'(g) - window;
    assign group_reader[g] = GROUP_W'(g) - window - 2'd2;
  end

  // Prime the pools before opening the ports
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      init_count <= '0;
      init_done  <= 1'b0;
    end else begin
      if (!init_done) begin
        init_count <= init_count + 1'b1;
      end
      if (init_count == INIT_W'(INIT_CLOCKS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Stop the write lanes while any free list is down to the floor
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cells_low <= 1'b1;
    end else begin
      cells_low <= 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (list_free_count[g] < (ROW_W + 1)'(FREE_FLOOR)) begin
          cells_low <= 1'b1;
        end
      end
    end
  end

  // Write lanes
  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_write
    wframe_t place;
    acct_t   release_acct;

    gt_write_lane #(
        .LANE(w),
        .POOL_DEPTH(POOL_DEPTH)
    ) u_lane (
        .clk(clk),
        .rst_n(write_rst_n[w]),
        .phase(phase),
        .init_done(init_done),
        .cells_low(cells_low),
        .ingress(ingress[w]),
        .frame_valid(store.frame_valid[w]),
        .verdict_valid(store.verdict_valid[w]),
        .release_frame(store.release_frame[w]),
        .verdict_queue(store.verdict_queue[w]),
        .place_valid(store.place_valid[w]),
        .place_release(store.place_release[w]),
        .place(place),
        .refill_ready(lane_refill_ready[w]),
        .refill_valid(lane_refill_valid[w]),
        .refill_row(lane_refill_row[w]),
        .write_valid(lane_write_valid[w]),
        .write_row(lane_write_row[w]),
        .write_code(lane_write_code[w]),
        .link_valid(lane_link_valid[w]),
        .link_cell(lane_link_cell[w]),
        .release_valid(src_valid[NUM_PORTS+w]),
        .release_cell(src_cell[NUM_PORTS+w]),
        .release_acct(release_acct),
        .release_ready(src_ready[NUM_PORTS+w]),
        .alloc_cell(lane_alloc[w]),
        .pool_count_next(lane_pool_count_next[w])
    );

    assign store.place[w] = place;
    assign src_acct[NUM_PORTS+w] = release_acct;

    // Refill from the free list of the group this lane owns
    assign lane_refill_valid[w] = list_pop_valid[GROUP_W'(w)+window] && lane_refill_ready[w];
    assign lane_refill_row[w] = list_pop_row[GROUP_W'(w)+window];
  end

  // Read lanes
  for (genvar r = 0; r < NUM_PORTS; r++) begin : g_read
    acct_t free_acct;
    desc_t lane_discard_desc;
    acct_t lane_discard_acct;

    gt_read_lane #(
        .LANE(r),
        .NUM_CTX(READ_CONTEXTS)
    ) u_lane (
        .clk(clk),
        .rst_n(read_rst_n[r]),
        .phase(phase),
        .init_done(init_done),
        .commit_valid(commit.valid[r]),
        .commit_in(commit.commit[r]),
        .commit_ready(commit.ready[r]),
        .read_valid(rd_valid[r]),
        .read_row(rd_row[r]),
        .read_code(rd_code[r]),
        .link_read_valid(rd_link_valid[r]),
        .link_read_row(rd_link_row[r]),
        .link_read_cell(rd_link_cell[r]),
        .link_read_fatal(rd_link_fatal[r]),
        .discard_valid(discard_valid[r]),
        .discard_desc(lane_discard_desc),
        .discard_acct(lane_discard_acct),
        .discard_ready(discard_ready[r]),
        .free_valid(src_valid[r]),
        .free_cell(src_cell[r]),
        .free_acct(free_acct),
        .free_ready(src_ready[r]),
        .egress(egress[r]),
        .ecc_corrected(rd_ecc_corrected[r]),
        .ecc_uncorrectable(rd_ecc_uncorrectable[r])
    );

    assign src_acct[r] = free_acct;
    assign discard_desc[r] = lane_discard_desc;
    assign discard_acct[r] = lane_discard_acct;

    // Return data from the group the lane read last clock
    // The group select is kept one-hot per position to spread its fan-out over the wide data mux.
    always_ff @(posedge clk) begin
      rd_group_q[r] <= GROUP_W'(r) + window + 2'd2;
      for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
        rd_pick_q[r][pos] <= NUM_GROUPS'(1) << (GROUP_W'(r) + window + 2'd2);
      end
    end

    always_comb begin
      rd_code[r] = '0;
      for (int pos = 0; pos < BEATS_PER_CELL; pos++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (rd_pick_q[r][pos][g]) begin
            rd_code[r][pos] = rd_code[r][pos] | bank_read_code[g][pos];
          end
        end
      end
    end
    assign rd_link_cell[r]  = bank_link_cell[rd_group_q[r]];
    assign rd_link_fatal[r] = bank_link_double[rd_group_q[r]];
  end

  // Route each group's accesses by the rotation
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign bank_write_valid[g] = lane_write_valid[group_writer[g]];
    assign bank_write_row[g] = lane_write_row[group_writer[g]];
    assign bank_write_code[g] = lane_write_code[group_writer[g]] ^ BEAT_STORE_W'(data_flip[g]);
    assign bank_read_valid[g] = rd_valid[group_reader[g]];
    assign bank_read_row[g] = rd_row[group_reader[g]];
    assign bank_link_write[g] = lane_link_valid[group_writer[g]];

    // The read lane owns the link port, the walker takes it when idle
    assign reader_link[g] = rd_link_valid[group_reader[g]];
    assign bank_link_read[g] = reader_link[g] || walk_link_valid[g];
    assign bank_link_row[g] = reader_link[g] ? rd_link_row[group_reader[g]] : walk_link_row[g];

    gt_cell_bank u_bank (
        .clk(clk),
        .write_pos(write_pos),
        .write_valid(bank_write_valid[g]),
        .write_row(bank_write_row[g]),
        .write_code(bank_write_code[g]),
        .read_valid(bank_read_valid[g]),
        .read_row(bank_read_row[g]),
        .read_code(bank_read_code[g]),
        .link_write_valid(bank_link_write[g]),
        .link_write_row(bank_write_row[g]),
        .link_write_cell(lane_link_cell[group_writer[g]]),
        .link_inject_flip(bank_link_flip[g]),
        .link_read_valid(bank_link_read[g]),
        .link_read_row(bank_link_row[g]),
        .link_read_cell(bank_link_cell[g]),
        .link_read_single(bank_link_single[g]),
        .link_read_double(bank_link_double[g])
    );

    // Hand cells to the write lane that owns the group
    assign list_pop_ready[g] = lane_refill_ready[group_writer[g]];

    for (genvar s = 0; s < NUM_SRC; s++) begin : g_push
      assign list_push_valid[g][s] = src_valid[s] &&
          (src_cell[s][CELL_W-1-:GROUP_W] == GROUP_W'(g));
      assign list_push_row[g][s] = src_cell[s][ROW_W-1:0];
    end

    gt_free_list #(
        .NUM_SRC(NUM_SRC)
    ) u_list (
        .clk(clk),
        .rst_n(list_rst_n[g]),
        .push_valid(list_push_valid[g]),
        .push_row(list_push_row[g]),
        .push_ready(list_push_ready[g]),
        .pop_valid(list_pop_valid[g]),
        .pop_row(list_pop_row[g]),
        .pop_ready(list_pop_ready[g]),
        .ram_write(list_ram_write[g]),
        .inject_flip(list_flip[g]),
        .free_count(list_free_count[g]),
        .free_count_next(list_free_count_next[g]),
        .ecc_corrected(list_corrected[g]),
        .ecc_fatal(list_fatal[g])
    );
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      bank_link_read_q <= '0;
    end else begin
      bank_link_read_q <= bank_link_read;
    end
  end

  // Reclaim walker
  gt_reclaim_walker u_walker (
      .clk(clk),
      .rst_n(unit_rst_n),
      .init_done(init_done),
      .reclaim(reclaim),
      .discard_valid(discard_valid),
      .discard_desc(discard_desc),
      .discard_acct(discard_acct),
      .discard_ready(discard_ready),
      .link_idle(~reader_link),
      .link_read_valid(walk_link_valid),
      .link_read_row(walk_link_row),
      .link_read_cell(bank_link_cell),
      .link_read_fatal(bank_link_double),
      .free_valid(src_valid[SRC_RECLAIM]),
      .free_cell(src_cell[SRC_RECLAIM]),
      .free_acct(src_acct[SRC_RECLAIM]),
      .free_ready(src_ready[SRC_RECLAIM])
  );

  // A source is served by the list of its cell's group
  always_comb begin
    src_ready = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      src_ready = src_ready | list_push_ready[g];
    end
  end

  // Arm and place error injection, lowest group first
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      inject_armed  <= '0;
      inject_double <= '0;
    end else begin
      if ((|bank_write_valid) && inject_armed[ARM_DATA]) begin
        inject_armed[ARM_DATA] <= 1'b0;
      end
      if ((|bank_link_write) && inject_armed[ARM_LINK]) begin
        inject_armed[ARM_LINK] <= 1'b0;
      end
      if ((|list_ram_write) && inject_armed[ARM_FREE]) begin
        inject_armed[ARM_FREE] <= 1'b0;
      end
      // Memory codes 0 to 2 are data, links and free lists, in the order of the armed bits
      if (cfg.inject_valid && cfg.inject_mem inside {MEM_DATA, MEM_LINK, MEM_FREE}) begin
        inject_armed[cfg.inject_mem[1:0]]  <= 1'b1;
        inject_double[cfg.inject_mem[1:0]] <= cfg.inject_double;
      end
    end
  end

  function automatic logic [NUM_GROUPS-1:0][1:0] place_flip(
      input logic [NUM_GROUPS-1:0] writes, input logic armed, input logic two_bits);
    logic [NUM_GROUPS-1:0][1:0] flip;
    logic placed;
    flip   = '0;
    placed = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (armed && writes[g] && !placed) begin
        flip[g] = two_bits ? 2'b11 : 2'b01;
        placed  = 1'b1;
      end
    end
    return flip;
  endfunction

  assign data_flip = place_flip(bank_write_valid, inject_armed[ARM_DATA], inject_double[ARM_DATA]);
  assign bank_link_flip = place_flip(
      bank_link_write, inject_armed[ARM_LINK], inject_double[ARM_LINK]
  );
  assign list_flip = place_flip(list_ram_write, inject_armed[ARM_FREE], inject_double[ARM_FREE]);

  // Report allocations and frees one clock after the cells move
  for (genvar w = 0; w < NUM_PIPES; w++) begin : g_alloc
    assign cells.alloc_cells[w] = {1'b0, lane_alloc[w]};
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cells.free_valid <= '0;
    end else begin
      cells.free_valid <= src_valid & src_ready;
    end
  end

  always_ff @(posedge clk) begin
    cells.free_acct <= src_acct;
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_free_cells
    assign cells.free_cells[s] = 3'd1;
  end

  // Count the free cells of each group, pools included
  // The sum is taken from the counts of the next clock and registered, because the counters lie
  // across the whole unit and their sum missed the port's timing. It equals the sum of the
  // counters on every clock.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_free_next[g] = list_free_count_next[g];
      for (int w = 0; w < NUM_PIPES; w++) begin
        group_free_next[g] = group_free_next[g] + (ROW_W + 1)'(lane_pool_count_next[w][g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    cells.group_free <= group_free_next;
  end

  // Register the error events
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ecc_corrected     <= '0;
      ecc_uncorrectable <= '0;
      ecc_fatal         <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ecc_corrected[4+g] <= bank_link_read_q[g] && bank_link_single[g];
        ecc_corrected[8+g] <= list_corrected[g];
        ecc_fatal[g]       <= bank_link_read_q[g] && bank_link_double[g];
        ecc_fatal[4+g]     <= list_fatal[g];
      end
      ecc_corrected[3:0] <= rd_ecc_corrected;
      ecc_uncorrectable  <= rd_ecc_uncorrectable;
    end
  end

endmodule
