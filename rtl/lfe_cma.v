// Polarization tap adaptation. Four symbol pairs of every block give a constant-modulus
// gradient per butterfly row, which lands on wide tap accumulators at edge 8, so the
// butterfly of block n + 6 is the first to use the gradient of block n. The mode rules,
// the starting taps, the FROZEN load from the CSR and the singularity re-init act on the
// same accumulators, and the convergence flag and the latched output gate sit beside them.

module lfe_cma (
    clk,
    rst_n,
    ing_valid_s2,
    ing_commit_s2,
    ing_smp_s2,
    pol_valid_s5,
    pol_prev_valid_s5,
    pol_zx_s5,
    pol_zy_s5,
    lvl_norm_mant,
    lvl_norm_exp,
    lvl_tap0,
    lvl_y_gt_x,
    tim_locked,
    seq_state,
    seq_hold,
    seq_tap_init,
    seq_cma_run,
    seq_gate_clear,
    csr_mode_cfg,
    csr_cma_cfg,
    csr_conv_cfg,
    csr_sing_cfg,
    csr_taps,
    cma_taps,
    cma_mode,
    cma_converged,
    cma_converged_rise,
    cma_gate_open,
    cma_singular
);

  parameter LANES = 32;

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input ing_valid_s2;
  input ing_commit_s2;
  input [64*LANES-1:0] ing_smp_s2;

  input pol_valid_s5;
  input pol_prev_valid_s5;
  input [16*LANES-1:0] pol_zx_s5;
  input [16*LANES-1:0] pol_zy_s5;

  input [LFE_NORM_MANT_W-1:0] lvl_norm_mant;
  input [LFE_NORM_EXP_W-1:0] lvl_norm_exp;
  input [LFE_TAP_W-1:0] lvl_tap0;
  input lvl_y_gt_x;

  input tim_locked;
  input [LFE_STATE_W-1:0] seq_state;
  input seq_hold;
  input seq_tap_init;
  input seq_cma_run;
  input seq_gate_clear;

  // The shadow buses come whole, reserved bits included.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] csr_mode_cfg;
  input [31:0] csr_cma_cfg;
  input [31:0] csr_conv_cfg;
  input [31:0] csr_sing_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input [4*LFE_CTAP_W-1:0] csr_taps;

  output [4*LFE_CTAP_W-1:0] cma_taps;
  output [LFE_MODE_W-1:0] cma_mode;
  output cma_converged;
  output cma_converged_rise;
  output reg cma_gate_open;
  output cma_singular;

  // unit-local widths
  localparam integer SCALED_W = 10;
  localparam integer SCALE_SHIFT = 7;
  localparam integer GRAD_W = 31;
  localparam integer DISP_W = 25;
  localparam integer STAT_W = 26;
  localparam integer DEN_W = 25;
  localparam integer Q_W = 10;
  localparam integer Q_FRAC = 8;
  localparam integer REF_W = 12;
  localparam integer KEXP_W = 5;
  localparam integer KSHIFT_W = 4;
  localparam integer ACC_FRAC = 10;
  localparam integer ACC_W = LFE_TAP_W + ACC_FRAC;
  localparam integer SHIFT_W = 5;
  localparam integer GRAD_SCALE = ACC_FRAC + 6;
  localparam integer ROUND_W = GRAD_W - GRAD_SCALE + 1;
  localparam integer WIDE_W = GRAD_W + 1 + GRAD_SCALE;
  localparam integer STEP_W = ACC_W + 2;
  localparam [SHIFT_W-1:0] ROUND_FROM = GRAD_SCALE[SHIFT_W-1:0];
  localparam integer MU_W = 4;
  localparam integer FRAC_W = 8;
  localparam integer COUNT_W = 16;
  localparam integer EARLY_W = 3 + 3 * MU_W;
  localparam integer LATE_W = 2 * MU_W + 32 + COUNT_W;
  localparam integer LANE_W = 2 * LFE_SMP_W;

  localparam signed [ACC_W-1:0] ACC_HALF = 1 <<< (ACC_FRAC - 1);
  localparam signed [ACC_W-1:0] ACC_MAX = (2048 <<< ACC_FRAC) - 1;
  localparam signed [ACC_W-1:0] ACC_MIN = -(2047 <<< ACC_FRAC);
  localparam signed [LFE_TAP_W-1:0] TAP_MIN = -2047;

  localparam [EARLY_W-1:0] RST_EARLY = {
    LFE_RST_CMA_CFG[LFE_CMA_MU_SEP_LSB+:MU_W],
    LFE_RST_CMA_CFG[LFE_CMA_MU_TRK_LSB+:MU_W],
    LFE_RST_CMA_CFG[LFE_CMA_MU_ACQ_LSB+:MU_W],
    LFE_RST_MODE_CFG[LFE_MODE_GATE_POL],
    LFE_RST_MODE_CFG[LFE_MODE_LSB+:LFE_MODE_W]
  };
  localparam [LATE_W-1:0] RST_LATE = {
    LFE_RST_SING_CFG[LFE_SING_COUNT_LSB+:COUNT_W],
    LFE_RST_CONV_CFG,
    LFE_RST_CMA_CFG[LFE_CMA_CONV_SH_LSB+:MU_W],
    LFE_RST_CMA_CFG[LFE_CMA_SEP_SH_LSB+:MU_W]
  };

  // pair lanes: current Q_j = j N / 4 and the lane before it
  function integer pair_lane;
    input integer pair;
    begin
      pair_lane = pair * LANES / 4;
    end
  endfunction

  // active copies of the shadow fields
  wire [EARLY_W-1:0] early_shadow = {
    csr_cma_cfg[LFE_CMA_MU_SEP_LSB+:MU_W],
    csr_cma_cfg[LFE_CMA_MU_TRK_LSB+:MU_W],
    csr_cma_cfg[LFE_CMA_MU_ACQ_LSB+:MU_W],
    csr_mode_cfg[LFE_MODE_GATE_POL],
    csr_mode_cfg[LFE_MODE_LSB+:LFE_MODE_W]
  };
  wire [LATE_W-1:0] late_shadow = {
    csr_sing_cfg[LFE_SING_COUNT_LSB+:COUNT_W],
    csr_conv_cfg,
    csr_cma_cfg[LFE_CMA_CONV_SH_LSB+:MU_W],
    csr_cma_cfg[LFE_CMA_SEP_SH_LSB+:MU_W]
  };

  // Each field is read at one stage, from either the active or the used copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EARLY_W-1:0] early_active;
  wire [EARLY_W-1:0] early_used;
  wire [FRAC_W-1:0] frac_active;
  wire [FRAC_W-1:0] frac_used;
  wire [LATE_W-1:0] late_active;
  wire [LATE_W-1:0] late_used;
  /* verilator lint_on UNUSEDSIGNAL */

  reg commit_s3;
  reg commit_s4;
  reg commit_s5;
  reg commit_s6;
  reg commit_s7;

  lcr_commit_reg #(
      .WIDTH      (EARLY_W),
      .RESET_VALUE(RST_EARLY)
  ) u_early (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(ing_commit_s2),
      .shadow(early_shadow),
      .active(early_active),
      .used  (early_used)
  );

  lcr_commit_reg #(
      .WIDTH      (FRAC_W),
      .RESET_VALUE(LFE_RST_SING_CFG[LFE_SING_FRAC_LSB+:FRAC_W])
  ) u_frac (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s4),
      .shadow(csr_sing_cfg[LFE_SING_FRAC_LSB+:FRAC_W]),
      .active(frac_active),
      .used  (frac_used)
  );

  lcr_commit_reg #(
      .WIDTH      (LATE_W),
      .RESET_VALUE(RST_LATE)
  ) u_late (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s7),
      .shadow(late_shadow),
      .active(late_active),
      .used  (late_used)
  );

  // MODE 3 acts as FROZEN
  function [LFE_MODE_W-1:0] mode_of;
    input [LFE_MODE_W-1:0] field;
    begin
      mode_of = field == LFE_MODE_SINGLE || field == LFE_MODE_DUAL ? field : LFE_MODE_FROZEN;
    end
  endfunction

  wire [LFE_MODE_W-1:0] mode_active = mode_of(early_active[0+:LFE_MODE_W]);
  wire [LFE_MODE_W-1:0] mode_next = mode_of(early_used[0+:LFE_MODE_W]);
  wire gate_pol = early_active[LFE_MODE_W];
  wire [MU_W-1:0] mu_acq = early_used[3+:MU_W];
  wire [MU_W-1:0] mu_trk = early_used[3+MU_W+:MU_W];
  wire [MU_W-1:0] mu_sep = early_used[3+2*MU_W+:MU_W];
  wire [3:0] sep_sh = late_used[0+:MU_W];
  wire [7:0] rho_on_field = late_active[2*MU_W+LFE_CONV_RHO_ON_LSB+:8];
  wire [7:0] rho_off_field = late_active[2*MU_W+LFE_CONV_RHO_OFF_LSB+:8];

  wire [3:0] conv_sh = late_used[MU_W+:MU_W];
  wire [3:0] conv_sh_active = late_active[MU_W+:MU_W];
  wire [15:0] disp_cfg = late_active[2*MU_W+:16];
  wire [COUNT_W-1:0] count_limit = late_used[2*MU_W+32+:COUNT_W];

  wire single_active = mode_active == LFE_MODE_SINGLE;
  wire single_next = mode_next == LFE_MODE_SINGLE;
  wire dual_next = mode_next == LFE_MODE_DUAL;
  wire dual_active = mode_active == LFE_MODE_DUAL;

  // slot flags
  reg sep_s3;
  reg sep_s4;
  reg sep_s5;
  reg valid_s6;
  reg valid_s7;
  reg all_used_s6;
  reg all_used_s7;
  reg any_used_s6;
  reg any_used_s7;

  wire [3:0] use_s5;

  genvar j;
  generate
    for (j = 0; j < 4; j = j + 1) begin : g_use
      if (pair_lane(j) >= 5) begin : g_far
        assign use_s5[j] = pol_valid_s5;
      end else begin : g_near
        assign use_s5[j] = pol_valid_s5 && pol_prev_valid_s5;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s3   <= 1'b0;
      sep_s3      <= 1'b0;
      sep_s4      <= 1'b0;
      sep_s5      <= 1'b0;
      commit_s4   <= 1'b0;
      commit_s5   <= 1'b0;
      commit_s6   <= 1'b0;
      commit_s7   <= 1'b0;
      valid_s6    <= 1'b0;
      valid_s7    <= 1'b0;
      all_used_s6 <= 1'b0;
      all_used_s7 <= 1'b0;
      any_used_s6 <= 1'b0;
      any_used_s7 <= 1'b0;
    end else begin
      commit_s3   <= ing_commit_s2;
      sep_s3      <= dual_next;
      sep_s4      <= sep_s3;
      sep_s5      <= sep_s4;
      commit_s4   <= commit_s3;
      commit_s5   <= commit_s4;
      commit_s6   <= commit_s5;
      commit_s7   <= commit_s6;
      valid_s6    <= pol_valid_s5;
      valid_s7    <= valid_s6;
      all_used_s6 <= &use_s5;
      all_used_s7 <= all_used_s6;
      any_used_s6 <= |use_s5;
      any_used_s7 <= any_used_s6;
    end
  end

  // step pipeline: h = MU + E + 1 and MU_SEP of each block
  reg [MU_W-1:0] mu_sep_s3;
  reg [MU_W-1:0] mu_sep_s4;
  reg [MU_W-1:0] mu_sep_s5;
  reg [SHIFT_W-1:0] shift_s3;
  reg [SHIFT_W-1:0] shift_s4;
  reg [SHIFT_W-1:0] shift_s5;
  reg [SHIFT_W-1:0] shift_s6;
  reg [SHIFT_W-1:0] shift_s7;

  wire [MU_W-1:0] mu_block = cma_converged ? mu_trk : mu_acq;

  always @(posedge clk) begin
    shift_s3  <= {1'b0, mu_block} + {1'b0, lvl_norm_exp} + 1'b1;
    mu_sep_s3 <= mu_sep;
    mu_sep_s4 <= mu_sep_s3;
    mu_sep_s5 <= mu_sep_s4;
    shift_s4  <= shift_s3;
    shift_s5  <= shift_s4;
    shift_s6  <= shift_s5;
    shift_s7  <= shift_s6;
  end

  // edges 3 to 5: samples of the four pairs, scaled and reference-weighted
  wire [2*Q_W-1:0] q_x;
  wire [2*Q_W-1:0] q_y;
  wire [KEXP_W-1:0] kexp_x;
  wire [KEXP_W-1:0] kexp_y;
  wire [1:0] kvalid;
  wire [16*SCALED_W-1:0] x_s5;
  wire [16*SCALED_W-1:0] y_s5;
  wire [8*LANE_W-1:0] zx_s5;
  wire [8*LANE_W-1:0] zy_s5;
  wire [32*REF_W-1:0] ref_row_x_s5;
  wire [32*REF_W-1:0] ref_row_y_s5;

  lfe_cma_input #(
      .LANES      (LANES),
      .SMP_W      (LFE_SMP_W),
      .MANT_W     (LFE_NORM_MANT_W),
      .SCALED_W   (SCALED_W),
      .SCALE_SHIFT(SCALE_SHIFT),
      .Q_W        (Q_W),
      .Q_FRAC     (Q_FRAC),
      .REF_W      (REF_W),
      .MU_W       (MU_W)
  ) u_input (
      .clk          (clk),
      .ing_smp_s2   (ing_smp_s2),
      .lvl_norm_mant(lvl_norm_mant),
      .q_x          (q_x),
      .q_y          (q_y),
      .sep_s4       (sep_s4),
      .mu_sep_s4    (mu_sep_s4),
      .pol_zx_s5    (pol_zx_s5),
      .pol_zy_s5    (pol_zy_s5),
      .x_s5         (x_s5),
      .y_s5         (y_s5),
      .ref_row_x_s5 (ref_row_x_s5),
      .ref_row_y_s5 (ref_row_y_s5),
      .zx_s5        (zx_s5),
      .zy_s5        (zy_s5)
  );

  // k shift of each row, s - round(log2 |q|^2) + MU_SEP: {on, left, amount}, off past 15
  function [KSHIFT_W+1:0] k_shift;
    input [KEXP_W-1:0] kexp;
    input valid;
    input enable;
    input [MU_W-1:0] mu_extra;
    reg signed [KEXP_W+1:0] total;
    // A shift past 15 turns the term off, so four bits of the magnitude remain.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [KEXP_W+1:0] magnitude;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      total = $signed({kexp[KEXP_W-1], kexp[KEXP_W-1], kexp}) + $signed({3'b000, mu_extra});
      magnitude = total < 0 ? -total : total;
      if (!enable || !valid || total > 15) begin
        k_shift = {(KSHIFT_W + 2) {1'b0}};
      end else begin
        k_shift = {1'b1, total < 0, magnitude[KSHIFT_W-1:0]};
      end
    end
  endfunction

  wire [KSHIFT_W+1:0] kshift_x_s5 = k_shift(kexp_x, kvalid[0], sep_s5, mu_sep_s5);
  wire [KSHIFT_W+1:0] kshift_y_s5 = k_shift(kexp_y, kvalid[1], sep_s5, mu_sep_s5);

  // edges 6 and 7: gradient of each row
  wire [2*GRAD_W-1:0] grad_a_s7;
  wire [2*GRAD_W-1:0] grad_b_s7;
  wire [2*GRAD_W-1:0] grad_c_s7;
  wire [2*GRAD_W-1:0] grad_d_s7;
  wire [  DISP_W-1:0] disp_x_s7;
  wire [  DISP_W-1:0] disp_y_s7;
  wire [2*STAT_W-1:0] num_x_s7;
  wire [2*STAT_W-1:0] num_y_s7;
  wire [   DEN_W-1:0] den_x_s7;
  wire [   DEN_W-1:0] den_y_s7;

  lfe_cma_row #(
      .MODULUS_LOG2(LFE_CMA_R_LOG2),
      .SMP_W       (LFE_SMP_W),
      .SCALED_W    (SCALED_W),
      .REF_W       (REF_W),
      .KSHIFT_W    (KSHIFT_W),
      .GRAD_W      (GRAD_W),
      .DISP_W      (DISP_W),
      .STAT_W      (STAT_W),
      .DEN_W       (DEN_W)
  ) u_row_x (
      .clk      (clk),
      .z_s5     (zx_s5),
      .x_s5     (x_s5),
      .y_s5     (y_s5),
      .ref_x_s5 (ref_row_x_s5[0+:16*REF_W]),
      .ref_y_s5 (ref_row_x_s5[16*REF_W+:16*REF_W]),
      .use_s5   (use_s5),
      .sep_s5   (kshift_x_s5[KSHIFT_W+1]),
      .kleft_s5 (kshift_x_s5[KSHIFT_W]),
      .kshift_s5(kshift_x_s5[KSHIFT_W-1:0]),
      .grad_x_s7(grad_a_s7),
      .grad_y_s7(grad_b_s7),
      .disp_s7  (disp_x_s7),
      .num_s7   (num_x_s7),
      .den_s7   (den_x_s7)
  );

  lfe_cma_row #(
      .MODULUS_LOG2(LFE_CMA_R_LOG2),
      .SMP_W       (LFE_SMP_W),
      .SCALED_W    (SCALED_W),
      .REF_W       (REF_W),
      .KSHIFT_W    (KSHIFT_W),
      .GRAD_W      (GRAD_W),
      .DISP_W      (DISP_W),
      .STAT_W      (STAT_W),
      .DEN_W       (DEN_W)
  ) u_row_y (
      .clk      (clk),
      .z_s5     (zy_s5),
      .x_s5     (x_s5),
      .y_s5     (y_s5),
      .ref_x_s5 (ref_row_y_s5[0+:16*REF_W]),
      .ref_y_s5 (ref_row_y_s5[16*REF_W+:16*REF_W]),
      .use_s5   (use_s5),
      .sep_s5   (kshift_y_s5[KSHIFT_W+1]),
      .kleft_s5 (kshift_y_s5[KSHIFT_W]),
      .kshift_s5(kshift_y_s5[KSHIFT_W-1:0]),
      .grad_x_s7(grad_c_s7),
      .grad_y_s7(grad_d_s7),
      .disp_s7  (disp_y_s7),
      .num_s7   (num_y_s7),
      .den_s7   (den_y_s7)
  );

  // edge 8: step = rnd(G * 2^16, h), taken as (G + 2^(h - 17)) * 2^16 >>> h
  // so that the rounding add stays on the narrow sum.
  reg [ROUND_W-1:0] round_s7;

  always @(posedge clk) begin
    if (shift_s6 > ROUND_FROM) begin
      round_s7 <= {{(ROUND_W - 1) {1'b0}}, 1'b1} << (shift_s6 - ROUND_FROM - 1'b1);
    end else begin
      round_s7 <= {ROUND_W{1'b0}};
    end
  end

  localparam signed [WIDE_W-1:0] STEP_MAX = (1 <<< (STEP_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] STEP_MIN = -(1 <<< (STEP_W - 1));
  localparam signed [STEP_W:0] SUM_MAX = {{(STEP_W + 1 - ACC_W) {ACC_MAX[ACC_W-1]}}, ACC_MAX};
  localparam signed [STEP_W:0] SUM_MIN = {{(STEP_W + 1 - ACC_W) {ACC_MIN[ACC_W-1]}}, ACC_MIN};

  function signed [STEP_W-1:0] tap_step;
    input signed [GRAD_W-1:0] grad;
    input [ROUND_W-1:0] round_bit;
    input [SHIFT_W-1:0] shift;
    reg signed [  GRAD_W:0] rounded;
    reg signed [WIDE_W-1:0] wide;
    reg signed [WIDE_W-1:0] shifted;
    begin
      rounded = {grad[GRAD_W-1], grad} + {{(GRAD_W + 1 - ROUND_W) {1'b0}}, round_bit};
      wide = {rounded, {GRAD_SCALE{1'b0}}};
      shifted = wide >>> shift;
      if (shifted > STEP_MAX) begin
        tap_step = STEP_MAX[STEP_W-1:0];
      end else if (shifted < STEP_MIN) begin
        tap_step = STEP_MIN[STEP_W-1:0];
      end else begin
        tap_step = shifted[STEP_W-1:0];
      end
    end
  endfunction

  function signed [ACC_W-1:0] tap_add;
    input signed [ACC_W-1:0] acc_now;
    input signed [STEP_W-1:0] step;
    reg signed [STEP_W:0] sum;
    begin
      sum = {{(STEP_W + 1 - ACC_W) {acc_now[ACC_W-1]}}, acc_now} + {step[STEP_W-1], step};
      if (sum > SUM_MAX) begin
        tap_add = ACC_MAX;
      end else if (sum < SUM_MIN) begin
        tap_add = ACC_MIN;
      end else begin
        tap_add = sum[ACC_W-1:0];
      end
    end
  endfunction

  function signed [ACC_W-1:0] tap_load;
    input signed [LFE_TAP_W-1:0] tap;
    begin
      tap_load = {(tap < TAP_MIN ? TAP_MIN : tap), {ACC_FRAC{1'b0}}} + ACC_HALF;
    end
  endfunction

  // tap accumulators, components a_I a_Q b_I b_Q c_I c_Q d_I d_Q
  reg [8*ACC_W-1:0] acc;
  reg [8*LFE_TAP_W-1:0] held;
  reg [8*LFE_TAP_W-1:0] shown;
  reg [8*LFE_TAP_W-1:0] start;
  reg [8*LFE_TAP_W-1:0] loaded;
  reg [8*ACC_W-1:0] acc_next;
  reg [8*GRAD_W-1:0] grad_all;
  wire [LFE_TAP_W-1:0] zero_tap = {LFE_TAP_W{1'b0}};
  wire [4*LFE_TAP_W-1:0] complement_taps = {
    -acc[ACC_W+ACC_FRAC+:LFE_TAP_W],
    acc[ACC_FRAC+:LFE_TAP_W],
    acc[3*ACC_W+ACC_FRAC+:LFE_TAP_W],
    -acc[2*ACC_W+ACC_FRAC+:LFE_TAP_W]
  };
  integer part;

  // Gradients in flight were formed on the taps before a load or re-init, so a load drops
  // them, as does a block formed in FROZEN.
  reg [7:3] gradient_ok;

  wire idle = seq_state == LFE_ST_IDLE;
  wire frozen_load = ing_commit_s2 && mode_next == LFE_MODE_FROZEN;
  wire fire;
  wire land = valid_s7 && any_used_s7 && gradient_ok[7] && seq_cma_run && !seq_hold;
  wire land_x = land && (single_next || dual_next) && !fire;
  wire land_y = land && dual_next;
  wire rule_clear = idle || seq_tap_init || frozen_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gradient_ok <= 5'b00000;
    end else if (rule_clear || fire) begin
      gradient_ok <= 5'b00000;
    end else begin
      gradient_ok <= {gradient_ok[6:3], mode_next != LFE_MODE_FROZEN};
    end
  end

  always @* begin
    for (part = 0; part < 8; part = part + 1) begin
      held[part*LFE_TAP_W+:LFE_TAP_W]   = acc[part*ACC_W+ACC_FRAC+:LFE_TAP_W];
      loaded[part*LFE_TAP_W+:LFE_TAP_W] = csr_taps[part*LFE_TAP_W+:LFE_TAP_W];
    end

    // presented taps: the complement in SINGLE
    shown = single_active ? {complement_taps, held[0+:4*LFE_TAP_W]} : held;

    // starting taps
    if (lvl_y_gt_x) begin
      start = {zero_tap, zero_tap, zero_tap, lvl_tap0, zero_tap, lvl_tap0, zero_tap, zero_tap};
    end else begin
      start = {zero_tap, lvl_tap0, zero_tap, zero_tap, zero_tap, zero_tap, zero_tap, lvl_tap0};
    end

    grad_all = {grad_d_s7, grad_c_s7, grad_b_s7, grad_a_s7};

    for (part = 0; part < 8; part = part + 1) begin
      acc_next[part*ACC_W+:ACC_W] = acc[part*ACC_W+:ACC_W];
      if (idle) begin
        acc_next[part*ACC_W+:ACC_W] = tap_load(zero_tap);
      end else if (seq_tap_init) begin
        acc_next[part*ACC_W+:ACC_W] = tap_load(start[part*LFE_TAP_W+:LFE_TAP_W]);
      end else if (frozen_load) begin
        acc_next[part*ACC_W+:ACC_W] = tap_load(loaded[part*LFE_TAP_W+:LFE_TAP_W]);
      end else if (part >= 4 && (single_active || fire)) begin
        acc_next[part*ACC_W+:ACC_W] = tap_load(complement_taps[(part-4)*LFE_TAP_W+:LFE_TAP_W]);
      end else if (part < 4 ? land_x : land_y) begin
        acc_next[part*ACC_W+:ACC_W] = tap_add(
            acc[part*ACC_W+:ACC_W], tap_step(grad_all[part*GRAD_W+:GRAD_W], round_s7, shift_s7));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= {8{ACC_HALF}};
    end else begin
      acc <= acc_next;
    end
  end

  assign cma_taps = shown;
  assign cma_mode = mode_active;

  // singularity monitor
  lfe_cma_sing #(
      .TAP_W  (LFE_TAP_W),
      .FRAC_W (FRAC_W),
      .COUNT_W(COUNT_W)
  ) u_sing (
      .clk         (clk),
      .rst_n       (rst_n),
      .taps        (shown),
      .valid_s2    (ing_valid_s2),
      .frac_s4     (frac_used),
      .clear       (rule_clear),
      .dual        (dual_next),
      .count_enable(seq_cma_run && !seq_hold),
      .count_limit (count_limit),
      .fire        (fire),
      .singular    (cma_singular)
  );

  // separation averages and reference
  wire stats_clear = idle || seq_tap_init;
  wire stats_update = valid_s7 && all_used_s7 && seq_cma_run && !seq_hold;
  wire [1:0] rho_on;
  wire [1:0] rho_off;

  lfe_cma_sep #(
      .STAT_W(STAT_W),
      .DEN_W (DEN_W),
      .Q_W   (Q_W),
      .KEXP_W(KEXP_W)
  ) u_sep (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (stats_clear),
      .update       (stats_update),
      .num_x_s7     (num_x_s7),
      .num_y_s7     (num_y_s7),
      .den_x_s7     (den_x_s7),
      .den_y_s7     (den_y_s7),
      .sep_sh       (sep_sh),
      .conv_sh      (conv_sh),
      .rho_on_field (rho_on_field),
      .rho_off_field(rho_off_field),
      .q_x          (q_x),
      .q_y          (q_y),
      .kexp_x       (kexp_x),
      .kexp_y       (kexp_y),
      .kvalid       (kvalid),
      .rho_on       (rho_on),
      .rho_off      (rho_off)
  );

  // convergence flag
  lfe_cma_conv #(
      .DISP_W(DISP_W)
  ) u_conv (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (stats_clear),
      .update        (stats_update),
      .dual_s7       (dual_next),
      .disp_x_s7     (disp_x_s7),
      .disp_y_s7     (disp_y_s7),
      .conv_sh       (conv_sh),
      .conv_sh_active(conv_sh_active),
      .dual          (dual_active),
      .disp_cfg      (disp_cfg),
      .rho_on        (rho_on),
      .rho_off       (rho_off),
      .converged     (cma_converged),
      .converged_rise(cma_converged_rise)
  );

  // output gate, latched until the sequencer clears it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_gate_open <= 1'b0;
    end else if (seq_gate_clear) begin
      cma_gate_open <= 1'b0;
    end else if (tim_locked && seq_state == LFE_ST_T_TRACK && (!gate_pol || cma_converged)) begin
      cma_gate_open <= 1'b1;
    end
  end

endmodule
