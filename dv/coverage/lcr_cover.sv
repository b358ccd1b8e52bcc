// Functional cover points of lcr_top, read from its ports and unit boundaries

module lcr_cover #(
    parameter int LANES = 32
) (
    input        clk,
    input        core_rst_n,
    input        psel,
    input        penable,
    input        pwrite,
    input [11:0] paddr,
    input [31:0] pwdata,
    input        pready,
    input        pslverr,

    input                  m_axis_tvalid,
    input                  m_axis_tready,
    input [10*LANES/16-1:0] m_axis_tkeep_high,

    input        ing_missing,
    input        agc_fade_start,
    input        agc_fade_end,
    input        dop_applied,
    input        dop_late,
    input [31:0] fll_f_fll,
    input [ 2:0] pll_state,
    input        pll_gear_trk,
    input [31:0] pll_nu_high,
    input        pll_handoff_ack,
    input        dec_lock_gained,
    input        dec_lock_lost,
    input        dec_slip,
    input        dec_slip_neg,
    input        dec_drop,
    input        csr_det_linear,
    input [31:0] csr_freq_clamp,
    input        csr_commit_busy,
    input [ 3:0] obuf_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // state before the step whose gains pll_gear_trk reports
  logic [2:0] state_before;
  always_ff @(posedge clk or negedge core_rst_n)
    if (!core_rst_n) state_before <= LCR_ST_IDLE;
    else state_before <= pll_state;

  wire [5:0] step = {state_before, pll_state};
  wire loop_running = state_before == LCR_ST_PLL_ACQ || state_before == LCR_ST_TRACK;
  wire [1:0] gear_case = {state_before == LCR_ST_TRACK, pll_gear_trk};
  wire transfer = m_axis_tvalid && m_axis_tready;
  wire two_beats = m_axis_tkeep_high != '0;
  wire apb_done = psel && penable && pready;
  wire push_write = apb_done && pwrite && paddr == LCR_REG_CMD && pwdata[LCR_CMD_DQ_PUSH];

  // f_fll + nu[47:16] against the clamp
  wire signed [33:0] offset = 34'(signed'(fll_f_fll)) + 34'(signed'(pll_nu_high));
  wire signed [33:0] limit = 34'(signed'({1'b0, csr_freq_clamp}));

  // sequencer
  covergroup cg_sequencer @(posedge clk);
    state: coverpoint pll_state iff (core_rst_n) {
      bins idle = {LCR_ST_IDLE};
      bins agc = {LCR_ST_AGC};
      bins fll = {LCR_ST_FLL};
      bins pll_acq = {LCR_ST_PLL_ACQ};
      bins track = {LCR_ST_TRACK};
      bins holdover = {LCR_ST_HOLDOVER};
    }
    transition: coverpoint step iff (core_rst_n) {
      bins idle_agc = {{LCR_ST_IDLE, LCR_ST_AGC}};
      bins agc_fll = {{LCR_ST_AGC, LCR_ST_FLL}};
      bins fll_pll_acq = {{LCR_ST_FLL, LCR_ST_PLL_ACQ}};
      bins pll_acq_track = {{LCR_ST_PLL_ACQ, LCR_ST_TRACK}};
      bins reacquire_pll_acq = {{LCR_ST_PLL_ACQ, LCR_ST_FLL}};
      bins reacquire_track = {{LCR_ST_TRACK, LCR_ST_FLL}};
      bins hold_from_fll = {{LCR_ST_FLL, LCR_ST_HOLDOVER}};
      bins hold_from_pll_acq = {{LCR_ST_PLL_ACQ, LCR_ST_HOLDOVER}};
      bins hold_from_track = {{LCR_ST_TRACK, LCR_ST_HOLDOVER}};
      bins return_fll = {{LCR_ST_HOLDOVER, LCR_ST_FLL}};
      bins return_pll_acq = {{LCR_ST_HOLDOVER, LCR_ST_PLL_ACQ}};
      bins return_track = {{LCR_ST_HOLDOVER, LCR_ST_TRACK}};
      bins hold_limit = {{LCR_ST_HOLDOVER, LCR_ST_AGC}};
    }
  endgroup

  // loop settings in use
  covergroup cg_loop @(posedge clk);
    gear: coverpoint gear_case iff (core_rst_n && loop_running) {
      bins auto_acq = {2'b00};
      bins forced_trk = {2'b01};
      bins forced_acq = {2'b10};
      bins auto_trk = {2'b11};
    }
    detector: coverpoint csr_det_linear iff (core_rst_n && loop_running) {
      bins tanh = {1'b0};
      bins linear = {1'b1};
    }
  endgroup

  // output buffer
  covergroup cg_output @(posedge clk);
    level: coverpoint obuf_count iff (core_rst_n) {bins level[] = {[0 : LCR_OBUF_DEPTH]};}
  endgroup

  cg_sequencer sequencer_cover = new;
  cg_loop loop_cover = new;
  cg_output output_cover = new;

  // events
  c_one_beat :
  cover property (@(posedge clk) core_rst_n && transfer && !two_beats);
  c_two_beats :
  cover property (@(posedge clk) core_rst_n && transfer && two_beats);
  c_drop :
  cover property (@(posedge clk) core_rst_n && dec_drop);
  c_missing_beat :
  cover property (@(posedge clk) core_rst_n && ing_missing);
  c_commit_held_write :
  cover property (@(posedge clk) core_rst_n && csr_commit_busy && psel && penable && pwrite && !pready);

  c_segment_on_time :
  cover property (@(posedge clk) core_rst_n && dop_applied && !dop_late);
  c_segment_late :
  cover property (@(posedge clk) core_rst_n && dop_applied && dop_late);
  c_push_refused :
  cover property (@(posedge clk) core_rst_n && push_write && pslverr);

  c_fll_handoff :
  cover property (@(posedge clk) core_rst_n && pll_handoff_ack);
  c_clamp_high :
  cover property (@(posedge clk) core_rst_n && offset >= limit);
  c_clamp_low :
  cover property (@(posedge clk) core_rst_n && offset <= -limit);

  c_fade_start :
  cover property (@(posedge clk) core_rst_n && agc_fade_start);
  c_fade_end :
  cover property (@(posedge clk) core_rst_n && agc_fade_end);
  c_lock_gained :
  cover property (@(posedge clk) core_rst_n && dec_lock_gained);
  c_lock_lost :
  cover property (@(posedge clk) core_rst_n && dec_lock_lost);
  c_slip_positive :
  cover property (@(posedge clk) core_rst_n && dec_slip && !dec_slip_neg);
  c_slip_negative :
  cover property (@(posedge clk) core_rst_n && dec_slip && dec_slip_neg);

endmodule
