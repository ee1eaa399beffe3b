// Ingress pipe handshake under a regulator hold

module tb_pipe_hold;
  import gt_pkg::*;

  localparam int NUM_FRAMES = 600;
  localparam int MIN_LENGTH = 60;
  localparam int MAX_LENGTH = 700;
  localparam int READY_PERCENT = 55;
  localparam int HOLD_AFTER_STALL_PERCENT = 50;
  localparam int HOLD_SPACING = 4;
  localparam int MIN_CASES = 100;
  localparam int MAX_CLOCKS = 200_000;

  // One frame as the source sends it, and what the parser must report
  typedef struct {
    int                   length;
    logic [IN_USER_W-1:0] tuser;
    byte                  bytes[];
  } frame_t;

  logic clk;
  logic rst_n;

  gt_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_parse_if parse (
      .clk  (clk),
      .rst_n(rst_n)
  );

  gt_parser u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .cfg  (cfg),
      .cycle(cycle),
      .parse(parse)
  );

  // Settings and cycles stay at their reset values
  assign cfg.port_cfg       = '0;
  assign cfg.global_cfg     = '0;
  assign cfg.swap_arm       = '0;
  assign cfg.swap_bcount    = '0;
  assign cfg.init_done      = 1'b1;
  assign cfg.iface_enable   = '0;
  assign cfg.iface_tag_mode = '0;
  assign cfg.inject_valid   = 1'b0;
  assign cfg.inject_mem     = MEM_DATA;
  assign cfg.inject_double  = 1'b0;
  assign cycle.running      = '0;
  assign cycle.boundary     = '0;
  assign cycle.cycle_id     = '0;
  assign cycle.bcount       = '0;
  assign cycle.n            = '0;
  assign cycle.bank         = '0;

  // Source and write lane as the top level joins them: the hold closes tvalid, the
  // source keeps its beat until the port takes it
  logic                 src_valid;
  logic [   DATA_W-1:0] src_data;
  logic [   KEEP_W-1:0] src_keep;
  logic                 src_last;
  logic [IN_USER_W-1:0] src_user;
  logic                 lane_ready;
  logic                 hold;
  logic                 port_ready;

  assign axis.tvalid = src_valid && !hold;
  assign axis.tdata  = src_data;
  assign axis.tkeep  = src_keep;
  assign axis.tlast  = src_last;
  assign axis.tuser  = src_user;
  assign axis.tready = lane_ready;
  assign port_ready  = lane_ready && !hold;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  frame_t expected        [$];
  int     errors;
  int     checks;
  int     results;
  int     stall_then_hold;
  int     hold_other;
  int     held_last;
  longint clock;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR clock %0d: %s", clock, message);
    end
  endtask

  // Draw a best-effort frame with its own sideband
  function automatic frame_t draw_frame();
    frame_t frame;
    frame.length = $urandom_range(MAX_LENGTH, MIN_LENGTH);
    if ($urandom_range(3, 0) == 0) begin
      frame.length = MIN_LENGTH;
    end
    frame.tuser = '0;
    frame.tuser[1:0] = 2'($urandom);
    frame.tuser[7:2] = 6'($urandom);
    frame.tuser[17:8] = 10'($urandom);
    frame.tuser[21:18] = 4'($urandom_range(7, 0));
    frame.bytes = new[frame.length];
    foreach (frame.bytes[i]) frame.bytes[i] = byte'($urandom);
    frame.bytes[12] = 8'h12;
    frame.bytes[13] = 8'h34;
    return frame;
  endfunction

  // Offer every beat of a frame until the port takes it
  task automatic send_frame(frame_t frame);
    int beats;
    beats = (frame.length + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int beat = 0; beat < beats; beat++) begin
      src_valid <= 1'b1;
      src_user  <= frame.tuser;
      src_last  <= (beat == beats - 1);
      for (int b = 0; b < BEAT_BYTES; b++) begin
        int index;
        index = beat * BEAT_BYTES + b;
        src_data[8*b+:8] <= (index < frame.length) ? frame.bytes[index] : 8'h00;
        src_keep[b]      <= (index < frame.length);
      end
      @(posedge clk);
      while (!(src_valid && port_ready)) @(posedge clk);
      src_valid <= 1'b0;
      if ($urandom_range(9, 0) == 0) begin
        @(posedge clk);
      end
    end
  endtask

  // Drive the write lane's ready and the holds; a hold follows a stall half the time
  initial begin
    int since_hold;
    lane_ready = 1'b0;
    hold = 1'b0;
    since_hold = HOLD_SPACING;
    forever begin
      @(posedge clk);
      if (axis.tvalid && !axis.tready && (since_hold >= HOLD_SPACING) && ($urandom_range(
              99, 0
          ) < HOLD_AFTER_STALL_PERCENT)) begin
        hold <= 1'b1;
        since_hold = 0;
        stall_then_hold++;
        if (src_last) held_last++;
      end else if ((since_hold >= HOLD_SPACING) && ($urandom_range(99, 0) < 3)) begin
        hold <= 1'b1;
        since_hold = 0;
        hold_other++;
      end else begin
        hold <= 1'b0;
        since_hold++;
      end
      lane_ready <= ($urandom_range(99, 0) < READY_PERCENT);
    end
  end

  // Compare each parse result with the frame sent
  always @(posedge clk) begin
    clock++;
    if (rst_n && parse.valid) begin
      frame_t frame;
      results++;
      if (expected.size() == 0) begin
        check(1'b0, "parse result without a frame");
      end else begin
        frame = expected.pop_front();
        check(parse.result.drop == DROP_NONE, $sformatf(
              "frame %0d dropped with reason %0d", results, parse.result.drop));
        check(int'(parse.result.length) == frame.length, $sformatf(
              "frame %0d length %0d, sent %0d", results, parse.result.length, frame.length));
        check(parse.result.port == frame.tuser[1:0], $sformatf("frame %0d port", results));
        check(parse.result.iface == frame.tuser[7:2], $sformatf("frame %0d interface", results));
        check(parse.result.flow == frame.tuser[17:8], $sformatf("frame %0d flow", results));
        check(parse.result.cls == frame.tuser[21:18], $sformatf("frame %0d class", results));
      end
    end
  end

  initial begin
    $display("progress: pipe hold test, %0d frames", NUM_FRAMES);
    src_valid = 1'b0;
    src_data  = '0;
    src_keep  = '0;
    src_last  = 1'b0;
    src_user  = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int f = 0; f < NUM_FRAMES; f++) begin
      frame_t frame;
      frame = draw_frame();
      expected.push_back(frame);
      send_frame(frame);
      if ((f + 1) % 100 == 0) begin
        $display("progress: %0d frames sent, %0d holds after a stall", f + 1, stall_then_hold);
      end
      if (clock > MAX_CLOCKS) begin
        check(1'b0, "watchdog");
        break;
      end
    end
    repeat (LAT_PARSE + 4) @(posedge clk);

    $display("progress: %0d results, %0d holds after a stall (%0d on a last beat), %0d others",
             results, stall_then_hold, held_last, hold_other);
    check(results == NUM_FRAMES, $sformatf("%0d results for %0d frames", results, NUM_FRAMES));
    check(expected.size() == 0, "frames without a result");
    check(stall_then_hold >= MIN_CASES, "too few holds right after a write-lane stall");
    check(held_last > 0, "no hold after a stalled last beat");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
