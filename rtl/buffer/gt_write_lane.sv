// Write lane of one ingress pipe

module gt_write_lane
  import gt_pkg::*;
#(
    parameter  int LANE        = 0,
    parameter  int POOL_DEPTH  = 8,
    parameter  int LIST_DEPTH  = 64,
    parameter  int FRAME_DEPTH = 32,
    localparam int POOL_CNT_W  = $clog2(POOL_DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] phase,
    input logic       init_done,
    input logic       cells_low,

    gt_axis_if.dst ingress,

    // Frame ends, verdicts and placement records
    output logic    frame_valid,
    input  logic    verdict_valid,
    input  logic    release_frame,
    input  qid_t    verdict_queue,
    output logic    place_valid,
    output logic    place_release,
    output wframe_t place,

    // Pool refill from the free list of the owned group
    output logic             refill_ready,
    input  logic             refill_valid,
    input  logic [ROW_W-1:0] refill_row,

    // Bank and link writes into the owned group
    output logic                    write_valid,
    output logic [       ROW_W-1:0] write_row,
    output logic [BEAT_STORE_W-1:0] write_code,
    output logic                    link_valid,
    output logic [      CELL_W-1:0] link_cell,

    // Cells of refused frames
    output logic               release_valid,
    output logic  [CELL_W-1:0] release_cell,
    output acct_t              release_acct,
    input  logic               release_ready,

    output logic                                  alloc_cell,
    output logic [NUM_GROUPS-1:0][POOL_CNT_W-1:0] pool_count_next
);

  localparam int RING_W = $clog2(STAGE_BEATS);
  localparam int SLOT_W = $clog2(STAGE_FRAMES);
  localparam int POOL_PTR_W = $clog2(POOL_DEPTH);
  localparam int COUNT_W = 8;
  localparam int WAIT_W = 3;
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [GROUP_W-1:0] LANE_GROUP = GROUP_W'(LANE);
  localparam logic [FRAME_CELLS_W-1:0] CELL_LIMIT = FRAME_CELLS_W'(MAX_FRAME_CELLS);

  // Only the port and class of tuser are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  in_user_t                                               user;
  /* verilator lint_on UNUSEDSIGNAL */

  // Staged frames, in arrival order
  logic     [STAGE_FRAMES-1:0]                            slot_valid;
  logic     [STAGE_FRAMES-1:0][    RING_W-1:0]            slot_first;
  logic     [STAGE_FRAMES-1:0][   COUNT_W-1:0]            slot_beats;
  logic     [STAGE_FRAMES-1:0]                            slot_last;
  logic     [STAGE_FRAMES-1:0]                            slot_long;
  logic     [STAGE_FRAMES-1:0]                            slot_decided;
  logic     [STAGE_FRAMES-1:0]                            slot_admit;
  logic     [STAGE_FRAMES-1:0]                            slot_done;
  logic     [STAGE_FRAMES-1:0]                            slot_forced;
  logic     [STAGE_FRAMES-1:0][    WAIT_W-1:0]            slot_wait;
  logic     [STAGE_FRAMES-1:0][     AGE_W-1:0]            slot_age;
  wframe_t  [STAGE_FRAMES-1:0]                            slot_record;
  logic     [STAGE_FRAMES-1:0][    PORT_W-1:0]            slot_port;
  logic     [STAGE_FRAMES-1:0][BE_CLASS_W-1:0]            slot_cls;
  logic     [        SLOT_W:0]                            alloc_ptr;
  logic     [        SLOT_W:0]                            retire_ptr;
  logic     [        SLOT_W:0]                            verdict_ptr;
  logic     [        SLOT_W:0]                            plan_head;
  logic     [        SLOT_W:0]                            oldest_open;
  logic     [      SLOT_W-1:0]                            arrive_slot;
  logic                                                   arriving;
  logic     [        RING_W:0]                            ring_wr;

  // This clock's arrival
  logic                                                   fire;
  logic                                                   first_beat;

  // This clock's slot
  logic     [             3:0]                            slot_phase;
  logic     [       POS_W-1:0]                            slot_pos;
  logic     [     GROUP_W-1:0]                            slot_group;
  logic     [     GROUP_W-1:0]                            owned_group;
  logic     [STAGE_FRAMES-1:0]                            refused;
  logic                                                   pick_found;
  logic     [      SLOT_W-1:0]                            pick;
  logic     [      SLOT_W-1:0]                            head_slot;
  logic     [        RING_W:0]                            oldest_beat;
  logic     [        RING_W:0]                            span;

  // Short run in progress
  logic                                                   run_active;
  logic     [             1:0]                            run_left;
  logic     [      RING_W-1:0]                            run_beat;
  logic     [       ROW_W-1:0]                            run_row;

  // Long frame in progress
  logic                                                   long_active;
  logic     [      SLOT_W-1:0]                            long_slot;
  logic     [     COUNT_W-1:0]                            long_taken;
  logic     [      RING_W-1:0]                            long_beat;
  logic     [             3:0]                            long_phase;
  logic                                                   long_overflow;
  logic     [       ROW_W-1:0]                            cur_row;
  logic                                                   head_open;
  wframe_t                                                long_record;
  wframe_t                                                long_final;
  logic                                                   long_staged;
  logic                                                   long_last;

  // This clock's plan
  logic                                                   start_short;
  logic                                                   start_long;
  logic                                                   plan_beat;
  logic                                                   plan_drop;
  logic     [      RING_W-1:0]                            plan_ring;
  logic                                                   new_cell;
  logic                                                   take_cell;
  logic                                                   want_link;
  logic     [       ROW_W-1:0]                            take_row;
  logic     [       ROW_W-1:0]                            beat_row;
  logic                                                   frame_end;

  // Pools, one per group
  logic     [  NUM_GROUPS-1:0][POOL_DEPTH-1:0][ROW_W-1:0] pool_row;
  logic     [  NUM_GROUPS-1:0][POOL_PTR_W-1:0]            pool_head;
  logic     [  NUM_GROUPS-1:0][POOL_PTR_W-1:0]            pool_tail;
  logic     [  NUM_GROUPS-1:0][     ROW_W-1:0]            pool_first;
  logic     [  NUM_GROUPS-1:0]                            pool_pop;
  logic     [  NUM_GROUPS-1:0]                            pool_push;
  logic     [  NUM_GROUPS-1:0]                            pool_has;
  logic     [  NUM_GROUPS-1:0][POOL_CNT_W-1:0]            pool_count;

  // Write pipeline: plan, staging read, bank write
  logic                                                   stage_wr_valid;
  logic     [      RING_W-1:0]                            stage_wr_index;
  logic     [      DATA_W-1:0]                            stage_wr_data;
  logic     [BEAT_STORE_W-1:0]                            stage_wr_code;
  logic                                                   plan_valid;
  logic     [       ROW_W-1:0]                            plan_row;
  logic                                                   plan_link;
  logic     [      CELL_W-1:0]                            plan_link_cell;
  logic     [      RING_W-1:0]                            plan_index;
  logic     [BEAT_STORE_W-1:0]                            stage_rd_code;
  logic                                                   ready_q;
  logic                                                   ready_next;

  // Frame-end pulse
  logic     [  LAT_WFRAME-1:0]                            end_q;

  // Long-frame cell list and verdicts
  logic                                                   list_push;
  logic                                                   frame_push;
  logic                                                   long_verdict;
  logic                                                   long_refused;
  logic                                                   list_room;

  // Retirement
  logic     [      SLOT_W-1:0]                            retire_slot;
  logic                                                   retire;

  assign user = in_user_t'(ingress.tuser);
  assign owned_group = LANE_GROUP + phase[3:2];
  assign ingress.tready = rst_n && ready_q;
  assign fire = ingress.tvalid && ready_q;
  assign first_beat = !arriving;

  // Name the slot planned this clock
  assign slot_phase = phase + 4'd2;
  assign slot_pos = slot_phase[1:0];
  assign slot_group = LANE_GROUP + slot_phase[3:2];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pool_first
    assign pool_first[g] = pool_row[g][pool_head[g]];
    assign pool_has[g]   = (pool_count[g] != '0);
  end

  // Find the oldest frame not yet written or refused, starting from last clock's
  always_comb begin
    logic [STAGE_FRAMES-1:0] open;
    logic [STAGE_FRAMES-1:0] open_rotated;
    logic [SLOT_W:0] step;
    for (int e = 0; e < STAGE_FRAMES; e++) begin
      open[e] = !slot_done[e];
    end
    open_rotated = (open >> plan_head[SLOT_W-1:0]) |
        (open << (STAGE_FRAMES - 32'(plan_head[SLOT_W-1:0])));
    step = (SLOT_W + 1)'(STAGE_FRAMES);
    for (int e = STAGE_FRAMES - 1; e >= 0; e--) begin
      if (open_rotated[e]) begin
        step = (SLOT_W + 1)'(e);
      end
    end
    if (alloc_ptr - plan_head < step) begin
      step = alloc_ptr - plan_head;
    end
    oldest_open = plan_head + step;
  end

  // Find the oldest unwritten beat, so the span covers every beat still needed
  assign head_slot = oldest_open[SLOT_W-1:0];
  always_comb begin
    if (oldest_open == alloc_ptr) begin
      oldest_beat = ring_wr;
    end else if (long_active && (long_slot == head_slot)) begin
      oldest_beat = {ring_wr[RING_W] ^ (long_beat > ring_wr[RING_W-1:0]), long_beat};
    end else begin
      oldest_beat = {
        ring_wr[RING_W] ^ (slot_first[head_slot] > ring_wr[RING_W-1:0]), slot_first[head_slot]
      };
    end
    span = ring_wr - oldest_beat;
  end

  // Pick a short frame by its queue's history
  gt_write_pick #(
      .COUNT_W(COUNT_W)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .slot_phase(slot_phase),
      .slot_pos(slot_pos),
      .slot_valid(slot_valid),
      .slot_decided(slot_decided),
      .slot_admit(slot_admit),
      .slot_last(slot_last),
      .slot_long(slot_long),
      .slot_done(slot_done),
      .slot_forced(slot_forced),
      .slot_beats(slot_beats),
      .head_slot(head_slot),
      .verdict_valid(verdict_valid),
      .verdict_slot(verdict_ptr[SLOT_W-1:0]),
      .verdict_queue(verdict_queue),
      .refused(refused),
      .pick_found(pick_found),
      .pick(pick),
      .start_short(start_short)
  );

  // Plan this clock's slot: continue a run, else start the oldest frame that may go
  always_comb begin
    logic head_long;
    head_long = (oldest_open != alloc_ptr) && slot_valid[head_slot] && slot_long[head_slot] &&
        !slot_done[head_slot];
    long_staged = (long_taken != slot_beats[long_slot]);
    long_last = slot_last[long_slot] && (long_taken + 1'b1 == slot_beats[long_slot]);
    start_short = 1'b0;
    start_long = 1'b0;
    plan_beat = 1'b0;
    plan_drop = 1'b0;
    plan_ring = run_beat;
    new_cell = 1'b0;
    want_link = 1'b0;
    frame_end = 1'b0;
    if (run_active) begin
      plan_beat = 1'b1;
      plan_ring = run_beat;
    end else if (long_active) begin
      plan_ring = long_beat;
      if (long_overflow) begin
        plan_drop = long_staged;
        frame_end = long_staged && long_last;
      end else if (long_staged && (slot_phase == long_phase)) begin
        new_cell = (slot_pos == '0);
        if (new_cell && (long_record.cells == CELL_LIMIT)) begin
          plan_drop = 1'b1;
          frame_end = long_last;
        end else if (!new_cell || long_last || pool_has[slot_group+1'b1]) begin
          plan_beat = 1'b1;
          want_link = new_cell && !long_last;
          frame_end = long_last;
        end else begin
          new_cell = 1'b0;
        end
      end
    end else if (head_long) begin
      if (pool_has[slot_group] && pool_has[slot_group+1'b1]) begin
        start_long = 1'b1;
        plan_beat  = 1'b1;
        plan_ring  = slot_first[head_slot];
        new_cell   = 1'b1;
        want_link  = 1'b1;
      end
    end else if (pick_found && pool_has[slot_group]) begin
      start_short = 1'b1;
      plan_beat   = 1'b1;
      plan_ring   = slot_first[pick];
      new_cell    = 1'b1;
      frame_end   = (slot_beats[pick] == COUNT_W'(1));
    end
    take_cell = plan_beat && new_cell;
    take_row  = pool_first[slot_group];
    beat_row  = new_cell ? take_row : (run_active ? run_row : cur_row);
  end

  // Take and refill pool cells
  always_comb begin
    pool_pop  = '0;
    pool_push = '0;
    if (take_cell) begin
      pool_pop[slot_group] = 1'b1;
    end
    if (refill_valid && refill_ready) begin
      pool_push[owned_group] = 1'b1;
    end
  end

  assign refill_ready = rst_n && (pool_count[owned_group] < POOL_CNT_W'(POOL_DEPTH));

  // Count the pools a clock ahead, for the registered free count of the unit
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!rst_n) begin
        pool_count_next[g] = '0;
      end else begin
        pool_count_next[g] = pool_count[g] - POOL_CNT_W'(pool_pop[g]) + POOL_CNT_W'(pool_push[g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    pool_count <= pool_count_next;
    if (!rst_n) begin
      pool_head <= '0;
      pool_tail <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (pool_pop[g]) begin
          pool_head[g] <= pool_head[g] + 1'b1;
        end
        if (pool_push[g]) begin
          pool_tail[g] <= pool_tail[g] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refill_valid && refill_ready) begin
      pool_row[owned_group][pool_tail[owned_group]] <= refill_row;
    end
  end

  // Keep runs and the long frame in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_active    <= 1'b0;
      run_left      <= '0;
      run_beat      <= '0;
      run_row       <= '0;
      long_active   <= 1'b0;
      long_slot     <= '0;
      long_taken    <= '0;
      long_beat     <= '0;
      long_phase    <= '0;
      long_overflow <= 1'b0;
      cur_row       <= '0;
      head_open     <= 1'b0;
      long_record   <= '0;
      alloc_cell    <= 1'b0;
    end else begin
      alloc_cell <= take_cell;
      if (run_active) begin
        run_left   <= run_left - 1'b1;
        run_beat   <= run_beat + 1'b1;
        run_active <= (run_left != 2'd1);
      end else if (start_short) begin
        run_active <= (slot_beats[pick] != COUNT_W'(1));
        run_left   <= 2'(slot_beats[pick] - 1'b1);
        run_beat   <= slot_first[pick] + 1'b1;
        run_row    <= take_row;
      end

      if (start_long) begin
        long_active <= 1'b1;
        long_slot <= head_slot;
        long_taken <= COUNT_W'(1);
        long_beat <= slot_first[head_slot] + 1'b1;
        long_phase <= slot_phase + 1'b1;
        long_overflow <= 1'b0;
        cur_row <= take_row;
        head_open <= (slot_pos != 2'd3);
        long_record <= '{
            head_cell: {slot_group, take_row},
            start_pos: slot_pos,
            first_beats_m1: '0,
            cells: FRAME_CELLS_W'(1)
        };
      end else if (long_active && (plan_beat || plan_drop)) begin
        long_taken <= long_taken + 1'b1;
        long_beat  <= long_beat + 1'b1;
        long_phase <= long_phase + 1'b1;
        if (plan_drop) begin
          long_overflow <= 1'b1;
        end
        if (take_cell) begin
          cur_row           <= take_row;
          long_record.cells <= long_record.cells + 1'b1;
          head_open         <= 1'b0;
        end else if (plan_beat && head_open) begin
          long_record.first_beats_m1 <= long_record.first_beats_m1 + 1'b1;
          head_open <= (slot_pos != 2'd3);
        end
        if (frame_end) begin
          long_active <= 1'b0;
        end
      end
    end
  end

  // Track staged frames: arrival, verdict, start, waits and retirement
  assign retire_slot = retire_ptr[SLOT_W-1:0];
  assign retire = (retire_ptr != alloc_ptr) && slot_decided[retire_slot] && slot_done[retire_slot];
  assign arrive_slot = first_beat ? alloc_ptr[SLOT_W-1:0] : SLOT_W'(alloc_ptr - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid   <= '0;
      slot_decided <= '0;
      slot_done    <= '0;
      slot_forced  <= '0;
      slot_wait    <= '0;
      slot_age     <= '0;
      slot_beats   <= '0;
      slot_last    <= '0;
      slot_long    <= '0;
      alloc_ptr    <= '0;
      retire_ptr   <= '0;
      verdict_ptr  <= '0;
      plan_head    <= '0;
      arriving     <= 1'b0;
      ring_wr      <= '0;
    end else begin
      // Take the beat
      if (fire) begin
        ring_wr <= ring_wr + 1'b1;
        arriving <= !ingress.tlast;
        slot_last[arrive_slot] <= ingress.tlast;
        if (first_beat) begin
          alloc_ptr <= alloc_ptr + 1'b1;
          slot_valid[arrive_slot] <= 1'b1;
          slot_decided[arrive_slot] <= 1'b0;
          slot_done[arrive_slot] <= 1'b0;
          slot_forced[arrive_slot] <= 1'b0;
          slot_wait[arrive_slot] <= '0;
          slot_age[arrive_slot] <= '0;
          slot_beats[arrive_slot] <= COUNT_W'(1);
          slot_long[arrive_slot] <= 1'b0;
        end else begin
          slot_beats[arrive_slot] <= slot_beats[arrive_slot] + 1'b1;
          if (slot_beats[arrive_slot] == COUNT_W'(BEATS_PER_CELL - 1)) begin
            slot_long[arrive_slot] <= 1'b1;
          end
        end
      end

      // Force a decided short frame once its history has refused it at WAIT_LIMIT open slots, or
      // once AGE_LIMIT open slots have passed since its verdict. Slots that continue a frame do not
      // count, so a wait behind an older long frame forces nothing.
      for (int e = 0; e < STAGE_FRAMES; e++) begin
        if (slot_decided[e] && !slot_done[e] && !run_active && !long_active) begin
          if (slot_age[e] != AGE_W'(AGE_LIMIT)) begin
            slot_age[e] <= slot_age[e] + 1'b1;
          end
          if (slot_age[e] >= AGE_W'(AGE_LIMIT - 1)) begin
            slot_forced[e] <= 1'b1;
          end
          if (refused[e]) begin
            if (slot_wait[e] != WAIT_W'(WAIT_LIMIT)) begin
              slot_wait[e] <= slot_wait[e] + 1'b1;
            end
            if (slot_wait[e] >= WAIT_W'(WAIT_LIMIT - 1)) begin
              slot_forced[e] <= 1'b1;
            end
          end
        end
      end

      // Take the verdict of the oldest undecided frame
      if (verdict_valid) begin
        verdict_ptr <= verdict_ptr + 1'b1;
        slot_decided[verdict_ptr[SLOT_W-1:0]] <= 1'b1;
        if (release_frame && !slot_long[verdict_ptr[SLOT_W-1:0]]) begin
          slot_done[verdict_ptr[SLOT_W-1:0]] <= 1'b1;
        end
      end

      // Mark starts and ends
      if (start_short) begin
        slot_done[pick] <= 1'b1;
      end
      if (long_active && frame_end) begin
        slot_done[long_slot] <= 1'b1;
      end

      plan_head <= oldest_open;

      if (retire) begin
        retire_ptr <= retire_ptr + 1'b1;
        slot_valid[retire_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && first_beat) begin
      slot_first[arrive_slot] <= ring_wr[RING_W-1:0];
      slot_port[arrive_slot]  <= user.port;
      slot_cls[arrive_slot]   <= user.cls[BE_CLASS_W-1:0];
    end
    if (start_short) begin
      slot_record[pick] <= '{
          head_cell: {slot_group, take_row},
          start_pos: slot_pos,
          first_beats_m1: POS_W'(slot_beats[pick] - 1'b1),
          cells: FRAME_CELLS_W'(1)
      };
    end
    if (long_active && frame_end) begin
      slot_record[long_slot] <= long_final;
    end
  end

  // Record of the long frame including this clock's beat
  always_comb begin
    long_final = long_record;
    if (take_cell) begin
      long_final.cells = long_record.cells + 1'b1;
    end else if (plan_beat && head_open) begin
      long_final.first_beats_m1 = long_record.first_beats_m1 + 1'b1;
    end
  end

  // Return placement records in verdict order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_valid   <= 1'b0;
      place_release <= 1'b0;
    end else begin
      place_valid   <= retire && (slot_admit[retire_slot] || slot_long[retire_slot]);
      place_release <= !slot_admit[retire_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_valid) begin
      slot_admit[verdict_ptr[SLOT_W-1:0]] <= !release_frame;
    end
    if (retire) begin
      place <= slot_record[retire_slot];
    end
  end

  // Stage arriving beats, encoded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wr_valid <= 1'b0;
    end else begin
      stage_wr_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      stage_wr_index <= ring_wr[RING_W-1:0];
      stage_wr_data  <= ingress.tdata;
    end
  end

  for (genvar lane = 0; lane < DATA_LANES; lane++) begin : g_encode
    gt_secded_enc #(
        .DATA_W(ECC_DATA_W)
    ) u_enc (
        .data(stage_wr_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .code(stage_wr_code[lane*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  gt_ram_1r1w #(
      .DEPTH(STAGE_BEATS),
      .WIDTH(BEAT_STORE_W)
  ) u_stage (
      .clk(clk),
      .wr_en(stage_wr_valid),
      .wr_addr(stage_wr_index),
      .wr_data(stage_wr_code),
      .rd_en(plan_valid),
      .rd_addr(plan_index),
      .rd_data(stage_rd_code)
  );

  // Register the plan, read the staged beat, then write it in its slot
  logic              write_q;
  logic [ ROW_W-1:0] write_row_q;
  logic              link_q;
  logic [CELL_W-1:0] link_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      write_q    <= 1'b0;
    end else begin
      plan_valid <= plan_beat;
      write_q    <= plan_valid;
    end
  end

  always_ff @(posedge clk) begin
    plan_index     <= plan_ring;
    plan_row       <= beat_row;
    plan_link      <= want_link;
    plan_link_cell <= {slot_group + 1'b1, pool_first[slot_group+1'b1]};
    write_row_q    <= plan_row;
    link_q         <= plan_valid && plan_link;
    link_cell_q    <= plan_link_cell;
  end

  assign write_valid = write_q;
  assign write_row   = write_row_q;
  assign write_code  = stage_rd_code;
  assign link_valid  = link_q;
  assign link_cell   = link_cell_q;

  // Pulse each frame's end LAT_WFRAME clocks after its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= '0;
    end else begin
      end_q <= {end_q[LAT_WFRAME-2:0], fire && ingress.tlast};
    end
  end

  assign frame_valid = end_q[LAT_WFRAME-1];

  // Accept a beat while the staging buffer and the lists have room
  always_comb begin
    logic [RING_W:0] span_next;
    logic [SLOT_W:0] frames_next;
    span_next = span + (RING_W + 1)'(fire);
    frames_next = alloc_ptr - retire_ptr + (SLOT_W + 1)'(fire && first_beat);
    ready_next = init_done && !cells_low && (span_next <= (RING_W + 1)'(STAGE_BEATS - 3)) &&
        (frames_next <= (SLOT_W + 1)'(STAGE_FRAMES - 2)) && list_room;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // Keep every cell of undecided long frames, and their verdicts as they retire
  assign list_push = take_cell && !start_short;
  assign frame_push = long_active && frame_end;
  assign long_verdict = retire && slot_long[retire_slot];
  assign long_refused = !slot_admit[retire_slot];

  gt_write_cell_list #(
      .LIST_DEPTH (LIST_DEPTH),
      .FRAME_DEPTH(FRAME_DEPTH)
  ) u_cell_list (
      .clk(clk),
      .rst_n(rst_n),
      .list_push(list_push),
      .push_cell({slot_group, take_row}),
      .frame_push(frame_push),
      .push_cells(long_final.cells),
      .push_port(slot_port[long_slot]),
      .push_cls(slot_cls[long_slot]),
      .long_verdict(long_verdict),
      .long_refused(long_refused),
      .has_room(list_room),
      .release_valid(release_valid),
      .release_cell(release_cell),
      .release_acct(release_acct),
      .release_ready(release_ready)
  );

endmodule
