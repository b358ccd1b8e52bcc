// Delay compensation of the carrier loop, edge 7. The phase steps issued since a block was
// rotated would already have removed part of its error, and the filter subtracts S COMP_M
// times that phase, D. Here we form HP and HI from the block sensitivity and the prepared
// COMP_M gain products, and the part of D that does not depend on the newest step. That
// part leaves as radix-4 digits of its negative, so edge 8 adds its rows at once without
// recoding it. The newest step enters at edge 8 straight from the delta register, so the
// recurrence closes in one clock.

module lcr_pll_comp (
    clk,
    rst_n,
    pll_sens_total,
    pll_kcomp_prop,
    pll_kcomp_int,
    pll_dq_last,
    pll_dv_last,
    pll_prop_scale_s7,
    pll_int_scale_s7,
    pll_part_one_s7,
    pll_part_two_s7,
    pll_part_flip_s7
);

  parameter LANES = 32;
  parameter SUM_W = 19;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HS_PROD_W = SUM_W + LCR_KCOMP_W;
  localparam integer HS_RND_W = HS_PROD_W - 8;
  localparam integer KCOMP_DIGITS = LCR_KCOMP_W / 2 + 1;
  localparam integer ROW_W = SUM_W + 1;
  localparam integer PART_W = LCR_DSUM_W;
  localparam integer PART_DIGITS = PART_W / 2;
  localparam integer DQ_SUM_W = LCR_DQ_W + 2;
  localparam integer WEIGHT_W = LCR_DV_W + 4;
  localparam integer NU_SHIFT = 26 - $clog2(LANES);

  localparam [HS_PROD_W-1:0] HS_HALF = 1 << 7;
  localparam signed [WEIGHT_W-1:0] NU_TERM_MAX = (1 << (LCR_DNU_W - 1)) - 1;
  localparam signed [WEIGHT_W-1:0] NU_TERM_MIN = -(1 << (LCR_DNU_W - 1));

  input clk;
  input rst_n;
  input signed [SUM_W-1:0] pll_sens_total;
  input [LCR_KCOMP_W-1:0] pll_kcomp_prop;
  input [LCR_KCOMP_W-1:0] pll_kcomp_int;
  input signed [LCR_DQ_W-1:0] pll_dq_last;
  input signed [LCR_DV_W-1:0] pll_dv_last;
  output reg signed [LCR_HS_W-1:0] pll_prop_scale_s7;
  output reg signed [LCR_HS_W-1:0] pll_int_scale_s7;
  output reg [PART_DIGITS-1:0] pll_part_one_s7;
  output reg [PART_DIGITS-1:0] pll_part_two_s7;
  output reg [PART_DIGITS-1:0] pll_part_flip_s7;

  // HP and HI
  // We write each product out as the radix-4 rows of the gain product's digits, because
  // synthesis then adds the rows straight after the lane sum, where its own product of S
  // ended later. The digits come from configuration, so only S and the row pick lie on
  // the path. The constant takes back the inverted sign bits of the rows, and the flips
  // complete each negation.
  localparam [HS_PROD_W-1:0] ROW_SIGNS = {
    {(HS_PROD_W - 2 * KCOMP_DIGITS) {1'b0}}, {KCOMP_DIGITS{2'b01}}
  } << (ROW_W - 1);
  localparam [HS_PROD_W-1:0] PROD_BIAS = HS_HALF - ROW_SIGNS;

  wire [KCOMP_DIGITS-1:0] pll_prop_one;
  wire [KCOMP_DIGITS-1:0] pll_prop_two;
  wire [KCOMP_DIGITS-1:0] pll_prop_minus;
  wire [KCOMP_DIGITS-1:0] pll_int_one;
  wire [KCOMP_DIGITS-1:0] pll_int_two;
  wire [KCOMP_DIGITS-1:0] pll_int_minus;
  wire [KCOMP_DIGITS*ROW_W-1:0] pll_prop_rows;
  wire [KCOMP_DIGITS*ROW_W-1:0] pll_int_rows;

  lcr_pll_digits #(
      .DIGITS(KCOMP_DIGITS)
  ) u_prop_digits (
      .pll_value      ({{(2 * KCOMP_DIGITS - LCR_KCOMP_W) {1'b0}}, pll_kcomp_prop}),
      .pll_digit_one  (pll_prop_one),
      .pll_digit_two  (pll_prop_two),
      .pll_digit_minus(pll_prop_minus)
  );

  lcr_pll_digits #(
      .DIGITS(KCOMP_DIGITS)
  ) u_int_digits (
      .pll_value      ({{(2 * KCOMP_DIGITS - LCR_KCOMP_W) {1'b0}}, pll_kcomp_int}),
      .pll_digit_one  (pll_int_one),
      .pll_digit_two  (pll_int_two),
      .pll_digit_minus(pll_int_minus)
  );

  lcr_pll_rows #(
      .SCALE_W(SUM_W),
      .DIGITS (KCOMP_DIGITS)
  ) u_prop_rows (
      .pll_scale     (pll_sens_total),
      .pll_digit_one (pll_prop_one),
      .pll_digit_two (pll_prop_two),
      .pll_digit_flip(pll_prop_minus),
      .pll_rows      (pll_prop_rows)
  );

  lcr_pll_rows #(
      .SCALE_W(SUM_W),
      .DIGITS (KCOMP_DIGITS)
  ) u_int_rows (
      .pll_scale     (pll_sens_total),
      .pll_digit_one (pll_int_one),
      .pll_digit_two (pll_int_two),
      .pll_digit_flip(pll_int_minus),
      .pll_rows      (pll_int_rows)
  );

  // Rounding drops the low bits of the biased products.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HS_PROD_W-1:0] pll_prop_prod;
  reg [HS_PROD_W-1:0] pll_int_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  integer gain_digit;

  always @(*) begin
    pll_prop_prod = PROD_BIAS;
    pll_int_prod  = PROD_BIAS;
    for (gain_digit = 0; gain_digit < KCOMP_DIGITS; gain_digit = gain_digit + 1) begin
      pll_prop_prod = pll_prop_prod +
          ({{(HS_PROD_W - ROW_W) {1'b0}}, pll_prop_rows[gain_digit*ROW_W+:ROW_W]} << (2 * gain_digit)) +
          ({{(HS_PROD_W - 1) {1'b0}}, pll_prop_minus[gain_digit]} << (2 * gain_digit));
      pll_int_prod = pll_int_prod +
          ({{(HS_PROD_W - ROW_W) {1'b0}}, pll_int_rows[gain_digit*ROW_W+:ROW_W]} << (2 * gain_digit)) +
          ({{(HS_PROD_W - 1) {1'b0}}, pll_int_minus[gain_digit]} << (2 * gain_digit));
    end
  end

  wire signed [LCR_HS_W-1:0] pll_prop_sens = {
    {(LCR_HS_W - HS_RND_W) {pll_prop_prod[HS_PROD_W-1]}}, pll_prop_prod[HS_PROD_W-1:8]
  };
  wire signed [LCR_HS_W-1:0] pll_int_sens = {
    {(LCR_HS_W - HS_RND_W) {pll_int_prod[HS_PROD_W-1]}}, pll_int_prod[HS_PROD_W-1:8]
  };

  // step history
  reg signed [LCR_DQ_W-1:0] pll_dq_hist1;
  reg signed [LCR_DQ_W-1:0] pll_dq_hist2;
  reg signed [LCR_DQ_W-1:0] pll_dq_hist3;

  reg signed [LCR_DV_W-1:0] pll_dv_hist1;
  reg signed [LCR_DV_W-1:0] pll_dv_hist2;
  reg signed [LCR_DV_W-1:0] pll_dv_hist3;

  wire signed [DQ_SUM_W-1:0] pll_dq_sum =
      {{2{pll_dq_last[LCR_DQ_W-1]}}, pll_dq_last} +
      {{2{pll_dq_hist1[LCR_DQ_W-1]}}, pll_dq_hist1} +
      {{2{pll_dq_hist2[LCR_DQ_W-1]}}, pll_dq_hist2} +
      {{2{pll_dq_hist3[LCR_DQ_W-1]}}, pll_dq_hist3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dq_hist1 <= {LCR_DQ_W{1'b0}};
      pll_dq_hist2 <= {LCR_DQ_W{1'b0}};
      pll_dq_hist3 <= {LCR_DQ_W{1'b0}};
      pll_dv_hist1 <= {LCR_DV_W{1'b0}};
      pll_dv_hist2 <= {LCR_DV_W{1'b0}};
      pll_dv_hist3 <= {LCR_DV_W{1'b0}};
    end else begin
      pll_dq_hist1 <= pll_dq_last;
      pll_dq_hist2 <= pll_dq_hist1;
      pll_dq_hist3 <= pll_dq_hist2;
      pll_dv_hist1 <= pll_dv_last;
      pll_dv_hist2 <= pll_dv_hist1;
      pll_dv_hist3 <= pll_dv_hist2;
    end
  end

  // integrator term
  // An integrator step from k blocks back would have added k - 1 blocks of N dv, so the
  // weights run 1 to 4 from the step before last to the oldest.
  wire signed [WEIGHT_W-1:0] pll_dv_weighted =
      {{4{pll_dv_last[LCR_DV_W-1]}}, pll_dv_last} +
      ({{4{pll_dv_hist1[LCR_DV_W-1]}}, pll_dv_hist1} <<< 1) +
      ({{4{pll_dv_hist2[LCR_DV_W-1]}}, pll_dv_hist2} <<< 1) +
      {{4{pll_dv_hist2[LCR_DV_W-1]}}, pll_dv_hist2} +
      ({{4{pll_dv_hist3[LCR_DV_W-1]}}, pll_dv_hist3} <<< 2);
  wire signed [WEIGHT_W-1:0] pll_nu_phase = pll_dv_weighted >>> NU_SHIFT;
  wire signed [LCR_DNU_W-1:0] pll_nu_term =
      (pll_nu_phase > NU_TERM_MAX) ? NU_TERM_MAX[LCR_DNU_W-1:0] :
      (pll_nu_phase < NU_TERM_MIN) ? NU_TERM_MIN[LCR_DNU_W-1:0] : pll_nu_phase[LCR_DNU_W-1:0];

  wire signed [PART_W-1:0] pll_dq_part =
      {{(PART_W - DQ_SUM_W) {pll_dq_sum[DQ_SUM_W-1]}}, pll_dq_sum} +
      {{(PART_W - LCR_DNU_W) {pll_nu_term[LCR_DNU_W-1]}}, pll_nu_term};

  // radix-4 digits of -part
  wire [PART_DIGITS-1:0] pll_part_one;
  wire [PART_DIGITS-1:0] pll_part_two;
  wire [PART_DIGITS-1:0] pll_part_minus;

  lcr_pll_digits #(
      .DIGITS(PART_DIGITS)
  ) u_part_digits (
      .pll_value      (pll_dq_part),
      .pll_digit_one  (pll_part_one),
      .pll_digit_two  (pll_part_two),
      .pll_digit_minus(pll_part_minus)
  );

  // edge 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_prop_scale_s7 <= {LCR_HS_W{1'b0}};
      pll_int_scale_s7  <= {LCR_HS_W{1'b0}};
      pll_part_one_s7   <= {PART_DIGITS{1'b0}};
      pll_part_two_s7   <= {PART_DIGITS{1'b0}};
      pll_part_flip_s7  <= {PART_DIGITS{1'b0}};
    end else begin
      pll_prop_scale_s7 <= pll_prop_sens;
      pll_int_scale_s7  <= pll_int_sens;
      pll_part_one_s7   <= pll_part_one;
      pll_part_two_s7   <= pll_part_two;
      pll_part_flip_s7  <= ~pll_part_minus;
    end
  end

endmodule
