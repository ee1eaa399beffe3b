// Stored frames and verdicts between write lanes and admission

// frame_valid comes LAT_WFRAME clocks after the frame's last beat is accepted.
// Verdicts return in frame order per lane, release set for a refused frame.
interface gt_store_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic    [NUM_PIPES-1:0] frame_valid;
  wframe_t [NUM_PIPES-1:0] frame;
  logic    [NUM_PIPES-1:0] verdict_valid;
  logic    [NUM_PIPES-1:0] release_frame;

  modport buffer(output frame_valid, output frame, input verdict_valid, input release_frame);
  modport admission(input frame_valid, input frame, output verdict_valid, output release_frame);
  modport mon(input frame_valid, input frame, input verdict_valid, input release_frame);
endinterface
