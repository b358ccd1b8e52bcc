// Functional cover points of lfe_top, read from its unit boundaries and sequencer

module lfe_cover (
    input clk,
    input core_rst_n,

    input       csr_enable,
    input       csr_reacquire,
    input [2:0] seq_state,
    input       seq_valid,
    input       seq_unlock_done,
    input       seq_hold_pass,
    input       lvl_fade,

    input [1:0] max_step,
    input [6:0] tim_code,

    input [  1:0] cma_mode,
    input         cma_singular,
    input         cma_gate_open,
    input [319:0] csr_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int COUNT_NUM = 10;
  localparam int COUNT_W = 32;

  // previous clock
  logic [2:0] state_before;
  logic [1:0] mode_before;
  logic [1:0] step_before;
  logic [6:0] code_before;
  logic gate_before;
  logic [COUNT_NUM*COUNT_W-1:0] count_before;

  always_ff @(posedge clk or negedge core_rst_n)
    if (!core_rst_n) begin
      state_before <= LFE_ST_IDLE;
      mode_before <= LFE_MODE_SINGLE;
      step_before <= 2'd1;
      code_before <= '0;
      gate_before <= 1'b0;
      count_before <= '0;
    end else begin
      state_before <= seq_state;
      mode_before <= cma_mode;
      step_before <= max_step;
      code_before <= tim_code;
      gate_before <= cma_gate_open;
      count_before <= csr_count;
    end

  wire [5:0] state_step = {state_before, seq_state};
  wire [3:0] mode_change = {mode_before, cma_mode};
  wire in_acq = seq_state == LFE_ST_T_ACQ;
  wire in_track = seq_state == LFE_ST_T_TRACK;
  wire in_loop = in_acq || in_track;
  wire loop_before = state_before == LFE_ST_T_ACQ || state_before == LFE_ST_T_TRACK;

  // code move of the last clock, modulo one sample period
  wire signed [6:0] code_move = tim_code - code_before;
  wire [6:0] code_stride = code_move < 0 ? -code_move : code_move;
  wire at_limit = loop_before && code_stride == {5'd0, step_before};

  // requests that meet in one sequencer step
  wire fade_seen = seq_valid && lvl_fade && in_loop;
  wire unlock_seen = in_track && seq_unlock_done;

  // counters that rose, in address order
  logic [COUNT_NUM-1:0] counted;
  always_comb
    for (int i = 0; i < COUNT_NUM; i++)
      counted[i] = csr_count[COUNT_W*i+:COUNT_W] > count_before[COUNT_W*i+:COUNT_W];

  // sequencer
  covergroup cg_sequencer @(posedge clk);
    state: coverpoint seq_state iff (core_rst_n) {
      bins idle = {LFE_ST_IDLE};
      bins level = {LFE_ST_LEVEL};
      bins t_acq = {LFE_ST_T_ACQ};
      bins t_track = {LFE_ST_T_TRACK};
      bins holdover = {LFE_ST_HOLDOVER};
    }
    transition: coverpoint state_step iff (core_rst_n) {
      bins idle_level = {{LFE_ST_IDLE, LFE_ST_LEVEL}};
      bins level_idle = {{LFE_ST_LEVEL, LFE_ST_IDLE}};
      bins level_acq = {{LFE_ST_LEVEL, LFE_ST_T_ACQ}};
      bins acq_track = {{LFE_ST_T_ACQ, LFE_ST_T_TRACK}};
      bins acq_hold = {{LFE_ST_T_ACQ, LFE_ST_HOLDOVER}};
      bins acq_idle = {{LFE_ST_T_ACQ, LFE_ST_IDLE}};
      bins track_acq = {{LFE_ST_T_TRACK, LFE_ST_T_ACQ}};
      bins track_hold = {{LFE_ST_T_TRACK, LFE_ST_HOLDOVER}};
      bins track_idle = {{LFE_ST_T_TRACK, LFE_ST_IDLE}};
      bins hold_acq = {{LFE_ST_HOLDOVER, LFE_ST_T_ACQ}};
      bins hold_track = {{LFE_ST_HOLDOVER, LFE_ST_T_TRACK}};
      bins hold_idle = {{LFE_ST_HOLDOVER, LFE_ST_IDLE}};
    }
  endgroup

  // polarization modes
  covergroup cg_mode @(posedge clk);
    mode: coverpoint cma_mode iff (core_rst_n) {
      bins single = {LFE_MODE_SINGLE};
      bins dual = {LFE_MODE_DUAL};
      bins frozen = {LFE_MODE_FROZEN};
    }
    change: coverpoint mode_change iff (core_rst_n) {
      bins single_dual = {{LFE_MODE_SINGLE, LFE_MODE_DUAL}};
      bins single_frozen = {{LFE_MODE_SINGLE, LFE_MODE_FROZEN}};
      bins dual_single = {{LFE_MODE_DUAL, LFE_MODE_SINGLE}};
      bins dual_frozen = {{LFE_MODE_DUAL, LFE_MODE_FROZEN}};
      bins frozen_single = {{LFE_MODE_FROZEN, LFE_MODE_SINGLE}};
      bins frozen_dual = {{LFE_MODE_FROZEN, LFE_MODE_DUAL}};
    }
  endgroup

  // slew limit in use, and the code moving by all of it
  covergroup cg_step @(posedge clk);
    setting: coverpoint max_step iff (core_rst_n && in_loop) {
      bins one = {2'd1};
      bins two = {2'd2};
      bins three = {2'd3};
    }
    at_limit: coverpoint step_before iff (core_rst_n && at_limit) {
      bins one = {2'd1};
      bins two = {2'd2};
      bins three = {2'd3};
    }
  endgroup

  cg_sequencer sequencer_cover = new;
  cg_mode mode_cover = new;
  cg_step step_cover = new;

  // Priority collisions in one step. ENABLE and REACQUIRE never meet in a loop state,
  // because they sit in different registers, an APB write takes two clocks and the step
  // after ENABLE clears is already IDLE, so that pair has no point.
  c_enable_over_fade :
  cover property (@(posedge clk) core_rst_n && !csr_enable && fade_seen);
  c_enable_over_lock_loss :
  cover property (@(posedge clk) core_rst_n && !csr_enable && unlock_seen);
  c_reacquire_over_fade :
  cover property (@(posedge clk) core_rst_n && csr_enable && csr_reacquire && fade_seen);
  c_reacquire_over_lock_loss :
  cover property (@(posedge clk) core_rst_n && csr_enable && csr_reacquire && unlock_seen);
  c_fade_over_lock_loss :
  cover property (@(posedge clk) core_rst_n && csr_enable && !csr_reacquire && fade_seen &&
                  unlock_seen);

  // a holdover past its limit, which restarts through IDLE
  c_hold_limit :
  cover property (@(posedge clk) core_rst_n && seq_hold_pass);

  // polarization events
  c_singular_reinit :
  cover property (@(posedge clk) core_rst_n && cma_singular);
  c_gate_open :
  cover property (@(posedge clk) core_rst_n && cma_gate_open && !gate_before);

  // event counters
  c_count_missing :
  cover property (@(posedge clk) core_rst_n && counted[0]);
  c_count_lock_loss :
  cover property (@(posedge clk) core_rst_n && counted[1]);
  c_count_fade :
  cover property (@(posedge clk) core_rst_n && counted[2]);
  c_count_singular :
  cover property (@(posedge clk) core_rst_n && counted[3]);
  c_count_clip_xi :
  cover property (@(posedge clk) core_rst_n && counted[4]);
  c_count_clip_xq :
  cover property (@(posedge clk) core_rst_n && counted[5]);
  c_count_clip_yi :
  cover property (@(posedge clk) core_rst_n && counted[6]);
  c_count_clip_yq :
  cover property (@(posedge clk) core_rst_n && counted[7]);
  c_count_sat_x :
  cover property (@(posedge clk) core_rst_n && counted[8]);
  c_count_sat_y :
  cover property (@(posedge clk) core_rst_n && counted[9]);

endmodule
