// Delay compensation of the carrier loop. The phase steps issued since a block was rotated
// would already have removed part of its error, and we subtract that part, S_hat times the
// sum of the last five steps and of the phase the recent integrator steps would have
// added, from the block error. S_hat, the four older steps and the integrator term are
// prepared at edge 7, and the newest step enters at edge 8 straight from the delta
// register, so the recurrence closes in one clock.

module lcr_pll_comp (
    clk,
    rst_n,
    pll_commit_s6,
    csr_comp_m,
    pll_sens_total,
    pll_err_sum_s7,
    pll_dq_last,
    pll_dv_last,
    pll_err_diff
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);
  localparam integer SHAT_PROD_W = SUM_W + LCR_COMPM_W + 1;
  localparam integer SHAT_RND_W = SHAT_PROD_W - 8;
  localparam integer PART_W = LCR_DSUM_W;
  localparam integer DQ_SUM_W = LCR_DQ_W + 2;
  localparam integer DV_W = LCR_EC_W + LCR_KMANT_W + (1 << LCR_KEXP_W) - LCR_GAIN_RND;
  localparam integer WEIGHT_W = DV_W + 3;
  localparam integer NU_SHIFT = 26 - $clog2(LANES);
  localparam integer COMP_SUM_W = LCR_SHAT_W + LCR_DSUM_W + 1;
  localparam integer EC_DIFF_W = COMP_SUM_W - LCR_COMP_SHIFT;

  localparam signed [SHAT_PROD_W-1:0] SHAT_HALF = 1 << 7;
  localparam signed [SHAT_RND_W-1:0] SHAT_MAX = (1 << (LCR_SHAT_W - 1)) - 1;
  localparam signed [SHAT_RND_W-1:0] SHAT_MIN = -(1 << (LCR_SHAT_W - 1));
  localparam signed [WEIGHT_W-1:0] NU_TERM_MAX = (1 << (LCR_DNU_W - 1)) - 1;
  localparam signed [WEIGHT_W-1:0] NU_TERM_MIN = -(1 << (LCR_DNU_W - 1));

  input clk;
  input rst_n;
  input pll_commit_s6;
  input [LCR_COMPM_W-1:0] csr_comp_m;
  input signed [SUM_W-1:0] pll_sens_total;
  input signed [SUM_W-1:0] pll_err_sum_s7;
  input signed [LCR_DQ_W-1:0] pll_dq_last;
  input signed [DV_W-1:0] pll_dv_last;
  output signed [EC_DIFF_W-1:0] pll_err_diff;

  // COMP_M
  reg  [LCR_COMPM_W-1:0] pll_comp_m_active;
  wire [LCR_COMPM_W-1:0] pll_comp_m_used = pll_commit_s6 ? csr_comp_m : pll_comp_m_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_comp_m_active <= LCR_RST_COMP[LCR_COMPM_W-1:0];
    end else if (pll_commit_s6) begin
      pll_comp_m_active <= csr_comp_m;
    end
  end

  // scaled sensitivity
  wire signed [SHAT_PROD_W-1:0] pll_sens_prod = pll_sens_total * $signed({1'b0, pll_comp_m_used});
  // Rounding drops the low bits of the biased product.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SHAT_PROD_W-1:0] pll_sens_biased = pll_sens_prod + SHAT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHAT_RND_W-1:0] pll_sens_rnd = pll_sens_biased[SHAT_PROD_W-1:8];
  wire signed [LCR_SHAT_W-1:0] pll_sens_scaled =
      (pll_sens_rnd > SHAT_MAX) ? SHAT_MAX[LCR_SHAT_W-1:0] :
      (pll_sens_rnd < SHAT_MIN) ? SHAT_MIN[LCR_SHAT_W-1:0] : pll_sens_rnd[LCR_SHAT_W-1:0];

  // step history
  reg signed [LCR_DQ_W-1:0] pll_dq_hist1;
  reg signed [LCR_DQ_W-1:0] pll_dq_hist2;
  reg signed [LCR_DQ_W-1:0] pll_dq_hist3;

  reg signed [DV_W-1:0] pll_dv_hist1;
  reg signed [DV_W-1:0] pll_dv_hist2;
  reg signed [DV_W-1:0] pll_dv_hist3;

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
      pll_dv_hist1 <= {DV_W{1'b0}};
      pll_dv_hist2 <= {DV_W{1'b0}};
      pll_dv_hist3 <= {DV_W{1'b0}};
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
      {{3{pll_dv_last[DV_W-1]}}, pll_dv_last} +
      ({{3{pll_dv_hist1[DV_W-1]}}, pll_dv_hist1} <<< 1) +
      ({{3{pll_dv_hist2[DV_W-1]}}, pll_dv_hist2} <<< 1) +
      {{3{pll_dv_hist2[DV_W-1]}}, pll_dv_hist2} +
      ({{3{pll_dv_hist3[DV_W-1]}}, pll_dv_hist3} <<< 2);
  wire signed [WEIGHT_W-1:0] pll_nu_phase = pll_dv_weighted >>> NU_SHIFT;
  wire signed [LCR_DNU_W-1:0] pll_nu_term =
      (pll_nu_phase > NU_TERM_MAX) ? NU_TERM_MAX[LCR_DNU_W-1:0] :
      (pll_nu_phase < NU_TERM_MIN) ? NU_TERM_MIN[LCR_DNU_W-1:0] : pll_nu_phase[LCR_DNU_W-1:0];

  wire signed [PART_W-1:0] pll_dq_part =
      {{(PART_W - DQ_SUM_W) {pll_dq_sum[DQ_SUM_W-1]}}, pll_dq_sum} +
      {{(PART_W - LCR_DNU_W) {pll_nu_term[LCR_DNU_W-1]}}, pll_nu_term};

  // edge 7
  reg signed [LCR_SHAT_W-1:0] pll_sens_scaled_s7;
  reg signed [PART_W-1:0] pll_dq_part_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_sens_scaled_s7 <= {LCR_SHAT_W{1'b0}};
      pll_dq_part_s7     <= {PART_W{1'b0}};
    end else begin
      pll_sens_scaled_s7 <= pll_sens_scaled;
      pll_dq_part_s7     <= pll_dq_part;
    end
  end

  // compensated error
  // E - rnd(S_hat D, 17) is formed as (E 2^17 - S_hat D + 2^16 - 1) >>> 17, and S_hat D
  // as two products, so the rounding, the subtraction and the newest step all fold into
  // one adder tree.
  wire signed [COMP_SUM_W-1:0] pll_err_scaled = {
    {(COMP_SUM_W - SUM_W - LCR_COMP_SHIFT) {pll_err_sum_s7[SUM_W-1]}},
    pll_err_sum_s7,
    1'b0,
    {(LCR_COMP_SHIFT - 1) {1'b1}}
  };
  // The shift drops the low bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [COMP_SUM_W-1:0] pll_comp_sum =
      pll_err_scaled - pll_sens_scaled_s7 * pll_dq_part_s7 - pll_sens_scaled_s7 * pll_dq_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pll_err_diff = pll_comp_sum[COMP_SUM_W-1:LCR_COMP_SHIFT];

endmodule
