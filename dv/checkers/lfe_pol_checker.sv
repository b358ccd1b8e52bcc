// Assertions on the butterfly slot flags, saturation counts and identity taps

module lfe_pol_checker #(
    parameter int LANES = 32
) (
    input                     clk,
    input                     rst_n,
    input                     ing_valid_s2,
    input                     ing_prev_valid_s2,
    input                     ing_touch_s2,
    input [     64*LANES-1:0] ing_smp_s2,
    input [             95:0] cma_taps,
    input                     pol_valid_s5,
    input                     pol_prev_valid_s5,
    input                     pol_touch_s5,
    input [     16*LANES-1:0] pol_zx_s5,
    input [     16*LANES-1:0] pol_zy_s5,
    input [$clog2(2*LANES):0] pol_sat_x,
    input [$clog2(2*LANES):0] pol_sat_y
);

  localparam int ConvBits = 16 * LANES;
  localparam logic [23:0] TapOne = 24'd512;

  logic [2:0] armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 3'b000;
    end else begin
      armed <= {armed[1:0], 1'b1};
    end
  end

  // on-time samples of one polarization in the output format
  function automatic logic [16*LANES-1:0] on_time(input logic [64*LANES-1:0] samples,
                                                  input int conv_i);
    logic [16*LANES-1:0] lanes;
    for (int k = 0; k < LANES; k++) begin
      lanes[16*k+:8]   = samples[ConvBits*conv_i+16*k+:8];
      lanes[16*k+8+:8] = samples[ConvBits*(conv_i+1)+16*k+:8];
    end
    return lanes;
  endfunction

  logic identity;
  logic swapped;
  assign identity = cma_taps == {TapOne, 24'd0, 24'd0, TapOne};
  assign swapped  = cma_taps == {24'd0, TapOne, TapOne, 24'd0};

  // verilog_format: off

  /* verilator lint_off SYNCASYNCNET */

  // slot flags
  a_lfe_pol_flags_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[2] |-> pol_valid_s5 == $past(ing_valid_s2, 3)
              && pol_prev_valid_s5 == $past(ing_prev_valid_s2, 3)
              && pol_touch_s5 == $past(ing_touch_s2, 3));

  // saturation counts
  a_lfe_pol_sat_invalid: assert property (@(posedge clk) disable iff (!rst_n)
    !pol_valid_s5 |-> pol_sat_x == '0 && pol_sat_y == '0);

  a_lfe_pol_sat_range: assert property (@(posedge clk) disable iff (!rst_n)
    int'(pol_sat_x) <= 2 * LANES && int'(pol_sat_y) <= 2 * LANES);

  // Unit taps pass the on-time samples through unchanged.
  a_lfe_pol_identity: assert property (@(posedge clk) disable iff (!rst_n)
    armed[2] && pol_valid_s5 && $past(identity, 3) |->
      pol_zx_s5 == on_time($past(ing_smp_s2, 3), 0)
      && pol_zy_s5 == on_time($past(ing_smp_s2, 3), 2)
      && pol_sat_x == '0 && pol_sat_y == '0);

  a_lfe_pol_swapped: assert property (@(posedge clk) disable iff (!rst_n)
    armed[2] && pol_valid_s5 && $past(swapped, 3) |->
      pol_zx_s5 == on_time($past(ing_smp_s2, 3), 2)
      && pol_zy_s5 == on_time($past(ing_smp_s2, 3), 0));

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
