// Bound checker for lcr_decide
module lcr_decide_checker #(
    parameter int LANES = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rot_valid_s5,
    input logic               rot_first_s5,
    input logic               rot_gap_s5,
    input logic               rot_commit_s5,
    input logic [        7:0] csr_soft_scale,
    input logic [        3:0] csr_erase_thr,
    input logic               pll_lock_clear,
    input logic               pll_hold,
    input logic [        7:0] dec_soft_scale,
    input logic [        3:0] dec_erase_thr,
    input logic               dec_valid_s6,
    input logic               dec_first_s6,
    input logic               dec_gap_s6,
    input logic               dec_commit_s6,
    input logic               dec_valid_s7,
    input logic               dec_commit_s7,
    input logic [4*LANES-1:0] dec_soft_s7,
    input logic [  LANES+7:0] dec_user_s7,
    input logic               dec_slip_pending,
    input logic               dec_slip_pending_neg,
    input logic               dec_locked,
    input logic               dec_lock_gained,
    input logic               dec_lock_lost,
    input logic               dec_slip,
    input logic               dec_slip_neg,
    input logic [       27:0] dec_la,
    input logic [       27:0] dec_lb,
    input logic [       27:0] dec_sr,
    input logic [       27:0] dec_si,
    input logic               dec_slip_arm,
    input logic               dec_slip_arm_neg
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int ST = LANES;

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // slot flags move one stage per clock
  a_s6 :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> dec_valid_s6 == $past(
      rot_valid_s5
  ) && dec_first_s6 == $past(
      rot_first_s5
  ) && dec_gap_s6 == $past(
      rot_gap_s5
  ) && dec_commit_s6 == $past(
      rot_commit_s5
  ));
  a_s7 :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> dec_valid_s7 == $past(
      dec_valid_s6
  ) && dec_commit_s7 == $past(
      dec_commit_s6
  ));

  // commit loads the active copies at edge 6
  a_commit_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_commit_s5 ##1 armed |-> dec_soft_scale == $past(
      csr_soft_scale
  ) && dec_erase_thr == $past(
      csr_erase_thr
  ));
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (!rot_commit_s5) ##1 armed |-> $stable(
      dec_soft_scale
  ) && $stable(
      dec_erase_thr
  ));

  // status byte at edge 7
  a_status_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_s6 ##1 armed |-> dec_user_s7[ST+6] == $past(
      dec_first_s6
  ) && dec_user_s7[ST+4] == $past(
      dec_gap_s6
  ) && dec_user_s7[ST+0] == $past(
      dec_locked
  ));
  a_status_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s7 |-> !dec_user_s7[ST+5] && !dec_user_s7[ST+7]);
  a_status_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_s6 ##1 armed |-> dec_user_s7[ST+2] == $past(
      dec_slip_pending
  ) && dec_user_s7[ST+3] == $past(
      dec_slip_pending_neg
  ));
  a_status_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s7 && dec_user_s7[ST+3] |-> dec_user_s7[ST+2]);

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_s6 ##1 armed |-> dec_user_s7[ST+1] == $past(
      pll_hold
  ));

  // erasures
  a_hold_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s7 && dec_user_s7[ST+1] |-> &dec_user_s7[LANES-1:0]);
  a_global_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s7 && !dec_user_s7[ST+0] |-> &dec_user_s7[LANES-1:0]);
  a_lost_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid_s7 && (dec_user_s7[ST+6] || dec_user_s7[ST+4]) |-> dec_user_s7[0]);

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_erased_soft :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_s7 && dec_user_s7[k] |-> dec_soft_s7[4*k+:4] == 4'd0);
  end

  // lock flag and its events
  a_gained :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && dec_lock_gained |-> dec_locked && !$past(
      dec_locked
  ));
  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && dec_lock_lost |-> !dec_locked && $past(
      dec_locked
  ) && !$past(
      pll_lock_clear
  ));
  a_rose :
  assert property (@(posedge clk) disable iff (!rst_n) armed && $rose(
      dec_locked
  ) |-> dec_lock_gained);
  a_fell :
  assert property (@(posedge clk) disable iff (!rst_n) armed && ($fell(
      dec_locked
  )) |-> dec_lock_lost || $past(
      pll_lock_clear
  ));
  a_lock_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dec_valid_s7 && !pll_lock_clear) ##1 armed |-> $stable(
      dec_locked
  ) && !dec_lock_gained && !dec_lock_lost && !dec_slip);
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pll_lock_clear ##1 armed |-> !dec_locked && !dec_lock_gained && !dec_lock_lost && !dec_slip);

  // detectors hold in holdover
  a_hold_detectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_hold && !pll_lock_clear) ##1 armed |-> $stable(
      dec_la
  ) && $stable(
      dec_lb
  ) && $stable(
      dec_sr
  ) && $stable(
      dec_si
  ) && $stable(
      dec_locked
  ) && !dec_lock_gained && !dec_lock_lost && !dec_slip);

  // detector state before the last edge
  logic was_update;
  logic was_locked;
  logic was_slip_arm;
  logic was_slip_arm_neg;
  logic was_si_negative;
  logic [27:0] was_lb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_update       <= 1'b0;
      was_locked       <= 1'b0;
      was_slip_arm     <= 1'b0;
      was_slip_arm_neg <= 1'b0;
      was_si_negative  <= 1'b0;
      was_lb           <= '0;
    end else begin
      was_update       <= dec_valid_s7 && !pll_lock_clear && !pll_hold;
      was_locked       <= dec_locked;
      was_slip_arm     <= dec_slip_arm;
      was_slip_arm_neg <= dec_slip_arm_neg;
      was_si_negative  <= dec_si[27];
      was_lb           <= dec_lb;
    end
  end

  // A crossing is negative when SI was below zero before it. After an update, the far
  // side of the armed direction is SI < 0 for a positive arm and SI >= 0 for a negative one.
  logic crossing;
  logic far_side;
  logic far_left;
  int   sr_value;
  int   lb_value;

  assign crossing = dec_sr[27] && (dec_si[27] != was_si_negative);
  assign far_side = dec_si[27] != was_slip_arm_neg;

  // arming guard on the new SR and the old LB, in 32-bit integers
  assign sr_value = int'($signed(dec_sr));
  assign lb_value = int'($signed(was_lb));
  assign far_left = -sr_value >= (lb_value >>> 4);

  // slip arm
  a_arm_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pll_lock_clear ##1 armed |-> !dec_slip_arm);
  a_arm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pll_lock_clear && (!dec_valid_s7 || pll_hold)) ##1 armed |-> $stable(
      dec_slip_arm
  ) && $stable(
      dec_slip_arm_neg
  ));
  a_arm_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && was_update && !was_locked && !was_slip_arm |-> !dec_slip_arm && !dec_slip);
  a_arm_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && was_update && was_locked && !was_slip_arm |->
    dec_slip_arm == (crossing && far_left) &&
    (!dec_slip_arm || dec_slip_arm_neg == was_si_negative) && !dec_slip);
  a_arm_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && dec_slip_arm && !was_slip_arm |-> was_update && was_locked && crossing && far_left);
  a_arm_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && was_update && was_slip_arm && crossing |-> !dec_slip_arm && !dec_slip);
  a_arm_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && was_update && was_slip_arm && dec_sr[27] && !crossing |->
    dec_slip_arm && dec_slip_arm_neg == was_slip_arm_neg && !dec_slip);
  a_arm_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && was_update && was_slip_arm && !dec_sr[27] |->
    !dec_slip_arm && dec_slip == far_side);

  // While armed, SI can leave the far side only by a crossing back or with SR >= 0, and
  // both disarm, so an armed detector always has SI on the far side.
  a_arm_far_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slip_arm |-> dec_si[27] != dec_slip_arm_neg);

  // slips
  a_slip_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && dec_slip |->
    was_update && was_slip_arm && dec_slip_neg == was_slip_arm_neg &&
    !dec_sr[27] && far_side && !dec_slip_arm);
  a_slip_dir :
  assert property (@(posedge clk) disable iff (!rst_n) dec_slip_neg |-> dec_slip);
  a_slip_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slip |-> dec_slip_pending && dec_slip_pending_neg == dec_slip_neg);
  a_slip_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_valid_s6 && dec_slip_pending) ##1 armed |-> !dec_slip_pending || dec_slip);

endmodule
