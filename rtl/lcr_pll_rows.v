// HP or HI times a number given as radix-4 digits, modulo 2^61. Each digit picks 0, once
// or twice the scale and may flip it, and the flip also adds a one at the digit, so the
// rows give the two's complement of the negated multiple. We use it for -part and -dq in
// both branches of the PI filter, with the shorter -dq padded by zero digits.

module lcr_pll_rows (
    pll_scale,
    pll_digit_one,
    pll_digit_two,
    pll_digit_flip,
    pll_rows_sum
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIGITS = LCR_DSUM_W / 2;

  input signed [LCR_HS_W-1:0] pll_scale;
  input [DIGITS-1:0] pll_digit_one;
  input [DIGITS-1:0] pll_digit_two;
  input [DIGITS-1:0] pll_digit_flip;
  output reg signed [LCR_TP_W-1:0] pll_rows_sum;

  wire signed [LCR_TP_W-1:0] pll_once = {
    {(LCR_TP_W - LCR_HS_W) {pll_scale[LCR_HS_W-1]}}, pll_scale
  };
  wire signed [LCR_TP_W-1:0] pll_twice = pll_once <<< 1;

  reg signed [LCR_TP_W-1:0] pll_flips;
  reg signed [LCR_TP_W-1:0] pll_row;
  integer digit;

  always @(*) begin
    pll_flips = {LCR_TP_W{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      pll_flips[2*digit] = pll_digit_flip[digit];
    end

    pll_rows_sum = pll_flips;
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      pll_row = pll_digit_one[digit] ? pll_once :
          pll_digit_two[digit] ? pll_twice : {LCR_TP_W{1'b0}};
      pll_row = pll_row ^ $signed({LCR_TP_W{pll_digit_flip[digit]}});
      pll_rows_sum = pll_rows_sum + (pll_row <<< (2 * digit));
    end
  end

endmodule
