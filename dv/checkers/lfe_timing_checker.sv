// Loop filter, lock flag and sequencer properties of lfe_timing

module lfe_timing_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tim_valid_s6,
    input logic        csr_enable,
    input logic        csr_reacquire,
    input logic        lvl_fade,
    input logic        lvl_settled,
    input logic [ 6:0] tim_code,
    input logic [31:0] tim_nu,
    input logic [34:0] tim_phi,
    input logic [ 1:0] max_step,
    input logic        tim_locked,
    input logic        tim_lock_gained,
    input logic        tim_lock_lost,
    input logic [ 2:0] seq_state,
    input logic        seq_hold,
    input logic        seq_cma_run,
    input logic        seq_tap_init,
    input logic        seq_gate_clear,
    input logic        seq_fade_start,
    input logic        seq_fade_end,
    input logic        seq_hold_limit
);

  // Only the state codes apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int FRAC = LFE_NU_FRAC;

  wire                   in_idle = (seq_state == LFE_ST_IDLE);
  wire                   in_level = (seq_state == LFE_ST_LEVEL);
  wire                   in_acq = (seq_state == LFE_ST_T_ACQ);
  wire                   in_track = (seq_state == LFE_ST_T_TRACK);
  wire                   in_hold = (seq_state == LFE_ST_HOLDOVER);
  wire                   in_loop = in_acq || in_track;

  // code and step limit of the clock before
  logic [LFE_CODE_W-1:0] code_last;
  logic [           1:0] step_last;

  always_ff @(posedge clk) begin
    code_last <= tim_code;
    step_last <= max_step;
  end

  // loop measures, in 2^-28 steps
  localparam int PHI_W = LFE_CODE_W + FRAC;

  wire signed [PHI_W-1:0] limit = {{(PHI_W - FRAC - 2) {1'b0}}, max_step, {FRAC{1'b0}}};
  wire signed [PHI_W-1:0] limit_last = {{(PHI_W - FRAC - 2) {1'b0}}, step_last, {FRAC{1'b0}}};
  wire signed [LFE_CODE_W-1:0] step_last_signed = {{(LFE_CODE_W - 2) {1'b0}}, step_last};
  wire signed [LFE_CODE_W-1:0] code_step = tim_code - code_last;
  wire signed [PHI_W-1:0] phi_offset = tim_phi - {code_last, {FRAC{1'b0}}};
  wire signed [PHI_W-1:0] phi_round_offset = tim_phi - {tim_code, {FRAC{1'b0}}};
  wire signed [PHI_W-1:0] half_step = 1 <<< (FRAC - 1);
  wire signed [PHI_W-1:0] nu = {{(PHI_W - LFE_NU_W) {tim_nu[LFE_NU_W-1]}}, tim_nu};
  wire nu_inside = (nu <= limit) && (nu >= -limit);
  wire coast = (in_loop && !tim_valid_s6) || in_hold;

  // the state a holdover will return to
  logic held_from_track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_from_track <= 1'b0;
    else if (!in_hold) held_from_track <= in_track;
  end

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // A property that looks back is held off until the second edge after a reset, because
  // a reset pulse that falls between two edges is seen by no edge. This also excuses the
  // return of the code to 0 in reset.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // verilog_format: off

  // slew limit and anti-windup
  a_code_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> code_step <= step_last_signed && code_step >= -step_last_signed);

  a_phi_rounds_to_code: assert property (@(posedge clk) disable iff (!rst_n)
    phi_round_offset >= -half_step && phi_round_offset < half_step);

  a_phi_near_code: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> phi_offset <= limit_last && phi_offset >= -limit_last);

  a_nu_limit: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> nu <= limit_last && nu >= -limit_last);

  a_step_limit_read: assert property (@(posedge clk) disable iff (!rst_n)
    max_step != 2'd0);

  // clear and coast
  a_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (in_idle || in_level) ##1 armed |->
      tim_nu == '0 && tim_phi == {tim_code, {FRAC{1'b0}}} && $stable(tim_code));

  a_coast_holds_nu: assert property (@(posedge clk) disable iff (!rst_n)
    (coast && nu_inside) ##1 armed |-> $stable(tim_nu));

  // lock flag
  a_lock_cleared: assert property (@(posedge clk) disable iff (!rst_n)
    in_idle ##1 armed |-> !tim_locked && !tim_lock_gained && !tim_lock_lost);

  a_lock_frozen: assert property (@(posedge clk) disable iff (!rst_n)
    in_hold ##1 armed |-> $stable(tim_locked) && !tim_lock_gained && !tim_lock_lost);

  a_lock_gained: assert property (@(posedge clk) disable iff (!rst_n)
    armed && tim_lock_gained |-> tim_locked && !$past(tim_locked));

  a_lock_lost: assert property (@(posedge clk) disable iff (!rst_n)
    armed && tim_lock_lost |-> !tim_locked && $past(tim_locked));

  a_lock_edges_flagged: assert property (@(posedge clk) disable iff (!rst_n)
    armed && tim_locked != $past(tim_locked) && !$past(in_idle) |-> tim_lock_gained || tim_lock_lost);

  // sequencer edges
  a_state_legal: assert property (@(posedge clk) disable iff (!rst_n)
    in_idle || in_level || in_loop || in_hold);

  a_disabled_idle: assert property (@(posedge clk) disable iff (!rst_n)
    (!csr_enable) ##1 armed |-> in_idle);

  a_from_idle: assert property (@(posedge clk) disable iff (!rst_n)
    in_idle ##1 armed |-> in_idle || in_level);

  a_from_level: assert property (@(posedge clk) disable iff (!rst_n)
    in_level ##1 armed |-> in_idle || in_level || in_acq);

  a_from_acq: assert property (@(posedge clk) disable iff (!rst_n)
    in_acq ##1 armed |-> in_idle || in_acq || in_track || in_hold);

  a_from_track: assert property (@(posedge clk) disable iff (!rst_n)
    in_track ##1 armed |-> in_idle || in_acq || in_track || in_hold);

  a_from_hold: assert property (@(posedge clk) disable iff (!rst_n)
    in_hold ##1 armed |-> !in_level);

  a_hold_limit_idle: assert property (@(posedge clk) disable iff (!rst_n)
    (in_hold && csr_enable) ##1 (armed && in_idle) |-> seq_hold_limit);

  a_level_settled: assert property (@(posedge clk) disable iff (!rst_n)
    (in_level && !(tim_valid_s6 && lvl_settled)) ##1 armed |-> !in_acq);

  a_track_locked: assert property (@(posedge clk) disable iff (!rst_n)
    (in_acq && !(tim_valid_s6 && tim_locked)) ##1 armed |-> !in_track);

  a_hold_on_fade: assert property (@(posedge clk) disable iff (!rst_n)
    (in_loop && !(tim_valid_s6 && lvl_fade)) ##1 armed |-> !in_hold);

  a_hold_until_fade_end: assert property (@(posedge clk) disable iff (!rst_n)
    (in_hold && csr_enable && !(tim_valid_s6 && !lvl_fade)) ##1 armed |->
      in_hold || (in_idle && seq_hold_limit));

  a_resume_track: assert property (@(posedge clk) disable iff (!rst_n)
    (in_hold && !held_from_track) ##1 armed |-> !in_track);

  // The holdover limit restarts through IDLE whether the beat is there or not.
  a_missing_beat: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_enable && !csr_reacquire && !tim_valid_s6 && !in_idle) ##1 armed |->
      $stable(seq_state) || ($past(in_hold) && in_idle && seq_hold_limit));

  // sequencer outputs
  a_hold_flag: assert property (@(posedge clk) disable iff (!rst_n)
    seq_hold == in_hold);

  a_cma_run: assert property (@(posedge clk) disable iff (!rst_n)
    seq_cma_run == in_track);

  a_tap_init: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> seq_tap_init == (in_acq && $past(in_level)));

  a_fade_start: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> seq_fade_start == (in_hold && !$past(in_hold)));

  a_fade_end: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> seq_fade_end == (in_loop && $past(in_hold)));

  a_gate_clear_idle: assert property (@(posedge clk) disable iff (!rst_n)
    armed && in_idle && !$past(in_idle) |-> seq_gate_clear);

  a_gate_clear_acq: assert property (@(posedge clk) disable iff (!rst_n)
    armed && in_acq && !$past(in_acq) && !$past(in_hold) |-> seq_gate_clear);

  a_gate_clear_reacquire: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_enable && csr_reacquire && (in_loop || in_hold)) ##1 armed |-> seq_gate_clear);

  // verilog_format: on

  /* verilator lint_on SYNCASYNCNET */

endmodule
