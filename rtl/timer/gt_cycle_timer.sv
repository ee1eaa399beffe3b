// Cycle timer of one egress port

module gt_cycle_timer
  import gt_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                 [TIME_W-1:0] ptp_ns,
    input  logic                 [FRAC_W-1:0] ptp_frac,
    input  logic                              ptp_step,
           gt_cfg_if.unit                     cfg,
           gt_timer_if.timer                  tmr,
           gt_port_stat_if.timer              stat,
    output logic                              swap_event,
    output logic                              swap_break,
    output logic                              resync_event
);


  import gt_timer_pkg::*;

  // Settings of both banks
  logic        [    N_W-1:0] act_n;
  logic        [   TC_W-1:0] act_tc;
  logic        [ TIME_W-1:0] act_phase;
  logic        [    N_W-1:0] oth_n;
  logic        [   TC_W-1:0] oth_tc;
  logic        [ TIME_W-1:0] oth_phase;
  logic                      bank;
  logic                      active_ok;
  logic                      other_ok;
  logic                      enabled;

  // Node time
  logic        [ FULL_W-1:0] ptp_q3;
  logic        [        1:0] warm;
  split_t                    adv_q;
  logic                      step_seen;
  logic        [ FULL_W-1:0] step_full;

  // Derivation
  div_state_e                div_state;
  div_kind_e                 div_kind;
  logic        [CYCLE_W-1:0] div_id;
  logic signed [  REM_W-1:0] to_next;
  logic                      swap_ready;
  logic        [CYCLE_W-1:0] swap_id;
  logic signed [  REM_W-1:0] swap_to_next;
  logic        [  REM_W-1:0] step_acc_low;
  logic        [  ACC_W-1:0] step_ahead;
  logic                      class_ok_q;
  logic signed [        4:0] class_j_q;
  logic        [        3:0] class_hit_q;
  logic                      step_start;
  logic                      start_enable;
  logic                      start_swap;
  logic                      in_classify;

  // Schedule
  logic                      running;
  logic                      start_pending;
  split_t                    remain;
  split_t                    remain_new;
  logic signed [  REM_W-1:0] remain_whole;
  logic                      swap_now_based;
  logic                      swap_hit;
  logic                      bnd_valid;
  logic                      bnd_swap;
  logic                      accept;

  // Select settings
  assign act_n = cfg.port_cfg[PORT][bank].n;
  assign act_tc = cfg.port_cfg[PORT][bank].tc_ns;
  assign act_phase = cfg.port_cfg[PORT][bank].phase_ns;
  assign oth_n = cfg.port_cfg[PORT][~bank].n;
  assign oth_tc = cfg.port_cfg[PORT][~bank].tc_ns;
  assign oth_phase = cfg.port_cfg[PORT][~bank].phase_ns;
  assign active_ok = (act_n >= N_W'(MIN_N)) && (act_n <= N_W'(MAX_N)) &&
      (act_tc >= TC_W'(MIN_TC_NS)) && (act_tc <= TC_W'(MAX_TC_NS));
  assign other_ok = (oth_n >= N_W'(MIN_N)) && (oth_n <= N_W'(MAX_N)) &&
      (oth_tc >= TC_W'(MIN_TC_NS)) && (oth_tc <= TC_W'(MAX_TC_NS));
  assign enabled = cfg.global_cfg.port_enable[PORT] && (running || active_ok);

  // Node time and steps
  gt_timer_measure u_measure (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptp_ns   (ptp_ns),
      .ptp_frac (ptp_frac),
      .ptp_step (ptp_step),
      .tmr      (tmr),
      .ptp_q3   (ptp_q3),
      .warm     (warm),
      .adv_q    (adv_q),
      .step_seen(step_seen),
      .step_full(step_full)
  );

  // Derivation
  gt_timer_derive u_derive (
      .clk           (clk),
      .rst_n         (rst_n),
      .enabled       (enabled),
      .running       (running),
      .start_pending (start_pending),
      .warm          (warm),
      .ptp_q3        (ptp_q3),
      .step_seen     (step_seen),
      .step_full     (step_full),
      .act_n         (act_n),
      .act_tc        (act_tc),
      .act_phase     (act_phase),
      .oth_n         (oth_n),
      .oth_tc        (oth_tc),
      .oth_phase     (oth_phase),
      .remain        (remain),
      .remain_new    (remain_new),
      .remain_whole  (remain_whole),
      .swap_now_based(swap_now_based),
      .swap_hit      (swap_hit),
      .bnd_valid     (bnd_valid),
      .bnd_swap      (bnd_swap),
      .accept        (accept),
      .div_state     (div_state),
      .div_kind      (div_kind),
      .div_id        (div_id),
      .to_next       (to_next),
      .swap_ready    (swap_ready),
      .swap_id       (swap_id),
      .swap_to_next  (swap_to_next),
      .step_acc_low  (step_acc_low),
      .step_ahead    (step_ahead),
      .class_ok_q    (class_ok_q),
      .class_j_q     (class_j_q),
      .class_hit_q   (class_hit_q),
      .step_start    (step_start),
      .start_enable  (start_enable),
      .start_swap    (start_swap),
      .in_classify   (in_classify)
  );

  // Time left and boundaries
  gt_timer_schedule u_schedule (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_enable   (cfg.global_cfg.port_enable[PORT]),
      .swap_arm      (cfg.swap_arm[PORT]),
      .swap_bcount   (cfg.swap_bcount[PORT]),
      .enabled       (enabled),
      .other_ok      (other_ok),
      .act_n         (act_n),
      .act_tc        (act_tc),
      .oth_n         (oth_n),
      .oth_tc        (oth_tc),
      .adv_q         (adv_q),
      .div_state     (div_state),
      .div_kind      (div_kind),
      .div_id        (div_id),
      .to_next       (to_next),
      .swap_ready    (swap_ready),
      .swap_id       (swap_id),
      .swap_to_next  (swap_to_next),
      .step_acc_low  (step_acc_low),
      .step_ahead    (step_ahead),
      .class_ok_q    (class_ok_q),
      .class_j_q     (class_j_q),
      .class_hit_q   (class_hit_q),
      .step_start    (step_start),
      .start_enable  (start_enable),
      .start_swap    (start_swap),
      .in_classify   (in_classify),
      .tmr           (tmr),
      .running       (running),
      .bank          (bank),
      .start_pending (start_pending),
      .remain        (remain),
      .remain_new    (remain_new),
      .remain_whole  (remain_whole),
      .swap_now_based(swap_now_based),
      .swap_hit      (swap_hit),
      .bnd_valid     (bnd_valid),
      .bnd_swap      (bnd_swap),
      .accept        (accept),
      .swap_event    (swap_event),
      .swap_break    (swap_break),
      .resync_event  (resync_event)
  );

  assign stat.resync = resync_event;

endmodule
