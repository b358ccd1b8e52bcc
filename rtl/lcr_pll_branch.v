// One branch of the PI filter, TP or TI ahead of its exponent shift. It adds the gain
// mantissa times the error sum, the rounding bit, and HP or HI times -part and -dq from
// lcr_pll_rows. It is instantiated for TP and for TI.

module lcr_pll_branch (
    pll_mant_s7,
    pll_exp_s7,
    pll_err_sum_s7,
    pll_scale_s7,
    pll_part_one_s7,
    pll_part_two_s7,
    pll_part_flip_s7,
    pll_dq_one,
    pll_dq_two,
    pll_dq_flip,
    pll_branch_sum
);

  parameter SUM_W = 19;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ERR_W = LCR_TP_W - LCR_COMP_SHIFT;
  localparam integer PART_DIGITS = LCR_DSUM_W / 2;
  localparam integer DQ_DIGITS = LCR_DQ_W / 2;
  localparam integer DQ_PAD = PART_DIGITS - DQ_DIGITS;

  localparam [LCR_TP_W-1:0] ROUND_ONE = 1;
  localparam [LCR_KEXP_W-1:0] ROUND_EXP = LCR_FILT_RND[LCR_KEXP_W-1:0];

  input [LCR_KMANT_W-1:0] pll_mant_s7;
  input [LCR_KEXP_W-1:0] pll_exp_s7;
  input signed [SUM_W-1:0] pll_err_sum_s7;
  input signed [LCR_HS_W-1:0] pll_scale_s7;
  input [PART_DIGITS-1:0] pll_part_one_s7;
  input [PART_DIGITS-1:0] pll_part_two_s7;
  input [PART_DIGITS-1:0] pll_part_flip_s7;
  input [DQ_DIGITS-1:0] pll_dq_one;
  input [DQ_DIGITS-1:0] pll_dq_two;
  input [DQ_DIGITS-1:0] pll_dq_flip;
  output signed [LCR_TP_W-1:0] pll_branch_sum;

  // error product
  wire signed [ERR_W-1:0] pll_err_scaled = $signed({1'b0, pll_mant_s7}) * pll_err_sum_s7;

  // Below an exponent of 29 the rounding bit goes in at 28 - e, ahead of the shift.
  wire [LCR_KEXP_W-1:0] pll_round_at = ROUND_EXP - 1'b1 - pll_exp_s7;
  wire [LCR_TP_W-1:0] pll_round =
      (pll_exp_s7 < ROUND_EXP) ? ROUND_ONE << pll_round_at : {LCR_TP_W{1'b0}};

  // rows of -part and -dq
  wire signed [LCR_TP_W-1:0] pll_part_rows;
  wire signed [LCR_TP_W-1:0] pll_dq_rows;

  lcr_pll_rows u_part_rows (
      .pll_scale     (pll_scale_s7),
      .pll_digit_one (pll_part_one_s7),
      .pll_digit_two (pll_part_two_s7),
      .pll_digit_flip(pll_part_flip_s7),
      .pll_rows_sum  (pll_part_rows)
  );

  lcr_pll_rows u_dq_rows (
      .pll_scale     (pll_scale_s7),
      .pll_digit_one ({{DQ_PAD{1'b0}}, pll_dq_one}),
      .pll_digit_two ({{DQ_PAD{1'b0}}, pll_dq_two}),
      .pll_digit_flip({{DQ_PAD{1'b0}}, pll_dq_flip}),
      .pll_rows_sum  (pll_dq_rows)
  );

  assign pll_branch_sum = $signed(
      {pll_err_scaled, {LCR_COMP_SHIFT{1'b0}}}
  ) + $signed(
      pll_round
  ) + pll_part_rows + pll_dq_rows;

endmodule
