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
    input logic [        2:0] dec_turn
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
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && $rose(dec_locked) |-> dec_lock_gained);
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

  // slips
  a_slip_dir :
  assert property (@(posedge clk) disable iff (!rst_n) dec_slip_neg |-> dec_slip);
  a_slip_locked :
  assert property (@(posedge clk) disable iff (!rst_n) armed && dec_slip |-> $past(dec_locked));
  a_slip_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slip |-> dec_slip_pending && dec_slip_pending_neg == dec_slip_neg);
  a_slip_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_valid_s6 && dec_slip_pending) ##1 armed |-> !dec_slip_pending || dec_slip);

  // quadrant of (SR, SI), counter-clockwise from SR >= 0 and SI >= 0
  function automatic logic [1:0] quadrant(input logic signed [27:0] sr,
                                          input logic signed [27:0] si);
    if (sr >= 0 && si >= 0) return 2'd0;
    if (sr < 0 && si >= 0) return 2'd1;
    if (sr < 0 && si < 0) return 2'd2;
    return 2'd3;
  endfunction

  // An opposite quadrant gives no step, because its direction is unknown.
  function automatic int quarter_step(input logic [1:0] from, input logic [1:0] to);
    if (to == from + 2'd1) return 1;
    if (to == from - 2'd1) return -1;
    return 0;
  endfunction

  // detector state before the last edge
  logic detector_update;
  logic updated;
  logic locked_before;
  logic [1:0] quad_before;
  int turn_before;
  int turn_reached;
  logic turn_full;

  assign detector_update = dec_valid_s7 && !pll_hold && !pll_lock_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updated <= 1'b0;
      locked_before <= 1'b0;
      quad_before <= 2'd0;
      turn_before <= 0;
    end else begin
      updated <= detector_update;
      locked_before <= dec_locked;
      quad_before <= quadrant(dec_sr, dec_si);
      turn_before <= $signed(dec_turn);
    end
  end

  always_comb begin
    turn_reached = turn_before + quarter_step(quad_before, quadrant(dec_sr, dec_si));
    turn_full = turn_reached == 4 || turn_reached == -4;
  end

  // slips as full turns of (SR, SI)
  a_turn_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_turn != 3'b100);
  a_turn_step :
  assert property (@(posedge clk) disable iff (!rst_n) armed && updated |-> $signed(
      dec_turn
  ) == (turn_full ? 0 : turn_reached));
  a_slip_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && updated |-> dec_slip == (locked_before && turn_full)
      && dec_slip_neg == (locked_before && turn_reached == -4));
  a_turn_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!detector_update && !pll_lock_clear) ##1 armed |-> $stable(
      dec_turn
  ));
  a_turn_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pll_lock_clear ##1 armed |-> dec_turn == 3'd0 && dec_sr == '0 && dec_si == '0);

endmodule
