// Frame ends, verdicts and placement records between write lanes and admission

// frame_valid comes LAT_WFRAME clocks after the frame's last beat is accepted. Verdicts return in
// frame order per lane, release set for a refused frame, queue named for an admitted one.
// Placement records return in verdict order within PLACE_LIMIT clocks, one per admitted frame and
// one per refused long frame, which has place_release set.
interface gt_store_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic    [NUM_PIPES-1:0] frame_valid;
  logic    [NUM_PIPES-1:0] verdict_valid;
  logic    [NUM_PIPES-1:0] release_frame;
  qid_t    [NUM_PIPES-1:0] verdict_queue;
  logic    [NUM_PIPES-1:0] place_valid;
  logic    [NUM_PIPES-1:0] place_release;
  wframe_t [NUM_PIPES-1:0] place;

  modport buffer(
      output frame_valid,
      input verdict_valid,
      input release_frame,
      input verdict_queue,
      output place_valid,
      output place_release,
      output place
  );
  modport admission(
      input frame_valid,
      output verdict_valid,
      output release_frame,
      output verdict_queue,
      input place_valid,
      input place_release,
      input place
  );
  modport mon(
      input frame_valid,
      input verdict_valid,
      input release_frame,
      input verdict_queue,
      input place_valid,
      input place_release,
      input place
  );
endinterface
