// Sums of the squared pair products over one group of FLL lanes, registered at edge 7

module lcr_fll_group (
    clk,
    rst_n,
    fll_re_sq,
    fll_im_sq,
    fll_sum_sq,
    fll_re_s7,
    fll_im_s7,
    fll_sum_s7
);

  parameter GROUP_LANES = 8;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SQUARE_W = 2 * LCR_FLL_PAIR_W - 3;
  localparam integer GROUP_BITS = $clog2(GROUP_LANES);
  localparam integer GROUP_W = SQUARE_W + GROUP_BITS;

  input clk;
  input rst_n;
  input [GROUP_LANES*SQUARE_W-1:0] fll_re_sq;
  input [GROUP_LANES*SQUARE_W-1:0] fll_im_sq;
  input [GROUP_LANES*SQUARE_W-1:0] fll_sum_sq;
  output reg [GROUP_W-1:0] fll_re_s7;
  output reg [GROUP_W-1:0] fll_im_s7;
  output reg [GROUP_W-1:0] fll_sum_s7;

  integer lane;

  // lane sums
  reg [GROUP_W-1:0] fll_re_part;
  reg [GROUP_W-1:0] fll_im_part;
  reg [GROUP_W-1:0] fll_sum_part;

  always @(*) begin
    fll_re_part  = {GROUP_W{1'b0}};
    fll_im_part  = {GROUP_W{1'b0}};
    fll_sum_part = {GROUP_W{1'b0}};
    for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin
      fll_re_part  = fll_re_part + {{GROUP_BITS{1'b0}}, fll_re_sq[lane*SQUARE_W+:SQUARE_W]};
      fll_im_part  = fll_im_part + {{GROUP_BITS{1'b0}}, fll_im_sq[lane*SQUARE_W+:SQUARE_W]};
      fll_sum_part = fll_sum_part + {{GROUP_BITS{1'b0}}, fll_sum_sq[lane*SQUARE_W+:SQUARE_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_re_s7  <= {GROUP_W{1'b0}};
      fll_im_s7  <= {GROUP_W{1'b0}};
      fll_sum_s7 <= {GROUP_W{1'b0}};
    end else begin
      fll_re_s7  <= fll_re_part;
      fll_im_s7  <= fll_im_part;
      fll_sum_s7 <= fll_sum_part;
    end
  end

endmodule
