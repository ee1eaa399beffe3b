// Scheduler of one port towards its rewriter

// The commit log holds one entry per frame committed without discard, in commit order.
// Model values are in sixteenths of a byte time. taken returns a frame's wire time once the
// MAC has taken its first beat or the frame was dropped at departure. check_hold holds DetNet
// departures while the limits do not yet follow a forward PTP step or a boundary. An early
// frame is released once tag_now reaches its tag, and dropped if follow_now is low, or ahead of
// its boundary while release_open is high and its tag is release_tag, against the next cycle's limits.
interface gt_depart_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic                      log_valid;
  logic                      log_ready;
  depart_log_t               log_entry;

  logic        [  TAG_W-1:0] tag_now;
  logic        [        1:0] step_gen_now;
  logic        [MODEL_W-1:0] drain;
  logic        [MODEL_W-1:0] bound;
  logic        [MODEL_W-1:0] limit;
  logic                      check_hold;
  logic                      follow_now;
  logic                      bank_now;
  logic                      release_open;
  logic        [  TAG_W-1:0] release_tag;
  logic                      bank_next;
  logic        [MODEL_W-1:0] bound_next;
  logic        [MODEL_W-1:0] limit_next;

  logic        [MODEL_W-1:0] mac_backlog;
  logic                      taken_valid;
  logic        [MODEL_W-1:0] taken_wire;
  logic        [        1:0] taken_frames;
  logic                      taken_drop;

  modport sched(
      output log_valid,
      input log_ready,
      output log_entry,
      output tag_now,
      output step_gen_now,
      output drain,
      output bound,
      output limit,
      output check_hold,
      output follow_now,
      output bank_now,
      output release_open,
      output release_tag,
      output bank_next,
      output bound_next,
      output limit_next,
      input mac_backlog,
      input taken_valid,
      input taken_wire,
      input taken_frames,
      input taken_drop
  );
  modport rewriter(
      input log_valid,
      output log_ready,
      input log_entry,
      input tag_now,
      input step_gen_now,
      input drain,
      input bound,
      input limit,
      input check_hold,
      input follow_now,
      input bank_now,
      input release_open,
      input release_tag,
      input bank_next,
      input bound_next,
      input limit_next,
      output mac_backlog,
      output taken_valid,
      output taken_wire,
      output taken_frames,
      output taken_drop
  );
  modport mon(
      input log_valid,
      input log_ready,
      input log_entry,
      input tag_now,
      input step_gen_now,
      input drain,
      input bound,
      input limit,
      input check_hold,
      input follow_now,
      input bank_now,
      input release_open,
      input release_tag,
      input bank_next,
      input bound_next,
      input limit_next,
      input mac_backlog,
      input taken_valid,
      input taken_wire,
      input taken_frames,
      input taken_drop
  );
endinterface
