// Write lane cell ownership proof harness

module gt_write_cells_formal
  import gt_pkg::*;
#(
    parameter int MAX_BEATS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic cells_low,

    // Tracked cell, chosen once
    input logic [CELL_W-1:0] track_cell,

    input logic                 tvalid,
    input logic                 tlast,
    input in_user_t             tuser,
    input logic                 verdict_valid,
    input logic                 release_frame,
    input logic                 refill_valid,
    input logic     [ROW_W-1:0] refill_row,
    input logic                 release_ready
);

  localparam int POOL_DEPTH = 2;
  localparam int POOL_CNT_W = $clog2(POOL_DEPTH + 1);
  localparam int SLOT_W = $clog2(STAGE_FRAMES);
  localparam int BEATS_W = $clog2(MAX_BEATS + 1);

  logic [3:0] phase;
  logic frame_valid;
  logic place_valid;
  logic place_release;
  wframe_t place;
  logic refill_ready;
  logic write_valid;
  logic [ROW_W-1:0] write_row;
  logic [BEAT_STORE_W-1:0] write_code;
  logic link_valid;
  logic [CELL_W-1:0] link_cell;
  logic release_valid;
  logic [CELL_W-1:0] release_cell;
  acct_t release_acct;
  logic alloc_cell;
  logic [NUM_GROUPS-1:0][POOL_CNT_W-1:0] pool_count_next;

  gt_axis_if ingress (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ingress.tvalid = tvalid;
  assign ingress.tlast  = tlast;
  assign ingress.tuser  = tuser;
  assign ingress.tkeep  = '1;
  assign ingress.tdata  = '0;

  // Count the rotation as the buffer manager does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  gt_write_lane #(
      .LANE(0),
      .POOL_DEPTH(POOL_DEPTH),
      .LIST_DEPTH(8),
      .FRAME_DEPTH(4)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .init_done(init_done),
      .cells_low(cells_low),
      .ingress(ingress),
      .frame_valid(frame_valid),
      .verdict_valid(verdict_valid),
      .release_frame(release_frame),
      .verdict_queue('0),
      .place_valid(place_valid),
      .place_release(place_release),
      .place(place),
      .refill_ready(refill_ready),
      .refill_valid(refill_valid),
      .refill_row(refill_row),
      .write_valid(write_valid),
      .write_row(write_row),
      .write_code(write_code),
      .link_valid(link_valid),
      .link_cell(link_cell),
      .release_valid(release_valid),
      .release_cell(release_cell),
      .release_acct(release_acct),
      .release_ready(release_ready),
      .alloc_cell(alloc_cell),
      .pool_count_next(pool_count_next)
  );

`ifdef FORMAL
  typedef enum logic [2:0] {
    CELL_OUT,
    CELL_POOL,
    CELL_TAKEN,
    CELL_PLACED,
    CELL_RELEASE
  } cell_state_e;

  logic started = 1'b0;
  logic [CELL_W-1:0] track_q;
  logic init_q;
  logic [BEATS_W-1:0] beat_count;
  logic [SLOT_W:0] undecided;
  cell_state_e state;
  logic [SLOT_W-1:0] owner_slot;
  logic reserved;
  logic [SLOT_W-1:0] reserved_slot;
  logic [GROUP_W-1:0] track_group;
  logic [ROW_W-1:0] track_row;
  logic refill_hit;
  logic take_hit;
  logic [SLOT_W-1:0] take_slot;
  logic reserve_hit;
  logic release_hit;

  assign track_group = track_cell[CELL_W-1-:GROUP_W];
  assign track_row   = track_cell[ROW_W-1:0];

  // Start in reset, keep the tracked cell, and keep initialization done once it is
  always_ff @(posedge clk) begin
    started <= 1'b1;
    track_q <= track_cell;
    init_q  <= rst_n && init_done;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (track_cell == track_q);
      if (init_q) begin
        assume (init_done);
      end
    end
  end

  // End every frame by MAX_BEATS, and give verdicts in order to stored frames only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
      undecided  <= '0;
    end else begin
      if (tvalid && ingress.tready) begin
        beat_count <= tlast ? '0 : beat_count + 1'b1;
      end
      undecided <= undecided + (SLOT_W + 1)'(frame_valid) - (SLOT_W + 1)'(verdict_valid);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (tvalid && (beat_count == BEATS_W'(MAX_BEATS - 1))) begin
        assume (tlast);
      end
      if (verdict_valid) begin
        assume (undecided != '0 || frame_valid);
      end
    end
  end

  // Moves of the tracked cell in the lane
  assign refill_hit = refill_valid && refill_ready && (u_dut.owned_group == track_group) &&
      (refill_row == track_row);
  assign take_hit = u_dut.take_cell && ({u_dut.slot_group, u_dut.take_row} == track_cell);
  assign take_slot = u_dut.start_short ? u_dut.pick : u_dut.start_long ? u_dut.head_slot :
      u_dut.long_slot;
  assign reserve_hit = u_dut.take_cell && u_dut.want_link &&
      ({u_dut.slot_group + 1'b1, u_dut.pool_first[u_dut.slot_group+1'b1]} == track_cell);
  assign release_hit = release_valid && release_ready && (release_cell == track_cell);

  // Refill the tracked cell only while the lane does not hold it
  always_comb begin
    if (started && rst_n) begin
      if (refill_valid && (u_dut.owned_group == track_group) && (refill_row == track_row)) begin
        assume (state == CELL_OUT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CELL_OUT;
      owner_slot <= '0;
      reserved <= 1'b0;
      reserved_slot <= '0;
    end else begin
      if (refill_hit) begin
        state <= CELL_POOL;
      end
      if (reserved && u_dut.long_active && u_dut.frame_end && (u_dut.long_slot == reserved_slot)) begin
        reserved <= 1'b0;
      end
      if (reserve_hit) begin
        reserved <= 1'b1;
        reserved_slot <= take_slot;
      end
      if (take_hit) begin
        state <= CELL_TAKEN;
        owner_slot <= take_slot;
        reserved <= 1'b0;
      end
      if ((state == CELL_TAKEN) && u_dut.retire && (u_dut.retire_slot == owner_slot)) begin
        state <= u_dut.slot_admit[owner_slot] ? CELL_PLACED : CELL_RELEASE;
      end
      if (state == CELL_PLACED) begin
        state <= CELL_OUT;
      end
      if (release_hit) begin
        state <= CELL_OUT;
      end
    end
  end

  // Take, link, place and release the tracked cell only from where it is, and never lose it
  always_comb begin
    if (started && rst_n) begin
      if (take_hit) begin
        assert (state == CELL_POOL);
      end
      if (u_dut.take_cell && reserved) begin
        assert ((take_slot == reserved_slot) == take_hit);
      end
      if (reserve_hit) begin
        assert (state == CELL_POOL);
      end
      if (release_hit) begin
        assert (state == CELL_RELEASE);
      end
      if (state == CELL_PLACED) begin
        assert (place_valid && !place_release);
      end
      if (place_valid && (place.head_cell == track_cell)) begin
        assert (state == (place_release ? CELL_RELEASE : CELL_PLACED));
      end
      if (state == CELL_POOL) begin
        assert (u_dut.pool_count[track_group] != '0);
      end
      if (state == CELL_TAKEN) begin
        assert (u_dut.slot_valid[owner_slot]);
      end
      if (state == CELL_RELEASE) begin
        assert (u_dut.u_cell_list.list_count != '0);
      end
    end
  end

  // Ask no write from the second clock of a reset on
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  always_comb begin
    if (started && !rst_n && reset_q) begin
      f_write_quiet : assert (!write_valid);
    end
  end

  // Reach a placed frame that holds the tracked cell, a link that names it and its release
  always_comb begin
    if (started && rst_n) begin
      cover (state == CELL_PLACED);
      cover (reserve_hit);
      cover (release_hit);
    end
  end
`endif

endmodule
