// Radix-4 digits of a two's complement number, each as a pick of once or twice the
// multiplicand and the digit's sign. A digit of 0 can come with its sign set, which the
// rows of lcr_pll_rows and the one added at the digit cancel.

module lcr_pll_digits (
    pll_value,
    pll_digit_one,
    pll_digit_two,
    pll_digit_minus
);

  parameter DIGITS = 11;

  input [2*DIGITS-1:0] pll_value;
  output reg [DIGITS-1:0] pll_digit_one;
  output reg [DIGITS-1:0] pll_digit_two;
  output reg [DIGITS-1:0] pll_digit_minus;

  wire [2*DIGITS:0] pll_bits = {pll_value, 1'b0};
  integer digit;

  always @(*) begin
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      pll_digit_one[digit] = pll_bits[2*digit+1] ^ pll_bits[2*digit];
      pll_digit_two[digit] = pll_bits[2*digit+2] ?
          !pll_bits[2*digit+1] && !pll_bits[2*digit] :
          pll_bits[2*digit+1] && pll_bits[2*digit];
      pll_digit_minus[digit] = pll_bits[2*digit+2];
    end
  end

endmodule
