// One lane of the FLL detector: reduced sample, pair product and its squares.

module lcr_fll_pair (
    clk,
    rst_n,
    rot_lane_s5,
    fll_pred,
    fll_pred_counted,
    fll_reduced,
    fll_re_sq,
    fll_im_sq,
    fll_sum_sq
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RED_W = 2 * LCR_FLL_SMP_W;
  localparam integer ROUND_W = LCR_SMP_W - 3;
  localparam integer PROD_W = 2 * LCR_FLL_SMP_W;
  localparam integer PART_W = LCR_FLL_PAIR_W - 1;
  localparam integer SQUARE_W = 2 * LCR_FLL_PAIR_W - 3;

  localparam signed [LCR_SMP_W-1:0] SMP_HALF = 8;
  localparam signed [ROUND_W-1:0] RED_MAX = (1 << (LCR_FLL_SMP_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] RED_MIN = -(1 << (LCR_FLL_SMP_W - 1));

  input clk;
  input rst_n;
  input [LCR_LANE_SMP_W-1:0] rot_lane_s5;
  input [RED_W-1:0] fll_pred;
  input fll_pred_counted;
  output [RED_W-1:0] fll_reduced;
  output [SQUARE_W-1:0] fll_re_sq;
  output [SQUARE_W-1:0] fll_im_sq;
  output [SQUARE_W-1:0] fll_sum_sq;

  // sat_6(rnd(x, 4))
  function [LCR_FLL_SMP_W-1:0] reduce;
    input [LCR_SMP_W-1:0] sample;
    // The four low bits are rounded away.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [LCR_SMP_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ROUND_W-1:0] rounded;
    begin
      biased  = $signed({sample[LCR_SMP_W-1], sample}) + SMP_HALF;
      rounded = biased[LCR_SMP_W:4];
      if (rounded > RED_MAX) begin
        reduce = RED_MAX[LCR_FLL_SMP_W-1:0];
      end else if (rounded < RED_MIN) begin
        reduce = RED_MIN[LCR_FLL_SMP_W-1:0];
      end else begin
        reduce = rounded[LCR_FLL_SMP_W-1:0];
      end
    end
  endfunction

  // reduced samples
  wire signed [LCR_FLL_SMP_W-1:0] fll_i = reduce(rot_lane_s5[LCR_SMP_W-1:0]);
  wire signed [LCR_FLL_SMP_W-1:0] fll_q = reduce(rot_lane_s5[LCR_LANE_SMP_W-1:LCR_SMP_W]);
  wire signed [LCR_FLL_SMP_W-1:0] fll_pred_i = fll_pred[LCR_FLL_SMP_W-1:0];
  wire signed [LCR_FLL_SMP_W-1:0] fll_pred_q = fll_pred[RED_W-1:LCR_FLL_SMP_W];

  assign fll_reduced = {fll_q, fll_i};

  // pair product r_k conj(r_(k-1))
  // Over every pair of reduced samples Re u lies within -1984..2048 and Im u and
  // Re u + Im u within -2048..2047 after a change of sign, so the lane keeps -Re u and
  // Im u in 12 bits each and squares them exactly with narrower operands.
  wire signed [PROD_W-1:0] fll_ii = fll_i * fll_pred_i;
  wire signed [PROD_W-1:0] fll_qq = fll_q * fll_pred_q;
  wire signed [PROD_W-1:0] fll_qi = fll_q * fll_pred_i;
  wire signed [PROD_W-1:0] fll_iq = fll_i * fll_pred_q;

  wire signed [PART_W-1:0] fll_re_neg = -fll_ii - fll_qq;
  wire signed [PART_W-1:0] fll_im = fll_qi - fll_iq;

  // A lane-0 pair whose predecessor slot was invalid is zeroed, which takes it out of
  // all three block sums.
  reg signed  [PART_W-1:0] fll_re_neg_s6;
  reg signed  [PART_W-1:0] fll_im_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_re_neg_s6 <= {PART_W{1'b0}};
      fll_im_s6     <= {PART_W{1'b0}};
    end else begin
      fll_re_neg_s6 <= fll_pred_counted ? fll_re_neg : {PART_W{1'b0}};
      fll_im_s6     <= fll_pred_counted ? fll_im : {PART_W{1'b0}};
    end
  end

  // squares for the edge-7 sums
  wire signed [  PART_W-1:0] fll_sum_neg_s6 = fll_re_neg_s6 - fll_im_s6;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*PART_W-1:0] fll_re_full = fll_re_neg_s6 * fll_re_neg_s6;
  wire signed [2*PART_W-1:0] fll_im_full = fll_im_s6 * fll_im_s6;
  wire signed [2*PART_W-1:0] fll_sum_full = fll_sum_neg_s6 * fll_sum_neg_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fll_re_sq  = fll_re_full[SQUARE_W-1:0];
  assign fll_im_sq  = fll_im_full[SQUARE_W-1:0];
  assign fll_sum_sq = fll_sum_full[SQUARE_W-1:0];

endmodule
