// Loop half of the carrier PLL, laid out on its own. It takes the block sums of
// lcr_pll_error, and at edge 8 the delay-compensated PI filter writes the phase step and
// the integrator while the acquisition sequencer steps. The sequencer also takes the
// FLL's hand-off and parks the loop in holdover during fades.

module lcr_pll_filter (
    clk,
    rst_n,
    rot_valid_s5,
    rot_gap_s5,
    rot_commit_s5,
    pll_err_sum_s7,
    pll_sens_total,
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
  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);

  input clk;
  input rst_n;
  input rot_valid_s5;
  input rot_gap_s5;
  input rot_commit_s5;
  input signed [SUM_W-1:0] pll_err_sum_s7;
  input signed [SUM_W-1:0] pll_sens_total;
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
  output [LCR_STATE_W-1:0] pll_state;
  output pll_gear_trk;
  output pll_lock_clear;
  output pll_handoff_ack;
  output pll_hold;
  output pll_stale;
  output pll_agc_restart;
  output pll_fll_restart;

  // slot sideband
  reg pll_valid_s6;
  reg pll_gap_s6;
  reg pll_commit_s6;
  reg pll_valid_s7;
  reg pll_gap_s7;
  reg pll_commit_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_valid_s6  <= 1'b0;
      pll_gap_s6    <= 1'b0;
      pll_commit_s6 <= 1'b0;
      pll_valid_s7  <= 1'b0;
      pll_gap_s7    <= 1'b0;
      pll_commit_s7 <= 1'b0;
    end else begin
      pll_valid_s6  <= rot_valid_s5;
      pll_gap_s6    <= rot_gap_s5;
      pll_commit_s6 <= rot_commit_s5;
      pll_valid_s7  <= pll_valid_s6;
      pll_gap_s7    <= pll_gap_s6;
      pll_commit_s7 <= pll_commit_s6;
    end
  end

  // loop filter
  wire pll_loop_run;
  wire pll_nu_clear;
  wire pll_trk_next;

  lcr_pll_loop #(
      .LANES(LANES)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_sens_total  (pll_sens_total),
      .pll_commit_s6   (pll_commit_s6),
      .pll_loop_run    (pll_loop_run),
      .pll_nu_clear    (pll_nu_clear),
      .pll_trk_next    (pll_trk_next),
      .pll_handoff_ack (pll_handoff_ack),
      .fll_f_fll       (fll_f_fll),
      .fll_handoff_step(fll_handoff_step),
      .csr_freq_clamp  (csr_freq_clamp),
      .csr_comp_m      (csr_comp_m),
      .csr_kp_acq_mant (csr_kp_acq_mant),
      .csr_kp_acq_exp  (csr_kp_acq_exp),
      .csr_ki_acq_mant (csr_ki_acq_mant),
      .csr_ki_acq_exp  (csr_ki_acq_exp),
      .csr_kp_trk_mant (csr_kp_trk_mant),
      .csr_kp_trk_exp  (csr_kp_trk_exp),
      .csr_ki_trk_mant (csr_ki_trk_mant),
      .csr_ki_trk_exp  (csr_ki_trk_exp),
      .pll_delta       (pll_delta),
      .pll_nu          (pll_nu)
  );

  // sequencer
  lcr_pll_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .pll_valid_s7   (pll_valid_s7),
      .pll_gap_s7     (pll_gap_s7),
      .pll_commit_s6  (pll_commit_s6),
      .pll_commit_s7  (pll_commit_s7),
      .csr_fll_disable(csr_fll_disable),
      .csr_gear       (csr_gear),
      .csr_gear_dwell (csr_gear_dwell),
      .csr_acq_timeout(csr_acq_timeout),
      .csr_unlock_n   (csr_unlock_n),
      .csr_hold_limit (csr_hold_limit),
      .csr_grace      (csr_grace),
      .csr_enable     (csr_enable),
      .csr_reacquire  (csr_reacquire),
      .ing_running    (ing_running),
      .agc_settled    (agc_settled),
      .agc_fade       (agc_fade),
      .dec_locked     (dec_locked),
      .fll_handoff_req(fll_handoff_req),
      .pll_loop_run   (pll_loop_run),
      .pll_nu_clear   (pll_nu_clear),
      .pll_trk_next   (pll_trk_next),
      .pll_state      (pll_state),
      .pll_gear_trk   (pll_gear_trk),
      .pll_lock_clear (pll_lock_clear),
      .pll_handoff_ack(pll_handoff_ack),
      .pll_hold       (pll_hold),
      .pll_stale      (pll_stale),
      .pll_agc_restart(pll_agc_restart),
      .pll_fll_restart(pll_fll_restart)
  );

endmodule
