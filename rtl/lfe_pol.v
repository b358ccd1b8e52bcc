// Polarization butterfly. The on-time X and Y samples of every lane and the live tap matrix
// are registered at edge 3, each output part is one sum of four products and the rounding
// half at edge 4, and the parts saturate to 8-bit I and Q at edge 5. The unit counts the
// saturated parts of each output and carries the slot flags alongside.

module lfe_pol #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                ing_valid_s2,
    input                ing_prev_valid_s2,
    input                ing_touch_s2,
    input [64*LANES-1:0] ing_smp_s2,
    input [        95:0] cma_taps,

    output reg                     pol_valid_s5,
    output reg                     pol_prev_valid_s5,
    output reg                     pol_touch_s5,
    output     [     16*LANES-1:0] pol_zx_s5,
    output     [     16*LANES-1:0] pol_zy_s5,
    output reg [$clog2(2*LANES):0] pol_sat_x,
    output reg [$clog2(2*LANES):0] pol_sat_y
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit-local widths
  localparam integer SAMPLES = 2 * LANES;
  localparam integer CONV_BITS = SAMPLES * LFE_SMP_W;
  localparam integer CLIP_W = $clog2(SAMPLES) + 1;
  localparam integer LANE_OUT_W = 2 * LFE_SMP_W;

  wire [2*LANES-1:0] sat_x_s4;
  wire [2*LANES-1:0] sat_y_s4;

  // Only the on-time samples enter the butterfly.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [64*LANES-1:0] samples = ing_smp_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // taps of the block, registered once for every lane
  reg [95:0] taps_s3;

  always @(posedge clk) begin
    taps_s3 <= cma_taps;
  end

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire [LFE_CONV*LFE_SMP_W-1:0] on_time = {
        samples[CONV_BITS*LFE_CONV_YQ+2*LFE_SMP_W*k+:LFE_SMP_W],
        samples[CONV_BITS*LFE_CONV_YI+2*LFE_SMP_W*k+:LFE_SMP_W],
        samples[CONV_BITS*LFE_CONV_XQ+2*LFE_SMP_W*k+:LFE_SMP_W],
        samples[CONV_BITS*LFE_CONV_XI+2*LFE_SMP_W*k+:LFE_SMP_W]
      };

      lfe_pol_lane u_lane (
          .clk     (clk),
          .smp_s2  (on_time),
          .taps_s3 (taps_s3),
          .zx_s5   (pol_zx_s5[LANE_OUT_W*k+:LANE_OUT_W]),
          .zy_s5   (pol_zy_s5[LANE_OUT_W*k+:LANE_OUT_W]),
          .sat_x_s4(sat_x_s4[2*k+:2]),
          .sat_y_s4(sat_y_s4[2*k+:2])
      );
    end
  endgenerate

  // saturated parts per output
  reg     [CLIP_W-1:0] sat_x_count;
  reg     [CLIP_W-1:0] sat_y_count;
  integer              part;
  always @* begin
    sat_x_count = {CLIP_W{1'b0}};
    sat_y_count = {CLIP_W{1'b0}};
    for (part = 0; part < 2 * LANES; part = part + 1) begin
      sat_x_count = sat_x_count + {{(CLIP_W - 1) {1'b0}}, sat_x_s4[part]};
      sat_y_count = sat_y_count + {{(CLIP_W - 1) {1'b0}}, sat_y_s4[part]};
    end
  end

  // slot flags
  reg valid_s3;
  reg prev_valid_s3;
  reg touch_s3;
  reg valid_s4;
  reg prev_valid_s4;
  reg touch_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3          <= 1'b0;
      prev_valid_s3     <= 1'b0;
      touch_s3          <= 1'b1;
      valid_s4          <= 1'b0;
      prev_valid_s4     <= 1'b0;
      touch_s4          <= 1'b1;
      pol_valid_s5      <= 1'b0;
      pol_prev_valid_s5 <= 1'b0;
      pol_touch_s5      <= 1'b1;
      pol_sat_x         <= {CLIP_W{1'b0}};
      pol_sat_y         <= {CLIP_W{1'b0}};
    end else begin
      valid_s3          <= ing_valid_s2;
      prev_valid_s3     <= ing_prev_valid_s2;
      touch_s3          <= ing_touch_s2;
      valid_s4          <= valid_s3;
      prev_valid_s4     <= prev_valid_s3;
      touch_s4          <= touch_s3;
      pol_valid_s5      <= valid_s4;
      pol_prev_valid_s5 <= prev_valid_s4;
      pol_touch_s5      <= touch_s4;
      pol_sat_x         <= valid_s4 ? sat_x_count : {CLIP_W{1'b0}};
      pol_sat_y         <= valid_s4 ? sat_y_count : {CLIP_W{1'b0}};
    end
  end

endmodule
