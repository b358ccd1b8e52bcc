// One branch of the PI filter, TP or TI ahead of its exponent shift. It is one sum of
// the gain mantissa times the error sum, the rounding bit, and the radix-4 rows of HP or
// HI times -part and -dq. We keep it as a module of its own so that synthesis and the
// equivalence check each see exactly one such tree, instantiated for TP and for TI.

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
  output reg signed [LCR_TP_W-1:0] pll_branch_sum;

  // error product
  wire signed [ERR_W-1:0] pll_err_scaled = $signed({1'b0, pll_mant_s7}) * pll_err_sum_s7;

  // Below an exponent of 29 the rounding bit goes in at 28 - e, ahead of the shift.
  wire [LCR_KEXP_W-1:0] pll_round_at = ROUND_EXP - 1'b1 - pll_exp_s7;
  wire [LCR_TP_W-1:0] pll_round =
      (pll_exp_s7 < ROUND_EXP) ? ROUND_ONE << pll_round_at : {LCR_TP_W{1'b0}};

  // row multiples
  wire signed [LCR_TP_W-1:0] pll_once = {
    {(LCR_TP_W - LCR_HS_W) {pll_scale_s7[LCR_HS_W-1]}}, pll_scale_s7
  };
  wire signed [LCR_TP_W-1:0] pll_twice = pll_once <<< 1;

  reg signed [LCR_TP_W-1:0] pll_part_flips;
  reg signed [LCR_TP_W-1:0] pll_dq_flips;
  reg signed [LCR_TP_W-1:0] pll_row;
  integer digit;

  always @(*) begin
    pll_part_flips = {LCR_TP_W{1'b0}};
    pll_dq_flips   = {LCR_TP_W{1'b0}};
    for (digit = 0; digit < PART_DIGITS; digit = digit + 1) begin
      pll_part_flips[2*digit] = pll_part_flip_s7[digit];
    end
    for (digit = 0; digit < DQ_DIGITS; digit = digit + 1) begin
      pll_dq_flips[2*digit] = pll_dq_flip[digit];
    end

    pll_branch_sum = $signed({pll_err_scaled, {LCR_COMP_SHIFT{1'b0}}}) + $signed(pll_round) +
        pll_part_flips + pll_dq_flips;

    // rows of -part
    for (digit = 0; digit < PART_DIGITS; digit = digit + 1) begin
      pll_row = pll_part_one_s7[digit] ? pll_once :
          pll_part_two_s7[digit] ? pll_twice : {LCR_TP_W{1'b0}};
      pll_row = pll_row ^ $signed({LCR_TP_W{pll_part_flip_s7[digit]}});
      pll_branch_sum = pll_branch_sum + (pll_row <<< (2 * digit));
    end

    // rows of -dq
    for (digit = 0; digit < DQ_DIGITS; digit = digit + 1) begin
      pll_row = pll_dq_one[digit] ? pll_once : pll_dq_two[digit] ? pll_twice : {LCR_TP_W{1'b0}};
      pll_row = pll_row ^ $signed({LCR_TP_W{pll_dq_flip[digit]}});
      pll_branch_sum = pll_branch_sum + (pll_row <<< (2 * digit));
    end
  end

endmodule
