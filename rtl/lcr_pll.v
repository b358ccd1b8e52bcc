// Carrier PLL. Every lane forms its phase error and sensitivity at edge 6, the loop sums
// them and scales the sensitivity by the gains at edge 7, and at edge 8 the delay-compensated PI filter
// writes the phase step and the integrator while the acquisition sequencer steps. The
// detectors and lane sums sit in lcr_pll_error and the rest in lcr_pll_filter, so that
// each half can be laid out as a run of its own.

module lcr_pll (
    clk,
    rst_n,
    rot_valid_s5,
    rot_first_s5,
    rot_gap_s5,
    rot_commit_s5,
    rot_data_s5,
    csr_det_linear,
    csr_fll_disable,
    csr_gear,
    csr_kp_acq_mant,
    csr_kp_acq_exp,
    csr_ki_acq_mant,
    csr_ki_acq_exp,
    csr_kp_trk_mant,
    csr_kp_trk_exp,
    csr_ki_trk_mant,
    csr_ki_trk_exp,
    csr_comp_m,
    csr_gear_dwell,
    csr_acq_timeout,
    csr_unlock_n,
    csr_enable,
    csr_reacquire,
    ing_running,
    agc_settled,
    dec_locked,
    agc_fade,
    fll_f_fll,
    fll_handoff_req,
    fll_handoff_step,
    csr_freq_clamp,
    csr_hold_limit,
    csr_grace,
    pll_delta,
    pll_nu,
    pll_sens_s6,
    pll_power_s6,
    pll_cross_s6,
    pll_sens_sum_s7,
    pll_state,
    pll_gear_trk,
    pll_lock_clear,
    pll_handoff_ack,
    pll_hold,
    pll_stale,
    pll_agc_restart,
    pll_fll_restart
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEAR_W = 2;
  localparam integer DWELL_W = 16;
  localparam integer TIMEOUT_W = 24;
  localparam integer UNLOCK_W = 16;
  localparam integer GRACE_W = 16;
  localparam integer SENS_SUM_W = LCR_SENS_W + $clog2(LANES);
  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);

  input clk;
  input rst_n;
  input rot_valid_s5;
  // The loop treats the first slot of a stream like any other.
  /* verilator lint_off UNUSEDSIGNAL */
  input rot_first_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input rot_gap_s5;
  input rot_commit_s5;
  input [LANES*LCR_LANE_SMP_W-1:0] rot_data_s5;
  input csr_det_linear;
  input csr_fll_disable;
  input [GEAR_W-1:0] csr_gear;
  input [LCR_KMANT_W-1:0] csr_kp_acq_mant;
  input [LCR_KEXP_W-1:0] csr_kp_acq_exp;
  input [LCR_KMANT_W-1:0] csr_ki_acq_mant;
  input [LCR_KEXP_W-1:0] csr_ki_acq_exp;
  input [LCR_KMANT_W-1:0] csr_kp_trk_mant;
  input [LCR_KEXP_W-1:0] csr_kp_trk_exp;
  input [LCR_KMANT_W-1:0] csr_ki_trk_mant;
  input [LCR_KEXP_W-1:0] csr_ki_trk_exp;
  input [LCR_COMPM_W-1:0] csr_comp_m;
  input [DWELL_W-1:0] csr_gear_dwell;
  input [TIMEOUT_W-1:0] csr_acq_timeout;
  input [UNLOCK_W-1:0] csr_unlock_n;
  input csr_enable;
  input csr_reacquire;
  input ing_running;
  input agc_settled;
  input dec_locked;
  input agc_fade;
  input [LCR_FREQ_W-1:0] fll_f_fll;
  input fll_handoff_req;
  input [LCR_FREQ_W-1:0] fll_handoff_step;
  input [LCR_FREQ_W-1:0] csr_freq_clamp;
  input [LCR_HOLD_LIMIT_W-1:0] csr_hold_limit;
  input [GRACE_W-1:0] csr_grace;
  output [LCR_PHASE_W-1:0] pll_delta;
  output [LCR_NU_W-1:0] pll_nu;
  output [LANES*LCR_SENS_W-1:0] pll_sens_s6;
  output [LANES*LCR_POWER_W-1:0] pll_power_s6;
  output [LANES*LCR_CROSS_W-1:0] pll_cross_s6;
  output [SENS_SUM_W-1:0] pll_sens_sum_s7;
  output [LCR_STATE_W-1:0] pll_state;
  output pll_gear_trk;
  output pll_lock_clear;
  output pll_handoff_ack;
  output pll_hold;
  output pll_stale;
  output pll_agc_restart;
  output pll_fll_restart;

  // error half
  wire signed [SUM_W-1:0] pll_err_sum_s7;
  wire signed [SUM_W-1:0] pll_sens_total;

  lcr_pll_error #(
      .LANES(LANES)
  ) u_error (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_commit_s5  (rot_commit_s5),
      .rot_data_s5    (rot_data_s5),
      .csr_det_linear (csr_det_linear),
      .pll_sens_s6    (pll_sens_s6),
      .pll_power_s6   (pll_power_s6),
      .pll_cross_s6   (pll_cross_s6),
      .pll_err_sum_s7 (pll_err_sum_s7),
      .pll_sens_total (pll_sens_total),
      .pll_sens_sum_s7(pll_sens_sum_s7)
  );

  // loop half
  lcr_pll_filter #(
      .LANES(LANES)
  ) u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .rot_valid_s5    (rot_valid_s5),
      .rot_gap_s5      (rot_gap_s5),
      .rot_commit_s5   (rot_commit_s5),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_sens_total  (pll_sens_total),
      .csr_fll_disable (csr_fll_disable),
      .csr_gear        (csr_gear),
      .csr_kp_acq_mant (csr_kp_acq_mant),
      .csr_kp_acq_exp  (csr_kp_acq_exp),
      .csr_ki_acq_mant (csr_ki_acq_mant),
      .csr_ki_acq_exp  (csr_ki_acq_exp),
      .csr_kp_trk_mant (csr_kp_trk_mant),
      .csr_kp_trk_exp  (csr_kp_trk_exp),
      .csr_ki_trk_mant (csr_ki_trk_mant),
      .csr_ki_trk_exp  (csr_ki_trk_exp),
      .csr_comp_m      (csr_comp_m),
      .csr_gear_dwell  (csr_gear_dwell),
      .csr_acq_timeout (csr_acq_timeout),
      .csr_unlock_n    (csr_unlock_n),
      .csr_enable      (csr_enable),
      .csr_reacquire   (csr_reacquire),
      .ing_running     (ing_running),
      .agc_settled     (agc_settled),
      .dec_locked      (dec_locked),
      .agc_fade        (agc_fade),
      .fll_f_fll       (fll_f_fll),
      .fll_handoff_req (fll_handoff_req),
      .fll_handoff_step(fll_handoff_step),
      .csr_freq_clamp  (csr_freq_clamp),
      .csr_hold_limit  (csr_hold_limit),
      .csr_grace       (csr_grace),
      .pll_delta       (pll_delta),
      .pll_nu          (pll_nu),
      .pll_state       (pll_state),
      .pll_gear_trk    (pll_gear_trk),
      .pll_lock_clear  (pll_lock_clear),
      .pll_handoff_ack (pll_handoff_ack),
      .pll_hold        (pll_hold),
      .pll_stale       (pll_stale),
      .pll_agc_restart (pll_agc_restart),
      .pll_fll_restart (pll_fll_restart)
  );

endmodule
