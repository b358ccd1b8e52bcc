// Gardner detector of the timing loop. Each lane forms its term for both polarizations
// at edge 3, taking the first symbol's earlier samples from the previous slot, and the
// lane tree adds the terms in groups of four lanes at edge 4 and over the block at edge 5.

module lfe_timing_ted #(
    parameter LANES = 32
) (
    input clk,

    input                ing_prev_valid_s2,
    input [64*LANES-1:0] ing_smp_s2,

    output reg signed [18+$clog2(LANES)-1:0] tim_sum_s5
);

  // Only the sample formats apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SAMPLES = 2 * LANES;
  localparam integer CONV_BITS = SAMPLES * LFE_SMP_W;
  localparam integer TERM_W = 17;
  localparam integer GROUPS = LANES / 4;
  localparam integer GROUP_W = TERM_W + 3;
  localparam integer SUM_W = 18 + $clog2(LANES);

  // The last two samples of every converter, kept for lane 0 of the next slot. They
  // load on every clock, valid or not, and ing_prev_valid_s2 tells whether to use them.
  reg [LFE_CONV*2*LFE_SMP_W-1:0] tail;

  integer c;
  always @(posedge clk) begin
    for (c = 0; c < LFE_CONV; c = c + 1) begin
      tail[2*LFE_SMP_W*c+:2*LFE_SMP_W] <= ing_smp_s2[CONV_BITS*c+(SAMPLES-2)*LFE_SMP_W+:2*LFE_SMP_W];
    end
  end

  // Sample m of converter c, with m from -2 up, as a flat vector per converter
  wire [(SAMPLES+2)*LFE_SMP_W-1:0] extended[0:LFE_CONV-1];

  genvar conv;
  generate
    for (conv = 0; conv < LFE_CONV; conv = conv + 1) begin : g_conv
      assign extended[conv] = {
        ing_smp_s2[CONV_BITS*conv+:CONV_BITS], tail[2*LFE_SMP_W*conv+:2*LFE_SMP_W]
      };
    end
  endgenerate

  // per-lane terms
  wire [2*LANES*TERM_W-1:0] terms_s3;

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [LFE_SMP_W-1:0] xi_on = extended[LFE_CONV_XI][(2*k+2)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] xi_mid = extended[LFE_CONV_XI][(2*k+1)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] xi_prev = extended[LFE_CONV_XI][(2*k)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] xq_on = extended[LFE_CONV_XQ][(2*k+2)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] xq_mid = extended[LFE_CONV_XQ][(2*k+1)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] xq_prev = extended[LFE_CONV_XQ][(2*k)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yi_on = extended[LFE_CONV_YI][(2*k+2)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yi_mid = extended[LFE_CONV_YI][(2*k+1)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yi_prev = extended[LFE_CONV_YI][(2*k)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yq_on = extended[LFE_CONV_YQ][(2*k+2)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yq_mid = extended[LFE_CONV_YQ][(2*k+1)*LFE_SMP_W+:LFE_SMP_W];
      wire signed [LFE_SMP_W-1:0] yq_prev = extended[LFE_CONV_YQ][(2*k)*LFE_SMP_W+:LFE_SMP_W];

      wire signed [LFE_SMP_W:0] xi_diff = xi_on - xi_prev;
      wire signed [LFE_SMP_W:0] xq_diff = xq_on - xq_prev;
      wire signed [LFE_SMP_W:0] yi_diff = yi_on - yi_prev;
      wire signed [LFE_SMP_W:0] yq_diff = yq_on - yq_prev;

      wire signed [TERM_W-1:0] x_term = xi_mid * xi_diff + xq_mid * xq_diff;
      wire signed [TERM_W-1:0] y_term = yi_mid * yi_diff + yq_mid * yq_diff;

      // lane 0 reaches into the previous slot
      wire use_lane = (k != 0) || ing_prev_valid_s2;

      reg signed [TERM_W-1:0] x_term_s3;
      reg signed [TERM_W-1:0] y_term_s3;

      always @(posedge clk) begin
        x_term_s3 <= use_lane ? x_term : {TERM_W{1'b0}};
        y_term_s3 <= use_lane ? y_term : {TERM_W{1'b0}};
      end

      assign terms_s3[2*TERM_W*k+:2*TERM_W] = {y_term_s3, x_term_s3};
    end
  endgenerate

  // group sums, four lanes and both polarizations each
  // Both sums are written as balanced trees, node j adding nodes 2j and 2j + 1, so no
  // adder waits on a chain of the others.
  wire [GROUPS*GROUP_W-1:0] groups_s4;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      reg signed [GROUP_W-1:0] node[1:15];
      reg signed [GROUP_W-1:0] group_s4;
      integer t;

      always @(*) begin
        for (t = 0; t < 8; t = t + 1) begin
          node[8+t] = {
            {(GROUP_W - TERM_W + 1) {terms_s3[TERM_W*(8*g+t)+TERM_W-1]}},
            terms_s3[TERM_W*(8*g+t)+:TERM_W-1]
          };
        end
        for (t = 7; t > 0; t = t - 1) begin
          node[t] = node[2*t] + node[2*t+1];
        end
      end

      always @(posedge clk) begin
        group_s4 <= node[1];
      end

      assign groups_s4[GROUP_W*g+:GROUP_W] = group_s4;
    end
  endgenerate

  // block sum
  // The sign is repeated one time more than the width grows, which keeps the replication
  // legal at four lanes, where the group sum is already the block sum.
  reg signed [SUM_W-1:0] block_node[1:2*GROUPS-1];
  integer j;

  always @(*) begin
    for (j = 0; j < GROUPS; j = j + 1) begin
      block_node[GROUPS+j] = {
        {(SUM_W - GROUP_W + 1) {groups_s4[GROUP_W*j+GROUP_W-1]}}, groups_s4[GROUP_W*j+:GROUP_W-1]
      };
    end
    for (j = GROUPS - 1; j > 0; j = j - 1) begin
      block_node[j] = block_node[2*j] + block_node[2*j+1];
    end
  end

  always @(posedge clk) begin
    tim_sum_s5 <= block_node[1];
  end

endmodule
