// Transmit model left free for the scheduler proofs

module gt_egress_tx_model
  import gt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [BYTE_TIME_W-1:0] byte_time,
    input  logic        [           15:0] guard_ns,
    input  logic        [           15:0] allowance_ns,
    input  logic        [           15:0] lead_ns,
    input  logic        [            7:0] overhead,
    input  logic        [   REMAIN_W-1:0] remain_commit_ns,
    input  logic        [   REMAIN_W-1:0] next_len_ns,
    input  logic        [           15:0] step_ns,
    input  logic                          sent_q,
    input  logic                          sent_early_q,
    input  logic        [      LEN_W-1:0] sent_len_q,
    input  logic        [    MODEL_W-1:0] held_wire,
    input  logic                          rebase,
    input  logic                          drop_event,
    input  logic                          owner_clear,
    input  logic        [    MODEL_W-1:0] mac_backlog,
    input  logic                          taken_valid,
    input  logic        [    MODEL_W-1:0] taken_wire,
    input  logic        [    MODEL_W-1:0] discard_wire,
    output logic                          owner_set,
    output logic                          window_ok,
    output logic        [    MODEL_W-1:0] allow_out,
    output logic                          rate_valid,
    output logic        [    MODEL_W-1:0] drain,
    output logic        [    MODEL_W-1:0] bound_u,
    output logic        [    MODEL_W-1:0] guard_wide,
    output logic        [    MODEL_W-1:0] bound_next,
    output logic        [    MODEL_W-1:0] limit_next,
    output logic        [    MODEL_W-1:0] step_u,
    output logic                          lead_ok,
    output logic signed [      LEN_W+2:0] avail_len_ahead
);

  // Every output is left undriven and made a free value each clock by the proof script, so the
  // proofs hold whatever the model decides
endmodule
