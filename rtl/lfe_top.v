// looper-FE top level: reset synchronizer, the sample pipeline with its side units, and the
// registers. The timing unit steers the sampling clock through phase_code, and the butterfly
// hands each polarization on in looper-CR's input format.

module lfe_top #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                s_axis_tvalid,
    input [64*LANES-1:0] s_axis_tdata,

    output                m_axis_x_tvalid,
    output [16*LANES-1:0] m_axis_x_tdata,
    output                m_axis_y_tvalid,
    output [16*LANES-1:0] m_axis_y_tdata,

    output [6:0] phase_code,

    input         psel,
    input         penable,
    input         pwrite,
    input  [11:0] paddr,
    input  [31:0] pwdata,
    input  [ 3:0] pstrb,
    input  [ 2:0] pprot,
    output [31:0] prdata,
    output        pready,
    output        pslverr,

    output irq
);

  /* verilator lint_off UNUSEDPARAM */
`include "lfe_defs.vh"
`include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // per-beat counts of clipped codes and saturated components
  localparam integer CLIP_W = $clog2(2 * LANES) + 1;

  wire core_rst_n;

  lcr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // register fields, shadow values and commands
  wire                   csr_enable;
  wire                   csr_commit_req;
  wire                   csr_reacquire;
  wire [           31:0] csr_mode_cfg;
  wire [           31:0] csr_tkp_acq;
  wire [           31:0] csr_tki_acq;
  wire [           31:0] csr_tkp_trk;
  wire [           31:0] csr_tki_trk;
  wire [           31:0] csr_tlock_cfg;
  wire [           31:0] csr_tdwell;
  wire [           31:0] csr_level_cfg;
  wire [           31:0] csr_fade_cfg;
  wire [           31:0] csr_hold_cfg;
  wire [           31:0] csr_deskew;
  wire [           31:0] csr_dc_cfg;
  wire [           31:0] csr_cma_cfg;
  wire [           31:0] csr_conv_cfg;
  wire [           31:0] csr_sing_cfg;
  wire [4*LFE_CTAP_W-1:0] csr_taps;

  // ingress
  wire                      ing_valid_s2;
  wire                      ing_prev_valid_s2;
  wire                      ing_touch_s2;
  wire                      ing_commit_s2;
  wire [    64*LANES-1:0]   ing_smp_s2;
  wire                      ing_running;
  wire                      ing_missing;
  wire [ 4*CLIP_W-1:0]      ing_clip_count;
  wire [4*LFE_OBS_DC_W-1:0] ing_dc;

  // level
  wire                       lvl_settled;
  wire                       lvl_fade;
  wire [      LFE_LOG_W-1:0] lvl_log;
  wire [LFE_NORM_MANT_W-1:0] lvl_norm_mant;
  wire [ LFE_NORM_EXP_W-1:0] lvl_norm_exp;
  wire [      LFE_TAP_W-1:0] lvl_tap0;
  wire                       lvl_y_gt_x;
  wire                       lvl_pow_valid_s5;
  wire [               31:0] lvl_pow_on_s5;
  wire [               31:0] lvl_pow_mid_s5;

  // timing and sequencer
  wire [   LFE_CODE_W-1:0] tim_code;
  wire [     LFE_NU_W-1:0] tim_nu;
  wire                     tim_locked;
  wire                     tim_gear_trk;
  wire                     tim_lock_gained;
  wire                     tim_lock_lost;
  wire [  LFE_STATE_W-1:0] seq_state;
  wire                     seq_hold;
  wire                     seq_stale;
  wire                     seq_tap_init;
  wire                     seq_cma_run;
  wire                     seq_gate_clear;
  wire                     seq_fade_start;
  wire                     seq_fade_end;
  wire                     seq_hold_limit;

  // butterfly
  wire                  pol_valid_s5;
  wire                  pol_prev_valid_s5;
  wire                  pol_touch_s5;
  wire [16*LANES-1:0]   pol_zx_s5;
  wire [16*LANES-1:0]   pol_zy_s5;
  wire [  CLIP_W-1:0]   pol_sat_x;
  wire [  CLIP_W-1:0]   pol_sat_y;

  // CMA
  wire [4*LFE_CTAP_W-1:0] cma_taps;
  wire [  LFE_MODE_W-1:0] cma_mode;
  wire                    cma_converged;
  wire                    cma_converged_rise;
  wire                    cma_gate_open;
  wire                    cma_singular;

  lfe_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tdata     (s_axis_tdata),
      .csr_enable       (csr_enable),
      .csr_commit_req   (csr_commit_req),
      .csr_deskew       (csr_deskew),
      .csr_dc_cfg       (csr_dc_cfg),
      .seq_hold         (seq_hold),
      .ing_valid_s2     (ing_valid_s2),
      .ing_prev_valid_s2(ing_prev_valid_s2),
      .ing_touch_s2     (ing_touch_s2),
      .ing_commit_s2    (ing_commit_s2),
      .ing_smp_s2       (ing_smp_s2),
      .ing_running      (ing_running),
      .ing_missing      (ing_missing),
      .ing_clip_count   (ing_clip_count),
      .ing_dc           (ing_dc)
  );

  lfe_level #(
      .LANES(LANES)
  ) u_level (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ing_valid_s2    (ing_valid_s2),
      .ing_commit_s2   (ing_commit_s2),
      .ing_smp_s2      (ing_smp_s2),
      .csr_level_cfg   (csr_level_cfg),
      .csr_fade_cfg    (csr_fade_cfg),
      .seq_state       (seq_state),
      .lvl_settled     (lvl_settled),
      .lvl_fade        (lvl_fade),
      .lvl_log         (lvl_log),
      .lvl_norm_mant   (lvl_norm_mant),
      .lvl_norm_exp    (lvl_norm_exp),
      .lvl_tap0        (lvl_tap0),
      .lvl_y_gt_x      (lvl_y_gt_x),
      .lvl_pow_valid_s5(lvl_pow_valid_s5),
      .lvl_pow_on_s5   (lvl_pow_on_s5),
      .lvl_pow_mid_s5  (lvl_pow_mid_s5)
  );

  lfe_timing #(
      .LANES(LANES)
  ) u_timing (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .ing_valid_s2     (ing_valid_s2),
      .ing_prev_valid_s2(ing_prev_valid_s2),
      .ing_commit_s2    (ing_commit_s2),
      .ing_smp_s2       (ing_smp_s2),
      .lvl_settled      (lvl_settled),
      .lvl_fade         (lvl_fade),
      .lvl_norm_mant    (lvl_norm_mant),
      .lvl_norm_exp     (lvl_norm_exp),
      .lvl_pow_valid_s5 (lvl_pow_valid_s5),
      .lvl_pow_on_s5    (lvl_pow_on_s5),
      .lvl_pow_mid_s5   (lvl_pow_mid_s5),
      .csr_enable       (csr_enable),
      .csr_reacquire    (csr_reacquire),
      .csr_mode_cfg     (csr_mode_cfg),
      .csr_tkp_acq      (csr_tkp_acq),
      .csr_tki_acq      (csr_tki_acq),
      .csr_tkp_trk      (csr_tkp_trk),
      .csr_tki_trk      (csr_tki_trk),
      .csr_tlock_cfg    (csr_tlock_cfg),
      .csr_tdwell       (csr_tdwell),
      .csr_fade_cfg     (csr_fade_cfg),
      .csr_hold_cfg     (csr_hold_cfg),
      .tim_code         (tim_code),
      .tim_nu           (tim_nu),
      .tim_locked       (tim_locked),
      .tim_gear_trk     (tim_gear_trk),
      .tim_lock_gained  (tim_lock_gained),
      .tim_lock_lost    (tim_lock_lost),
      .seq_state        (seq_state),
      .seq_hold         (seq_hold),
      .seq_stale        (seq_stale),
      .seq_tap_init     (seq_tap_init),
      .seq_cma_run      (seq_cma_run),
      .seq_gate_clear   (seq_gate_clear),
      .seq_fade_start   (seq_fade_start),
      .seq_fade_end     (seq_fade_end),
      .seq_hold_limit   (seq_hold_limit)
  );

  assign phase_code = tim_code;

  lfe_pol #(
      .LANES(LANES)
  ) u_pol (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .ing_valid_s2     (ing_valid_s2),
      .ing_prev_valid_s2(ing_prev_valid_s2),
      .ing_touch_s2     (ing_touch_s2),
      .ing_smp_s2       (ing_smp_s2),
      .cma_taps         (cma_taps),
      .pol_valid_s5     (pol_valid_s5),
      .pol_prev_valid_s5(pol_prev_valid_s5),
      .pol_touch_s5     (pol_touch_s5),
      .pol_zx_s5        (pol_zx_s5),
      .pol_zy_s5        (pol_zy_s5),
      .pol_sat_x        (pol_sat_x),
      .pol_sat_y        (pol_sat_y)
  );

  lfe_cma #(
      .LANES(LANES)
  ) u_cma (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ing_valid_s2      (ing_valid_s2),
      .ing_commit_s2     (ing_commit_s2),
      .ing_smp_s2        (ing_smp_s2),
      .pol_valid_s5      (pol_valid_s5),
      .pol_prev_valid_s5 (pol_prev_valid_s5),
      .pol_zx_s5         (pol_zx_s5),
      .pol_zy_s5         (pol_zy_s5),
      .lvl_norm_mant     (lvl_norm_mant),
      .lvl_norm_exp      (lvl_norm_exp),
      .lvl_tap0          (lvl_tap0),
      .lvl_y_gt_x        (lvl_y_gt_x),
      .tim_locked        (tim_locked),
      .seq_state         (seq_state),
      .seq_hold          (seq_hold),
      .seq_tap_init      (seq_tap_init),
      .seq_cma_run       (seq_cma_run),
      .seq_gate_clear    (seq_gate_clear),
      .csr_mode_cfg      (csr_mode_cfg),
      .csr_cma_cfg       (csr_cma_cfg),
      .csr_conv_cfg      (csr_conv_cfg),
      .csr_sing_cfg      (csr_sing_cfg),
      .csr_taps          (csr_taps),
      .cma_taps          (cma_taps),
      .cma_mode          (cma_mode),
      .cma_converged     (cma_converged),
      .cma_converged_rise(cma_converged_rise),
      .cma_gate_open     (cma_gate_open),
      .cma_singular      (cma_singular)
  );

  lfe_egress #(
      .LANES(LANES)
  ) u_egress (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .pol_valid_s5   (pol_valid_s5),
      .pol_touch_s5   (pol_touch_s5),
      .pol_zx_s5      (pol_zx_s5),
      .pol_zy_s5      (pol_zy_s5),
      .csr_enable     (csr_enable),
      .cma_mode       (cma_mode),
      .cma_gate_open  (cma_gate_open),
      .m_axis_x_tvalid(m_axis_x_tvalid),
      .m_axis_x_tdata (m_axis_x_tdata),
      .m_axis_y_tvalid(m_axis_y_tvalid),
      .m_axis_y_tdata (m_axis_y_tdata)
  );

  lfe_csr #(
      .LANES(LANES)
  ) u_csr (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .csr_enable        (csr_enable),
      .csr_commit_req    (csr_commit_req),
      .csr_reacquire     (csr_reacquire),
      .csr_mode_cfg      (csr_mode_cfg),
      .csr_tkp_acq       (csr_tkp_acq),
      .csr_tki_acq       (csr_tki_acq),
      .csr_tkp_trk       (csr_tkp_trk),
      .csr_tki_trk       (csr_tki_trk),
      .csr_tlock_cfg     (csr_tlock_cfg),
      .csr_tdwell        (csr_tdwell),
      .csr_level_cfg     (csr_level_cfg),
      .csr_fade_cfg      (csr_fade_cfg),
      .csr_hold_cfg      (csr_hold_cfg),
      .csr_deskew        (csr_deskew),
      .csr_dc_cfg        (csr_dc_cfg),
      .csr_cma_cfg       (csr_cma_cfg),
      .csr_conv_cfg      (csr_conv_cfg),
      .csr_sing_cfg      (csr_sing_cfg),
      .csr_taps          (csr_taps),
      .ing_running       (ing_running),
      .ing_missing       (ing_missing),
      .ing_clip_count    (ing_clip_count),
      .ing_dc            (ing_dc),
      .lvl_settled       (lvl_settled),
      .lvl_fade          (lvl_fade),
      .lvl_log           (lvl_log),
      .tim_code          (tim_code),
      .tim_nu            (tim_nu),
      .tim_locked        (tim_locked),
      .tim_gear_trk      (tim_gear_trk),
      .tim_lock_gained   (tim_lock_gained),
      .tim_lock_lost     (tim_lock_lost),
      .seq_state         (seq_state),
      .seq_stale         (seq_stale),
      .seq_fade_start    (seq_fade_start),
      .seq_fade_end      (seq_fade_end),
      .seq_hold_limit    (seq_hold_limit),
      .pol_valid_s5      (pol_valid_s5),
      .pol_sat_x         (pol_sat_x),
      .pol_sat_y         (pol_sat_y),
      .cma_taps          (cma_taps),
      .cma_mode          (cma_mode),
      .cma_converged     (cma_converged),
      .cma_converged_rise(cma_converged_rise),
      .cma_gate_open     (cma_gate_open),
      .cma_singular      (cma_singular)
  );

endmodule
