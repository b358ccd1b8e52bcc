// Input side of the tap adaptation, edges 3 to 5. We pick the on-time samples of the four
// pairs (lane N - 1 of the slot before for pair 0), scale them by the level mantissa, weight
// them by each row's separation reference, and line them up with the butterfly outputs of
// the same lanes.

module lfe_cma_input #(
    parameter integer LANES = 32,
    parameter integer SMP_W = 8,
    parameter integer MANT_W = 10,
    parameter integer SCALED_W = 10,
    parameter integer SCALE_SHIFT = 7,
    parameter integer Q_W = 10,
    parameter integer Q_FRAC = 8,
    parameter integer REF_W = 12,
    parameter integer MU_W = 4
) (
    input clk,

    input [64*LANES-1:0] ing_smp_s2,
    input [  MANT_W-1:0] lvl_norm_mant,
    input [   2*Q_W-1:0] q_x,
    input [   2*Q_W-1:0] q_y,
    input                sep_s4,
    input [    MU_W-1:0] mu_sep_s4,
    input [16*LANES-1:0] pol_zx_s5,
    input [16*LANES-1:0] pol_zy_s5,

    output reg [16*SCALED_W-1:0] x_s5,
    output reg [16*SCALED_W-1:0] y_s5,
    output reg [   32*REF_W-1:0] ref_row_x_s5,
    output reg [   32*REF_W-1:0] ref_row_y_s5,
    output reg [  16*SMP_W-1:0] zx_s5,
    output reg [  16*SMP_W-1:0] zy_s5
);

  localparam integer LANE_W = 2 * SMP_W;
  localparam integer CONV_W = SMP_W * 2 * LANES;

  // pair lanes: current Q_j = j N / 4 and the lane before it
  function integer pair_lane;
    input integer pair;
    begin
      pair_lane = pair * LANES / 4;
    end
  endfunction

  // on-time sample of a converter lane in the input beat
  function [SMP_W-1:0] on_time;
    input [64*LANES-1:0] beat;
    input integer converter;
    input integer lane;
    begin
      on_time = beat[CONV_W*converter+2*SMP_W*lane+:SMP_W];
    end
  endfunction

  // edge 3: pick the eight samples, take the scale
  // Sample 2j is lane Q_j and sample 2j + 1 the lane before it. Pair 0 takes lane N - 1
  // of the slot before, kept in last_lane.
  reg [8*4*SMP_W-1:0] raw_s3;
  reg [4*SMP_W-1:0] last_lane;
  reg [MANT_W-1:0] mant_s3;

  reg [8*4*SMP_W-1:0] raw_next;
  reg [4*SMP_W-1:0] last_next;
  integer pair;
  integer conv;

  always @* begin
    raw_next  = {8 * 4 * SMP_W{1'b0}};
    last_next = {4 * SMP_W{1'b0}};
    for (conv = 0; conv < 4; conv = conv + 1) begin
      for (pair = 0; pair < 4; pair = pair + 1) begin
        raw_next[(8*conv+2*pair)*SMP_W+:SMP_W] = on_time(ing_smp_s2, conv, pair_lane(pair));
        if (pair == 0) begin
          raw_next[(8*conv+1)*SMP_W+:SMP_W] = last_lane[conv*SMP_W+:SMP_W];
        end else begin
          raw_next[(8*conv+2*pair+1)*SMP_W+:SMP_W] = on_time(ing_smp_s2, conv, pair_lane(pair) - 1);
        end
      end
      last_next[conv*SMP_W+:SMP_W] = on_time(ing_smp_s2, conv, LANES - 1);
    end
  end

  always @(posedge clk) begin
    raw_s3    <= raw_next;
    last_lane <= last_next;
    mant_s3   <= lvl_norm_mant;
  end

  // edge 4: scale by the level normalization, edge 5: line up with the butterfly
  reg [8*4*SCALED_W-1:0] scaled_s4;
  reg [8*4*SCALED_W-1:0] scaled_s5;
  reg [8*4*SCALED_W-1:0] scaled_next;
  reg signed [SMP_W-1:0] raw_one;
  // The scaled sample keeps bits 16 to 7 of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SMP_W+MANT_W:0] scaled_one;
  /* verilator lint_on UNUSEDSIGNAL */
  integer sample;

  always @* begin
    scaled_next = {8 * 4 * SCALED_W{1'b0}};
    for (sample = 0; sample < 32; sample = sample + 1) begin
      raw_one = raw_s3[sample*SMP_W+:SMP_W];
      scaled_one = raw_one * $signed({1'b0, mant_s3});
      scaled_next[sample*SCALED_W+:SCALED_W] = scaled_one[SCALE_SHIFT+:SCALED_W];
    end
  end

  always @(posedge clk) begin
    scaled_s4 <= scaled_next;
    scaled_s5 <= scaled_s4;
  end

  // edge 5: inputs weighted by the separation reference of each row, q v' on the current
  // samples and conj(q) v' on the previous ones, shifted by 8 + MU_SEP



  reg [8*4*REF_W-1:0] ref_row_x_next;
  reg [8*4*REF_W-1:0] ref_row_y_next;
  reg signed [SCALED_W-1:0] in_i;
  reg signed [SCALED_W-1:0] in_q;
  reg signed [Q_W-1:0] ref_i;
  reg signed [Q_W-1:0] ref_q;
  reg signed [Q_W+SCALED_W+1:0] weighted_i;
  reg signed [Q_W+SCALED_W+1:0] weighted_q;
  reg [4:0] ref_shift;
  integer slot;
  integer column;
  integer ref_row;

  always @* begin
    ref_row_x_next = {8 * 4 * REF_W{1'b0}};
    ref_row_y_next = {8 * 4 * REF_W{1'b0}};
    ref_shift = {1'b0, mu_sep_s4} + Q_FRAC[4:0];
    for (ref_row = 0; ref_row < 2; ref_row = ref_row + 1) begin
      ref_i = ref_row == 0 ? q_x[0+:Q_W] : q_y[0+:Q_W];
      ref_q = ref_row == 0 ? q_x[Q_W+:Q_W] : q_y[Q_W+:Q_W];
      for (column = 0; column < 2; column = column + 1) begin
        for (slot = 0; slot < 8; slot = slot + 1) begin
          in_i = scaled_s4[(8*(2*column)+slot)*SCALED_W+:SCALED_W];
          in_q = scaled_s4[(8*(2*column+1)+slot)*SCALED_W+:SCALED_W];
          if (slot % 2 == 0) begin
            weighted_i = ref_i * in_i - ref_q * in_q;
            weighted_q = ref_i * in_q + ref_q * in_i;
          end else begin
            weighted_i = ref_i * in_i + ref_q * in_q;
            weighted_q = ref_i * in_q - ref_q * in_i;
          end
          weighted_i = weighted_i >>> ref_shift;
          weighted_q = weighted_q >>> ref_shift;
          if (!sep_s4) begin
            weighted_i = 0;
            weighted_q = 0;
          end
          if (ref_row == 0) begin
            ref_row_x_next[(2*(8*column+slot))*REF_W+:REF_W]   = weighted_i[REF_W-1:0];
            ref_row_x_next[(2*(8*column+slot)+1)*REF_W+:REF_W] = weighted_q[REF_W-1:0];
          end else begin
            ref_row_y_next[(2*(8*column+slot))*REF_W+:REF_W]   = weighted_i[REF_W-1:0];
            ref_row_y_next[(2*(8*column+slot)+1)*REF_W+:REF_W] = weighted_q[REF_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    ref_row_x_s5 <= ref_row_x_next;
    ref_row_y_s5 <= ref_row_y_next;
  end

  // row inputs: x and y of each sample, {Q, I}
  integer t;

  always @* begin
    for (t = 0; t < 8; t = t + 1) begin
      x_s5[2*SCALED_W*t+:SCALED_W] = scaled_s5[(8*0+t)*SCALED_W+:SCALED_W];
      x_s5[2*SCALED_W*t+SCALED_W+:SCALED_W] = scaled_s5[(8*1+t)*SCALED_W+:SCALED_W];
      y_s5[2*SCALED_W*t+:SCALED_W] = scaled_s5[(8*2+t)*SCALED_W+:SCALED_W];
      y_s5[2*SCALED_W*t+SCALED_W+:SCALED_W] = scaled_s5[(8*3+t)*SCALED_W+:SCALED_W];
    end
  end

  // butterfly outputs of the same eight samples
  reg [LANE_W-1:0] last_zx;
  reg [LANE_W-1:0] last_zy;
  integer k;

  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      zx_s5[2*k*LANE_W+:LANE_W] = pol_zx_s5[pair_lane(k)*LANE_W+:LANE_W];
      zy_s5[2*k*LANE_W+:LANE_W] = pol_zy_s5[pair_lane(k)*LANE_W+:LANE_W];
      if (k == 0) begin
        zx_s5[LANE_W+:LANE_W] = last_zx;
        zy_s5[LANE_W+:LANE_W] = last_zy;
      end else begin
        zx_s5[(2*k+1)*LANE_W+:LANE_W] = pol_zx_s5[(pair_lane(k)-1)*LANE_W+:LANE_W];
        zy_s5[(2*k+1)*LANE_W+:LANE_W] = pol_zy_s5[(pair_lane(k)-1)*LANE_W+:LANE_W];
      end
    end
  end

  always @(posedge clk) begin
    last_zx <= pol_zx_s5[(LANES-1)*LANE_W+:LANE_W];
    last_zy <= pol_zy_s5[(LANES-1)*LANE_W+:LANE_W];
  end

endmodule
