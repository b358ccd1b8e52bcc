// Radix-4 rows of a signed multiplicand, one row for each digit. A digit picks 0, once or
// twice the multiplicand, never both, and may flip it, and the caller adds the one
// that completes the flip at the digit's place. Every row comes out with its sign bit
// inverted, so it reads as a non-negative number 2^SCALE_W above its value, and the
// caller takes those offsets back with one constant instead of extending each row's sign.

module lcr_pll_rows (
    pll_scale,
    pll_digit_one,
    pll_digit_two,
    pll_digit_flip,
    pll_rows
);

  parameter SCALE_W = 34;
  parameter DIGITS = 13;

  localparam integer ROW_W = SCALE_W + 1;

  input signed [SCALE_W-1:0] pll_scale;
  input [DIGITS-1:0] pll_digit_one;
  input [DIGITS-1:0] pll_digit_two;
  input [DIGITS-1:0] pll_digit_flip;
  output reg [DIGITS*ROW_W-1:0] pll_rows;

  wire [ROW_W-1:0] pll_once = {pll_scale[SCALE_W-1], pll_scale};
  wire [ROW_W-1:0] pll_twice = {pll_scale, 1'b0};

  reg [ROW_W-1:0] pll_row;
  integer digit;

  always @(*) begin
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      pll_row = ({ROW_W{pll_digit_one[digit]}} & pll_once) |
          ({ROW_W{pll_digit_two[digit]}} & pll_twice);
      pll_row = pll_row ^ {ROW_W{pll_digit_flip[digit]}};
      pll_rows[digit*ROW_W+:ROW_W] = {!pll_row[ROW_W-1], pll_row[ROW_W-2:0]};
    end
  end

endmodule
