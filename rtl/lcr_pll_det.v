// One lane of the carrier phase detector. The lane forms the products I I, Q Q and I Q
// once, and from them the linear error, the sensitivity s and the power and cross terms
// b and c that lcr_decide sums for its lock and slip detectors. The tanh error looks up
// tanh(|I|) and multiplies it into Q or -Q.

module lcr_pll_det (
    clk,
    rst_n,
    pll_det_linear,
    rot_lane_s5,
    pll_eps_s6,
    pll_sens_s6,
    pll_power_s6,
    pll_cross_s6
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COARSE_W = LCR_SMP_W - 2;
  localparam integer FACTOR_W = LCR_SMP_W + 1;
  localparam integer TANH_SUM_W = LCR_EPS_W + 5;
  localparam integer SQUARE_W = 2 * LCR_SMP_W;
  localparam integer LIN_W = SQUARE_W - 4;

  localparam signed [TANH_SUM_W-1:0] TANH_HALF = 16;
  localparam signed [TANH_SUM_W-1:0] TANH_HALF_FLIP = 15;
  localparam signed [SQUARE_W-1:0] LIN_HALF = 8;
  localparam signed [SQUARE_W-1:0] SQUARE_HALF = 32;
  localparam signed [LIN_W-1:0] EPS_MAX = (1 << (LCR_EPS_W - 1)) - 1;
  localparam signed [LIN_W-1:0] EPS_MIN = -(1 << (LCR_EPS_W - 1));

  input clk;
  input rst_n;
  input pll_det_linear;
  input [LCR_LANE_SMP_W-1:0] rot_lane_s5;
  output reg [LCR_EPS_W-1:0] pll_eps_s6;
  output reg [LCR_SENS_W-1:0] pll_sens_s6;
  output reg [LCR_POWER_W-1:0] pll_power_s6;
  output reg [LCR_CROSS_W-1:0] pll_cross_s6;

  wire signed [LCR_SMP_W-1:0] pll_i = rot_lane_s5[LCR_SMP_W-1:0];
  wire signed [LCR_SMP_W-1:0] pll_q = rot_lane_s5[LCR_LANE_SMP_W-1:LCR_SMP_W];
  wire pll_i_neg = pll_i[LCR_SMP_W-1];

  // Only the upper bits of these values are used, the rest is rounded or shifted away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TANH_SUM_W-1:0] pll_tanh_sum;
  wire signed [SQUARE_W-1:0] pll_lin_sum;
  wire signed [SQUARE_W-1:0] pll_sens_sum;
  wire [SQUARE_W-1:0] pll_power_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // table lookup
  // |I| >> 2 is the one's complement of I >>> 2 for negative I, plus one when the two
  // low bits are zero, so we fold the sign with inverters and take that plus one from a
  // second column of the table instead of negating I.
  wire [COARSE_W-2:0] pll_i_coarse = pll_i[LCR_SMP_W-2:2];
  wire [COARSE_W-2:0] pll_i_folded = pll_i_neg ? ~pll_i_coarse : pll_i_coarse;
  wire pll_i_exact = pll_i_neg && (pll_i[1:0] == 2'b00);
  wire [LCR_TANH_ADDR_W-1:0] pll_tanh_addr =
      pll_i_folded[COARSE_W-2] ? {LCR_TANH_ADDR_W{1'b1}} : pll_i_folded[LCR_TANH_ADDR_W-1:0];
  wire [LCR_TANH_W-1:0] pll_tanh_value;
  wire [LCR_TANH_W-1:0] pll_tanh_next;
  wire [LCR_TANH_W-1:0] pll_tanh = pll_i_exact ? pll_tanh_next : pll_tanh_value;

  lcr_tanh_rom u_tanh (
      .addr      (pll_tanh_addr),
      .value     (pll_tanh_value),
      .value_next(pll_tanh_next)
  );

  // tanh error
  // For I < 0 we multiply by -Q and round with a bias of 15, which equals -rnd(Q t, 5)
  // including the ties.
  wire signed [  FACTOR_W-1:0] pll_q_wide = {pll_q[LCR_SMP_W-1], pll_q};
  wire signed [  FACTOR_W-1:0] pll_q_signed = pll_i_neg ? -pll_q_wide : pll_q_wide;
  wire signed [  LCR_TANH_W:0] pll_tanh_factor = {1'b0, pll_tanh};
  wire signed [TANH_SUM_W-1:0] pll_tanh_half = pll_i_neg ? TANH_HALF_FLIP : TANH_HALF;
  assign pll_tanh_sum = pll_q_signed * pll_tanh_factor + pll_tanh_half;
  wire [LCR_EPS_W-1:0] pll_tanh_eps = pll_tanh_sum[LCR_EPS_W+4:5];

  // lane products
  wire signed [SQUARE_W-1:0] pll_ii = pll_i * pll_i;
  wire signed [SQUARE_W-1:0] pll_qq = pll_q * pll_q;

  // linear error
  // I Q is formed once, with the linear error's rounding bias already in its adder tree,
  // so the error does not wait for a second carry chain.
  assign pll_lin_sum = pll_i * pll_q + LIN_HALF;
  wire signed [LIN_W-1:0] pll_lin_rnd = pll_lin_sum[SQUARE_W-1:4];
  wire signed [LCR_EPS_W-1:0] pll_lin_eps =
      (pll_lin_rnd > EPS_MAX) ? EPS_MAX[LCR_EPS_W-1:0] :
      (pll_lin_rnd < EPS_MIN) ? EPS_MIN[LCR_EPS_W-1:0] : pll_lin_rnd[LCR_EPS_W-1:0];
  wire [LCR_EPS_W-1:0] pll_eps = pll_det_linear ? pll_lin_eps : pll_tanh_eps;

  // sensitivity, power and cross terms
  // II + QQ + 32 stays below 2^20, so the power sum is read as unsigned. The cross term
  // rnd(IQ, 5) is (IQ + 8 + 8) >> 5, which adds one to (IQ + 8) >> 5 exactly when bits 4
  // and 3 of IQ + 8 are both set.
  assign pll_sens_sum  = pll_ii - pll_qq + SQUARE_HALF;
  assign pll_power_sum = pll_ii + pll_qq + SQUARE_HALF;
  wire pll_cross_up = pll_lin_sum[4] & pll_lin_sum[3];
  wire [LCR_CROSS_W-1:0] pll_cross =
      pll_lin_sum[LCR_CROSS_W+4:5] + {{(LCR_CROSS_W - 1) {1'b0}}, pll_cross_up};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_eps_s6   <= {LCR_EPS_W{1'b0}};
      pll_sens_s6  <= {LCR_SENS_W{1'b0}};
      pll_power_s6 <= {LCR_POWER_W{1'b0}};
      pll_cross_s6 <= {LCR_CROSS_W{1'b0}};
    end else begin
      pll_eps_s6   <= pll_eps;
      pll_sens_s6  <= pll_sens_sum[LCR_SENS_W+5:6];
      pll_power_s6 <= pll_power_sum[LCR_POWER_W+5:6];
      pll_cross_s6 <= pll_cross;
    end
  end

endmodule
