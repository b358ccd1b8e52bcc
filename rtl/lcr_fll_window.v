// FLL window sums ZR, ZI and ZM. At edge 8 each counted slot adds ZRb = A - B,
// ZIb = C - A - B and ZMb = A + B of every lane group to the open window, or starts a
// fresh window with them. lcr_fll decides when a slot counts and when the window clears.

module lcr_fll_window (
    clk,
    rst_n,
    fll_idle,
    fll_accumulate,
    fll_fresh,
    pll_fll_restart,
    fll_re_s7,
    fll_im_s7,
    fll_sum_s7,
    fll_zr,
    fll_zi,
    fll_zm
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SQUARE_W = 2 * LCR_FLL_PAIR_W - 3;
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer GROUP_BITS = (LANE_BITS < 3) ? LANE_BITS : 3;
  localparam integer GROUPS = 1 << (LANE_BITS - GROUP_BITS);
  localparam integer GROUP_W = SQUARE_W + GROUP_BITS;

  input clk;
  input rst_n;
  input fll_idle;
  input fll_accumulate;
  input fll_fresh;
  input pll_fll_restart;
  input [GROUPS*GROUP_W-1:0] fll_re_s7;
  input [GROUPS*GROUP_W-1:0] fll_im_s7;
  input [GROUPS*GROUP_W-1:0] fll_sum_s7;
  output reg signed [LCR_FLL_ACC_W-1:0] fll_zr;
  output reg signed [LCR_FLL_ACC_W-1:0] fll_zi;
  output reg signed [LCR_FLL_ACC_W-1:0] fll_zm;

  integer group;

  // slot sums
  reg signed [LCR_FLL_ACC_W-1:0] fll_zr_slot;
  reg signed [LCR_FLL_ACC_W-1:0] fll_zi_slot;
  reg signed [LCR_FLL_ACC_W-1:0] fll_zm_slot;
  reg signed [LCR_FLL_ACC_W-1:0] fll_re_group;
  reg signed [LCR_FLL_ACC_W-1:0] fll_im_group;
  reg signed [LCR_FLL_ACC_W-1:0] fll_sum_group;

  always @(*) begin
    fll_zr_slot = fll_fresh ? {LCR_FLL_ACC_W{1'b0}} : fll_zr;
    fll_zi_slot = fll_fresh ? {LCR_FLL_ACC_W{1'b0}} : fll_zi;
    fll_zm_slot = fll_fresh ? {LCR_FLL_ACC_W{1'b0}} : fll_zm;
    for (group = 0; group < GROUPS; group = group + 1) begin
      fll_re_group  = {{(LCR_FLL_ACC_W - GROUP_W) {1'b0}}, fll_re_s7[group*GROUP_W+:GROUP_W]};
      fll_im_group  = {{(LCR_FLL_ACC_W - GROUP_W) {1'b0}}, fll_im_s7[group*GROUP_W+:GROUP_W]};
      fll_sum_group = {{(LCR_FLL_ACC_W - GROUP_W) {1'b0}}, fll_sum_s7[group*GROUP_W+:GROUP_W]};
      fll_zr_slot   = fll_zr_slot + fll_re_group - fll_im_group;
      fll_zi_slot   = fll_zi_slot + fll_sum_group - fll_re_group - fll_im_group;
      fll_zm_slot   = fll_zm_slot + fll_re_group + fll_im_group;
    end
  end

  // window registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_zr <= {LCR_FLL_ACC_W{1'b0}};
      fll_zi <= {LCR_FLL_ACC_W{1'b0}};
      fll_zm <= {LCR_FLL_ACC_W{1'b0}};
    end else if (fll_idle) begin
      fll_zr <= {LCR_FLL_ACC_W{1'b0}};
      fll_zi <= {LCR_FLL_ACC_W{1'b0}};
      fll_zm <= {LCR_FLL_ACC_W{1'b0}};
    end else if (fll_accumulate) begin
      fll_zr <= fll_zr_slot;
      fll_zi <= fll_zi_slot;
      fll_zm <= fll_zm_slot;
    end else if (pll_fll_restart) begin
      fll_zr <= {LCR_FLL_ACC_W{1'b0}};
      fll_zi <= {LCR_FLL_ACC_W{1'b0}};
      fll_zm <= {LCR_FLL_ACC_W{1'b0}};
    end
  end

endmodule
