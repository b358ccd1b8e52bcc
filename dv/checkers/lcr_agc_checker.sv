// Assertions on the AGC slot delay, gain update and settled detector

module lcr_agc_checker (
    input        clk,
    input        rst_n,
    input        ing_valid_s1,
    input        ing_first_s1,
    input        ing_gap_s1,
    input        ing_commit_s1,
    input [47:0] ing_blk_s1,
    input [ 2:0] pll_state,
    input        agc_valid_s3,
    input        agc_first_s3,
    input        agc_gap_s3,
    input        agc_commit_s3,
    input [47:0] agc_blk_s3,
    input        agc_settled,
    input [15:0] agc_gain,
    input [15:0] settle_count,
    input [15:0] settle_n_active
);

  localparam logic [2:0] StateIdle = 3'd0;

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
    pll_state == StateIdle |=> settle_count == 16'd0);

  a_settle_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && settle_count != 16'd0 |->
      settle_count == $past(settle_count) || settle_count == $past(settle_count) + 16'd1);

  a_settle_hold: assert property (@(posedge clk) disable iff (!rst_n)
    !agc_valid_s3 && pll_state != StateIdle |=> $stable(settle_count));

  a_settled_flag: assert property (@(posedge clk) disable iff (!rst_n)
    agc_settled == (settle_count >= settle_n_active));

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
