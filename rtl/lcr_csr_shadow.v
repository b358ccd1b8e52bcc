// Shadow register bank of lcr_csr, written by APB and read back through the CSR mux

module lcr_csr_shadow #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input             csr_write_done,
    input      [ 9:0] csr_word,
    input      [31:0] csr_write_value,
    input      [ 9:0] csr_read_addr,
    output reg [31:0] csr_shadow_word,

    output reg        csr_det_linear,
    output reg        csr_fll_disable,
    output reg [ 1:0] csr_gear,
    output reg [11:0] csr_kp_acq_mant,
    output reg [ 4:0] csr_kp_acq_exp,
    output reg [11:0] csr_ki_acq_mant,
    output reg [ 4:0] csr_ki_acq_exp,
    output reg [11:0] csr_kp_trk_mant,
    output reg [ 4:0] csr_kp_trk_exp,
    output reg [11:0] csr_ki_trk_mant,
    output reg [ 4:0] csr_ki_trk_exp,
    output reg [ 9:0] csr_comp_m,
    output reg [15:0] csr_gear_dwell,
    output reg [23:0] csr_acq_timeout,
    output reg [15:0] csr_unlock_n,
    output reg [11:0] csr_agc_target,
    output reg [ 3:0] csr_agc_mu_acq,
    output reg [ 3:0] csr_agc_mu_trk,
    output reg [ 7:0] csr_agc_tol,
    output reg [15:0] csr_agc_settle_n,
    output reg [ 3:0] csr_lock_sh,
    output reg [ 3:0] csr_slip_sh,
    output reg [ 7:0] csr_lock_on,
    output reg [ 7:0] csr_lock_off,
    output reg [ 7:0] csr_soft_scale,
    output reg [ 3:0] csr_erase_thr,
    output reg [ 7:0] csr_fade_depth,
    output reg [ 7:0] csr_fade_hyst,
    output reg [ 3:0] csr_fade_avg_sh,
    output reg [ 3:0] csr_fade_ref_sh,
    output reg [15:0] csr_fade_exit_n,
    output reg [15:0] csr_grace,
    output reg [23:0] csr_hold_limit,
    output reg [ 3:0] csr_fll_win_first,
    output reg [ 3:0] csr_fll_win,
    output reg [ 3:0] csr_fll_gain_sh,
    output reg [ 3:0] csr_fll_handoff_n,
    output reg [ 7:0] csr_fll_gate,
    output reg [31:0] csr_fll_thresh,
    output reg [31:0] csr_freq_clamp
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = LCR_APB_ADDR_W - 2;
  localparam integer RST_AGC_TARGET_INT = lcr_rst_agc_target(LANES);
  localparam [LCR_LOG_W-1:0] RST_AGC_TARGET = RST_AGC_TARGET_INT[LCR_LOG_W-1:0];
  localparam [31:0] RST_LOCK_CFG = lcr_rst_lock_cfg(LANES);

  localparam [WORD_W-1:0] WORD_LOOP_CFG = LCR_REG_LOOP_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_KP_ACQ = LCR_REG_KP_ACQ[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_KI_ACQ = LCR_REG_KI_ACQ[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_KP_TRK = LCR_REG_KP_TRK[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_KI_TRK = LCR_REG_KI_TRK[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_COMP = LCR_REG_COMP[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_GEAR_DWELL = LCR_REG_GEAR_DWELL[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_ACQ_TIMEOUT = LCR_REG_ACQ_TIMEOUT[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_UNLOCK_N = LCR_REG_UNLOCK_N[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_AGC_TARGET = LCR_REG_AGC_TARGET[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_AGC_LOOP = LCR_REG_AGC_LOOP[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_LOCK_CFG = LCR_REG_LOCK_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_DECIDE_CFG = LCR_REG_DECIDE_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_FADE_CFG = LCR_REG_FADE_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_FADE_EXIT = LCR_REG_FADE_EXIT[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_HOLD_CFG = LCR_REG_HOLD_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_FLL_CFG = LCR_REG_FLL_CFG[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_FLL_THRESH = LCR_REG_FLL_THRESH[LCR_APB_ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_FREQ_CLAMP = LCR_REG_FREQ_CLAMP[LCR_APB_ADDR_W-1:2];

  // loop configuration and gains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_det_linear  <= LCR_RST_LOOP_CFG[LCR_LOOP_DET_LINEAR];
      csr_fll_disable <= LCR_RST_LOOP_CFG[LCR_LOOP_FLL_DISABLE];
      csr_gear        <= LCR_RST_LOOP_CFG[LCR_LOOP_GEAR_LSB+:2];
      csr_kp_acq_mant <= LCR_RST_KP_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      csr_kp_acq_exp  <= LCR_RST_KP_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
      csr_ki_acq_mant <= LCR_RST_KI_ACQ[LCR_K_MANT_LSB+:LCR_KMANT_W];
      csr_ki_acq_exp  <= LCR_RST_KI_ACQ[LCR_K_EXP_LSB+:LCR_KEXP_W];
      csr_kp_trk_mant <= LCR_RST_KP_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
      csr_kp_trk_exp  <= LCR_RST_KP_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
      csr_ki_trk_mant <= LCR_RST_KI_TRK[LCR_K_MANT_LSB+:LCR_KMANT_W];
      csr_ki_trk_exp  <= LCR_RST_KI_TRK[LCR_K_EXP_LSB+:LCR_KEXP_W];
      csr_comp_m      <= LCR_RST_COMP[LCR_COMPM_W-1:0];
      csr_gear_dwell  <= LCR_RST_GEAR_DWELL[15:0];
      csr_acq_timeout <= LCR_RST_ACQ_TIMEOUT[23:0];
      csr_unlock_n    <= LCR_RST_UNLOCK_N[15:0];
    end else if (csr_write_done) begin
      case (csr_word)
        WORD_LOOP_CFG: begin
          csr_det_linear  <= csr_write_value[LCR_LOOP_DET_LINEAR];
          csr_fll_disable <= csr_write_value[LCR_LOOP_FLL_DISABLE];
          csr_gear        <= csr_write_value[LCR_LOOP_GEAR_LSB+:2];
        end
        WORD_KP_ACQ: begin
          csr_kp_acq_mant <= csr_write_value[LCR_K_MANT_LSB+:LCR_KMANT_W];
          csr_kp_acq_exp  <= csr_write_value[LCR_K_EXP_LSB+:LCR_KEXP_W];
        end
        WORD_KI_ACQ: begin
          csr_ki_acq_mant <= csr_write_value[LCR_K_MANT_LSB+:LCR_KMANT_W];
          csr_ki_acq_exp  <= csr_write_value[LCR_K_EXP_LSB+:LCR_KEXP_W];
        end
        WORD_KP_TRK: begin
          csr_kp_trk_mant <= csr_write_value[LCR_K_MANT_LSB+:LCR_KMANT_W];
          csr_kp_trk_exp  <= csr_write_value[LCR_K_EXP_LSB+:LCR_KEXP_W];
        end
        WORD_KI_TRK: begin
          csr_ki_trk_mant <= csr_write_value[LCR_K_MANT_LSB+:LCR_KMANT_W];
          csr_ki_trk_exp  <= csr_write_value[LCR_K_EXP_LSB+:LCR_KEXP_W];
        end
        WORD_COMP: csr_comp_m <= csr_write_value[LCR_COMPM_W-1:0];
        WORD_GEAR_DWELL: csr_gear_dwell <= csr_write_value[15:0];
        WORD_ACQ_TIMEOUT: csr_acq_timeout <= csr_write_value[23:0];
        WORD_UNLOCK_N: csr_unlock_n <= csr_write_value[15:0];
        default: ;
      endcase
    end
  end

  // AGC, lock detector and decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_agc_target   <= RST_AGC_TARGET;
      csr_agc_mu_acq   <= LCR_RST_AGC_LOOP[LCR_AGC_MU_ACQ_LSB+:4];
      csr_agc_mu_trk   <= LCR_RST_AGC_LOOP[LCR_AGC_MU_TRK_LSB+:4];
      csr_agc_tol      <= LCR_RST_AGC_LOOP[LCR_AGC_TOL_LSB+:8];
      csr_agc_settle_n <= LCR_RST_AGC_LOOP[LCR_AGC_SETTLE_LSB+:16];
      csr_lock_sh      <= RST_LOCK_CFG[LCR_LOCK_SH_LSB+:4];
      csr_slip_sh      <= RST_LOCK_CFG[LCR_SLIP_SH_LSB+:4];
      csr_lock_on      <= RST_LOCK_CFG[LCR_LOCK_ON_LSB+:8];
      csr_lock_off     <= RST_LOCK_CFG[LCR_LOCK_OFF_LSB+:8];
      csr_soft_scale   <= LCR_RST_DECIDE_CFG[LCR_SOFT_SCALE_LSB+:8];
      csr_erase_thr    <= LCR_RST_DECIDE_CFG[LCR_ERASE_THR_LSB+:4];
    end else if (csr_write_done) begin
      case (csr_word)
        WORD_AGC_TARGET: csr_agc_target <= csr_write_value[LCR_LOG_W-1:0];
        WORD_AGC_LOOP: begin
          csr_agc_mu_acq   <= csr_write_value[LCR_AGC_MU_ACQ_LSB+:4];
          csr_agc_mu_trk   <= csr_write_value[LCR_AGC_MU_TRK_LSB+:4];
          csr_agc_tol      <= csr_write_value[LCR_AGC_TOL_LSB+:8];
          csr_agc_settle_n <= csr_write_value[LCR_AGC_SETTLE_LSB+:16];
        end
        WORD_LOCK_CFG: begin
          csr_lock_sh  <= csr_write_value[LCR_LOCK_SH_LSB+:4];
          csr_slip_sh  <= csr_write_value[LCR_SLIP_SH_LSB+:4];
          csr_lock_on  <= csr_write_value[LCR_LOCK_ON_LSB+:8];
          csr_lock_off <= csr_write_value[LCR_LOCK_OFF_LSB+:8];
        end
        WORD_DECIDE_CFG: begin
          csr_soft_scale <= csr_write_value[LCR_SOFT_SCALE_LSB+:8];
          csr_erase_thr  <= csr_write_value[LCR_ERASE_THR_LSB+:4];
        end
        default:         ;
      endcase
    end
  end

  // fades, holdover and FLL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_fade_depth    <= LCR_RST_FADE_CFG[LCR_FADE_DEPTH_LSB+:8];
      csr_fade_hyst     <= LCR_RST_FADE_CFG[LCR_FADE_HYST_LSB+:8];
      csr_fade_avg_sh   <= LCR_RST_FADE_CFG[LCR_FADE_AVG_SH_LSB+:4];
      csr_fade_ref_sh   <= LCR_RST_FADE_CFG[LCR_FADE_REF_SH_LSB+:4];
      csr_fade_exit_n   <= LCR_RST_FADE_EXIT[LCR_FADE_EXIT_N_LSB+:16];
      csr_grace         <= LCR_RST_FADE_EXIT[LCR_GRACE_LSB+:16];
      csr_hold_limit    <= LCR_RST_HOLD_CFG[LCR_HOLD_LIMIT_W-1:0];
      csr_fll_win_first <= LCR_RST_FLL_CFG[LCR_FLL_WIN_FIRST_LSB+:4];
      csr_fll_win       <= LCR_RST_FLL_CFG[LCR_FLL_WIN_LSB+:4];
      csr_fll_gain_sh   <= LCR_RST_FLL_CFG[LCR_FLL_GAIN_SH_LSB+:4];
      csr_fll_handoff_n <= LCR_RST_FLL_CFG[LCR_FLL_HANDOFF_N_LSB+:4];
      csr_fll_gate      <= LCR_RST_FLL_CFG[LCR_FLL_GATE_LSB+:8];
      csr_fll_thresh    <= LCR_RST_FLL_THRESH;
      csr_freq_clamp    <= LCR_RST_FREQ_CLAMP;
    end else if (csr_write_done) begin
      case (csr_word)
        WORD_FADE_CFG: begin
          csr_fade_depth  <= csr_write_value[LCR_FADE_DEPTH_LSB+:8];
          csr_fade_hyst   <= csr_write_value[LCR_FADE_HYST_LSB+:8];
          csr_fade_avg_sh <= csr_write_value[LCR_FADE_AVG_SH_LSB+:4];
          csr_fade_ref_sh <= csr_write_value[LCR_FADE_REF_SH_LSB+:4];
        end
        WORD_FADE_EXIT: begin
          csr_fade_exit_n <= csr_write_value[LCR_FADE_EXIT_N_LSB+:16];
          csr_grace       <= csr_write_value[LCR_GRACE_LSB+:16];
        end
        WORD_HOLD_CFG:   csr_hold_limit <= csr_write_value[LCR_HOLD_LIMIT_W-1:0];
        WORD_FLL_CFG: begin
          csr_fll_win_first <= csr_write_value[LCR_FLL_WIN_FIRST_LSB+:4];
          csr_fll_win       <= csr_write_value[LCR_FLL_WIN_LSB+:4];
          csr_fll_gain_sh   <= csr_write_value[LCR_FLL_GAIN_SH_LSB+:4];
          csr_fll_handoff_n <= csr_write_value[LCR_FLL_HANDOFF_N_LSB+:4];
          csr_fll_gate      <= csr_write_value[LCR_FLL_GATE_LSB+:8];
        end
        WORD_FLL_THRESH: csr_fll_thresh <= csr_write_value;
        WORD_FREQ_CLAMP: csr_freq_clamp <= csr_write_value;
        default:         ;
      endcase
    end
  end

  // read back
  always @(*) begin
    csr_shadow_word = 32'd0;
    case (csr_read_addr)
      WORD_LOOP_CFG: begin
        csr_shadow_word[LCR_LOOP_DET_LINEAR]  = csr_det_linear;
        csr_shadow_word[LCR_LOOP_FLL_DISABLE] = csr_fll_disable;
        csr_shadow_word[LCR_LOOP_GEAR_LSB+:2] = csr_gear;
      end
      WORD_KP_ACQ: begin
        csr_shadow_word[LCR_K_MANT_LSB+:LCR_KMANT_W] = csr_kp_acq_mant;
        csr_shadow_word[LCR_K_EXP_LSB+:LCR_KEXP_W]   = csr_kp_acq_exp;
      end
      WORD_KI_ACQ: begin
        csr_shadow_word[LCR_K_MANT_LSB+:LCR_KMANT_W] = csr_ki_acq_mant;
        csr_shadow_word[LCR_K_EXP_LSB+:LCR_KEXP_W]   = csr_ki_acq_exp;
      end
      WORD_KP_TRK: begin
        csr_shadow_word[LCR_K_MANT_LSB+:LCR_KMANT_W] = csr_kp_trk_mant;
        csr_shadow_word[LCR_K_EXP_LSB+:LCR_KEXP_W]   = csr_kp_trk_exp;
      end
      WORD_KI_TRK: begin
        csr_shadow_word[LCR_K_MANT_LSB+:LCR_KMANT_W] = csr_ki_trk_mant;
        csr_shadow_word[LCR_K_EXP_LSB+:LCR_KEXP_W]   = csr_ki_trk_exp;
      end
      WORD_COMP: csr_shadow_word[LCR_COMPM_W-1:0] = csr_comp_m;
      WORD_GEAR_DWELL: csr_shadow_word[15:0] = csr_gear_dwell;
      WORD_ACQ_TIMEOUT: csr_shadow_word[23:0] = csr_acq_timeout;
      WORD_UNLOCK_N: csr_shadow_word[15:0] = csr_unlock_n;
      WORD_AGC_TARGET: csr_shadow_word[LCR_LOG_W-1:0] = csr_agc_target;
      WORD_AGC_LOOP: begin
        csr_shadow_word[LCR_AGC_MU_ACQ_LSB+:4] = csr_agc_mu_acq;
        csr_shadow_word[LCR_AGC_MU_TRK_LSB+:4] = csr_agc_mu_trk;
        csr_shadow_word[LCR_AGC_TOL_LSB+:8] = csr_agc_tol;
        csr_shadow_word[LCR_AGC_SETTLE_LSB+:16] = csr_agc_settle_n;
      end
      WORD_LOCK_CFG: begin
        csr_shadow_word[LCR_LOCK_SH_LSB+:4]  = csr_lock_sh;
        csr_shadow_word[LCR_SLIP_SH_LSB+:4]  = csr_slip_sh;
        csr_shadow_word[LCR_LOCK_ON_LSB+:8]  = csr_lock_on;
        csr_shadow_word[LCR_LOCK_OFF_LSB+:8] = csr_lock_off;
      end
      WORD_DECIDE_CFG: begin
        csr_shadow_word[LCR_SOFT_SCALE_LSB+:8] = csr_soft_scale;
        csr_shadow_word[LCR_ERASE_THR_LSB+:4]  = csr_erase_thr;
      end
      WORD_FADE_CFG: begin
        csr_shadow_word[LCR_FADE_DEPTH_LSB+:8]  = csr_fade_depth;
        csr_shadow_word[LCR_FADE_HYST_LSB+:8]   = csr_fade_hyst;
        csr_shadow_word[LCR_FADE_AVG_SH_LSB+:4] = csr_fade_avg_sh;
        csr_shadow_word[LCR_FADE_REF_SH_LSB+:4] = csr_fade_ref_sh;
      end
      WORD_FADE_EXIT: begin
        csr_shadow_word[LCR_FADE_EXIT_N_LSB+:16] = csr_fade_exit_n;
        csr_shadow_word[LCR_GRACE_LSB+:16] = csr_grace;
      end
      WORD_HOLD_CFG: csr_shadow_word[LCR_HOLD_LIMIT_W-1:0] = csr_hold_limit;
      WORD_FLL_CFG: begin
        csr_shadow_word[LCR_FLL_WIN_FIRST_LSB+:4] = csr_fll_win_first;
        csr_shadow_word[LCR_FLL_WIN_LSB+:4] = csr_fll_win;
        csr_shadow_word[LCR_FLL_GAIN_SH_LSB+:4] = csr_fll_gain_sh;
        csr_shadow_word[LCR_FLL_HANDOFF_N_LSB+:4] = csr_fll_handoff_n;
        csr_shadow_word[LCR_FLL_GATE_LSB+:8] = csr_fll_gate;
      end
      WORD_FLL_THRESH: csr_shadow_word = csr_fll_thresh;
      WORD_FREQ_CLAMP: csr_shadow_word = csr_freq_clamp;
      default: ;
    endcase
  end

endmodule
