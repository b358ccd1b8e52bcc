// looper-CR top level: synchronizers, the slot pipeline with its side units, and the registers

module lcr_top #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                s_axis_tvalid,
    input [16*LANES-1:0] s_axis_tdata,

    output                   m_axis_tvalid,
    input                    m_axis_tready,
    output [   10*LANES-1:0] m_axis_tdata,
    output [ 10*LANES/8-1:0] m_axis_tkeep,
    output [2*(LANES+8)-1:0] m_axis_tuser,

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

    input  pps,
    output irq
);

  // width of a block sum of 14-bit lane terms
  localparam integer SUM_W = 14 + $clog2(LANES);

  // synchronizers
  wire core_rst_n;
  wire pps_sync;

  lcr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  lcr_sync_2ff #(
      .WIDTH(1)
  ) u_pps_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (pps),
      .q    (pps_sync)
  );

  // CSR fields and commands
  wire                csr_enable;
  wire                csr_commit_req;
  wire                csr_reacquire;
  wire                csr_ovf_clear;
  wire                csr_dq_push;
  wire                csr_dq_flush;
  wire [        47:0] csr_dq_start;
  wire [        31:0] csr_dq_freq;
  wire [        31:0] csr_dq_rate;
  wire                csr_det_linear;
  wire                csr_fll_disable;
  wire [         1:0] csr_gear;
  wire [        11:0] csr_kp_acq_mant;
  wire [         4:0] csr_kp_acq_exp;
  wire [        11:0] csr_ki_acq_mant;
  wire [         4:0] csr_ki_acq_exp;
  wire [        11:0] csr_kp_trk_mant;
  wire [         4:0] csr_kp_trk_exp;
  wire [        11:0] csr_ki_trk_mant;
  wire [         4:0] csr_ki_trk_exp;
  wire [         9:0] csr_comp_m;
  wire [        15:0] csr_gear_dwell;
  wire [        23:0] csr_acq_timeout;
  wire [        15:0] csr_unlock_n;
  wire [        11:0] csr_agc_target;
  wire [         3:0] csr_agc_mu_acq;
  wire [         3:0] csr_agc_mu_trk;
  wire [         7:0] csr_agc_tol;
  wire [        15:0] csr_agc_settle_n;
  wire [         3:0] csr_lock_sh;
  wire [         3:0] csr_slip_sh;
  wire [         7:0] csr_lock_on;
  wire [         7:0] csr_lock_off;
  wire [         7:0] csr_soft_scale;
  wire [         3:0] csr_erase_thr;
  wire [         7:0] csr_fade_depth;
  wire [         7:0] csr_fade_hyst;
  wire [         3:0] csr_fade_avg_sh;
  wire [         3:0] csr_fade_ref_sh;
  wire [        15:0] csr_fade_exit_n;
  wire [        15:0] csr_grace;
  wire [        23:0] csr_hold_limit;
  wire [         3:0] csr_fll_win_first;
  wire [         3:0] csr_fll_win;
  wire [         3:0] csr_fll_gain_sh;
  wire [         3:0] csr_fll_handoff_n;
  wire [         7:0] csr_fll_gate;
  wire [        31:0] csr_fll_thresh;
  wire [        31:0] csr_freq_clamp;

  // ingress
  wire                ing_valid_s1;
  wire                ing_first_s1;
  wire                ing_gap_s1;
  wire                ing_commit_s1;
  wire [        47:0] ing_blk_s1;
  wire [16*LANES-1:0] ing_data_s1;
  wire                ing_running;
  wire                ing_missing;
  wire [        47:0] ing_blkcnt;
  wire [        47:0] ing_pps_capture;
  wire                ing_pps_event;

  // AGC
  wire                agc_valid_s3;
  wire                agc_first_s3;
  wire                agc_gap_s3;
  wire                agc_commit_s3;
  wire [        47:0] agc_blk_s3;
  wire [20*LANES-1:0] agc_data_s3;
  wire                agc_settled;
  wire [        15:0] agc_gain;
  wire                agc_fade;
  wire                agc_fade_start;
  wire                agc_fade_end;

  // Doppler queue
  wire [        31:0] dop_f_eph;
  wire                dop_applied;
  wire                dop_late;
  wire [         3:0] dop_count;
  wire                dop_full;
  wire                dop_empty;

  // NCO and rotator
  wire                rot_valid_s5;
  wire                rot_first_s5;
  wire                rot_gap_s5;
  wire                rot_commit_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  // The block index at edge 5 is kept for the testbench, no unit past the rotator uses it.
  wire [        47:0] rot_blk_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [20*LANES-1:0] rot_data_s5;
  wire [        31:0] nco_phase;
  wire [        31:0] nco_freq;

  // PLL and sequencer
  wire [        31:0] pll_delta;
  wire [        47:0] pll_nu;
  wire [         2:0] pll_state;
  wire                pll_gear_trk;
  wire                pll_lock_clear;
  wire                pll_handoff_ack;
  wire                pll_hold;
  wire                pll_stale;
  wire                pll_agc_restart;
  wire                pll_fll_restart;
  /* verilator lint_off UNUSEDSIGNAL */
  // The lane sensitivities are kept for the testbench, the lock detector takes their sum.
  wire [14*LANES-1:0] pll_sens_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [14*LANES-1:0] pll_power_s6;
  wire [15*LANES-1:0] pll_cross_s6;
  wire [   SUM_W-1:0] pll_sens_sum_s7;

  // FLL
  wire [        31:0] fll_f_fll;
  wire                fll_handoff_req;
  wire [        31:0] fll_handoff_step;
  /* verilator lint_off UNUSEDSIGNAL */
  // The estimate and its update strobe are kept for the testbench, no unit reads them.
  wire [        31:0] fll_estimate;
  wire                fll_update;
  /* verilator lint_on UNUSEDSIGNAL */

  // decide
  wire                dec_locked;
  wire                dec_lock_gained;
  wire                dec_lock_lost;
  wire                dec_slip;
  wire                dec_slip_neg;
  wire                dec_drop;
  wire                dec_overflow;

  lcr_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .csr_enable     (csr_enable),
      .csr_commit_req (csr_commit_req),
      .pps_sync       (pps_sync),
      .ing_valid_s1   (ing_valid_s1),
      .ing_first_s1   (ing_first_s1),
      .ing_gap_s1     (ing_gap_s1),
      .ing_commit_s1  (ing_commit_s1),
      .ing_blk_s1     (ing_blk_s1),
      .ing_data_s1    (ing_data_s1),
      .ing_running    (ing_running),
      .ing_missing    (ing_missing),
      .ing_blkcnt     (ing_blkcnt),
      .ing_pps_capture(ing_pps_capture),
      .ing_pps_event  (ing_pps_event)
  );

  lcr_agc #(
      .LANES(LANES)
  ) u_agc (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ing_valid_s1    (ing_valid_s1),
      .ing_first_s1    (ing_first_s1),
      .ing_gap_s1      (ing_gap_s1),
      .ing_commit_s1   (ing_commit_s1),
      .ing_blk_s1      (ing_blk_s1),
      .ing_data_s1     (ing_data_s1),
      .csr_agc_target  (csr_agc_target),
      .csr_agc_mu_acq  (csr_agc_mu_acq),
      .csr_agc_mu_trk  (csr_agc_mu_trk),
      .csr_agc_tol     (csr_agc_tol),
      .csr_agc_settle_n(csr_agc_settle_n),
      .csr_fade_depth  (csr_fade_depth),
      .csr_fade_hyst   (csr_fade_hyst),
      .csr_fade_avg_sh (csr_fade_avg_sh),
      .csr_fade_ref_sh (csr_fade_ref_sh),
      .csr_fade_exit_n (csr_fade_exit_n),
      .pll_state       (pll_state),
      .pll_agc_restart (pll_agc_restart),
      .dec_lock_gained (dec_lock_gained),
      .agc_valid_s3    (agc_valid_s3),
      .agc_first_s3    (agc_first_s3),
      .agc_gap_s3      (agc_gap_s3),
      .agc_commit_s3   (agc_commit_s3),
      .agc_blk_s3      (agc_blk_s3),
      .agc_data_s3     (agc_data_s3),
      .agc_settled     (agc_settled),
      .agc_gain        (agc_gain),
      .agc_fade        (agc_fade),
      .agc_fade_start  (agc_fade_start),
      .agc_fade_end    (agc_fade_end)
  );

  lcr_doppler #(
      .LANES(LANES)
  ) u_doppler (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .ing_blk_s1  (ing_blk_s1),
      .csr_dq_push (csr_dq_push),
      .csr_dq_flush(csr_dq_flush),
      .csr_dq_start(csr_dq_start),
      .csr_dq_freq (csr_dq_freq),
      .csr_dq_rate (csr_dq_rate),
      .dop_f_eph   (dop_f_eph),
      .dop_applied (dop_applied),
      .dop_late    (dop_late),
      .dop_count   (dop_count),
      .dop_full    (dop_full),
      .dop_empty   (dop_empty)
  );

  lcr_nco_rot #(
      .LANES(LANES)
  ) u_nco_rot (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .agc_valid_s3 (agc_valid_s3),
      .agc_first_s3 (agc_first_s3),
      .agc_gap_s3   (agc_gap_s3),
      .agc_commit_s3(agc_commit_s3),
      .agc_blk_s3   (agc_blk_s3),
      .agc_data_s3  (agc_data_s3),
      .pll_delta    (pll_delta),
      .pll_nu       (pll_nu),
      .f_eph        (dop_f_eph),
      .f_fll        (fll_f_fll),
      .rot_valid_s5 (rot_valid_s5),
      .rot_first_s5 (rot_first_s5),
      .rot_gap_s5   (rot_gap_s5),
      .rot_commit_s5(rot_commit_s5),
      .rot_blk_s5   (rot_blk_s5),
      .rot_data_s5  (rot_data_s5),
      .nco_phase    (nco_phase),
      .nco_freq     (nco_freq)
  );

  lcr_pll #(
      .LANES(LANES)
  ) u_pll (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .rot_valid_s5    (rot_valid_s5),
      .rot_first_s5    (rot_first_s5),
      .rot_gap_s5      (rot_gap_s5),
      .rot_commit_s5   (rot_commit_s5),
      .rot_data_s5     (rot_data_s5),
      .csr_det_linear  (csr_det_linear),
      .csr_fll_disable (csr_fll_disable),
      .csr_gear        (csr_gear),
      .csr_kp_acq_mant (csr_kp_acq_mant),
      .csr_kp_acq_exp  (csr_kp_acq_exp),
      .csr_ki_acq_mant (csr_ki_acq_mant),
      .csr_ki_acq_exp  (csr_ki_acq_exp),
      .csr_kp_trk_mant (csr_kp_trk_mant),
      .csr_kp_trk_exp  (csr_kp_trk_exp),
      .csr_ki_trk_mant (csr_ki_trk_mant),
      .csr_ki_trk_exp  (csr_ki_trk_exp),
      .csr_comp_m      (csr_comp_m),
      .csr_gear_dwell  (csr_gear_dwell),
      .csr_acq_timeout (csr_acq_timeout),
      .csr_unlock_n    (csr_unlock_n),
      .csr_enable      (csr_enable),
      .csr_reacquire   (csr_reacquire),
      .ing_running     (ing_running),
      .agc_settled     (agc_settled),
      .dec_locked      (dec_locked),
      .agc_fade        (agc_fade),
      .fll_f_fll       (fll_f_fll),
      .fll_handoff_req (fll_handoff_req),
      .fll_handoff_step(fll_handoff_step),
      .csr_freq_clamp  (csr_freq_clamp),
      .csr_hold_limit  (csr_hold_limit),
      .csr_grace       (csr_grace),
      .pll_delta       (pll_delta),
      .pll_nu          (pll_nu),
      .pll_sens_s6     (pll_sens_s6),
      .pll_power_s6    (pll_power_s6),
      .pll_cross_s6    (pll_cross_s6),
      .pll_sens_sum_s7 (pll_sens_sum_s7),
      .pll_state       (pll_state),
      .pll_gear_trk    (pll_gear_trk),
      .pll_lock_clear  (pll_lock_clear),
      .pll_handoff_ack (pll_handoff_ack),
      .pll_hold        (pll_hold),
      .pll_stale       (pll_stale),
      .pll_agc_restart (pll_agc_restart),
      .pll_fll_restart (pll_fll_restart)
  );

  lcr_fll #(
      .LANES(LANES)
  ) u_fll (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .rot_valid_s5     (rot_valid_s5),
      .rot_gap_s5       (rot_gap_s5),
      .rot_commit_s5    (rot_commit_s5),
      .rot_data_s5      (rot_data_s5),
      .csr_fll_win_first(csr_fll_win_first),
      .csr_fll_win      (csr_fll_win),
      .csr_fll_gain_sh  (csr_fll_gain_sh),
      .csr_fll_handoff_n(csr_fll_handoff_n),
      .csr_fll_gate     (csr_fll_gate),
      .csr_fll_thresh   (csr_fll_thresh),
      .csr_freq_clamp   (csr_freq_clamp),
      .pll_state        (pll_state),
      .pll_nu           (pll_nu),
      .pll_handoff_ack  (pll_handoff_ack),
      .pll_fll_restart  (pll_fll_restart),
      .fll_f_fll        (fll_f_fll),
      .fll_handoff_req  (fll_handoff_req),
      .fll_handoff_step (fll_handoff_step),
      .fll_estimate     (fll_estimate),
      .fll_update       (fll_update)
  );

  lcr_decide #(
      .LANES(LANES)
  ) u_decide (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .rot_valid_s5   (rot_valid_s5),
      .rot_first_s5   (rot_first_s5),
      .rot_gap_s5     (rot_gap_s5),
      .rot_commit_s5  (rot_commit_s5),
      .rot_data_s5    (rot_data_s5),
      .pll_power_s6   (pll_power_s6),
      .pll_cross_s6   (pll_cross_s6),
      .pll_sens_sum_s7(pll_sens_sum_s7),
      .csr_soft_scale (csr_soft_scale),
      .csr_erase_thr  (csr_erase_thr),
      .csr_lock_sh    (csr_lock_sh),
      .csr_slip_sh    (csr_slip_sh),
      .csr_lock_on    (csr_lock_on),
      .csr_lock_off   (csr_lock_off),
      .csr_ovf_clear  (csr_ovf_clear),
      .pll_lock_clear (pll_lock_clear),
      .pll_hold       (pll_hold),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tuser   (m_axis_tuser),
      .dec_locked     (dec_locked),
      .dec_lock_gained(dec_lock_gained),
      .dec_lock_lost  (dec_lock_lost),
      .dec_slip       (dec_slip),
      .dec_slip_neg   (dec_slip_neg),
      .dec_drop       (dec_drop),
      .dec_overflow   (dec_overflow)
  );

  lcr_csr #(
      .LANES(LANES)
  ) u_csr (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .csr_enable       (csr_enable),
      .csr_commit_req   (csr_commit_req),
      .csr_reacquire    (csr_reacquire),
      .csr_ovf_clear    (csr_ovf_clear),
      .csr_dq_push      (csr_dq_push),
      .csr_dq_flush     (csr_dq_flush),
      .csr_dq_start     (csr_dq_start),
      .csr_dq_freq      (csr_dq_freq),
      .csr_dq_rate      (csr_dq_rate),
      .csr_det_linear   (csr_det_linear),
      .csr_fll_disable  (csr_fll_disable),
      .csr_gear         (csr_gear),
      .csr_kp_acq_mant  (csr_kp_acq_mant),
      .csr_kp_acq_exp   (csr_kp_acq_exp),
      .csr_ki_acq_mant  (csr_ki_acq_mant),
      .csr_ki_acq_exp   (csr_ki_acq_exp),
      .csr_kp_trk_mant  (csr_kp_trk_mant),
      .csr_kp_trk_exp   (csr_kp_trk_exp),
      .csr_ki_trk_mant  (csr_ki_trk_mant),
      .csr_ki_trk_exp   (csr_ki_trk_exp),
      .csr_comp_m       (csr_comp_m),
      .csr_gear_dwell   (csr_gear_dwell),
      .csr_acq_timeout  (csr_acq_timeout),
      .csr_unlock_n     (csr_unlock_n),
      .csr_agc_target   (csr_agc_target),
      .csr_agc_mu_acq   (csr_agc_mu_acq),
      .csr_agc_mu_trk   (csr_agc_mu_trk),
      .csr_agc_tol      (csr_agc_tol),
      .csr_agc_settle_n (csr_agc_settle_n),
      .csr_lock_sh      (csr_lock_sh),
      .csr_slip_sh      (csr_slip_sh),
      .csr_lock_on      (csr_lock_on),
      .csr_lock_off     (csr_lock_off),
      .csr_soft_scale   (csr_soft_scale),
      .csr_erase_thr    (csr_erase_thr),
      .csr_fade_depth   (csr_fade_depth),
      .csr_fade_hyst    (csr_fade_hyst),
      .csr_fade_avg_sh  (csr_fade_avg_sh),
      .csr_fade_ref_sh  (csr_fade_ref_sh),
      .csr_fade_exit_n  (csr_fade_exit_n),
      .csr_grace        (csr_grace),
      .csr_hold_limit   (csr_hold_limit),
      .csr_fll_win_first(csr_fll_win_first),
      .csr_fll_win      (csr_fll_win),
      .csr_fll_gain_sh  (csr_fll_gain_sh),
      .csr_fll_handoff_n(csr_fll_handoff_n),
      .csr_fll_gate     (csr_fll_gate),
      .csr_fll_thresh   (csr_fll_thresh),
      .csr_freq_clamp   (csr_freq_clamp),
      .pll_state        (pll_state),
      .dec_locked       (dec_locked),
      .pll_gear_trk     (pll_gear_trk),
      .agc_settled      (agc_settled),
      .ing_running      (ing_running),
      .dec_overflow     (dec_overflow),
      .pll_hold         (pll_hold),
      .agc_fade         (agc_fade),
      .pll_stale        (pll_stale),
      .dop_full         (dop_full),
      .dop_empty        (dop_empty),
      .dop_count        (dop_count),
      .ing_missing      (ing_missing),
      .dec_drop         (dec_drop),
      .dec_slip         (dec_slip),
      .dec_slip_neg     (dec_slip_neg),
      .dec_lock_gained  (dec_lock_gained),
      .dec_lock_lost    (dec_lock_lost),
      .agc_fade_start   (agc_fade_start),
      .agc_fade_end     (agc_fade_end),
      .dop_late         (dop_late),
      .dop_applied      (dop_applied),
      .ing_blkcnt       (ing_blkcnt),
      .ing_pps_capture  (ing_pps_capture),
      .ing_pps_event    (ing_pps_event),
      .nco_freq         (nco_freq),
      .pll_nu           (pll_nu),
      .fll_f_fll        (fll_f_fll),
      .dop_f_eph        (dop_f_eph),
      .agc_gain         (agc_gain),
      .nco_phase        (nco_phase)
  );

endmodule
