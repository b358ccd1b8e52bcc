// Singularity monitor of the DUAL taps. Each block's own taps (those presented while its
// slot is at s2) go through |ad - bc|^2 and the product of the row powers, and the compare
// against SING_CFG.FRAC lands in the s7 clock next to the block's gradient. A run of
// COUNT blocks below the threshold fires the Y-row re-initialization.

module lfe_cma_sing #(
    parameter integer TAP_W   = 12,
    parameter integer FRAC_W  = 8,
    parameter integer COUNT_W = 16
) (
    input clk,
    input rst_n,

    input [8*TAP_W-1:0] taps,
    input               valid_s2,
    input [ FRAC_W-1:0] frac_s4,

    input               clear,
    input               dual,
    input               count_enable,
    input [COUNT_W-1:0] count_limit,

    output     fire,
    output reg singular
);

  localparam integer PROD_W = 2 * TAP_W;
  localparam integer DET_W = PROD_W + 1;
  localparam integer TRUNC = 8;
  localparam integer DET_T_W = DET_W - TRUNC;
  localparam integer POW_W = PROD_W - TRUNC;
  localparam integer MAG_W = 2 * DET_T_W - 1;
  localparam integer PP_W = 2 * POW_W;
  localparam integer THR_W = PP_W + FRAC_W;

  wire signed [TAP_W-1:0] a_i = taps[0+:TAP_W];
  wire signed [TAP_W-1:0] a_q = taps[TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] b_i = taps[2*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] b_q = taps[3*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] c_i = taps[4*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] c_q = taps[5*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] d_i = taps[6*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] d_q = taps[7*TAP_W+:TAP_W];

  // edge 3: determinant and row powers, truncated by 8 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DET_W-1:0] det_i = a_i * d_i - a_q * d_q - b_i * c_i + b_q * c_q;
  wire signed [DET_W-1:0] det_q = a_i * d_q + a_q * d_i - b_i * c_q - b_q * c_i;
  wire signed [PROD_W+2:0] power_x = a_i * a_i + a_q * a_q + b_i * b_i + b_q * b_q;
  wire signed [PROD_W+2:0] power_y = c_i * c_i + c_q * c_q + d_i * d_i + d_q * d_q;

  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [DET_T_W-1:0] det_i_s3;
  reg signed [DET_T_W-1:0] det_q_s3;
  reg [POW_W-1:0] power_x_s3;
  reg [POW_W-1:0] power_y_s3;

  always @(posedge clk) begin
    det_i_s3   <= det_i[DET_W-1:TRUNC];
    det_q_s3   <= det_q[DET_W-1:TRUNC];
    power_x_s3 <= power_x[PROD_W-1:TRUNC];
    power_y_s3 <= power_y[PROD_W-1:TRUNC];
  end

  // edge 4: squared determinant and power product
  reg [MAG_W-1:0] magnitude_s4;
  reg [PP_W-1:0] power_product_s4;

  // A square is never negative, so its sign bit is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*DET_T_W-1:0] det_i_square = det_i_s3 * det_i_s3;
  wire signed [2*DET_T_W-1:0] det_q_square = det_q_s3 * det_q_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude_s4 <= det_i_square[MAG_W-1:0] + det_q_square[MAG_W-1:0];
    power_product_s4 <= power_x_s3 * power_y_s3;
  end

  // edge 5: threshold, edge 6: compare
  reg [MAG_W-1:0] magnitude_s5;
  reg [THR_W-1:0] threshold_s5;
  reg below_s6;
  reg below_s7;

  always @(posedge clk) begin
    magnitude_s5 <= magnitude_s4;
    threshold_s5 <= frac_s4 * power_product_s4;
    below_s6 <= {1'b0, magnitude_s5, {FRAC_W{1'b0}}} < {{(MAG_W + 1 - PP_W) {1'b0}}, threshold_s5};
    below_s7 <= below_s6;
  end

  // blocks still valid for the count
  reg [7:3] keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep <= 5'b00000;
    end else if (fire) begin
      keep <= 5'b00000;
    end else begin
      keep <= {keep[6:3], valid_s2};
    end
  end

  // count and fire
  reg  [COUNT_W-1:0] count;
  wire [  COUNT_W:0] count_next = {1'b0, count} + 1'b1;
  wire               counted = !clear && dual && count_enable && keep[7];

  assign fire = counted && below_s7 && count_next >= {1'b0, count_limit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= {COUNT_W{1'b0}};
      singular <= 1'b0;
    end else begin
      singular <= fire;
      if (clear || !dual || fire || (counted && !below_s7)) begin
        count <= {COUNT_W{1'b0}};
      end else if (counted) begin
        count <= count_next[COUNT_W-1:0];
      end
    end
  end

endmodule
