// PI filter of the carrier loop. Edge 7 takes the block error and sensitivity sums, picks
// the gains of the gear that the next filter step will use and forms the scaled
// sensitivities in lcr_pll_comp. Edge 8 writes delta and nu from the two filter sums of
// lcr_pll_branch with the compensation folded in, holding f_fll + nu within FREQ_CLAMP, and
// a hand-off from the FLL moves f_fll into nu.

module lcr_pll_loop (
    clk,
    rst_n,
    pll_err_sum_s7,
    pll_sens_total,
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
  localparam integer GAIN_FIELDS_W = 4 * (LCR_KMANT_W + LCR_KEXP_W);
  localparam integer KCOMP_FIELDS_W = 4 * LCR_KCOMP_W;
  localparam integer PART_DIGITS = LCR_DSUM_W / 2;
  localparam integer DQ_DIGITS = LCR_DQ_W / 2;
  localparam integer DV_TOP = LCR_FILT_RND + LCR_DV_W;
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

  localparam signed [LCR_DV_W-1:0] DV_MAX = {1'b0, {(LCR_DV_W - 1) {1'b1}}};
  localparam signed [LCR_DV_W-1:0] DV_MIN = {1'b1, {(LCR_DV_W - 1) {1'b0}}};

  input clk;
  input rst_n;
  input signed [SUM_W-1:0] pll_err_sum_s7;
  input signed [SUM_W-1:0] pll_sens_total;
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

  // gear of the next step
  wire [LCR_KMANT_W-1:0] pll_kp_mant_pick = pll_trk_next ? pll_kp_trk_mant_used : pll_kp_acq_mant_used;
  wire [LCR_KEXP_W-1:0] pll_kp_exp_pick = pll_trk_next ? pll_kp_trk_exp_used : pll_kp_acq_exp_used;
  wire [LCR_KMANT_W-1:0] pll_ki_mant_pick = pll_trk_next ? pll_ki_trk_mant_used : pll_ki_acq_mant_used;
  wire [LCR_KEXP_W-1:0] pll_ki_exp_pick = pll_trk_next ? pll_ki_trk_exp_used : pll_ki_acq_exp_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_p_pick =
      pll_trk_next ? pll_kcomp_p_trk_used : pll_kcomp_p_acq_used;
  wire [LCR_KCOMP_W-1:0] pll_kcomp_i_pick =
      pll_trk_next ? pll_kcomp_i_trk_used : pll_kcomp_i_acq_used;

  // edge 7 registers
  reg [LCR_KMANT_W-1:0] pll_kp_mant_s7;
  reg [LCR_KEXP_W-1:0] pll_kp_exp_s7;
  reg [LCR_KMANT_W-1:0] pll_ki_mant_s7;
  reg [LCR_KEXP_W-1:0] pll_ki_exp_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_kp_mant_s7 <= KP_ACQ_MANT_RST;
      pll_kp_exp_s7  <= KP_ACQ_EXP_RST;
      pll_ki_mant_s7 <= KI_ACQ_MANT_RST;
      pll_ki_exp_s7  <= KI_ACQ_EXP_RST;
    end else begin
      pll_kp_mant_s7 <= pll_kp_mant_pick;
      pll_kp_exp_s7  <= pll_kp_exp_pick;
      pll_ki_mant_s7 <= pll_ki_mant_pick;
      pll_ki_exp_s7  <= pll_ki_exp_pick;
    end
  end

  // delay compensation
  wire signed [LCR_HS_W-1:0] pll_prop_scale_s7;
  wire signed [LCR_HS_W-1:0] pll_int_scale_s7;
  wire [PART_DIGITS-1:0] pll_part_one_s7;
  wire [PART_DIGITS-1:0] pll_part_two_s7;
  wire [PART_DIGITS-1:0] pll_part_flip_s7;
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
      .pll_dq_last      (pll_delta[LCR_PHASE_W-1:LCR_DQ_SHIFT]),
      .pll_dv_last      (pll_dv),
      .pll_prop_scale_s7(pll_prop_scale_s7),
      .pll_int_scale_s7 (pll_int_scale_s7),
      .pll_part_one_s7  (pll_part_one_s7),
      .pll_part_two_s7  (pll_part_two_s7),
      .pll_part_flip_s7 (pll_part_flip_s7)
  );

  // newest step, as radix-4 digits of -dq
  // The digits are formed from delta_next and kept beside delta, so the recoding sits at
  // the end of the step and not between the delta register and the product.
  wire [LCR_DQ_W:0] pll_dq_bits;
  reg [DQ_DIGITS-1:0] pll_dq_one;
  reg [DQ_DIGITS-1:0] pll_dq_two;
  reg [DQ_DIGITS-1:0] pll_dq_flip;
  integer step_digit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dq_one  <= {DQ_DIGITS{1'b0}};
      pll_dq_two  <= {DQ_DIGITS{1'b0}};
      pll_dq_flip <= {DQ_DIGITS{1'b0}};
    end else begin
      for (step_digit = 0; step_digit < DQ_DIGITS; step_digit = step_digit + 1) begin
        pll_dq_one[step_digit] <= pll_loop_run &&
            (pll_dq_bits[2*step_digit+1] ^ pll_dq_bits[2*step_digit]);
        pll_dq_two[step_digit] <= pll_loop_run && (pll_dq_bits[2*step_digit+2] ?
            !pll_dq_bits[2*step_digit+1] && !pll_dq_bits[2*step_digit] :
            pll_dq_bits[2*step_digit+1] && pll_dq_bits[2*step_digit]);
        pll_dq_flip[step_digit] <= pll_loop_run && !pll_dq_bits[2*step_digit+2];
      end
    end
  end

  // PI filter
  // TP and TI are each one sum of the gain product, the rounding and the rows of HP or HI
  // times -part and -dq, and the exponent shift follows. Only the rows of the newest step
  // lie between the delta register and the sums.
  wire signed [LCR_TP_W-1:0] pll_prop_sum;
  wire signed [LCR_TP_W-1:0] pll_int_sum;

  lcr_pll_branch #(
      .SUM_W(SUM_W)
  ) u_prop (
      .pll_mant_s7     (pll_kp_mant_s7),
      .pll_exp_s7      (pll_kp_exp_s7),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_scale_s7    (pll_prop_scale_s7),
      .pll_part_one_s7 (pll_part_one_s7),
      .pll_part_two_s7 (pll_part_two_s7),
      .pll_part_flip_s7(pll_part_flip_s7),
      .pll_dq_one      (pll_dq_one),
      .pll_dq_two      (pll_dq_two),
      .pll_dq_flip     (pll_dq_flip),
      .pll_branch_sum  (pll_prop_sum)
  );

  lcr_pll_branch #(
      .SUM_W(SUM_W)
  ) u_int (
      .pll_mant_s7     (pll_ki_mant_s7),
      .pll_exp_s7      (pll_ki_exp_s7),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_scale_s7    (pll_int_scale_s7),
      .pll_part_one_s7 (pll_part_one_s7),
      .pll_part_two_s7 (pll_part_two_s7),
      .pll_part_flip_s7(pll_part_flip_s7),
      .pll_dq_one      (pll_dq_one),
      .pll_dq_two      (pll_dq_two),
      .pll_dq_flip     (pll_dq_flip),
      .pll_branch_sum  (pll_int_sum)
  );

  // exponent shift
  // TP 2^KP_E is kept modulo 2^61, because delta takes bits 29 to 60 of it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LCR_TP_W-1:0] pll_prop_shifted = pll_prop_sum <<< pll_kp_exp_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [LCR_TI_SH_W-1:0] pll_int_wide = {
    {(LCR_TI_SH_W - LCR_TP_W) {pll_int_sum[LCR_TP_W-1]}}, pll_int_sum
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LCR_TI_SH_W-1:0] pll_int_shifted = pll_int_wide <<< pll_ki_exp_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LCR_PHASE_W-1:0] pll_delta_next = pll_prop_shifted[LCR_TP_W-1:LCR_FILT_RND];
  assign pll_dq_bits = {pll_delta_next[LCR_PHASE_W-1:LCR_DQ_SHIFT], 1'b0};

  // dv saturates when TI 2^KI_E + 2^28 leaves the range of 48 bits at 2^29.
  wire pll_int_sign = pll_int_shifted[LCR_TI_SH_W-1];
  wire [LCR_TI_SH_W-DV_TOP-1:0] pll_int_high = pll_int_shifted[LCR_TI_SH_W-2:DV_TOP-1];
  wire pll_dv_over = !pll_int_sign && (|pll_int_high);
  wire pll_dv_under = pll_int_sign && !(&pll_int_high);
  wire [LCR_DV_W-1:0] pll_dv_wrap = pll_int_shifted[DV_TOP-1:LCR_FILT_RND];

  wire [LCR_NU_W-1:0] pll_nu_max = pll_nu + DV_MAX;
  wire [LCR_NU_W-1:0] pll_nu_min = pll_nu + DV_MIN;
  wire [LCR_NU_W-1:0] pll_nu_plain = pll_nu + pll_dv_wrap;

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
      pll_dv_next = pll_dv_wrap;
      pll_nu_next = pll_nu_plain;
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
