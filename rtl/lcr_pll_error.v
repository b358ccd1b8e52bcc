// Error half of the carrier PLL, laid out on its own. Every lane forms its phase error
// and sensitivity at edge 6, and the lane sums of both leave for the loop filter. The
// error sum and the sensitivity sum for the lock detector are registered at edge 7, while
// the sensitivity sum reaches lcr_pll_comp without a register.

module lcr_pll_error (
    clk,
    rst_n,
    rot_commit_s5,
    rot_data_s5,
    csr_det_linear,
    pll_sens_s6,
    pll_power_s6,
    pll_cross_s6,
    pll_err_sum_s7,
    pll_sens_total,
    pll_sens_sum_s7
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = LCR_EPS_W + $clog2(LANES);

  input clk;
  input rst_n;
  input rot_commit_s5;
  input [LANES*LCR_LANE_SMP_W-1:0] rot_data_s5;
  input csr_det_linear;
  output [LANES*LCR_SENS_W-1:0] pll_sens_s6;
  output [LANES*LCR_POWER_W-1:0] pll_power_s6;
  output [LANES*LCR_CROSS_W-1:0] pll_cross_s6;
  output reg signed [SUM_W-1:0] pll_err_sum_s7;
  output reg signed [SUM_W-1:0] pll_sens_total;
  output reg [SUM_W-1:0] pll_sens_sum_s7;

  // detector select
  /* verilator lint_off UNUSEDSIGNAL */
  wire pll_det_linear_active;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pll_det_linear_used;

  lcr_commit_reg #(
      .WIDTH      (1),
      .RESET_VALUE(LCR_RST_LOOP_CFG[LCR_LOOP_DET_LINEAR])
  ) u_det_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(rot_commit_s5),
      .shadow(csr_det_linear),
      .active(pll_det_linear_active),
      .used  (pll_det_linear_used)
  );

  // lane detectors
  wire [LANES*LCR_EPS_W-1:0] pll_eps_s6;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      lcr_pll_det u_det (
          .clk           (clk),
          .rst_n         (rst_n),
          .pll_det_linear(pll_det_linear_used),
          .rot_lane_s5   (rot_data_s5[lane*LCR_LANE_SMP_W+:LCR_LANE_SMP_W]),
          .pll_eps_s6    (pll_eps_s6[lane*LCR_EPS_W+:LCR_EPS_W]),
          .pll_sens_s6   (pll_sens_s6[lane*LCR_SENS_W+:LCR_SENS_W]),
          .pll_power_s6  (pll_power_s6[lane*LCR_POWER_W+:LCR_POWER_W]),
          .pll_cross_s6  (pll_cross_s6[lane*LCR_CROSS_W+:LCR_CROSS_W])
      );
    end
  endgenerate

  // block sums
  reg signed [SUM_W-1:0] pll_err_total;
  integer index;

  always @(*) begin
    pll_err_total  = {SUM_W{1'b0}};
    pll_sens_total = {SUM_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      pll_err_total = pll_err_total + {
        {(SUM_W - LCR_EPS_W) {pll_eps_s6[index*LCR_EPS_W+LCR_EPS_W-1]}},
        pll_eps_s6[index*LCR_EPS_W+:LCR_EPS_W]
      };
      pll_sens_total = pll_sens_total + {
        {(SUM_W - LCR_SENS_W) {pll_sens_s6[index*LCR_SENS_W+LCR_SENS_W-1]}},
        pll_sens_s6[index*LCR_SENS_W+:LCR_SENS_W]
      };
    end
  end

  // edge 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_err_sum_s7  <= {SUM_W{1'b0}};
      pll_sens_sum_s7 <= {SUM_W{1'b0}};
    end else begin
      pll_err_sum_s7  <= pll_err_total;
      pll_sens_sum_s7 <= pll_sens_total;
    end
  end

endmodule
