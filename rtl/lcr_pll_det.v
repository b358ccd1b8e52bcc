// One lane of the carrier phase detector. The lane forms the products I I, Q Q and I Q
// once, and from them the linear error, the sensitivity s and the power and cross terms
// b and c that lcr_decide sums for its lock and slip detectors. The tanh error looks up
// tanh(|I|) and multiplies it into Q, with the sign of I folded into the product's rows.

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
  localparam integer TANH_SUM_W = LCR_EPS_W + 5;
  localparam integer SQUARE_W = 2 * LCR_SMP_W;
  localparam integer LIN_W = SQUARE_W - 4;

  localparam signed [TANH_SUM_W-1:0] TANH_HALF = 16;
  localparam signed [TANH_SUM_W-1:0] TANH_HALF_FLIP = 15;
  localparam signed [SQUARE_W-1:0] LIN_HALF = 8;
  localparam signed [SQUARE_W-1:0] CROSS_HALF = 16;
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
  wire signed [SQUARE_W-1:0] pll_cross_sum;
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
  // For I < 0 we need -rnd(Q t, 5), which is (-Q t + 15) >> 5 including the ties. -Q t
  // is ~Q t + t, and ~Q stays within 10 bits, so the sign only inverts Q and adds a row
  // of t to the product, and the table output enters the adder tree straight away.
  wire signed [LCR_SMP_W-1:0] pll_q_flip = pll_i_neg ? ~pll_q : pll_q;
  wire signed [LCR_TANH_W:0] pll_tanh_factor = {1'b0, pll_tanh};
  wire signed [TANH_SUM_W-1:0] pll_tanh_row = pll_i_neg ? {{(TANH_SUM_W - LCR_TANH_W) {1'b0}}, pll_tanh}
                                                     : {TANH_SUM_W{1'b0}};
  wire signed [TANH_SUM_W-1:0] pll_tanh_half = pll_i_neg ? TANH_HALF_FLIP : TANH_HALF;
  assign pll_tanh_sum = pll_q_flip * pll_tanh_factor + pll_tanh_row + pll_tanh_half;
  wire [LCR_EPS_W-1:0] pll_tanh_eps = pll_tanh_sum[LCR_EPS_W+4:5];

  // lane products
  wire signed [SQUARE_W-1:0] pll_ii = pll_i * pll_i;
  wire signed [SQUARE_W-1:0] pll_qq = pll_q * pll_q;
  wire signed [SQUARE_W-1:0] pll_iq = pll_i * pll_q;

  // linear error
  assign pll_lin_sum = pll_iq + LIN_HALF;
  wire signed [LIN_W-1:0] pll_lin_rnd = pll_lin_sum[SQUARE_W-1:4];
  wire signed [LCR_EPS_W-1:0] pll_lin_eps =
      (pll_lin_rnd > EPS_MAX) ? EPS_MAX[LCR_EPS_W-1:0] :
      (pll_lin_rnd < EPS_MIN) ? EPS_MIN[LCR_EPS_W-1:0] : pll_lin_rnd[LCR_EPS_W-1:0];
  wire [LCR_EPS_W-1:0] pll_eps = pll_det_linear ? pll_lin_eps : pll_tanh_eps;

  // sensitivity, power and cross terms
  // II + QQ + 32 stays below 2^20, so the power sum is read as unsigned.
  assign pll_sens_sum  = pll_ii - pll_qq + SQUARE_HALF;
  assign pll_power_sum = pll_ii + pll_qq + SQUARE_HALF;
  assign pll_cross_sum = pll_iq + CROSS_HALF;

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
      pll_cross_s6 <= pll_cross_sum[LCR_CROSS_W+4:5];
    end
  end

endmodule
