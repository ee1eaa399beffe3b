// Header rewriter checks

module gt_header_rewriter_checker
  import gt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_valid,
    input logic                  rd_ready,
    input logic                  rd_last,
    input rewrite_e              rd_rewrite,
    input logic                  in_frame,
    input logic                  log_valid,
    input rewrite_e              log_rewrite,
    input logic                  mac_tvalid,
    input logic                  mac_tready,
    input logic     [DATA_W-1:0] mac_tdata,
    input logic     [KEEP_W-1:0] mac_tkeep,
    input logic                  mac_tlast,
    input logic                  mac_abort,
    input logic                  check_hold,
    input logic                  enter_check,
    input logic                  enter_ahead,
    input logic                  enter_after_first,
    input logic                  enter_early_waiting,
    input logic     [       1:0] buffer_count
);

  logic rd_take;
  logic mac_take;

  assign rd_take  = rd_valid && rd_ready;
  assign mac_take = mac_tvalid && mac_tready;

  // Read lane streams a frame without gaps once it has started
  a_read_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take && !rd_last |=> rd_valid)
  else $error("read lane left a gap inside a frame");

  // Every frame has its commit log entry, with the same rewrite
  a_log_present :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take && !in_frame |-> log_valid)
  else $error("frame arrived with no commit log entry");

  a_log_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && !in_frame |-> (log_rewrite == rd_rewrite))
  else $error("commit log rewrite %0d differs from read meta %0d", log_rewrite, rd_rewrite);

  // Stream handshake holds every field until taken
  a_mac_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tvalid && !mac_tready |=> mac_tvalid && $stable(
      mac_tdata
  ) && $stable(
      mac_tkeep
  ) && $stable(
      mac_tlast
  ) && $stable(
      mac_abort
  ))
  else $error("MAC beat changed before it was taken");

  // Beats of a frame follow on consecutive clocks
  a_mac_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) mac_take && !mac_tlast |=> mac_tvalid)
  else $error("gap inside a frame towards the MAC");

  // Abort only on a last beat
  a_abort_last :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tvalid && mac_abort |-> mac_tlast)
  else $error("abort flag on a beat that is not the last");

  // Output buffer holds at most two beats and shows one whenever it holds any
  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'd2)
  else $error("output buffer count %0d over its depth", buffer_count);

  a_buffer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tvalid == (buffer_count != 2'd0))
  else $error("MAC valid disagrees with the output buffer count %0d", buffer_count);

  // Nothing leaves in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rd_ready)
  else $error("read lane taken in reset");

  // No DetNet frame is checked while the limits lag a forward PTP step or a boundary, except an
  // early frame released ahead, which is checked against the cycle it starts
  a_hold_check :
  assert property (@(posedge clk) disable iff (!rst_n) check_hold |-> !enter_check)
  else $error("DetNet frame checked against limits from before a PTP step");

  // A DetNet frame is checked with every frame ahead counted, and an early frame only after its
  // boundary is announced or taken
  a_check_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) enter_check |-> !enter_after_first)
  else $error("DetNet frame checked on the clock after another frame entered");
  a_ahead_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) enter_ahead |-> !enter_after_first)
  else $error("early frame released ahead checked on the clock after another frame entered");
  a_early_release :
  assert property (@(posedge clk) disable iff (!rst_n) !enter_early_waiting)
  else $error("early frame left the third stage before its boundary");

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) check_hold && !rd_ready);

  c_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) enter_ahead);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) mac_take && mac_abort);

endmodule

bind gt_header_rewriter gt_header_rewriter_checker u_gt_header_rewriter_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd.valid),
    .rd_ready(rd.ready),
    .rd_last(rd.last),
    .rd_rewrite(rd.meta.rewrite),
    .in_frame(in_frame),
    .log_valid(depart.log_valid),
    .log_rewrite(depart.log_entry.rewrite),
    .mac_tvalid(mac.tvalid),
    .mac_tready(mac.tready),
    .mac_tdata(mac.tdata),
    .mac_tkeep(mac.tkeep),
    .mac_tlast(mac.tlast),
    .mac_abort(mac.tuser[0]),
    .check_hold(check_hold_q || check_hold_q2),
    .enter_check(enter_first && stage[LAST-1].entry.check && !ahead_enter),
    .enter_ahead(enter_first && stage[LAST-1].entry.check && ahead_enter),
    .enter_after_first(entered_q),
    .enter_early_waiting(move_front && stage_valid[2] && stage[2].first && stage[2].entry.early &&
                         !ahead_patch && ((tag_now_q + 1'b1) == stage[2].entry.tag)),
    .buffer_count(skid_count)
);
