// Timing recovery and sequencer of the front end. The Gardner detector sum of every block
// is normalized and scaled by the loop gains, and a PI filter with anti-windup steers
// the phase code at edge 7, within MAX_STEP steps per clock. The lock detector and the
// sequencer step at the same edge and pick the gear, the holdover and the CMA controls.

module lfe_timing #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                ing_valid_s2,
    input                ing_prev_valid_s2,
    input                ing_commit_s2,
    input [64*LANES-1:0] ing_smp_s2,

    input        lvl_settled,
    input        lvl_fade,
    input [ 9:0] lvl_norm_mant,
    input [ 3:0] lvl_norm_exp,
    input        lvl_pow_valid_s5,
    input [31:0] lvl_pow_on_s5,
    input [31:0] lvl_pow_mid_s5,

    input        csr_enable,
    input        csr_reacquire,
    input [31:0] csr_mode_cfg,
    input [31:0] csr_tkp_acq,
    input [31:0] csr_tki_acq,
    input [31:0] csr_tkp_trk,
    input [31:0] csr_tki_trk,
    input [31:0] csr_tlock_cfg,
    input [31:0] csr_tdwell,
    input [31:0] csr_fade_cfg,
    input [31:0] csr_hold_cfg,

    output [ 6:0] tim_code,
    output [31:0] tim_nu,
    output        tim_locked,
    output        tim_gear_trk,
    output        tim_lock_gained,
    output        tim_lock_lost,
    output [ 2:0] seq_state,
    output        seq_hold,
    output        seq_stale,
    output        seq_tap_init,
    output        seq_cma_run,
    output        seq_gate_clear,
    output        seq_fade_start,
    output        seq_fade_end,
    output        seq_hold_limit
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = 18 + $clog2(LANES);

  // slot sideband
  reg tim_valid_s3;
  reg tim_valid_s4;
  reg tim_valid_s5;
  reg tim_valid_s6;
  reg tim_commit_s3;
  reg tim_commit_s4;
  reg tim_commit_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_valid_s3  <= 1'b0;
      tim_valid_s4  <= 1'b0;
      tim_valid_s5  <= 1'b0;
      tim_valid_s6  <= 1'b0;
      tim_commit_s3 <= 1'b0;
      tim_commit_s4 <= 1'b0;
      tim_commit_s5 <= 1'b0;
    end else begin
      tim_valid_s3  <= ing_valid_s2;
      tim_valid_s4  <= tim_valid_s3;
      tim_valid_s5  <= tim_valid_s4;
      tim_valid_s6  <= tim_valid_s5;
      tim_commit_s3 <= ing_commit_s2;
      tim_commit_s4 <= tim_commit_s3;
      tim_commit_s5 <= tim_commit_s4;
    end
  end

  // detector and lane tree
  wire signed [SUM_W-1:0] tim_sum_s5;

  lfe_timing_ted #(
      .LANES(LANES)
  ) u_ted (
      .clk              (clk),
      .ing_prev_valid_s2(ing_prev_valid_s2),
      .ing_smp_s2       (ing_smp_s2),
      .tim_sum_s5       (tim_sum_s5)
  );

  // normalization and gains
  wire signed [LFE_NU_W-1:0] tim_term_p_s6;
  wire signed [LFE_NU_W-1:0] tim_term_i_s6;

  lfe_timing_gain #(
      .LANES(LANES)
  ) u_gain (
      .clk          (clk),
      .rst_n        (rst_n),
      .tim_commit_s3(tim_commit_s3),
      .tim_sum_s5   (tim_sum_s5),
      .lvl_norm_mant(lvl_norm_mant),
      .lvl_norm_exp (lvl_norm_exp),
      .tim_gear_trk (tim_gear_trk),
      .csr_tkp_acq  (csr_tkp_acq),
      .csr_tki_acq  (csr_tki_acq),
      .csr_tkp_trk  (csr_tkp_trk),
      .csr_tki_trk  (csr_tki_trk),
      .tim_term_p_s6(tim_term_p_s6),
      .tim_term_i_s6(tim_term_i_s6)
  );

  // loop filter and phase code
  lfe_timing_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .tim_valid_s6 (tim_valid_s6),
      .tim_commit_s5(tim_commit_s5),
      .tim_term_p_s6(tim_term_p_s6),
      .tim_term_i_s6(tim_term_i_s6),
      .seq_state    (seq_state),
      .csr_mode_cfg (csr_mode_cfg),
      .tim_code     (tim_code),
      .tim_nu       (tim_nu)
  );

  // lock detector
  lfe_timing_lock #(
      .LANES(LANES)
  ) u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .tim_commit_s4   (tim_commit_s4),
      .tim_commit_s5   (tim_commit_s5),
      .lvl_pow_valid_s5(lvl_pow_valid_s5),
      .lvl_pow_on_s5   (lvl_pow_on_s5),
      .lvl_pow_mid_s5  (lvl_pow_mid_s5),
      .seq_state       (seq_state),
      .csr_tlock_cfg   (csr_tlock_cfg),
      .tim_locked      (tim_locked),
      .tim_lock_gained (tim_lock_gained),
      .tim_lock_lost   (tim_lock_lost)
  );

  // sequencer
  lfe_timing_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .tim_valid_s6  (tim_valid_s6),
      .tim_commit_s5 (tim_commit_s5),
      .csr_enable    (csr_enable),
      .csr_reacquire (csr_reacquire),
      .csr_mode_cfg  (csr_mode_cfg),
      .csr_tdwell    (csr_tdwell),
      .csr_fade_cfg  (csr_fade_cfg),
      .csr_hold_cfg  (csr_hold_cfg),
      .lvl_settled   (lvl_settled),
      .lvl_fade      (lvl_fade),
      .tim_locked    (tim_locked),
      .tim_gear_trk  (tim_gear_trk),
      .seq_state     (seq_state),
      .seq_hold      (seq_hold),
      .seq_stale     (seq_stale),
      .seq_tap_init  (seq_tap_init),
      .seq_cma_run   (seq_cma_run),
      .seq_gate_clear(seq_gate_clear),
      .seq_fade_start(seq_fade_start),
      .seq_fade_end  (seq_fade_end),
      .seq_hold_limit(seq_hold_limit)
  );

endmodule
