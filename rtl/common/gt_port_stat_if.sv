// Events of one egress port counted by the statistics unit

interface gt_port_stat_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  // Frames dropped by the scheduler (stale at head, crossed by a PTP step)
  logic         drop_valid;
  drop_reason_e drop_reason;

  // Resynchronization of the cycle timer, one clock per event
  logic         resync;

  // Frames leaving the rewriter: sent, dropped at departure, or aborted by the time check
  logic         sent_valid;
  logic [1:0]   sent_kind;
  logic [LEN_W-1:0] sent_bytes;
  logic         depart_drop_valid;
  drop_reason_e depart_drop_reason;
  logic         abort_valid;
  drop_reason_e abort_reason;

  modport sched(output drop_valid, output drop_reason);
  modport timer(output resync);
  modport rewriter(output sent_valid, output sent_kind, output sent_bytes, output depart_drop_valid,
                   output depart_drop_reason, output abort_valid, output abort_reason);
  modport stats(input drop_valid, input drop_reason, input resync, input sent_valid, input sent_kind,
                input sent_bytes, input depart_drop_valid, input depart_drop_reason, input abort_valid,
                input abort_reason);
endinterface
