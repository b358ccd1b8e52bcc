// Input level. We square every sample of a valid block and sum the squares by X and Y and
// by on-time and mid samples (edge 5), average the X and Y powers fast in LEVEL and slow
// after it, and take the log2 of their sum at edge 7. From that log come the common
// normalization and the starting tap, and a faster average that never freezes feeds the
// settle-referenced fade detector at edge 8.

module lfe_level #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                ing_valid_s2,
    input                ing_commit_s2,
    input [64*LANES-1:0] ing_smp_s2,
    input [        31:0] csr_level_cfg,
    // GRACE belongs to the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input [        31:0] csr_fade_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input [         2:0] seq_state,

    output reg        lvl_settled,
    output reg        lvl_fade,
    output reg [11:0] lvl_log,
    output reg [ 9:0] lvl_norm_mant,
    output reg [ 3:0] lvl_norm_exp,
    output reg [11:0] lvl_tap0,
    output reg        lvl_y_gt_x,
    output reg        lvl_pow_valid_s5,
    output     [31:0] lvl_pow_on_s5,
    output     [31:0] lvl_pow_mid_s5
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit-local widths
  localparam integer SAMPLES = 2 * LANES;
  localparam integer CONV_BITS = SAMPLES * LFE_SMP_W;
  localparam integer LANES_LOG2 = $clog2(LANES);
  localparam integer SQUARE_W = 2 * LFE_SMP_W - 1;  // (-128)^2 = 2^14
  localparam integer GROUP = (LANES < 8) ? LANES : 8;
  localparam integer GROUPS = LANES / GROUP;
  localparam integer GROUP_W = SQUARE_W + $clog2(GROUP);
  localparam integer CONV_W = SQUARE_W + LANES_LOG2;  // one converter and parity
  localparam integer POW_W = CONV_W + 2;  // four converters, or two of both parities
  localparam integer AVG_FRAC = 16;
  localparam integer INPUT_SHIFT = AVG_FRAC - 3 - LANES_LOG2;  // 16 - log2(8N)
  localparam integer POL_AVG_W = 30;  // x_X and x_Y reach 2^29
  localparam integer AVG_W = POL_AVG_W + 1;
  localparam integer SH_W = 4;
  localparam integer TOL_W = 8;
  localparam integer SETTLE_W = 16;
  localparam integer DEPTH_W = 8;
  localparam integer LEAD_W = 4;
  localparam integer MANT_W = 6;
  localparam integer REF_FRAC = 15;
  localparam integer REF_W = LFE_LOG_W + REF_FRAC;
  localparam integer LEVEL_W = LFE_LOG_W + 2;  // signed, REF - DEPTH + HYST
  localparam integer GAIN_W = 9;
  localparam integer TAP_PROD_W = GAIN_W + 14 + 1;
  localparam integer HALF_LOG_BASE = 14 * 64;  // log2 of 2^14 with 6 fraction bits

  localparam [TAP_PROD_W-9:0] TAP_MAX = (1 << (LFE_TAP_W - 1)) - 1;
  localparam [TAP_PROD_W-1:0] TAP_HALF = 128;
  localparam [LFE_NORM_MANT_W-1:0] MANT_ONE = 1 << LFE_NORM_MANT_FRAC;

  // active copies of the shadow fields
  reg commit_s3;
  reg commit_s4;
  reg commit_s5;
  reg commit_s6;
  reg commit_s7;

  wire [2*SH_W-1:0] shift_used;
  wire [TOL_W+SETTLE_W-1:0] settle_cfg_used;
  wire [2*DEPTH_W+SH_W-1:0] fade_cfg_used;

  wire [SH_W-1:0] sh_fast = shift_used[0+:SH_W];
  wire [SH_W-1:0] sh_slow = shift_used[SH_W+:SH_W];
  wire [TOL_W-1:0] tolerance = settle_cfg_used[0+:TOL_W];
  wire [SETTLE_W-1:0] settle_blocks = settle_cfg_used[TOL_W+:SETTLE_W];
  wire [DEPTH_W-1:0] fade_depth = fade_cfg_used[0+:DEPTH_W];
  wire [DEPTH_W-1:0] fade_hyst = fade_cfg_used[DEPTH_W+:DEPTH_W];
  wire [SH_W-1:0] ref_shift = fade_cfg_used[2*DEPTH_W+:SH_W];

  // Each stage reads the shadow value in the clock the marker passes it, so the active
  // outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lcr_commit_reg #(
      .WIDTH      (2 * SH_W),
      .RESET_VALUE(LFE_RST_LEVEL_CFG[LFE_LEVEL_SH_FAST_LSB+:2*SH_W])
  ) u_shift_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s5),
      .shadow(csr_level_cfg[LFE_LEVEL_SH_FAST_LSB+:2*SH_W]),
      .active(),
      .used  (shift_used)
  );

  lcr_commit_reg #(
      .WIDTH      (TOL_W + SETTLE_W),
      .RESET_VALUE(LFE_RST_LEVEL_CFG[LFE_LEVEL_TOL_LSB+:TOL_W+SETTLE_W])
  ) u_settle_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s7),
      .shadow(csr_level_cfg[LFE_LEVEL_TOL_LSB+:TOL_W+SETTLE_W]),
      .active(),
      .used  (settle_cfg_used)
  );

  lcr_commit_reg #(
      .WIDTH      (2 * DEPTH_W + SH_W),
      .RESET_VALUE(LFE_RST_FADE_CFG[LFE_FADE_DEPTH_LSB+:2*DEPTH_W+SH_W])
  ) u_fade_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s7),
      .shadow(csr_fade_cfg[LFE_FADE_DEPTH_LSB+:2*DEPTH_W+SH_W]),
      .active(),
      .used  (fade_cfg_used)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // slot flags
  reg valid_s3;
  reg valid_s4;
  reg valid_s6;
  reg valid_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3         <= 1'b0;
      valid_s4         <= 1'b0;
      lvl_pow_valid_s5 <= 1'b0;
      valid_s6         <= 1'b0;
      valid_s7         <= 1'b0;
      commit_s3        <= 1'b0;
      commit_s4        <= 1'b0;
      commit_s5        <= 1'b0;
      commit_s6        <= 1'b0;
      commit_s7        <= 1'b0;
    end else begin
      valid_s3         <= ing_valid_s2;
      valid_s4         <= valid_s3;
      lvl_pow_valid_s5 <= valid_s4;
      valid_s6         <= lvl_pow_valid_s5;
      valid_s7         <= valid_s6;
      commit_s3        <= ing_commit_s2;
      commit_s4        <= commit_s3;
      commit_s5        <= commit_s4;
      commit_s6        <= commit_s5;
      commit_s7        <= commit_s6;
    end
  end

  // edge 3: squares, summed in groups of lanes
  reg [4*2*GROUPS*GROUP_W-1:0] group_s3;

  genvar c;
  genvar p;
  genvar g;
  generate
    for (c = 0; c < LFE_CONV; c = c + 1) begin : g_conv
      for (p = 0; p < 2; p = p + 1) begin : g_parity
        for (g = 0; g < GROUPS; g = g + 1) begin : g_group
          reg        [  GROUP_W-1:0] group_sum;
          reg        [ SQUARE_W-1:0] square;
          reg signed [LFE_SMP_W-1:0] sample;
          integer                    k;
          always @* begin
            group_sum = {GROUP_W{1'b0}};
            for (k = g * GROUP; k < (g + 1) * GROUP; k = k + 1) begin
              sample = ing_smp_s2[CONV_BITS*c+LFE_SMP_W*(2*k+p)+:LFE_SMP_W];
              square = sample * sample;
              group_sum = group_sum + {{(GROUP_W - SQUARE_W) {1'b0}}, square};
            end
          end

          always @(posedge clk) begin
            group_s3[GROUP_W*((c*2+p)*GROUPS+g)+:GROUP_W] <= group_sum;
          end
        end
      end
    end
  endgenerate

  // edge 4: one sum per converter and parity
  reg [4*2*CONV_W-1:0] conv_s4;

  reg [4*2*CONV_W-1:0] conv_next;
  reg [CONV_W-1:0] conv_sum;
  integer cp;
  integer gi;
  always @* begin
    for (cp = 0; cp < 2 * LFE_CONV; cp = cp + 1) begin
      conv_sum = {CONV_W{1'b0}};
      for (gi = 0; gi < GROUPS; gi = gi + 1) begin
        conv_sum = conv_sum + {{(CONV_W - GROUP_W) {1'b0}},
            group_s3[GROUP_W*(cp*GROUPS+gi)+:GROUP_W]};
      end
      conv_next[CONV_W*cp+:CONV_W] = conv_sum;
    end
  end

  always @(posedge clk) begin
    conv_s4 <= conv_next;
  end

  // edge 5: on-time, mid, X and Y powers, zero on invalid slots
  function [POW_W-1:0] conv_power;
    input [4*2*CONV_W-1:0] sums;
    input integer conv;
    input integer parity;
    begin
      conv_power = {{(POW_W - CONV_W) {1'b0}}, sums[CONV_W*(conv*2+parity)+:CONV_W]};
    end
  endfunction

  wire [POW_W-1:0] power_on = conv_power(
      conv_s4, LFE_CONV_XI, 0
  ) + conv_power(
      conv_s4, LFE_CONV_XQ, 0
  ) + conv_power(
      conv_s4, LFE_CONV_YI, 0
  ) + conv_power(
      conv_s4, LFE_CONV_YQ, 0
  );
  wire [POW_W-1:0] power_mid = conv_power(
      conv_s4, LFE_CONV_XI, 1
  ) + conv_power(
      conv_s4, LFE_CONV_XQ, 1
  ) + conv_power(
      conv_s4, LFE_CONV_YI, 1
  ) + conv_power(
      conv_s4, LFE_CONV_YQ, 1
  );
  wire [POW_W-1:0] power_x = conv_power(
      conv_s4, LFE_CONV_XI, 0
  ) + conv_power(
      conv_s4, LFE_CONV_XI, 1
  ) + conv_power(
      conv_s4, LFE_CONV_XQ, 0
  ) + conv_power(
      conv_s4, LFE_CONV_XQ, 1
  );
  wire [POW_W-1:0] power_y = conv_power(
      conv_s4, LFE_CONV_YI, 0
  ) + conv_power(
      conv_s4, LFE_CONV_YI, 1
  ) + conv_power(
      conv_s4, LFE_CONV_YQ, 0
  ) + conv_power(
      conv_s4, LFE_CONV_YQ, 1
  );

  reg [POW_W-1:0] pow_on_s5;
  reg [POW_W-1:0] pow_mid_s5;
  reg [POW_W-1:0] pow_x_s5;
  reg [POW_W-1:0] pow_y_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_on_s5  <= {POW_W{1'b0}};
      pow_mid_s5 <= {POW_W{1'b0}};
      pow_x_s5   <= {POW_W{1'b0}};
      pow_y_s5   <= {POW_W{1'b0}};
    end else begin
      pow_on_s5  <= valid_s4 ? power_on : {POW_W{1'b0}};
      pow_mid_s5 <= valid_s4 ? power_mid : {POW_W{1'b0}};
      pow_x_s5   <= valid_s4 ? power_x : {POW_W{1'b0}};
      pow_y_s5   <= valid_s4 ? power_y : {POW_W{1'b0}};
    end
  end

  assign lvl_pow_on_s5  = {{(32 - POW_W) {1'b0}}, pow_on_s5};
  assign lvl_pow_mid_s5 = {{(32 - POW_W) {1'b0}}, pow_mid_s5};

  // edge 6: level averages of X and Y and the fade average of both
  reg [POL_AVG_W-1:0] average_x;
  reg [POL_AVG_W-1:0] average_y;
  reg [AVG_W-1:0] average_fade;

  wire [POL_AVG_W-1:0] input_x = {
    {(POL_AVG_W - POW_W - INPUT_SHIFT) {1'b0}}, pow_x_s5, {INPUT_SHIFT{1'b0}}
  };
  wire [POL_AVG_W-1:0] input_y = {
    {(POL_AVG_W - POW_W - INPUT_SHIFT) {1'b0}}, pow_y_s5, {INPUT_SHIFT{1'b0}}
  };
  wire [AVG_W-1:0] input_total = {1'b0, input_x} + {1'b0, input_y};

  wire state_idle = (seq_state == LFE_ST_IDLE);
  wire state_level = (seq_state == LFE_ST_LEVEL);
  wire state_hold = (seq_state == LFE_ST_HOLDOVER);
  wire [SH_W-1:0] level_shift = state_level ? sh_fast : sh_slow;

  // A <= A + ((x - A) >>> sh); the result stays between A and x.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [POL_AVG_W:0] diff_x = $signed({1'b0, input_x}) - $signed({1'b0, average_x});
  wire signed [POL_AVG_W:0] diff_y = $signed({1'b0, input_y}) - $signed({1'b0, average_y});
  wire signed [AVG_W:0] diff_fade = $signed({1'b0, input_total}) - $signed({1'b0, average_fade});
  wire signed [POL_AVG_W:0] next_x = $signed({1'b0, average_x}) + (diff_x >>> level_shift);
  wire signed [POL_AVG_W:0] next_y = $signed({1'b0, average_y}) + (diff_y >>> level_shift);
  wire signed [AVG_W:0] next_fade = $signed({1'b0, average_fade}) + (diff_fade >>> sh_fast);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_x    <= {POL_AVG_W{1'b0}};
      average_y    <= {POL_AVG_W{1'b0}};
      average_fade <= {AVG_W{1'b0}};
    end else if (state_idle) begin
      average_x    <= {POL_AVG_W{1'b0}};
      average_y    <= {POL_AVG_W{1'b0}};
      average_fade <= {AVG_W{1'b0}};
    end else if (lvl_pow_valid_s5) begin
      average_fade <= next_fade[AVG_W-1:0];
      if (!state_hold) begin
        average_x <= next_x[POL_AVG_W-1:0];
        average_y <= next_y[POL_AVG_W-1:0];
      end
    end
  end

  // edge 7: log2 of the level and of the fade average
  // Values below 1.0 read as 1.0, so the log is never negative.
  // Only the mantissa below the leading one is kept from the shifted value.
  /* verilator lint_off UNUSEDSIGNAL */
  function [LEAD_W+MANT_W-1:0] log_split;
    input [AVG_W-1:0] value;
    reg [LEAD_W-1:0] lead;
    reg [AVG_W-1:0] shifted;
    reg [5:0] shift;
    integer bit_index;
    begin
      lead = {LEAD_W{1'b0}};
      for (bit_index = AVG_FRAC; bit_index < AVG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead = bit_index[LEAD_W-1:0] - AVG_FRAC[LEAD_W-1:0];
        end
      end
      shift     = {2'b00, lead} + AVG_FRAC[5:0] - MANT_W[5:0];
      shifted   = value >> shift;
      log_split = {lead, shifted[MANT_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [AVG_W-1:0] level_sum = {1'b0, average_x} + {1'b0, average_y};
  wire [LEAD_W+MANT_W-1:0] level_split = log_split(level_sum);
  wire [LEAD_W+MANT_W-1:0] fade_split = log_split(average_fade);
  wire level_small = level_sum[AVG_W-1:AVG_FRAC] == {(AVG_W - AVG_FRAC) {1'b0}};
  wire fade_small = average_fade[AVG_W-1:AVG_FRAC] == {(AVG_W - AVG_FRAC) {1'b0}};
  wire [MANT_W-1:0] level_frac;
  wire [MANT_W-1:0] fade_frac;

  lcr_log2_rom u_level_log2 (
      .addr(level_split[MANT_W-1:0]),
      .frac(level_frac)
  );

  lcr_log2_rom u_fade_log2 (
      .addr(fade_split[MANT_W-1:0]),
      .frac(fade_frac)
  );

  reg [LFE_LOG_W-1:0] fade_log;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_log    <= {LFE_LOG_W{1'b0}};
      fade_log   <= {LFE_LOG_W{1'b0}};
      lvl_y_gt_x <= 1'b0;
    end else begin
      lvl_log <= level_small ? {LFE_LOG_W{1'b0}} :
          {{(LFE_LOG_W - LEAD_W - MANT_W) {1'b0}}, level_split[LEAD_W+MANT_W-1:MANT_W], level_frac};
      fade_log <= fade_small ? {LFE_LOG_W{1'b0}} :
          {{(LFE_LOG_W - LEAD_W - MANT_W) {1'b0}}, fade_split[LEAD_W+MANT_W-1:MANT_W], fade_frac};
      lvl_y_gt_x <= average_y > average_x;
    end
  end

  // edge 8: normalization, 2^-(e + f/64) as mant 2^-(9 + e)
  wire [MANT_W-1:0] log_frac = lvl_log[MANT_W-1:0];
  wire [MANT_W-1:0] norm_addr = -log_frac;
  wire [GAIN_W-1:0] norm_gain;

  lcr_gain_rom u_norm_gain (
      .addr(norm_addr),
      .mant(norm_gain)
  );

  // starting tap, 2^(u/64) with u = 896 - round(L / 2)
  wire [LFE_LOG_W-1:0] half_log = (lvl_log + 1'b1) >> 1;
  // tap_log stays below 1024, so its exponent fits four bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LFE_LOG_W-1:0] tap_log = HALF_LOG_BASE[LFE_LOG_W-1:0] - half_log;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_W-1:0] tap_gain;

  lcr_gain_rom u_tap_gain (
      .addr(tap_log[MANT_W-1:0]),
      .mant(tap_gain)
  );

  // The low bits only carry the rounding half.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAP_PROD_W-1:0] tap_wide = {{(TAP_PROD_W - GAIN_W) {1'b0}}, tap_gain};
  wire [TAP_PROD_W-1:0] tap_scaled = (tap_wide << tap_log[MANT_W+:LEAD_W]) + TAP_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAP_PROD_W-9:0] tap_rounded = tap_scaled[TAP_PROD_W-1:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_norm_mant <= MANT_ONE;
      lvl_norm_exp  <= {LFE_NORM_EXP_W{1'b0}};
      lvl_tap0      <= TAP_MAX[LFE_TAP_W-1:0];
    end else begin
      lvl_norm_mant <= (log_frac == {MANT_W{1'b0}}) ? MANT_ONE : {1'b0, norm_gain};
      lvl_norm_exp <= lvl_log[MANT_W+:LFE_NORM_EXP_W];
      lvl_tap0 <= (tap_rounded > TAP_MAX) ? TAP_MAX[LFE_TAP_W-1:0] : tap_rounded[LFE_TAP_W-1:0];
    end
  end

  // settled detector
  reg [LFE_LOG_W-1:0] settle_anchor;
  reg [SETTLE_W-1:0] settle_count;

  wire signed [LEVEL_W-1:0] anchor_offset = $signed(
      {2'b00, lvl_log}
  ) - $signed(
      {2'b00, settle_anchor}
  );
  wire signed [LEVEL_W-1:0] tol_level = $signed({{(LEVEL_W - TOL_W) {1'b0}}, tolerance});
  wire outside = (anchor_offset > tol_level) || (anchor_offset < -tol_level);
  reg [SETTLE_W-1:0] count_next;

  always @* begin
    count_next = settle_count;
    if (state_idle) begin
      count_next = {SETTLE_W{1'b0}};
    end else if (valid_s7 && !state_hold) begin
      if (outside) begin
        count_next = {SETTLE_W{1'b0}};
      end else if (settle_count != {SETTLE_W{1'b1}}) begin
        count_next = settle_count + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_anchor <= {LFE_LOG_W{1'b0}};
      settle_count  <= {SETTLE_W{1'b0}};
      lvl_settled   <= 1'b0;
    end else begin
      settle_count <= count_next;
      lvl_settled  <= !state_idle && (count_next >= settle_blocks);
      if (state_idle) begin
        settle_anchor <= {LFE_LOG_W{1'b0}};
      end else if (valid_s7 && !state_hold && outside) begin
        settle_anchor <= lvl_log;
      end
    end
  end

  // fade detector against the reference taken at settle
  reg [REF_W-1:0] fade_ref;
  reg fade_ref_valid;

  wire [LFE_LOG_W-1:0] ref_whole = fade_ref[REF_W-1:REF_FRAC];
  wire signed [LEVEL_W-1:0] enter_level = $signed(
      {2'b00, ref_whole}
  ) - $signed(
      {{(LEVEL_W - DEPTH_W) {1'b0}}, fade_depth}
  );
  wire signed [LEVEL_W-1:0] leave_level = enter_level + $signed(
      {{(LEVEL_W - DEPTH_W) {1'b0}}, fade_hyst}
  );
  wire signed [LEVEL_W-1:0] fade_level = $signed({2'b00, fade_log});
  wire fade_below = fade_level < enter_level;
  wire fade_above = fade_level > leave_level;

  wire [REF_W-1:0] ref_target = {fade_log, {REF_FRAC{1'b0}}};
  wire signed [REF_W:0] ref_diff = $signed({1'b0, ref_target}) - $signed({1'b0, fade_ref});
  // The reference moves toward the log, so the sum needs no top bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [REF_W:0] ref_next = $signed({1'b0, fade_ref}) + (ref_diff >>> ref_shift);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_ref       <= {REF_W{1'b0}};
      fade_ref_valid <= 1'b0;
      lvl_fade       <= 1'b0;
    end else if (state_idle || state_level) begin
      fade_ref_valid <= 1'b0;
      lvl_fade       <= 1'b0;
    end else if (valid_s7) begin
      if (!fade_ref_valid) begin
        fade_ref       <= ref_target;
        fade_ref_valid <= 1'b1;
      end else if (!lvl_fade) begin
        fade_ref <= ref_next[REF_W-1:0];
        lvl_fade <= fade_below;
      end else if (fade_above) begin
        lvl_fade <= 1'b0;
      end
    end
  end

endmodule
