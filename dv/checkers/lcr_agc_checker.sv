// Assertions on the AGC slot delay, gain update, settled detector, fade detector and holdover

module lcr_agc_checker (
    input        clk,
    input        rst_n,
    input        ing_valid_s1,
    input        ing_first_s1,
    input        ing_gap_s1,
    input        ing_commit_s1,
    input [47:0] ing_blk_s1,
    input [ 2:0] pll_state,
    input        pll_agc_restart,
    input        dec_lock_gained,
    input        agc_valid_s3,
    input        agc_first_s3,
    input        agc_gap_s3,
    input        agc_commit_s3,
    input [47:0] agc_blk_s3,
    input        agc_settled,
    input [15:0] agc_gain,
    input [15:0] settle_count,
    input [15:0] settle_n_active,
    input        agc_fade,
    input        agc_fade_start,
    input        agc_fade_end,
    input [17:0] agc_fade_avg,
    input [32:0] agc_fade_ref,
    input        agc_fade_ref_valid,
    input [15:0] agc_fade_exit_count
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateHoldover = 3'd5;

  // 16 L of the largest block power, 2^21 - 1
  localparam logic signed [17:0] AvgMax = 18'sd21488;

  logic fade_clear;
  assign fade_clear = pll_state == StateIdle || pll_agc_restart;

  // Clocks since reset release, so that checks looking back never reach reset values.
  logic [1:0] armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 2'b00;
    end else begin
      armed <= {armed[0], 1'b1};
    end
  end

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // sideband delay
  a_valid_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> agc_valid_s3 == $past(ing_valid_s1, 2));

  a_flags_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> agc_first_s3 == $past(ing_first_s1, 2) && agc_gap_s3 == $past(ing_gap_s1, 2));

  a_commit_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> agc_commit_s3 == $past(ing_commit_s1, 2));

  a_blk_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> agc_blk_s3 == $past(ing_blk_s1, 2));

  // gain update
  a_gain_after_valid: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && !$stable(agc_gain) |-> $past(agc_valid_s3));

  // settled detector
  a_settle_idle_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (pll_state == StateIdle) ##1 armed[0] |-> settle_count == 16'd0);

  a_settle_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && settle_count != 16'd0 |->
      settle_count == $past(settle_count) || settle_count == $past(settle_count) + 16'd1);

  a_settle_hold: assert property (@(posedge clk) disable iff (!rst_n)
    (!agc_valid_s3 && pll_state != StateIdle && !pll_agc_restart) ##1 armed[0] |->
      $stable(settle_count));

  // A committed SETTLE_N loads one clock before block B's step, so the flag compares with
  // the value active before the edge.
  a_settled_flag: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> agc_settled == (settle_count >= $past(settle_n_active)));

  // holdover and restart
  a_holdover_gain: assert property (@(posedge clk) disable iff (!rst_n)
    (pll_state == StateHoldover) ##1 armed[0] |-> $stable(agc_gain));

  a_holdover_settle: assert property (@(posedge clk) disable iff (!rst_n)
    (pll_state == StateHoldover && !pll_agc_restart) ##1 armed[0] |-> $stable(settle_count));

  a_restart_clear: assert property (@(posedge clk) disable iff (!rst_n)
    pll_agc_restart ##1 armed[0] |-> settle_count == 16'd0);

  // The fade detector steps at edge 5 on a registered clear, so it clears one clock after
  // the settled counter.
  a_restart_fade_clear: assert property (@(posedge clk) disable iff (!rst_n)
    pll_agc_restart ##2 armed[0] |-> !agc_fade && !agc_fade_ref_valid && !agc_fade_end);

  a_idle_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (pll_state == StateIdle) ##2 armed[0] |-> !agc_fade && !agc_fade_ref_valid && !agc_fade_end);

  // fade average and reference
  a_avg_range: assert property (@(posedge clk) disable iff (!rst_n)
    $signed(agc_fade_avg) >= 0 && $signed(agc_fade_avg) <= AvgMax);

  a_avg_hold: assert property (@(posedge clk) disable iff (!rst_n)
    (!agc_valid_s3) ##2 armed[0] |-> $stable(agc_fade_avg));

  a_ref_taken: assert property (@(posedge clk) disable iff (!rst_n)
    dec_lock_gained ##2 armed[0] |-> agc_fade_ref == {agc_fade_avg, 15'd0});

  a_ref_frozen: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && agc_fade && !$past(dec_lock_gained) |=> $stable(agc_fade_ref));

  a_ref_valid_set: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] && $rose(agc_fade_ref_valid) |->
      $past($rose(agc_settled)) || $past(dec_lock_gained, 2));

  // fade flag and its events
  a_fade_needs_ref: assert property (@(posedge clk) disable iff (!rst_n)
    agc_fade |-> agc_fade_ref_valid);

  a_fade_slot: assert property (@(posedge clk) disable iff (!rst_n)
    (!agc_valid_s3 && !fade_clear) ##2 armed[0] |->
      $stable(agc_fade) && $stable(agc_fade_exit_count));

  a_fade_start: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> agc_fade_start == (agc_fade && !$past(agc_fade)));

  a_fade_end: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] && agc_fade_end |-> !agc_fade && $past(agc_fade) && !$past(fade_clear, 2));

  a_fade_fell: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] && $fell(agc_fade) |-> agc_fade_end || $past(fade_clear, 2));

  a_fade_start_ref: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] && agc_fade_start |-> $past(agc_fade_ref_valid) && $past(agc_valid_s3, 2));

  a_exit_idle: assert property (@(posedge clk) disable iff (!rst_n)
    !agc_fade |-> agc_fade_exit_count == 16'd0);

  a_exit_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && agc_fade_exit_count != 16'd0 |-> agc_fade_exit_count == $past(agc_fade_exit_count) + 16'd1
      || agc_fade_exit_count == $past(agc_fade_exit_count));

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
