// PI filter of the carrier loop. Edge 7 takes the block error and sensitivity sums, picks
// the gains of the gear that the next filter step will use and forms the scaled
// sensitivities in lcr_pll_comp. Edge 8 writes delta and nu from the two filter sums, with
// the compensation in them. Each sum is a carry-save reduction that lcr_pll_branch begins
// and this module ends, and nu joins the reduction of TI, so its next value takes a single
// carry-propagate add. The step holds f_fll + nu within FREQ_CLAMP, and a hand-off from the
// FLL moves f_fll into nu.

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
  localparam integer GAIN_DIGITS = LCR_KMANT_W / 2 + 1;
  localparam integer TREE_W = LCR_FILT_RND + LCR_NU_W;
  localparam integer FOLD_LOW = LCR_KEXP_MAX - LCR_FILT_RND;
  localparam integer FOLD_W = TREE_W + FOLD_LOW;
  localparam integer BRANCH_ROWS = 5;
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
  // The mantissas are kept as radix-4 digits, so that edge 8 picks the error product's
  // rows straight from registers, as it does for D. The digits load on every clock and no
  // loop step follows reset within a clock, so they reset to zero.
  wire [GAIN_DIGITS-1:0] pll_kp_one_pick;
  wire [GAIN_DIGITS-1:0] pll_kp_two_pick;
  wire [GAIN_DIGITS-1:0] pll_kp_minus_pick;
  wire [GAIN_DIGITS-1:0] pll_ki_one_pick;
  wire [GAIN_DIGITS-1:0] pll_ki_two_pick;
  wire [GAIN_DIGITS-1:0] pll_ki_minus_pick;

  lcr_pll_digits #(
      .DIGITS(GAIN_DIGITS)
  ) u_kp_digits (
      .pll_value      ({{(2 * GAIN_DIGITS - LCR_KMANT_W) {1'b0}}, pll_kp_mant_pick}),
      .pll_digit_one  (pll_kp_one_pick),
      .pll_digit_two  (pll_kp_two_pick),
      .pll_digit_minus(pll_kp_minus_pick)
  );

  lcr_pll_digits #(
      .DIGITS(GAIN_DIGITS)
  ) u_ki_digits (
      .pll_value      ({{(2 * GAIN_DIGITS - LCR_KMANT_W) {1'b0}}, pll_ki_mant_pick}),
      .pll_digit_one  (pll_ki_one_pick),
      .pll_digit_two  (pll_ki_two_pick),
      .pll_digit_minus(pll_ki_minus_pick)
  );

  reg [GAIN_DIGITS-1:0] pll_kp_one_s7;
  reg [GAIN_DIGITS-1:0] pll_kp_two_s7;
  reg [GAIN_DIGITS-1:0] pll_kp_flip_s7;
  reg [ LCR_KEXP_W-1:0] pll_kp_exp_s7;
  reg [GAIN_DIGITS-1:0] pll_ki_one_s7;
  reg [GAIN_DIGITS-1:0] pll_ki_two_s7;
  reg [GAIN_DIGITS-1:0] pll_ki_flip_s7;
  reg [ LCR_KEXP_W-1:0] pll_ki_exp_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_kp_one_s7  <= {GAIN_DIGITS{1'b0}};
      pll_kp_two_s7  <= {GAIN_DIGITS{1'b0}};
      pll_kp_flip_s7 <= {GAIN_DIGITS{1'b0}};
      pll_kp_exp_s7  <= KP_ACQ_EXP_RST;
      pll_ki_one_s7  <= {GAIN_DIGITS{1'b0}};
      pll_ki_two_s7  <= {GAIN_DIGITS{1'b0}};
      pll_ki_flip_s7 <= {GAIN_DIGITS{1'b0}};
      pll_ki_exp_s7  <= KI_ACQ_EXP_RST;
    end else begin
      pll_kp_one_s7  <= pll_kp_one_pick;
      pll_kp_two_s7  <= pll_kp_two_pick;
      pll_kp_flip_s7 <= pll_kp_minus_pick;
      pll_kp_exp_s7  <= pll_kp_exp_pick;
      pll_ki_one_s7  <= pll_ki_one_pick;
      pll_ki_two_s7  <= pll_ki_two_pick;
      pll_ki_flip_s7 <= pll_ki_minus_pick;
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
  // the end of the step and not between the delta register and the product. Each branch
  // reads its own copy, which halves the load on the recurrence.
  wire [DQ_DIGITS-1:0] pll_dq_one_step;
  wire [DQ_DIGITS-1:0] pll_dq_two_step;
  wire [DQ_DIGITS-1:0] pll_dq_minus_step;
  reg  [DQ_DIGITS-1:0] pll_dq_one;
  reg  [DQ_DIGITS-1:0] pll_dq_two;
  reg  [DQ_DIGITS-1:0] pll_dq_flip;
  reg  [DQ_DIGITS-1:0] pll_dq_one_int;
  reg  [DQ_DIGITS-1:0] pll_dq_two_int;
  reg  [DQ_DIGITS-1:0] pll_dq_flip_int;
  wire [DQ_DIGITS-1:0] pll_dq_one_next = {DQ_DIGITS{pll_loop_run}} & pll_dq_one_step;
  wire [DQ_DIGITS-1:0] pll_dq_two_next = {DQ_DIGITS{pll_loop_run}} & pll_dq_two_step;
  wire [DQ_DIGITS-1:0] pll_dq_flip_next = {DQ_DIGITS{pll_loop_run}} & ~pll_dq_minus_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dq_one      <= {DQ_DIGITS{1'b0}};
      pll_dq_two      <= {DQ_DIGITS{1'b0}};
      pll_dq_flip     <= {DQ_DIGITS{1'b0}};
      pll_dq_one_int  <= {DQ_DIGITS{1'b0}};
      pll_dq_two_int  <= {DQ_DIGITS{1'b0}};
      pll_dq_flip_int <= {DQ_DIGITS{1'b0}};
    end else begin
      pll_dq_one      <= pll_dq_one_next;
      pll_dq_two      <= pll_dq_two_next;
      pll_dq_flip     <= pll_dq_flip_next;
      pll_dq_one_int  <= pll_dq_one_next;
      pll_dq_two_int  <= pll_dq_two_next;
      pll_dq_flip_int <= pll_dq_flip_next;
    end
  end

  // PI filter
  // Each branch reduces its rows to five, and the reduction of TP and TI ends here. Only
  // the rows of the newest step lie between the delta register and the sums.
  wire [BRANCH_ROWS*TREE_W-1:0] pll_prop_rows;
  wire [BRANCH_ROWS*TREE_W-1:0] pll_int_rows;

  lcr_pll_branch #(
      .SUM_W(SUM_W)
  ) u_prop (
      .pll_gain_one_s7 (pll_kp_one_s7),
      .pll_gain_two_s7 (pll_kp_two_s7),
      .pll_gain_flip_s7(pll_kp_flip_s7),
      .pll_exp_s7      (pll_kp_exp_s7),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_scale_s7    (pll_prop_scale_s7),
      .pll_part_one_s7 (pll_part_one_s7),
      .pll_part_two_s7 (pll_part_two_s7),
      .pll_part_flip_s7(pll_part_flip_s7),
      .pll_dq_one      (pll_dq_one),
      .pll_dq_two      (pll_dq_two),
      .pll_dq_flip     (pll_dq_flip),
      .pll_branch_rows (pll_prop_rows)
  );

  lcr_pll_branch #(
      .SUM_W(SUM_W)
  ) u_int (
      .pll_gain_one_s7 (pll_ki_one_s7),
      .pll_gain_two_s7 (pll_ki_two_s7),
      .pll_gain_flip_s7(pll_ki_flip_s7),
      .pll_exp_s7      (pll_ki_exp_s7),
      .pll_err_sum_s7  (pll_err_sum_s7),
      .pll_scale_s7    (pll_int_scale_s7),
      .pll_part_one_s7 (pll_part_one_s7),
      .pll_part_two_s7 (pll_part_two_s7),
      .pll_part_flip_s7(pll_part_flip_s7),
      .pll_dq_one      (pll_dq_one_int),
      .pll_dq_two      (pll_dq_two_int),
      .pll_dq_flip     (pll_dq_flip_int),
      .pll_branch_rows (pll_int_rows)
  );

  // The low 61 bits of each row give TP and TI modulo 2^61, which holds them exactly.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_ROWS*LCR_TP_W-1:0] pll_prop_low;
  reg [BRANCH_ROWS*LCR_TP_W-1:0] pll_int_low;
  reg [(BRANCH_ROWS+1)*FOLD_W-1:0] pll_fold_rows;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*LCR_TP_W-1:0] pll_prop_pair;
  wire [2*LCR_TP_W-1:0] pll_int_pair;
  wire [2*FOLD_W-1:0] pll_fold_pair;
  integer branch_row;

  // nu folded into TI
  // The fold takes TI's five rows four times over with nu placed at 2^(31 - KI_E). That
  // sum times 2^KI_E is 4 TI 2^KI_E + nu 2^31, so its bits 31 - KI_E to 78 - KI_E are
  // rnd(TI 2^KI_E, 29) + nu modulo 2^48, and for a KI_E of 30 or 31 the low bits of nu
  // pass below the rows' two zero bits untouched. The rows hold TI sign-extended to 77
  // bits, which covers the field at every exponent. Six rows take as many levels as five,
  // so the folded sum is ready with TI.
  wire [LCR_KEXP_W-1:0] pll_fold_at = ~pll_ki_exp_s7;
  wire [FOLD_W-1:0] pll_nu_aligned = {{(FOLD_W - LCR_NU_W) {1'b0}}, pll_nu} << pll_fold_at;

  always @(*) begin
    for (branch_row = 0; branch_row < BRANCH_ROWS; branch_row = branch_row + 1) begin
      pll_prop_low[branch_row*LCR_TP_W+:LCR_TP_W] = pll_prop_rows[branch_row*TREE_W+:LCR_TP_W];
      pll_int_low[branch_row*LCR_TP_W+:LCR_TP_W] = pll_int_rows[branch_row*TREE_W+:LCR_TP_W];
      pll_fold_rows[branch_row*FOLD_W+:FOLD_W] = {
        pll_int_rows[branch_row*TREE_W+:TREE_W], {FOLD_LOW{1'b0}}
      };
    end
    pll_fold_rows[BRANCH_ROWS*FOLD_W+:FOLD_W] = pll_nu_aligned;
  end

  lcr_carry_save #(
      .ROWS (BRANCH_ROWS),
      .WIDTH(LCR_TP_W)
  ) u_prop_tail (
      .rows   (pll_prop_low),
      .reduced(pll_prop_pair)
  );

  lcr_carry_save #(
      .ROWS (BRANCH_ROWS),
      .WIDTH(LCR_TP_W)
  ) u_int_tail (
      .rows   (pll_int_low),
      .reduced(pll_int_pair)
  );

  lcr_carry_save #(
      .ROWS (BRANCH_ROWS + 1),
      .WIDTH(FOLD_W)
  ) u_fold_tail (
      .rows   (pll_fold_rows),
      .reduced(pll_fold_pair)
  );

  // proportional step
  // TP 2^KP_E is kept modulo 2^61, because delta takes bits 29 to 60 of it.
  wire [LCR_TP_W-1:0] pll_prop_sum = pll_prop_pair[0+:LCR_TP_W] + pll_prop_pair[LCR_TP_W+:LCR_TP_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LCR_TP_W-1:0] pll_prop_shifted = pll_prop_sum << pll_kp_exp_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LCR_PHASE_W-1:0] pll_delta_next = pll_prop_shifted[LCR_TP_W-1:LCR_FILT_RND];

  lcr_pll_digits #(
      .DIGITS(DQ_DIGITS)
  ) u_dq_digits (
      .pll_value      (pll_delta_next[LCR_PHASE_W-1:LCR_DQ_SHIFT]),
      .pll_digit_one  (pll_dq_one_step),
      .pll_digit_two  (pll_dq_two_step),
      .pll_digit_minus(pll_dq_minus_step)
  );

  // integrator step
  // dv is bits 29 to 76 of TI 2^KI_E, with the rounding bit already in TI.
  wire [LCR_TP_W-1:0] pll_int_sum = pll_int_pair[0+:LCR_TP_W] + pll_int_pair[LCR_TP_W+:LCR_TP_W];
  wire [TREE_W-1:0] pll_int_wide = {{(TREE_W - LCR_TP_W) {pll_int_sum[LCR_TP_W-1]}}, pll_int_sum};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_W-1:0] pll_int_shifted = pll_int_wide << pll_ki_exp_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LCR_DV_W-1:0] pll_dv_wrap = pll_int_shifted[DV_TOP-1:LCR_FILT_RND];

  // dv saturates when TI 2^KI_E reaches 2^76 or falls below -2^76, which we test on TI
  // against 2^(76 - KI_E) with a mask of the bits at or above that place.
  reg [LCR_TP_W-2:0] pll_dv_mask;
  integer mask_bit;

  always @(*) begin
    for (mask_bit = 0; mask_bit < LCR_TP_W - 1; mask_bit = mask_bit + 1) begin
      pll_dv_mask[mask_bit] = (mask_bit + {27'd0, pll_ki_exp_s7} >= DV_TOP - 1);
    end
  end

  wire pll_int_sign = pll_int_sum[LCR_TP_W-1];
  wire pll_dv_over = !pll_int_sign && (|(pll_int_sum[LCR_TP_W-2:0] & pll_dv_mask));
  wire pll_dv_under = pll_int_sign && (|(~pll_int_sum[LCR_TP_W-2:0] & pll_dv_mask));

  wire [FOLD_W-1:0] pll_fold_total = pll_fold_pair[0+:FOLD_W] + pll_fold_pair[FOLD_W+:FOLD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FOLD_W-1:0] pll_fold_shifted = pll_fold_total >> pll_fold_at;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LCR_NU_W-1:0] pll_nu_plain = pll_fold_shifted[LCR_NU_W-1:0];

  wire [LCR_NU_W-1:0] pll_nu_max = pll_nu + DV_MAX;
  wire [LCR_NU_W-1:0] pll_nu_min = pll_nu + DV_MIN;

  reg signed [LCR_DV_W-1:0] pll_dv_next;

  always @(*) begin
    if (pll_dv_over) begin
      pll_dv_next = DV_MAX;
    end else if (pll_dv_under) begin
      pll_dv_next = DV_MIN;
    end else begin
      pll_dv_next = pll_dv_wrap;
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

  // hand-off
  wire [LCR_FREQ_W-1:0] pll_nu_hi_handoff =
      pll_nu[LCR_NU_W-1:NU_FRAC_W] + fll_f_fll + fll_handoff_step;

  // next nu
  // Every other outcome is settled apart and the plain step is picked last, so the folded
  // sum passes one AND-OR on its way to the register.
  wire pll_nu_load = pll_nu_clear || pll_handoff_ack || pll_loop_run;
  wire pll_nu_take_plain = !pll_nu_clear && !pll_handoff_ack && !pll_over_clamp &&
      !pll_under_clamp && !pll_dv_over && !pll_dv_under;
  reg [LCR_NU_W-1:0] pll_nu_other;

  always @(*) begin
    if (pll_nu_clear) begin
      pll_nu_other = {LCR_NU_W{1'b0}};
    end else if (pll_handoff_ack) begin
      pll_nu_other = {pll_nu_hi_handoff, pll_nu[NU_FRAC_W-1:0]};
    end else if (pll_over_clamp) begin
      pll_nu_other = {pll_limit_high[LCR_FREQ_W-1:0], {NU_FRAC_W{1'b0}}};
    end else if (pll_under_clamp) begin
      pll_nu_other = {pll_limit_low[LCR_FREQ_W-1:0], {NU_FRAC_W{1'b0}}};
    end else if (pll_dv_over) begin
      pll_nu_other = pll_nu_max;
    end else begin
      pll_nu_other = pll_nu_min;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_delta <= {LCR_PHASE_W{1'b0}};
      pll_nu    <= {LCR_NU_W{1'b0}};
    end else begin
      pll_delta <= pll_loop_run ? pll_delta_next : {LCR_PHASE_W{1'b0}};
      if (pll_nu_load) begin
        pll_nu <= pll_nu_take_plain ? pll_nu_plain : pll_nu_other;
      end
    end
  end

endmodule
