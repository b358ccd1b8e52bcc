// One lane of the butterfly: four complex products, two rounded sums, saturation.

module lfe_pol_lane (
    clk,
    smp_s2,
    taps_s3,
    zx_s5,
    zy_s5,
    sat_x_s4,
    sat_y_s4
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [LFE_CONV*LFE_SMP_W-1:0] smp_s2;
  input [4*LFE_CTAP_W-1:0] taps_s3;
  output reg [2*LFE_SMP_W-1:0] zx_s5;
  output reg [2*LFE_SMP_W-1:0] zy_s5;
  output [1:0] sat_x_s4;
  output [1:0] sat_y_s4;

  // unit-local widths
  localparam integer RE_W = LFE_SMP_W + LFE_TAP_W;  // a real part of a product, exact
  localparam integer IM_W = RE_W + 1;
  localparam integer RE_SUM_W = RE_W + 1;
  localparam integer IM_SUM_W = IM_W + 1;
  localparam integer RE_ROUND_W = RE_SUM_W - LFE_TAP_FRAC;
  localparam integer ROUND_W = IM_SUM_W - LFE_TAP_FRAC;

  localparam signed [RE_SUM_W-1:0] RE_HALF = 1 << (LFE_TAP_FRAC - 1);
  localparam signed [IM_SUM_W-1:0] IM_HALF = 1 << (LFE_TAP_FRAC - 1);
  localparam signed [ROUND_W-1:0] SMP_MAX = LFE_SMP_MAX[ROUND_W-1:0];
  localparam signed [ROUND_W-1:0] SMP_MIN = LFE_SMP_MIN[ROUND_W-1:0];

  function [LFE_SMP_W-1:0] sat_sample;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > SMP_MAX) begin
        sat_sample = SMP_MAX[LFE_SMP_W-1:0];
      end else if (value < SMP_MIN) begin
        sat_sample = SMP_MIN[LFE_SMP_W-1:0];
      end else begin
        sat_sample = value[LFE_SMP_W-1:0];
      end
    end
  endfunction

  function out_of_range;
    input signed [ROUND_W-1:0] value;
    begin
      out_of_range = (value > SMP_MAX) || (value < SMP_MIN);
    end
  endfunction

  // edge 3: on-time samples, the taps come registered from lfe_pol
  reg [LFE_CONV*LFE_SMP_W-1:0] smp_s3;

  always @(posedge clk) begin
    smp_s3 <= smp_s2;
  end

  wire signed [LFE_SMP_W-1:0] x_re = smp_s3[LFE_SMP_W*LFE_CONV_XI+:LFE_SMP_W];
  wire signed [LFE_SMP_W-1:0] x_im = smp_s3[LFE_SMP_W*LFE_CONV_XQ+:LFE_SMP_W];
  wire signed [LFE_SMP_W-1:0] y_re = smp_s3[LFE_SMP_W*LFE_CONV_YI+:LFE_SMP_W];
  wire signed [LFE_SMP_W-1:0] y_im = smp_s3[LFE_SMP_W*LFE_CONV_YQ+:LFE_SMP_W];

  // taps, {Q, I} each
  wire signed [LFE_TAP_W-1:0] a_re = taps_s3[0*LFE_CTAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] a_im = taps_s3[0*LFE_CTAP_W+LFE_TAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] b_re = taps_s3[1*LFE_CTAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] b_im = taps_s3[1*LFE_CTAP_W+LFE_TAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] c_re = taps_s3[2*LFE_CTAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] c_im = taps_s3[2*LFE_CTAP_W+LFE_TAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] d_re = taps_s3[3*LFE_CTAP_W+:LFE_TAP_W];
  wire signed [LFE_TAP_W-1:0] d_im = taps_s3[3*LFE_CTAP_W+LFE_TAP_W+:LFE_TAP_W];

  // edge 4: complex products and their rounded sums
  // Only -128 * -2048 reaches 2^18. A real part subtracts two products and stays inside
  // RE_W bits, but an imaginary part reaches 2^19 when both of its products do, so it
  // takes one bit more.
  wire signed [RE_W-1:0] ax_re = a_re * x_re - a_im * x_im;
  wire signed [IM_W-1:0] ax_im = a_re * x_im + a_im * x_re;
  wire signed [RE_W-1:0] by_re = b_re * y_re - b_im * y_im;
  wire signed [IM_W-1:0] by_im = b_re * y_im + b_im * y_re;
  wire signed [RE_W-1:0] cx_re = c_re * x_re - c_im * x_im;
  wire signed [IM_W-1:0] cx_im = c_re * x_im + c_im * x_re;
  wire signed [RE_W-1:0] dy_re = d_re * y_re - d_im * y_im;
  wire signed [IM_W-1:0] dy_im = d_re * y_im + d_im * y_re;

  // The fraction bits only carry the rounding half into the kept bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RE_SUM_W-1:0] sx_re = ax_re + by_re + RE_HALF;
  wire signed [IM_SUM_W-1:0] sx_im = ax_im + by_im + IM_HALF;
  wire signed [RE_SUM_W-1:0] sy_re = cx_re + dy_re + RE_HALF;
  wire signed [IM_SUM_W-1:0] sy_im = cx_im + dy_im + IM_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [RE_ROUND_W-1:0] sx_re_s4;
  reg signed [ROUND_W-1:0] sx_im_s4;
  reg signed [RE_ROUND_W-1:0] sy_re_s4;
  reg signed [ROUND_W-1:0] sy_im_s4;

  always @(posedge clk) begin
    sx_re_s4 <= sx_re[RE_SUM_W-1:LFE_TAP_FRAC];
    sx_im_s4 <= sx_im[IM_SUM_W-1:LFE_TAP_FRAC];
    sy_re_s4 <= sy_re[RE_SUM_W-1:LFE_TAP_FRAC];
    sy_im_s4 <= sy_im[IM_SUM_W-1:LFE_TAP_FRAC];
  end

  wire signed [ROUND_W-1:0] sx_re_wide = {sx_re_s4[RE_ROUND_W-1], sx_re_s4};
  wire signed [ROUND_W-1:0] sy_re_wide = {sy_re_s4[RE_ROUND_W-1], sy_re_s4};

  // edge 5: saturation, Q in the high byte
  always @(posedge clk) begin
    zx_s5 <= {sat_sample(sx_im_s4), sat_sample(sx_re_wide)};
    zy_s5 <= {sat_sample(sy_im_s4), sat_sample(sy_re_wide)};
  end

  assign sat_x_s4 = {out_of_range(sx_im_s4), out_of_range(sx_re_wide)};
  assign sat_y_s4 = {out_of_range(sy_im_s4), out_of_range(sy_re_wide)};

endmodule
