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
  // We write each product out as one row per radix-4 digit of the gain product, because
  // synthesis then adds the rows straight after the lane sum, and its own product of S
  // ended later. The digits come from configuration, so only S and the row choice lie on
  // the path. A row is 0, S or 2S, inverted by the flip of a negative digit, with its sign
  // bit inverted so that no row is sign-extended. The constant takes those sign bits back
  // out, the flips complete each negation, and the gain product is unsigned, so the top
  // digit takes only its last bit.
  wire [2*KCOMP_DIGITS:0] pll_prop_bits = {
    {(2 * KCOMP_DIGITS - LCR_KCOMP_W) {1'b0}}, pll_kcomp_prop, 1'b0
  };
  wire [2*KCOMP_DIGITS:0] pll_int_bits = {
    {(2 * KCOMP_DIGITS - LCR_KCOMP_W) {1'b0}}, pll_kcomp_int, 1'b0
  };
  wire signed [ROW_W-1:0] pll_sens_once = {pll_sens_total[SUM_W-1], pll_sens_total};
  wire signed [ROW_W-1:0] pll_sens_twice = {pll_sens_total, 1'b0};

  // Rounding drops the low bits of the biased products.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HS_PROD_W-1:0] pll_prop_prod;
  reg [HS_PROD_W-1:0] pll_int_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HS_PROD_W-1:0] pll_row_signs;
  reg [HS_PROD_W-1:0] pll_prop_flips;
  reg [HS_PROD_W-1:0] pll_int_flips;
  reg [ROW_W-1:0] pll_prop_row;
  reg [ROW_W-1:0] pll_int_row;
  reg pll_prop_one;
  reg pll_prop_two;
  reg pll_int_one;
  reg pll_int_two;
  integer gain_digit;

  always @(*) begin
    pll_row_signs  = {HS_PROD_W{1'b0}};
    pll_prop_flips = {HS_PROD_W{1'b0}};
    pll_int_flips  = {HS_PROD_W{1'b0}};
    for (gain_digit = 0; gain_digit < KCOMP_DIGITS; gain_digit = gain_digit + 1) begin
      if (ROW_W - 1 + 2 * gain_digit < HS_PROD_W) begin
        pll_row_signs[ROW_W-1+2*gain_digit] = 1'b1;
      end
      pll_prop_flips[2*gain_digit] = pll_prop_bits[2*gain_digit+2];
      pll_int_flips[2*gain_digit]  = pll_int_bits[2*gain_digit+2];
    end

    pll_prop_prod = HS_HALF - pll_row_signs + pll_prop_flips;
    pll_int_prod  = HS_HALF - pll_row_signs + pll_int_flips;
    for (gain_digit = 0; gain_digit < KCOMP_DIGITS; gain_digit = gain_digit + 1) begin
      pll_prop_one = pll_prop_bits[2*gain_digit+1] ^ pll_prop_bits[2*gain_digit];
      pll_prop_two = pll_prop_bits[2*gain_digit+2] ?
          !pll_prop_bits[2*gain_digit+1] && !pll_prop_bits[2*gain_digit] :
          pll_prop_bits[2*gain_digit+1] && pll_prop_bits[2*gain_digit];
      pll_prop_row = pll_prop_one ? pll_sens_once :
          pll_prop_two ? pll_sens_twice : {ROW_W{1'b0}};
      pll_prop_row = pll_prop_row ^ {ROW_W{pll_prop_bits[2*gain_digit+2]}};
      pll_prop_prod = pll_prop_prod + ({
        {(HS_PROD_W - ROW_W) {1'b0}}, !pll_prop_row[ROW_W-1], pll_prop_row[ROW_W-2:0]
      } << (2 * gain_digit));

      pll_int_one = pll_int_bits[2*gain_digit+1] ^ pll_int_bits[2*gain_digit];
      pll_int_two = pll_int_bits[2*gain_digit+2] ?
          !pll_int_bits[2*gain_digit+1] && !pll_int_bits[2*gain_digit] :
          pll_int_bits[2*gain_digit+1] && pll_int_bits[2*gain_digit];
      pll_int_row = pll_int_one ? pll_sens_once :
          pll_int_two ? pll_sens_twice : {ROW_W{1'b0}};
      pll_int_row = pll_int_row ^ {ROW_W{pll_int_bits[2*gain_digit+2]}};
      pll_int_prod = pll_int_prod + ({
        {(HS_PROD_W - ROW_W) {1'b0}}, !pll_int_row[ROW_W-1], pll_int_row[ROW_W-2:0]
      } << (2 * gain_digit));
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

  // Booth recoding of -part
  // A digit of 0 may carry the flip, and its row of ones and the flip bit then cancel.
  wire [PART_W:0] pll_part_bits = {pll_dq_part, 1'b0};
  integer digit;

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
      for (digit = 0; digit < PART_DIGITS; digit = digit + 1) begin
        pll_part_one_s7[digit] <= pll_part_bits[2*digit+1] ^ pll_part_bits[2*digit];
        pll_part_two_s7[digit] <= pll_part_bits[2*digit+2] ?
            !pll_part_bits[2*digit+1] && !pll_part_bits[2*digit] :
            pll_part_bits[2*digit+1] && pll_part_bits[2*digit];
        pll_part_flip_s7[digit] <= !pll_part_bits[2*digit+2];
      end
    end
  end

endmodule
