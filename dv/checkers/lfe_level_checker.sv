// Assertions on the level sums, averages, log, normalization, settle and fade flags

module lfe_level_checker #(
    parameter int LANES = 32
) (
    input        clk,
    input        rst_n,
    input        ing_valid_s2,
    input [ 2:0] seq_state,
    input        lvl_settled,
    input        lvl_fade,
    input [11:0] lvl_log,
    input [ 9:0] lvl_norm_mant,
    input [ 3:0] lvl_norm_exp,
    input [11:0] lvl_tap0,
    input        lvl_pow_valid_s5,
    input [31:0] lvl_pow_on_s5,
    input [31:0] lvl_pow_mid_s5,
    input [29:0] average_x,
    input [29:0] average_y,
    input        fade_ref_valid
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateLevel = 3'd1;
  localparam logic [2:0] StateHoldover = 3'd4;
  // largest log2 of the level, 2^14 with 6 fraction bits and the table's top
  localparam int LogMax = 14 * 64;
  localparam longint PowMax = 4 * LANES * 16384;

  logic [2:0] armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 3'b000;
    end else begin
      armed <= {armed[1:0], 1'b1};
    end
  end

  // verilog_format: off

  /* verilator lint_off SYNCASYNCNET */

  // block powers
  a_lfe_lvl_valid_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[2] |-> lvl_pow_valid_s5 == $past(ing_valid_s2, 3));

  a_lfe_lvl_pow_invalid: assert property (@(posedge clk) disable iff (!rst_n)
    !lvl_pow_valid_s5 |-> lvl_pow_on_s5 == '0 && lvl_pow_mid_s5 == '0);

  a_lfe_lvl_pow_range: assert property (@(posedge clk) disable iff (!rst_n)
    longint'(lvl_pow_on_s5) <= PowMax && longint'(lvl_pow_mid_s5) <= PowMax);

  // averages
  a_lfe_lvl_idle_clear: assert property (@(posedge clk) disable iff (!rst_n)
    seq_state == StateIdle ##1 armed[0] |-> average_x == '0 && average_y == '0);

  a_lfe_lvl_hold_frozen: assert property (@(posedge clk) disable iff (!rst_n)
    seq_state == StateHoldover ##1 armed[0] |-> $stable(average_x) && $stable(average_y));

  // log and the values taken from it
  a_lfe_lvl_log_range: assert property (@(posedge clk) disable iff (!rst_n)
    int'(lvl_log) <= LogMax);

  a_lfe_lvl_norm_follows: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> lvl_norm_exp == $past(lvl_log[9:6]));

  a_lfe_lvl_norm_range: assert property (@(posedge clk) disable iff (!rst_n)
    lvl_norm_mant >= 10'd256 && lvl_norm_mant <= 10'd512 && lvl_norm_exp <= 4'd14);

  a_lfe_lvl_tap0_range: assert property (@(posedge clk) disable iff (!rst_n)
    lvl_tap0 >= 12'd64 && lvl_tap0 <= 12'd2047);

  // flags
  a_lfe_lvl_idle_flags: assert property (@(posedge clk) disable iff (!rst_n)
    seq_state == StateIdle ##1 armed[0] |-> !lvl_settled && !lvl_fade && !fade_ref_valid);

  a_lfe_lvl_level_no_fade: assert property (@(posedge clk) disable iff (!rst_n)
    seq_state == StateLevel ##1 armed[0] |-> !lvl_fade && !fade_ref_valid);

  a_lfe_lvl_fade_reference: assert property (@(posedge clk) disable iff (!rst_n)
    lvl_fade |-> fade_ref_valid);

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
