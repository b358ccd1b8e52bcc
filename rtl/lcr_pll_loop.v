// Block sums and PI filter of the carrier loop. Edge 7 adds up the lane errors and
// sensitivities and picks the gains of the gear that the next filter step will use. Edge
// 8 saturates the compensated error from lcr_pll_comp and writes delta and nu, holding
// f_fll + nu within FREQ_CLAMP, and a hand-off from the FLL moves f_fll into nu.

module lcr_pll_loop (
    clk,
    rst_n,
    pll_eps_s6,
    pll_sens_s6,
    pll_commit_s6,
    pll_loop_run,
    pll_nu_clear,
    pll_trk_next,
    pll_handoff_ack,
    fll_f_fll,
    fll_handoff_step,
    csr_freq_clamp,
    csr_comp_m,
    csr_kp_acq_mant,
    csr_kp_acq_exp,
    csr_ki_acq_mant,
    csr_ki_acq_exp,
    csr_kp_trk_mant,
    csr_kp_trk_exp,
    csr_ki_trk_mant,
    csr_ki_trk_exp,
    pll_delta,
    pll_nu,
    pll_sens_sum_s7
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);
  localparam integer EC_DIFF_W = LCR_SHAT_W + LCR_DSUM_W + 1 - LCR_COMP_SHIFT;
  localparam integer GAIN_W = LCR_KMANT_W + (1 << LCR_KEXP_W) - 1;
  localparam integer DELTA_FULL_W = LCR_PHASE_W + LCR_GAIN_RND;
  localparam integer NU_FULL_W = LCR_NU_W + LCR_GAIN_RND;
  localparam integer DV_FULL_W = LCR_EC_W + GAIN_W + 1;
  localparam integer DV_W = DV_FULL_W - LCR_GAIN_RND;
  localparam integer NU_FRAC_W = LCR_NU_W - LCR_FREQ_W;
  localparam integer CLAMP_W = LCR_FREQ_W + 2;

  localparam signed [EC_DIFF_W-1:0] EC_MAX = (1 << (LCR_EC_W - 1)) - 1;
  localparam signed [EC_DIFF_W-1:0] EC_MIN = -(1 << (LCR_EC_W - 1));
  localparam signed [DELTA_FULL_W-1:0] DELTA_HALF = 1 << (LCR_GAIN_RND - 1);
  localparam [LCR_GAIN_RND-1:0] NU_HALF = 1 << (LCR_GAIN_RND - 1);
  localparam signed [DV_FULL_W-1:0] DV_HALF = 1 << (LCR_GAIN_RND - 1);

  input clk;
  input rst_n;
  input [LANES*LCR_EPS_W-1:0] pll_eps_s6;
  input [LANES*LCR_SENS_W-1:0] pll_sens_s6;
  input pll_commit_s6;
  input pll_loop_run;
  input pll_nu_clear;
  input pll_trk_next;
  input pll_handoff_ack;
  input [LCR_FREQ_W-1:0] fll_f_fll;
  input [LCR_FREQ_W-1:0] fll_handoff_step;
  input [LCR_FREQ_W-1:0] csr_freq_clamp;
  input [LCR_COMPM_W-1:0] csr_comp_m;
  input [LCR_KMANT_W-1:0] csr_kp_acq_mant;
  input [LCR_KEXP_W-1:0] csr_kp_acq_exp;
  input [LCR_KMANT_W-1:0] csr_ki_acq_mant;
  input [LCR_KEXP_W-1:0] csr_ki_acq_exp;
  input [LCR_KMANT_W-1:0] csr_kp_trk_mant;
  input [LCR_KEXP_W-1:0] csr_kp_trk_exp;
  input [LCR_KMANT_W-1:0] csr_ki_trk_mant;
  input [LCR_KEXP_W-1:0] csr_ki_trk_exp;
  output reg [LCR_PHASE_W-1:0] pll_delta;
  output reg [LCR_NU_W-1:0] pll_nu;
  output reg [SUM_W-1:0] pll_sens_sum_s7;

  integer lane;

  // active copies
  // The gains are picked at edge 7 for use at edge 8, so they load at edge 7.
  reg [LCR_KMANT_W-1:0] pll_kp_acq_mant_active;
  reg [LCR_KEXP_W-1:0] pll_kp_acq_exp_active;
  reg [LCR_KMANT_W-1:0] pll_ki_acq_mant_active;
  reg [LCR_KEXP_W-1:0] pll_ki_acq_exp_active;
  reg [LCR_KMANT_W-1:0] pll_kp_trk_mant_active;
  reg [LCR_KEXP_W-1:0] pll_kp_trk_exp_active;
  reg [LCR_KMANT_W-1:0] pll_ki_trk_mant_active;
  reg [LCR_KEXP_W-1:0] pll_ki_trk_exp_active;
  reg [LCR_FREQ_W-1:0] pll_freq_clamp_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_kp_acq_mant_active <= LCR_RST_KP_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_kp_acq_exp_active  <= LCR_RST_KP_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
      pll_ki_acq_mant_active <= LCR_RST_KI_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_ki_acq_exp_active  <= LCR_RST_KI_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
      pll_kp_trk_mant_active <= LCR_RST_KP_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_kp_trk_exp_active  <= LCR_RST_KP_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
      pll_ki_trk_mant_active <= LCR_RST_KI_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_ki_trk_exp_active  <= LCR_RST_KI_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
      pll_freq_clamp_active  <= LCR_RST_FREQ_CLAMP[LCR_FREQ_W-1:0];
    end else if (pll_commit_s6) begin
      pll_kp_acq_mant_active <= csr_kp_acq_mant;
      pll_kp_acq_exp_active  <= csr_kp_acq_exp;
      pll_ki_acq_mant_active <= csr_ki_acq_mant;
      pll_ki_acq_exp_active  <= csr_ki_acq_exp;
      pll_kp_trk_mant_active <= csr_kp_trk_mant;
      pll_kp_trk_exp_active  <= csr_kp_trk_exp;
      pll_ki_trk_mant_active <= csr_ki_trk_mant;
      pll_ki_trk_exp_active  <= csr_ki_trk_exp;
      pll_freq_clamp_active  <= csr_freq_clamp;
    end
  end

  wire [LCR_KMANT_W-1:0] pll_kp_acq_mant_used =
      pll_commit_s6 ? csr_kp_acq_mant : pll_kp_acq_mant_active;
  wire [LCR_KEXP_W-1:0] pll_kp_acq_exp_used =
      pll_commit_s6 ? csr_kp_acq_exp : pll_kp_acq_exp_active;
  wire [LCR_KMANT_W-1:0] pll_ki_acq_mant_used =
      pll_commit_s6 ? csr_ki_acq_mant : pll_ki_acq_mant_active;
  wire [LCR_KEXP_W-1:0] pll_ki_acq_exp_used =
      pll_commit_s6 ? csr_ki_acq_exp : pll_ki_acq_exp_active;
  wire [LCR_KMANT_W-1:0] pll_kp_trk_mant_used =
      pll_commit_s6 ? csr_kp_trk_mant : pll_kp_trk_mant_active;
  wire [LCR_KEXP_W-1:0] pll_kp_trk_exp_used =
      pll_commit_s6 ? csr_kp_trk_exp : pll_kp_trk_exp_active;
  wire [LCR_KMANT_W-1:0] pll_ki_trk_mant_used =
      pll_commit_s6 ? csr_ki_trk_mant : pll_ki_trk_mant_active;
  wire [LCR_KEXP_W-1:0] pll_ki_trk_exp_used =
      pll_commit_s6 ? csr_ki_trk_exp : pll_ki_trk_exp_active;

  // block sums
  reg signed [SUM_W-1:0] pll_err_total;
  reg signed [SUM_W-1:0] pll_sens_total;

  always @(*) begin
    pll_err_total  = {SUM_W{1'b0}};
    pll_sens_total = {SUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pll_err_total = pll_err_total + {
        {(SUM_W - LCR_EPS_W) {pll_eps_s6[lane*LCR_EPS_W+LCR_EPS_W-1]}},
        pll_eps_s6[lane*LCR_EPS_W+:LCR_EPS_W]
      };
      pll_sens_total = pll_sens_total + {
        {(SUM_W - LCR_SENS_W) {pll_sens_s6[lane*LCR_SENS_W+LCR_SENS_W-1]}},
        pll_sens_s6[lane*LCR_SENS_W+:LCR_SENS_W]
      };
    end
  end

  // edge 7 registers
  reg signed [SUM_W-1:0] pll_err_sum_s7;
  reg [LCR_KMANT_W-1:0] pll_kp_mant_s7;
  reg [LCR_KEXP_W-1:0] pll_kp_exp_s7;
  reg [LCR_KMANT_W-1:0] pll_ki_mant_s7;
  reg [LCR_KEXP_W-1:0] pll_ki_exp_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_err_sum_s7 <= {SUM_W{1'b0}};
      pll_kp_mant_s7 <= LCR_RST_KP_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_kp_exp_s7  <= LCR_RST_KP_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
      pll_ki_mant_s7 <= LCR_RST_KI_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      pll_ki_exp_s7  <= LCR_RST_KI_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
    end else begin
      pll_err_sum_s7 <= pll_err_total;
      pll_kp_mant_s7 <= pll_trk_next ? pll_kp_trk_mant_used : pll_kp_acq_mant_used;
      pll_kp_exp_s7  <= pll_trk_next ? pll_kp_trk_exp_used : pll_kp_acq_exp_used;
      pll_ki_mant_s7 <= pll_trk_next ? pll_ki_trk_mant_used : pll_ki_acq_mant_used;
      pll_ki_exp_s7  <= pll_trk_next ? pll_ki_trk_exp_used : pll_ki_acq_exp_used;
    end
  end

  // delay compensation
  wire signed [EC_DIFF_W-1:0] pll_err_diff;
  reg signed [DV_W-1:0] pll_dv;

  lcr_pll_comp #(
      .LANES(LANES)
  ) u_comp (
      .clk           (clk),
      .rst_n         (rst_n),
      .pll_commit_s6 (pll_commit_s6),
      .csr_comp_m    (csr_comp_m),
      .pll_sens_total(pll_sens_total),
      .pll_err_sum_s7(pll_err_sum_s7),
      .pll_dq_last   (pll_delta[LCR_PHASE_W-1:LCR_DQ_SHIFT]),
      .pll_dv_last   (pll_dv),
      .pll_err_diff  (pll_err_diff)
  );

  // PI filter
  // The gain is shifted before the product because it comes from registers. The
  // products take the low bits of E - X, and a saturated E_c picks results formed
  // beside them from the limits, to keep the clamp out of the loop.
  wire [GAIN_W-1:0] pll_kp_gain = {{(GAIN_W - LCR_KMANT_W) {1'b0}}, pll_kp_mant_s7} << pll_kp_exp_s7;
  wire [GAIN_W-1:0] pll_ki_gain = {{(GAIN_W - LCR_KMANT_W) {1'b0}}, pll_ki_mant_s7} << pll_ki_exp_s7;
  wire signed [GAIN_W:0] pll_kp_factor = {1'b0, pll_kp_gain};
  wire signed [GAIN_W:0] pll_ki_factor = {1'b0, pll_ki_gain};

  wire signed [LCR_EC_W-1:0] pll_err_wrap = pll_err_diff[LCR_EC_W-1:0];
  wire pll_err_high = (pll_err_diff > EC_MAX);
  wire pll_err_low = (pll_err_diff < EC_MIN);

  // The low bits of the filter sums are rounded away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DELTA_FULL_W-1:0] pll_delta_full = pll_err_wrap * pll_kp_factor + DELTA_HALF;
  wire signed [DELTA_FULL_W-1:0] pll_delta_high = EC_MAX * pll_kp_factor + DELTA_HALF;
  wire signed [DELTA_FULL_W-1:0] pll_delta_low = EC_MIN * pll_kp_factor + DELTA_HALF;

  wire signed [NU_FULL_W-1:0] pll_nu_base = $signed({pll_nu, NU_HALF});
  wire signed [NU_FULL_W-1:0] pll_nu_full = pll_nu_base + pll_err_wrap * pll_ki_factor;
  wire signed [NU_FULL_W-1:0] pll_nu_high = pll_nu_base + EC_MAX * pll_ki_factor;
  wire signed [NU_FULL_W-1:0] pll_nu_low = pll_nu_base + EC_MIN * pll_ki_factor;

  // The integrator step itself, unwrapped, feeds the compensation.
  wire signed [DV_FULL_W-1:0] pll_dv_full = pll_err_wrap * pll_ki_factor + DV_HALF;
  wire signed [DV_FULL_W-1:0] pll_dv_high = EC_MAX * pll_ki_factor + DV_HALF;
  wire signed [DV_FULL_W-1:0] pll_dv_low = EC_MIN * pll_ki_factor + DV_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LCR_PHASE_W-1:0] pll_delta_next;
  reg [LCR_NU_W-1:0] pll_nu_next;
  reg signed [DV_W-1:0] pll_dv_next;

  always @(*) begin
    if (pll_err_high) begin
      pll_delta_next = pll_delta_high[DELTA_FULL_W-1:LCR_GAIN_RND];
      pll_nu_next = pll_nu_high[NU_FULL_W-1:LCR_GAIN_RND];
      pll_dv_next = pll_dv_high[DV_FULL_W-1:LCR_GAIN_RND];
    end else if (pll_err_low) begin
      pll_delta_next = pll_delta_low[DELTA_FULL_W-1:LCR_GAIN_RND];
      pll_nu_next = pll_nu_low[NU_FULL_W-1:LCR_GAIN_RND];
      pll_dv_next = pll_dv_low[DV_FULL_W-1:LCR_GAIN_RND];
    end else begin
      pll_delta_next = pll_delta_full[DELTA_FULL_W-1:LCR_GAIN_RND];
      pll_nu_next = pll_nu_full[NU_FULL_W-1:LCR_GAIN_RND];
      pll_dv_next = pll_dv_full[DV_FULL_W-1:LCR_GAIN_RND];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dv <= {DV_W{1'b0}};
    end else begin
      pll_dv <= (pll_loop_run && !pll_nu_clear) ? pll_dv_next : {DV_W{1'b0}};
    end
  end

  // frequency clamp
  // The check reads nu and f_fll from before the step, so it stays off the recurrence and
  // the integrator can pass the limit by one step at most. FREQ_CLAMP is read as unsigned.
  wire signed [CLAMP_W-1:0] pll_nu_hi = {
    {(CLAMP_W - LCR_FREQ_W) {pll_nu[LCR_NU_W-1]}}, pll_nu[LCR_NU_W-1:NU_FRAC_W]
  };
  wire signed [CLAMP_W-1:0] pll_f_fll = {
    {(CLAMP_W - LCR_FREQ_W) {fll_f_fll[LCR_FREQ_W-1]}}, fll_f_fll
  };
  wire signed [CLAMP_W-1:0] pll_clamp = {{(CLAMP_W - LCR_FREQ_W) {1'b0}}, pll_freq_clamp_active};
  wire signed [CLAMP_W-1:0] pll_freq_total = pll_nu_hi + pll_f_fll;
  wire pll_over_clamp = (pll_freq_total > pll_clamp);
  wire pll_under_clamp = (pll_freq_total < -pll_clamp);

  // Only the low 32 bits of the limits are kept, as for any step of the wrapping nu.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CLAMP_W-1:0] pll_limit_high = pll_clamp - pll_f_fll;
  wire signed [CLAMP_W-1:0] pll_limit_low = -pll_clamp - pll_f_fll;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LCR_NU_W-1:0] pll_nu_step;

  always @(*) begin
    if (pll_over_clamp) begin
      pll_nu_step = {pll_limit_high[LCR_FREQ_W-1:0], {NU_FRAC_W{1'b0}}};
    end else if (pll_under_clamp) begin
      pll_nu_step = {pll_limit_low[LCR_FREQ_W-1:0], {NU_FRAC_W{1'b0}}};
    end else begin
      pll_nu_step = pll_nu_next;
    end
  end

  // hand-off
  wire [LCR_FREQ_W-1:0] pll_nu_hi_handoff =
      pll_nu[LCR_NU_W-1:NU_FRAC_W] + fll_f_fll + fll_handoff_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_delta <= {LCR_PHASE_W{1'b0}};
      pll_nu    <= {LCR_NU_W{1'b0}};
    end else begin
      pll_delta <= pll_loop_run ? pll_delta_next : {LCR_PHASE_W{1'b0}};
      if (pll_nu_clear) begin
        pll_nu <= {LCR_NU_W{1'b0}};
      end else if (pll_handoff_ack) begin
        pll_nu <= {pll_nu_hi_handoff, pll_nu[NU_FRAC_W-1:0]};
      end else if (pll_loop_run) begin
        pll_nu <= pll_nu_step;
      end
    end
  end

  // block sensitivity for the lock detector
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_sens_sum_s7 <= {SUM_W{1'b0}};
    end else begin
      pll_sens_sum_s7 <= pll_sens_total;
    end
  end

endmodule
