// Block sums and PI filter of the carrier loop. Edge 7 adds up the lane errors and
// sensitivities, picks the gains of the gear that the next filter step will use and forms
// the scaled sensitivities in lcr_pll_comp. Edge 8 writes delta and nu from two filter sums
// with the compensation folded in, holding f_fll + nu within FREQ_CLAMP, and a hand-off
// from the FLL moves f_fll into nu.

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
    pll_nu
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);
  localparam integer PART_W = LCR_DSUM_W;
  localparam integer GAIN_FIELDS_W = 4 * (LCR_KMANT_W + LCR_KEXP_W);
  localparam integer KCOMP_FIELDS_W = 4 * LCR_KCOMP_W;
  localparam integer PROP_ERR_W = LCR_TP_W - LCR_COMP_SHIFT;
  localparam integer INT_ERR_W = LCR_TI_SH_W - LCR_COMP_SHIFT;
  localparam integer NU_SUM_W = LCR_NU_W + LCR_FILT_RND;
  localparam integer NU_FRAC_W = LCR_NU_W - LCR_FREQ_W;
  localparam integer CLAMP_W = LCR_FREQ_W + 2;

  localparam [LCR_KMANT_W-1:0] KP_ACQ_MANT_RST = LCR_RST_KP_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
  localparam [LCR_KEXP_W-1:0] KP_ACQ_EXP_RST = LCR_RST_KP_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
  localparam [LCR_KMANT_W-1:0] KI_ACQ_MANT_RST = LCR_RST_KI_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
  localparam [LCR_KEXP_W-1:0] KI_ACQ_EXP_RST = LCR_RST_KI_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
  localparam [LCR_KMANT_W-1:0] KP_TRK_MANT_RST = LCR_RST_KP_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
  localparam [LCR_KEXP_W-1:0] KP_TRK_EXP_RST = LCR_RST_KP_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
  localparam [LCR_KMANT_W-1:0] KI_TRK_MANT_RST = LCR_RST_KI_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
  localparam [LCR_KEXP_W-1:0] KI_TRK_EXP_RST = LCR_RST_KI_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
  localparam [LCR_COMPM_W-1:0] COMP_M_RST = LCR_RST_COMP[LCR_COMPM_W-1:0];
  localparam [LCR_KCOMP_W-1:0] KCOMP_P_ACQ_RST = COMP_M_RST * KP_ACQ_MANT_RST;
  localparam [LCR_KCOMP_W-1:0] KCOMP_I_ACQ_RST = COMP_M_RST * KI_ACQ_MANT_RST;
  localparam [LCR_KCOMP_W-1:0] KCOMP_P_TRK_RST = COMP_M_RST * KP_TRK_MANT_RST;
  localparam [LCR_KCOMP_W-1:0] KCOMP_I_TRK_RST = COMP_M_RST * KI_TRK_MANT_RST;
  localparam [GAIN_FIELDS_W-1:0] GAINS_RST = {
    KP_ACQ_MANT_RST,
    KP_ACQ_EXP_RST,
    KI_ACQ_MANT_RST,
    KI_ACQ_EXP_RST,
    KP_TRK_MANT_RST,
    KP_TRK_EXP_RST,
    KI_TRK_MANT_RST,
    KI_TRK_EXP_RST
  };
  localparam [KCOMP_FIELDS_W-1:0] KCOMP_RST = {
    KCOMP_P_ACQ_RST, KCOMP_I_ACQ_RST, KCOMP_P_TRK_RST, KCOMP_I_TRK_RST
  };

  localparam [LCR_FILT_RND-1:0] FILT_HALF = 1 << (LCR_FILT_RND - 1);
  localparam signed [LCR_TP_W-1:0] PROP_HALF = 1 << (LCR_FILT_RND - 1);
  localparam signed [LCR_TI_SH_W-1:0] INT_HALF = 1 << (LCR_FILT_RND - 1);
  localparam signed [LCR_DV_W-1:0] DV_MAX = {1'b0, {(LCR_DV_W - 1) {1'b1}}};
  localparam signed [LCR_DV_W-1:0] DV_MIN = {1'b1, {(LCR_DV_W - 1) {1'b0}}};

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

  integer lane;

  // prepared gain products
  // They follow the shadow registers one clock behind. The shadows do not change from the
  // COMMIT write at edge e until the commit ends at edge e + 8, and the marker reaches edge
  // 7 at edge e + 7, so the products are those of its own commit when it arrives.
  reg [LCR_KCOMP_W-1:0] pll_kcomp_p_acq;
  reg [LCR_KCOMP_W-1:0] pll_kcomp_i_acq;
  reg [LCR_KCOMP_W-1:0] pll_kcomp_p_trk;
  reg [LCR_KCOMP_W-1:0] pll_kcomp_i_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_kcomp_p_acq <= KCOMP_P_ACQ_RST;
      pll_kcomp_i_acq <= KCOMP_I_ACQ_RST;
      pll_kcomp_p_trk <= KCOMP_P_TRK_RST;
      pll_kcomp_i_trk <= KCOMP_I_TRK_RST;
    end else begin
      pll_kcomp_p_acq <= csr_comp_m * csr_kp_acq_mant;
      pll_kcomp_i_acq <= csr_comp_m * csr_ki_acq_mant;
      pll_kcomp_p_trk <= csr_comp_m * csr_kp_trk_mant;
      pll_kcomp_i_trk <= csr_comp_m * csr_ki_trk_mant;
    end
  end

  // active copies
  // The gains are picked at edge 7 for use at edge 8, so they load at edge 7.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_FIELDS_W-1:0] pll_gains_active;
  wire [KCOMP_FIELDS_W-1:0] pll_kcomp_active;
  wire [LCR_FREQ_W-1:0] pll_freq_clamp_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_FIELDS_W-1:0] pll_gains_used;
  wire [KCOMP_FIELDS_W-1:0] pll_kcomp_used;
  wire [LCR_FREQ_W-1:0] pll_freq_clamp_active;

  lcr_commit_reg #(
      .WIDTH      (GAIN_FIELDS_W),
      .RESET_VALUE(GAINS_RST)
  ) u_gains_commit (
      .clk(clk),
      .rst_n(rst_n),
      .commit(pll_commit_s6),
      .shadow({
        csr_kp_acq_mant,
        csr_kp_acq_exp,
        csr_ki_acq_mant,
        csr_ki_acq_exp,
        csr_kp_trk_mant,
        csr_kp_trk_exp,
        csr_ki_trk_mant,
        csr_ki_trk_exp
      }),
      .active(pll_gains_active),
      .used(pll_gains_used)
  );

  lcr_commit_reg #(
      .WIDTH      (KCOMP_FIELDS_W),
      .RESET_VALUE(KCOMP_RST)
  ) u_kcomp_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(pll_commit_s6),
      .shadow({pll_kcomp_p_acq, pll_kcomp_i_acq, pll_kcomp_p_trk, pll_kcomp_i_trk}),
      .active(pll_kcomp_active),
      .used  (pll_kcomp_used)
  );

  lcr_commit_reg #(
      .WIDTH      (LCR_FREQ_W),
      .RESET_VALUE(LCR_RST_FREQ_CLAMP[LCR_FREQ_W-1:0])
  ) u_clamp_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(pll_commit_s6),
      .shadow(csr_freq_clamp),
      .active(pll_freq_clamp_active),
      .used  (pll_freq_clamp_used)
  );

  wire [LCR_KMANT_W-1:0] pll_kp_acq_mant_used;
  wire [ LCR_KEXP_W-1:0] pll_kp_acq_exp_used;
  wire [LCR_KMANT_W-1:0] pll_ki_acq_mant_used;
  wire [ LCR_KEXP_W-1:0] pll_ki_acq_exp_used;
  wire [LCR_KMANT_W-1:0] pll_kp_trk_mant_used;
  wire [ LCR_KEXP_W-1:0] pll_kp_trk_exp_used;
  wire [LCR_KMANT_W-1:0] pll_ki_trk_mant_used;
  wire [ LCR_KEXP_W-1:0] pll_ki_trk_exp_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_p_acq_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_i_acq_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_p_trk_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_i_trk_used;

  assign {
    pll_kp_acq_mant_used,
    pll_kp_acq_exp_used,
    pll_ki_acq_mant_used,
    pll_ki_acq_exp_used,
    pll_kp_trk_mant_used,
    pll_kp_trk_exp_used,
    pll_ki_trk_mant_used,
    pll_ki_trk_exp_used
  } = pll_gains_used;

  assign {pll_kcomp_p_acq_used, pll_kcomp_i_acq_used, pll_kcomp_p_trk_used, pll_kcomp_i_trk_used} =
      pll_kcomp_used;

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

  // gear of the next step
  wire [LCR_KMANT_W-1:0] pll_kp_mant_pick = pll_trk_next ? pll_kp_trk_mant_used : pll_kp_acq_mant_used;
  wire [LCR_KEXP_W-1:0] pll_kp_exp_pick = pll_trk_next ? pll_kp_trk_exp_used : pll_kp_acq_exp_used;
  wire [LCR_KMANT_W-1:0] pll_ki_mant_pick = pll_trk_next ? pll_ki_trk_mant_used : pll_ki_acq_mant_used;
  wire [LCR_KEXP_W-1:0] pll_ki_exp_pick = pll_trk_next ? pll_ki_trk_exp_used : pll_ki_acq_exp_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_p_pick =
      pll_trk_next ? pll_kcomp_p_trk_used : pll_kcomp_p_acq_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_i_pick =
      pll_trk_next ? pll_kcomp_i_trk_used : pll_kcomp_i_acq_used;

  wire [LCR_KSHIFT_W-1:0] pll_kp_gain = {{LCR_KEXP_MAX{1'b0}}, pll_kp_mant_pick} << pll_kp_exp_pick;
  wire [LCR_KSHIFT_W-1:0] pll_ki_gain = {{LCR_KEXP_MAX{1'b0}}, pll_ki_mant_pick} << pll_ki_exp_pick;

  // edge 7 registers
  reg signed [SUM_W-1:0] pll_err_sum_s7;
  reg [LCR_KSHIFT_W-1:0] pll_kp_gain_s7;
  reg [LCR_KSHIFT_W-1:0] pll_ki_gain_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_err_sum_s7 <= {SUM_W{1'b0}};
      pll_kp_gain_s7 <= {LCR_KSHIFT_W{1'b0}};
      pll_ki_gain_s7 <= {LCR_KSHIFT_W{1'b0}};
    end else begin
      pll_err_sum_s7 <= pll_err_total;
      pll_kp_gain_s7 <= pll_kp_gain;
      pll_ki_gain_s7 <= pll_ki_gain;
    end
  end

  // delay compensation
  wire signed [LCR_TP_W-1:0] pll_prop_scale_s7;
  wire signed [LCR_HS_SH_W-1:0] pll_int_scale_s7;
  wire signed [PART_W-1:0] pll_dq_part_s7;
  wire signed [LCR_DQ_W-1:0] pll_dq_last = pll_delta[LCR_PHASE_W-1:LCR_DQ_SHIFT];
  reg signed [LCR_DV_W-1:0] pll_dv;

  lcr_pll_comp #(
      .LANES(LANES),
      .SUM_W(SUM_W)
  ) u_comp (
      .clk              (clk),
      .rst_n            (rst_n),
      .pll_sens_total   (pll_sens_total),
      .pll_kcomp_prop   (pll_kcomp_p_pick),
      .pll_kcomp_int    (pll_kcomp_i_pick),
      .pll_kp_exp       (pll_kp_exp_pick),
      .pll_ki_exp       (pll_ki_exp_pick),
      .pll_dq_last      (pll_dq_last),
      .pll_dv_last      (pll_dv),
      .pll_prop_scale_s7(pll_prop_scale_s7),
      .pll_int_scale_s7 (pll_int_scale_s7),
      .pll_dq_part_s7   (pll_dq_part_s7)
  );

  // PI filter
  // Both filter sums are formed already shifted by their exponents, TP 2^KP_E modulo 2^61
  // and TI 2^KI_E whole, so one adder tree holds the products and the rounding. HP and HI
  // multiply the older part of D and the newest step apart, which leaves a single product
  // between the delta register and the sums.
  wire signed [PROP_ERR_W-1:0] pll_prop_err = $signed({1'b0, pll_kp_gain_s7}) * pll_err_sum_s7;
  wire signed [INT_ERR_W-1:0] pll_int_err = $signed({1'b0, pll_ki_gain_s7}) * pll_err_sum_s7;

  wire signed [LCR_TP_W-1:0] pll_prop_base = {pll_prop_err, {LCR_COMP_SHIFT{1'b0}}} + PROP_HALF;
  wire signed [LCR_TI_SH_W-1:0] pll_int_base = {pll_int_err, {LCR_COMP_SHIFT{1'b0}}} + INT_HALF;
  wire signed [NU_SUM_W-1:0] pll_nu_base = {
    pll_int_err[NU_SUM_W-LCR_COMP_SHIFT-1:0], {LCR_COMP_SHIFT{1'b0}}
  } + {pll_nu, FILT_HALF};

  // The low bits of the sums are rounded away, and nu joins the integrator sum, so the
  // step needs no adder of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LCR_TP_W-1:0] pll_prop_sum =
      pll_prop_base - pll_prop_scale_s7 * pll_dq_part_s7 - pll_prop_scale_s7 * pll_dq_last;
  wire signed [LCR_TI_SH_W-1:0] pll_int_sum =
      pll_int_base - pll_int_scale_s7 * pll_dq_part_s7 - pll_int_scale_s7 * pll_dq_last;
  wire signed [NU_SUM_W-1:0] pll_nu_sum =
      pll_nu_base - pll_int_scale_s7 * pll_dq_part_s7 - pll_int_scale_s7 * pll_dq_last;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LCR_PHASE_W-1:0] pll_delta_next = pll_prop_sum[LCR_TP_W-1:LCR_FILT_RND];

  // dv saturates when TI 2^KI_E + 2^28 leaves the range of 48 bits at 2^29.
  wire pll_int_sign = pll_int_sum[LCR_TI_SH_W-1];
  wire [LCR_TI_SH_W-NU_SUM_W-1:0] pll_int_high = pll_int_sum[LCR_TI_SH_W-2:NU_SUM_W-1];
  wire pll_dv_over = !pll_int_sign && (|pll_int_high);
  wire pll_dv_under = pll_int_sign && !(&pll_int_high);

  wire [LCR_NU_W-1:0] pll_nu_max = pll_nu + DV_MAX;
  wire [LCR_NU_W-1:0] pll_nu_min = pll_nu + DV_MIN;

  reg signed [LCR_DV_W-1:0] pll_dv_next;
  reg [LCR_NU_W-1:0] pll_nu_next;

  always @(*) begin
    if (pll_dv_over) begin
      pll_dv_next = DV_MAX;
      pll_nu_next = pll_nu_max;
    end else if (pll_dv_under) begin
      pll_dv_next = DV_MIN;
      pll_nu_next = pll_nu_min;
    end else begin
      pll_dv_next = pll_int_sum[NU_SUM_W-1:LCR_FILT_RND];
      pll_nu_next = pll_nu_sum[NU_SUM_W-1:LCR_FILT_RND];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dv <= {LCR_DV_W{1'b0}};
    end else begin
      pll_dv <= (pll_loop_run && !pll_nu_clear) ? pll_dv_next : {LCR_DV_W{1'b0}};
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

endmodule
