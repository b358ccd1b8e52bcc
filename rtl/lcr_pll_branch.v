// One branch of the PI filter, TP or TI ahead of its exponent shift, reduced to five rows
// that lcr_pll_loop finishes. The rows are the radix-4 rows of the gain mantissa times the
// error sum and of HP or HI times -part and -dq, and a last row holds the rounding bit and
// the constant that undoes the inverted sign bits of lcr_pll_rows. We reduce modulo 2^77,
// so the rows hold T exactly, sign-extended to 77 bits.

module lcr_pll_branch (
    pll_gain_one_s7,
    pll_gain_two_s7,
    pll_gain_flip_s7,
    pll_exp_s7,
    pll_err_sum_s7,
    pll_scale_s7,
    pll_part_one_s7,
    pll_part_two_s7,
    pll_part_flip_s7,
    pll_dq_one,
    pll_dq_two,
    pll_dq_flip,
    pll_branch_rows
);

  parameter SUM_W = 19;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GAIN_DIGITS = LCR_KMANT_W / 2 + 1;
  localparam integer PART_DIGITS = LCR_DSUM_W / 2;
  localparam integer DQ_DIGITS = LCR_DQ_W / 2;
  localparam integer ERR_ROW_W = SUM_W + 1;
  localparam integer SCALE_ROW_W = LCR_HS_W + 1;
  localparam integer TREE_W = LCR_FILT_RND + LCR_NU_W;
  localparam integer ROWS = GAIN_DIGITS + PART_DIGITS + DQ_DIGITS + 2;
  localparam integer LEFT = 5;

  localparam [TREE_W-1:0] TREE_ONE = 1;
  localparam [LCR_KEXP_W-1:0] ROUND_EXP = LCR_FILT_RND[LCR_KEXP_W-1:0];

  // Each row's sign bit is inverted, which adds 2^k for its top place k, so the constant
  // row holds minus the sum of those.
  localparam [TREE_W-1:0] ERR_SIGNS = {
    {(TREE_W - 2 * GAIN_DIGITS) {1'b0}}, {GAIN_DIGITS{2'b01}}
  } << (LCR_COMP_SHIFT + SUM_W);
  localparam [TREE_W-1:0] PART_SIGNS = {
    {(TREE_W - 2 * PART_DIGITS) {1'b0}}, {PART_DIGITS{2'b01}}
  } << LCR_HS_W;
  localparam [TREE_W-1:0] DQ_SIGNS = {{(TREE_W - 2 * DQ_DIGITS) {1'b0}}, {DQ_DIGITS{2'b01}}} << LCR_HS_W;
  localparam [TREE_W-1:0] SIGN_BIAS = -(ERR_SIGNS + PART_SIGNS + DQ_SIGNS);

  input [GAIN_DIGITS-1:0] pll_gain_one_s7;
  input [GAIN_DIGITS-1:0] pll_gain_two_s7;
  input [GAIN_DIGITS-1:0] pll_gain_flip_s7;
  input [LCR_KEXP_W-1:0] pll_exp_s7;
  input signed [SUM_W-1:0] pll_err_sum_s7;
  input signed [LCR_HS_W-1:0] pll_scale_s7;
  input [PART_DIGITS-1:0] pll_part_one_s7;
  input [PART_DIGITS-1:0] pll_part_two_s7;
  input [PART_DIGITS-1:0] pll_part_flip_s7;
  input [DQ_DIGITS-1:0] pll_dq_one;
  input [DQ_DIGITS-1:0] pll_dq_two;
  input [DQ_DIGITS-1:0] pll_dq_flip;
  output [LEFT*TREE_W-1:0] pll_branch_rows;

  // rows of the error product, -part and -dq
  wire [  GAIN_DIGITS*ERR_ROW_W-1:0] pll_err_rows;
  wire [PART_DIGITS*SCALE_ROW_W-1:0] pll_part_rows;
  wire [  DQ_DIGITS*SCALE_ROW_W-1:0] pll_dq_rows;

  lcr_pll_rows #(
      .SCALE_W(SUM_W),
      .DIGITS (GAIN_DIGITS)
  ) u_err_rows (
      .pll_scale     (pll_err_sum_s7),
      .pll_digit_one (pll_gain_one_s7),
      .pll_digit_two (pll_gain_two_s7),
      .pll_digit_flip(pll_gain_flip_s7),
      .pll_rows      (pll_err_rows)
  );

  lcr_pll_rows #(
      .SCALE_W(LCR_HS_W),
      .DIGITS (PART_DIGITS)
  ) u_part_rows (
      .pll_scale     (pll_scale_s7),
      .pll_digit_one (pll_part_one_s7),
      .pll_digit_two (pll_part_two_s7),
      .pll_digit_flip(pll_part_flip_s7),
      .pll_rows      (pll_part_rows)
  );

  lcr_pll_rows #(
      .SCALE_W(LCR_HS_W),
      .DIGITS (DQ_DIGITS)
  ) u_dq_rows (
      .pll_scale     (pll_scale_s7),
      .pll_digit_one (pll_dq_one),
      .pll_digit_two (pll_dq_two),
      .pll_digit_flip(pll_dq_flip),
      .pll_rows      (pll_dq_rows)
  );

  // rows in place
  // Each row carries the one that completes the flip of the row below it, two places under
  // its own start. The last three flips fall at 2^20, 2^24 and 2^29 and share a row. The
  // rounding bit lies at 2^28 or below and every bit of the constant at 2^34 or above, so
  // they share another.
  reg [ROWS*TREE_W-1:0] pll_tree_rows;
  reg [TREE_W-1:0] pll_row;
  reg [TREE_W-1:0] pll_flips;
  reg [TREE_W-1:0] pll_round;
  integer digit;

  always @(*) begin
    for (digit = 0; digit < DQ_DIGITS; digit = digit + 1) begin
      pll_row = {{(TREE_W - SCALE_ROW_W) {1'b0}}, pll_dq_rows[digit*SCALE_ROW_W+:SCALE_ROW_W]}
          << (2 * digit);
      if (digit > 0) pll_row[2*digit-2] = pll_dq_flip[digit-1];
      pll_tree_rows[digit*TREE_W+:TREE_W] = pll_row;
    end

    for (digit = 0; digit < PART_DIGITS; digit = digit + 1) begin
      pll_row = {{(TREE_W - SCALE_ROW_W) {1'b0}}, pll_part_rows[digit*SCALE_ROW_W+:SCALE_ROW_W]}
          << (2 * digit);
      if (digit > 0) pll_row[2*digit-2] = pll_part_flip_s7[digit-1];
      pll_tree_rows[(DQ_DIGITS+digit)*TREE_W+:TREE_W] = pll_row;
    end

    for (digit = 0; digit < GAIN_DIGITS; digit = digit + 1) begin
      pll_row = {{(TREE_W - ERR_ROW_W) {1'b0}}, pll_err_rows[digit*ERR_ROW_W+:ERR_ROW_W]}
          << (LCR_COMP_SHIFT + 2 * digit);
      if (digit > 0) pll_row[LCR_COMP_SHIFT+2*digit-2] = pll_gain_flip_s7[digit-1];
      pll_tree_rows[(DQ_DIGITS+PART_DIGITS+digit)*TREE_W+:TREE_W] = pll_row;
    end

    pll_flips = {TREE_W{1'b0}};
    pll_flips[2*DQ_DIGITS-2] = pll_dq_flip[DQ_DIGITS-1];
    pll_flips[2*PART_DIGITS-2] = pll_part_flip_s7[PART_DIGITS-1];
    pll_flips[LCR_COMP_SHIFT+2*GAIN_DIGITS-2] = pll_gain_flip_s7[GAIN_DIGITS-1];
    pll_tree_rows[(ROWS-2)*TREE_W+:TREE_W] = pll_flips;

    // Below an exponent of 29 the rounding bit goes in at 28 - e, ahead of the shift.
    pll_round = (pll_exp_s7 < ROUND_EXP) ?
        TREE_ONE << (ROUND_EXP - 1'b1 - pll_exp_s7) : {TREE_W{1'b0}};
    pll_tree_rows[(ROWS-1)*TREE_W+:TREE_W] = pll_round | SIGN_BIAS;
  end

  lcr_carry_save #(
      .ROWS (ROWS),
      .WIDTH(TREE_W),
      .LEFT (LEFT)
  ) u_tree (
      .rows   (pll_tree_rows),
      .reduced(pll_branch_rows)
  );

endmodule
