// Cycle timer of one port towards its scheduler

// A boundary is held until boundary_ready. resync asks for a flush of every cycle queue.
// remain_ns is the time left to the next boundary, 0 while none can be used.
// remain_now_ns is the same, less any forward PTP step whose derivation has not yet landed.
// remain_commit_ns is remain_now_ns as it will stand 13 clocks of node time later.
// ahead announces a normal boundary 5 clocks before it falls due. ahead_bank and ahead_len_ns
// give the bank and shortest cycle length from the next boundary on.
// step pulses with the signed size of a PTP step, so the transmit model can follow it.
interface gt_timer_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic                       running;
  logic                       boundary;
  logic                       boundary_ready;
  logic        [ CYCLE_W-1:0] cycle_id;
  logic        [BCOUNT_W-1:0] bcount;
  logic        [     N_W-1:0] n;
  logic                       bank;
  logic                       resync;
  logic        [   MAX_N-1:0] flush_mask;
  logic        [REMAIN_W-1:0] remain_ns;
  logic        [REMAIN_W-1:0] remain_now_ns;
  logic        [REMAIN_W-1:0] remain_commit_ns;
  logic                       ahead;
  logic                       ahead_bank;
  logic        [REMAIN_W-1:0] ahead_len_ns;
  logic                       step;
  logic signed [  TIME_W-1:0] step_delta_ns;

  modport timer(
      output running,
      output boundary,
      input boundary_ready,
      output cycle_id,
      output bcount,
      output n,
      output bank,
      output resync,
      output flush_mask,
      output remain_ns,
      output remain_now_ns,
      output remain_commit_ns,
      output ahead,
      output ahead_bank,
      output ahead_len_ns,
      output step,
      output step_delta_ns
  );
  modport sched(
      input running,
      input boundary,
      output boundary_ready,
      input cycle_id,
      input bcount,
      input n,
      input bank,
      input resync,
      input flush_mask,
      input remain_ns,
      input remain_now_ns,
      input remain_commit_ns,
      input ahead,
      input ahead_bank,
      input ahead_len_ns,
      input step,
      input step_delta_ns
  );
endinterface
