// Loop filter and sequencer properties of lcr_pll.

module lcr_pll_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        pll_valid_s7,
    input logic        pll_gap_s7,
    input logic        csr_enable,
    input logic        csr_reacquire,
    input logic        agc_fade,
    input logic        fll_handoff_req,
    input logic [31:0] fll_f_fll,
    input logic [31:0] fll_handoff_step,
    input logic [31:0] pll_freq_clamp,
    input logic [31:0] pll_delta,
    input logic [47:0] pll_nu,
    input logic [ 2:0] pll_state,
    input logic        pll_lock_clear,
    input logic        pll_handoff_ack,
    input logic        pll_hold,
    input logic        pll_stale,
    input logic        pll_agc_restart,
    input logic        pll_fll_restart,
    input logic        pll_return_entry
);

  // Only part of the shared definitions applies here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire in_fll = (pll_state == LCR_ST_FLL);
  wire in_acq = (pll_state == LCR_ST_PLL_ACQ);
  wire in_hold = (pll_state == LCR_ST_HOLDOVER);
  wire in_loop = in_acq || (pll_state == LCR_ST_TRACK);
  wire in_run = in_fll || in_loop;
  wire loop_run = pll_valid_s7 && in_loop;
  wire reacquire_event = csr_reacquire || (pll_valid_s7 && pll_gap_s7);

  // clamp check, on the registers before the step
  wire signed [33:0] nu_hi = {{2{pll_nu[47]}}, pll_nu[47:16]};
  wire signed [33:0] f_fll = {{2{fll_f_fll[31]}}, fll_f_fll};
  wire signed [33:0] freq_total = nu_hi + f_fll;
  wire signed [33:0] clamp = {2'b00, pll_freq_clamp};
  wire over_clamp = freq_total > clamp;
  wire under_clamp = freq_total < -clamp;
  wire [31:0] limit_high = pll_freq_clamp - fll_f_fll;
  wire [31:0] limit_low = -pll_freq_clamp - fll_f_fll;

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // loop filter
  a_delta_outside_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!loop_run) ##1 armed |-> pll_delta == 32'd0);

  a_nu_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((!csr_enable || pll_state == LCR_ST_IDLE)) ##1 armed |-> pll_nu == 48'd0);

  a_nu_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && pll_state != LCR_ST_IDLE && !loop_run && !pll_handoff_ack)) ##1 armed |->
        $stable(
      pll_nu
  ));

  a_clamp_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && loop_run && over_clamp)) ##1 armed |-> pll_nu == {$past(
      limit_high
  ), 16'd0});

  a_clamp_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && loop_run && under_clamp)) ##1 armed |-> pll_nu == {$past(
      limit_low
  ), 16'd0});

  // hand-off
  a_ack_where :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_handoff_ack |-> (in_fll && fll_handoff_req && csr_enable && !pll_fll_restart &&
      !reacquire_event && !agc_fade));

  a_ack_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_fll && fll_handoff_req && csr_enable && !pll_fll_restart && !reacquire_event &&
      !agc_fade) |-> pll_handoff_ack);

  a_ack_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_handoff_ack ##1 armed |-> (pll_state == LCR_ST_PLL_ACQ && pll_lock_clear &&
      pll_nu[15:0] == $past(
      pll_nu[15:0]
  ) && pll_nu[47:16] == $past(
      pll_nu[47:16] + fll_f_fll + fll_handoff_step
  )));

  // state encoding
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC || pll_state == LCR_ST_FLL ||
      pll_state == LCR_ST_PLL_ACQ || pll_state == LCR_ST_TRACK ||
      pll_state == LCR_ST_HOLDOVER);

  a_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_state == LCR_ST_IDLE) ##1 armed |-> pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC);

  a_from_agc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_state == LCR_ST_AGC) ##1 armed |->
      pll_state != LCR_ST_TRACK && pll_state != LCR_ST_HOLDOVER);

  a_from_fll :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fll ##1 armed |-> pll_state != LCR_ST_AGC && pll_state != LCR_ST_TRACK);

  a_from_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_loop ##1 armed |-> pll_state != LCR_ST_AGC);

  // holdover
  a_hold_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pll_hold == in_hold);

  a_hold_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (!in_hold) ##1 armed |-> !in_hold || ($past(
      in_run
  ) && $past(
      agc_fade
  )));

  a_hold_on_fade :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && in_run && agc_fade)) ##1 armed |-> in_hold || pll_lock_clear);

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && in_hold && agc_fade)) ##1 armed |-> in_hold || pll_state == LCR_ST_AGC);

  // A return is an entry only after a reacquire cause seen in holdover.
  a_hold_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((in_hold && !pll_return_entry && !reacquire_event)) ##1 armed |->
      !(pll_lock_clear && in_acq) && !pll_fll_restart);

  a_hold_return_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && in_hold && (pll_return_entry || reacquire_event) && !agc_fade)) ##1 armed |->
      (pll_lock_clear && (pll_fll_restart || in_acq)) || pll_state == LCR_ST_AGC);

  a_agc_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && pll_agc_restart |-> (pll_state == LCR_ST_AGC && pll_stale && $past(
      in_hold
  )));

  a_agc_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_agc_restart ##1 armed |-> !pll_agc_restart);

  a_stale_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && $rose(pll_stale) |-> pll_agc_restart);

  a_stale_disable :
  assert property (@(posedge clk) disable iff (!rst_n) (!csr_enable) ##1 armed |-> !pll_stale);

  // sequencer rules
  a_disable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!csr_enable) ##1 armed |-> pll_state == LCR_ST_IDLE);

  a_reacquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((csr_enable && in_run && reacquire_event)) ##1 armed |->
      (((pll_state == LCR_ST_FLL && pll_fll_restart) || pll_state == LCR_ST_PLL_ACQ) &&
      pll_lock_clear));

  a_fll_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && pll_fll_restart |-> (in_fll && pll_lock_clear && (!$past(
      in_hold
  ) || $past(
      pll_return_entry || reacquire_event
  ))));

  // lock clear
  a_clear_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC || in_fll) |-> pll_lock_clear);

  a_clear_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) armed && (($rose(
      in_acq
  ) && !$past(
      in_hold
  ))) |-> pll_lock_clear);

  a_clear_where :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_lock_clear |-> (pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC || in_fll || in_acq));

  a_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && ((pll_lock_clear && in_acq)) |-> ($past(
      pll_state
  ) != LCR_ST_PLL_ACQ || $past(
      csr_reacquire
  ) || $past(
      pll_valid_s7
  )));

  /* verilator lint_on SYNCASYNCNET */

endmodule
