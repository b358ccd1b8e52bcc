// Shadow registers and tap shadows of lfe_csr, with their read-back mux

module lfe_csr_shadow (
    input clk,
    input rst_n,

    input [31:0] pwdata,
    input [31:0] csr_byte_mask,
    input        csr_write_done,
    input [14:0] csr_sel_config,
    input [ 3:0] csr_sel_tap,
    input [95:0] cma_taps,

    output        csr_mode_frozen,
    output [31:0] csr_shadow_word,

    output [31:0] csr_mode_cfg,
    output [31:0] csr_tkp_acq,
    output [31:0] csr_tki_acq,
    output [31:0] csr_tkp_trk,
    output [31:0] csr_tki_trk,
    output [31:0] csr_tlock_cfg,
    output [31:0] csr_tdwell,
    output [31:0] csr_level_cfg,
    output [31:0] csr_fade_cfg,
    output [31:0] csr_hold_cfg,
    output [31:0] csr_deskew,
    output [31:0] csr_dc_cfg,
    output [31:0] csr_cma_cfg,
    output [31:0] csr_conv_cfg,
    output [31:0] csr_sing_cfg,
    output [95:0] csr_taps
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CONFIG_NUM = 15;
  localparam integer TAP_NUM = 4;

  // field masks
  localparam [31:0] MASK_MODE_CFG = (32'h3 << LFE_MODE_LSB) | (32'h1 << LFE_MODE_GATE_POL) |
      (32'h3 << LFE_MODE_MAX_STEP_LSB) | (32'h3 << LFE_MODE_GEAR_LSB);
  localparam [31:0] MASK_GAIN = (32'hFFF << LFE_K_MANT_LSB) | (32'h1F << LFE_K_EXP_LSB);
  localparam [31:0] MASK_TLOCK_CFG = (32'hF << LFE_TLOCK_SH_LSB) |
      (32'hFF << LFE_TLOCK_ON_LSB) | (32'hFF << LFE_TLOCK_OFF_LSB);
  localparam [31:0] MASK_TDWELL = (32'hFFFF << LFE_TDWELL_DWELL_LSB) |
      (32'hFFFF << LFE_TDWELL_UNLOCK_LSB);
  localparam [31:0] MASK_LEVEL_CFG = (32'hF << LFE_LEVEL_SH_FAST_LSB) |
      (32'hF << LFE_LEVEL_SH_SLOW_LSB) | (32'hFF << LFE_LEVEL_TOL_LSB) |
      (32'hFFFF << LFE_LEVEL_SETTLE_LSB);
  localparam [31:0] MASK_FADE_CFG = (32'hFF << LFE_FADE_DEPTH_LSB) |
      (32'hFF << LFE_FADE_HYST_LSB) | (32'hF << LFE_FADE_REF_SH_LSB) |
      (32'hFFF << LFE_FADE_GRACE_LSB);
  localparam [31:0] MASK_HOLD_CFG = (32'h1 << LFE_HOLD_LIMIT_W) - 32'h1;
  localparam [31:0] MASK_DESKEW = (32'h7 << LFE_DESKEW_XI_LSB) | (32'h7 << LFE_DESKEW_XQ_LSB) |
      (32'h7 << LFE_DESKEW_YI_LSB) | (32'h7 << LFE_DESKEW_YQ_LSB);
  localparam [31:0] MASK_DC_CFG = (32'hF << LFE_DC_SH_LSB) | (32'h1 << LFE_DC_ENABLE);
  localparam [31:0] MASK_CMA_CFG = (32'hF << LFE_CMA_MU_ACQ_LSB) |
      (32'hF << LFE_CMA_MU_TRK_LSB) | (32'hF << LFE_CMA_MU_SEP_LSB) |
      (32'hF << LFE_CMA_SEP_SH_LSB) | (32'hF << LFE_CMA_CONV_SH_LSB);
  localparam [31:0] MASK_CONV_CFG = (32'hFF << LFE_CONV_DISP_ON_LSB) |
      (32'hFF << LFE_CONV_DISP_OFF_LSB) | (32'hFF << LFE_CONV_RHO_ON_LSB) |
      (32'hFF << LFE_CONV_RHO_OFF_LSB);
  localparam [31:0] MASK_SING_CFG = (32'hFF << LFE_SING_FRAC_LSB) |
      (32'hFFFF << LFE_SING_COUNT_LSB);

  // MODE_CFG lowest, in address order
  localparam [32*CONFIG_NUM-1:0] CONFIG_MASK = {
    MASK_SING_CFG,
    MASK_CONV_CFG,
    MASK_CMA_CFG,
    MASK_DC_CFG,
    MASK_DESKEW,
    MASK_HOLD_CFG,
    MASK_FADE_CFG,
    MASK_LEVEL_CFG,
    MASK_TDWELL,
    MASK_TLOCK_CFG,
    MASK_GAIN,
    MASK_GAIN,
    MASK_GAIN,
    MASK_GAIN,
    MASK_MODE_CFG
  };

  localparam [32*CONFIG_NUM-1:0] CONFIG_RESET = {
    LFE_RST_SING_CFG,
    LFE_RST_CONV_CFG,
    LFE_RST_CMA_CFG,
    LFE_RST_DC_CFG,
    LFE_RST_DESKEW,
    LFE_RST_HOLD_CFG,
    LFE_RST_FADE_CFG,
    LFE_RST_LEVEL_CFG,
    LFE_RST_TDWELL,
    LFE_RST_TLOCK_CFG,
    LFE_RST_TKI_TRK,
    LFE_RST_TKP_TRK,
    LFE_RST_TKI_ACQ,
    LFE_RST_TKP_ACQ,
    LFE_RST_MODE_CFG
  };

  reg  [32*CONFIG_NUM-1:0] config_value;
  reg  [ 4*LFE_CTAP_W-1:0] tap_value;
  wire [   32*TAP_NUM-1:0] tap_word;

  // configuration shadows
  genvar index;
  generate
    for (index = 0; index < CONFIG_NUM; index = index + 1) begin : g_config
      localparam [31:0] MASK = CONFIG_MASK[32*index+:32];
      localparam [31:0] RESET = CONFIG_RESET[32*index+:32];
      wire [31:0] old_value = config_value[32*index+:32];
      wire [31:0] new_value = ((old_value & ~csr_byte_mask) | (pwdata & csr_byte_mask)) & MASK;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          config_value[32*index+:32] <= RESET & MASK;
        end else if (csr_write_done && csr_sel_config[index]) begin
          config_value[32*index+:32] <= new_value;
        end
      end
    end
  endgenerate

  assign csr_mode_cfg  = config_value[0+:32];
  assign csr_tkp_acq   = config_value[32+:32];
  assign csr_tki_acq   = config_value[64+:32];
  assign csr_tkp_trk   = config_value[96+:32];
  assign csr_tki_trk   = config_value[128+:32];
  assign csr_tlock_cfg = config_value[160+:32];
  assign csr_tdwell    = config_value[192+:32];
  assign csr_level_cfg = config_value[224+:32];
  assign csr_fade_cfg  = config_value[256+:32];
  assign csr_hold_cfg  = config_value[288+:32];
  assign csr_deskew    = config_value[320+:32];
  assign csr_dc_cfg    = config_value[352+:32];
  assign csr_cma_cfg   = config_value[384+:32];
  assign csr_conv_cfg  = config_value[416+:32];
  assign csr_sing_cfg  = config_value[448+:32];

  // The reserved MODE 3 acts as FROZEN, as it does in the CMA unit.
  wire [LFE_MODE_W-1:0] shadow_mode = csr_mode_cfg[LFE_MODE_LSB+:LFE_MODE_W];

  localparam [LFE_MODE_W-1:0] MODE_RESERVED = 2'd3;

  assign csr_mode_frozen = shadow_mode == LFE_MODE_FROZEN || shadow_mode == MODE_RESERVED;

  // Tap shadows follow the live taps until the shadow mode is FROZEN. From then on they
  // hold and take APB writes, so a commit into FROZEN applies the taps of that moment or
  // the ones firmware wrote.
  generate
    for (index = 0; index < TAP_NUM; index = index + 1) begin : g_tap
      wire [LFE_TAP_W-1:0] tap_i = tap_value[LFE_CTAP_W*index+:LFE_TAP_W];
      wire [LFE_TAP_W-1:0] tap_q = tap_value[LFE_CTAP_W*index+LFE_TAP_W+:LFE_TAP_W];
      wire [31:0] old_word = ({{(32 - LFE_TAP_W) {1'b0}}, tap_i} << LFE_TAP_I_LSB) |
          ({{(32 - LFE_TAP_W) {1'b0}}, tap_q} << LFE_TAP_Q_LSB);
      wire [LFE_TAP_W-1:0] mask_i = csr_byte_mask[LFE_TAP_I_LSB+:LFE_TAP_W];
      wire [LFE_TAP_W-1:0] mask_q = csr_byte_mask[LFE_TAP_Q_LSB+:LFE_TAP_W];
      wire [LFE_TAP_W-1:0] new_i = (tap_i & ~mask_i) | (pwdata[LFE_TAP_I_LSB+:LFE_TAP_W] & mask_i);
      wire [LFE_TAP_W-1:0] new_q = (tap_q & ~mask_q) | (pwdata[LFE_TAP_Q_LSB+:LFE_TAP_W] & mask_q);

      assign tap_word[32*index+:32] = old_word;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_value[LFE_CTAP_W*index+:LFE_CTAP_W] <= {LFE_CTAP_W{1'b0}};
        end else if (!csr_mode_frozen) begin
          tap_value[LFE_CTAP_W*index+:LFE_CTAP_W] <= cma_taps[LFE_CTAP_W*index+:LFE_CTAP_W];
        end else if (csr_write_done && csr_sel_tap[index]) begin
          tap_value[LFE_CTAP_W*index+:LFE_CTAP_W] <= {new_q, new_i};
        end
      end
    end
  endgenerate

  assign csr_taps = tap_value;

  // read back, one-hot select
  reg [31:0] read_word;
  integer read_index;

  always @(*) begin
    read_word = 32'd0;
    for (read_index = 0; read_index < CONFIG_NUM; read_index = read_index + 1) begin
      read_word = read_word | ({32{csr_sel_config[read_index]}} & config_value[32*read_index+:32]);
    end
    for (read_index = 0; read_index < TAP_NUM; read_index = read_index + 1) begin
      read_word = read_word | ({32{csr_sel_tap[read_index]}} & tap_word[32*read_index+:32]);
    end
  end

  assign csr_shadow_word = read_word;

endmodule
