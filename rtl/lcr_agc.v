// Automatic gain control in the log domain. The gain G (amplitude 2^G) is applied to
// every lane as a table mantissa multiply at edge 2 and a rounding shift with
// saturation at edge 3. At edge 4 we move G toward the target by the log2 error of the
// raw block power and count settled slots. The fade detector compares a short average of
// that log power with a slow reference one clock later, at edge 5, on registered copies
// of its edge-4 inputs. Holdover freezes G and the settled count.

module lcr_agc #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                ing_valid_s1,
    input                ing_first_s1,
    input                ing_gap_s1,
    input                ing_commit_s1,
    input [        47:0] ing_blk_s1,
    input [16*LANES-1:0] ing_data_s1,

    input [11:0] csr_agc_target,
    input [ 3:0] csr_agc_mu_acq,
    input [ 3:0] csr_agc_mu_trk,
    input [ 7:0] csr_agc_tol,
    input [15:0] csr_agc_settle_n,
    input [ 7:0] csr_fade_depth,
    input [ 7:0] csr_fade_hyst,
    input [ 3:0] csr_fade_avg_sh,
    input [ 3:0] csr_fade_ref_sh,
    input [15:0] csr_fade_exit_n,
    input [ 2:0] pll_state,
    input        pll_agc_restart,
    input        dec_lock_gained,

    output reg                agc_valid_s3,
    output reg                agc_first_s3,
    output reg                agc_gap_s3,
    output reg                agc_commit_s3,
    output reg [        47:0] agc_blk_s3,
    output reg [20*LANES-1:0] agc_data_s3,
    output reg                agc_settled,
    output reg [        15:0] agc_gain,
    output reg                agc_fade,
    output reg                agc_fade_start,
    output reg                agc_fade_end
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit-local widths
  localparam integer PROD_W = LCR_IN_W + LCR_GAIN_MANT_W;  // x * M, signed
  localparam integer SHIFT_W = 4;  // 7 - (G >>> 12), 0 to 15
  localparam integer LANE_POW_W = 2 * LCR_IN_W;  // I^2 + Q^2 <= 2^15
  localparam integer POW_W = LANE_POW_W + $clog2(LANES);
  localparam integer LZC_W = $clog2(POW_W);
  localparam integer ERR_W = 14;  // target - L - G/32 over the full field ranges
  localparam integer STEP_W = ERR_W + 6;
  localparam integer SUM_W = STEP_W + 1;
  localparam integer SETTLE_W = 16;
  localparam integer TOL_W = 8;
  localparam integer MU_W = 4;
  localparam integer FADE_W = LCR_FADE_W;
  localparam integer FADE_SUM_W = FADE_W + 1;
  localparam integer LEVEL_W = FADE_W + 2;  // REF - 16 DEPTH + 16 HYST
  localparam integer REF_FRAC = 15;
  localparam integer REF_W = FADE_W + REF_FRAC;
  localparam integer REF_SUM_W = REF_W + 1;
  localparam integer FADE_FIELD_W = 8;
  localparam integer EXIT_W = 16;
  localparam integer RST_AGC_TARGET_INT = lcr_rst_agc_target(LANES);
  localparam [LCR_LOG_W-1:0] RST_AGC_TARGET = RST_AGC_TARGET_INT[LCR_LOG_W-1:0];

  localparam signed [PROD_W-1:0] PROD_ONE = 1;
  localparam signed [LCR_SMP_W-1:0] SMP_MAX = {1'b0, {(LCR_SMP_W - 1) {1'b1}}};
  localparam signed [LCR_SMP_W-1:0] SMP_MIN = {1'b1, {(LCR_SMP_W - 1) {1'b0}}};
  localparam signed [LCR_GAIN_W-1:0] GAIN_MAX = {1'b0, {(LCR_GAIN_W - 1) {1'b1}}};
  localparam signed [LCR_GAIN_W-1:0] GAIN_MIN = {1'b1, {(LCR_GAIN_W - 1) {1'b0}}};

  // y = sat_10(rnd(x * M, 8 - gi)), taken as floor((floor(v / 2^(s-1)) + 1) / 2)
  // with s - 1 = 7 - gi, which keeps the rounding bias out of the variable shifter.
  function [LCR_SMP_W-1:0] scale_sample;
    input signed [PROD_W-1:0] product;
    input [SHIFT_W-1:0] shift;
    reg signed [PROD_W-1:0] shifted;
    reg signed [PROD_W-1:0] rounded;
    begin
      shifted = product >>> shift;
      rounded = (shifted + PROD_ONE) >>> 1;
      if (rounded[PROD_W-1:LCR_SMP_W-1] == {(PROD_W - LCR_SMP_W + 1) {rounded[PROD_W-1]}}) begin
        scale_sample = rounded[LCR_SMP_W-1:0];
      end else begin
        scale_sample = rounded[PROD_W-1] ? SMP_MIN : SMP_MAX;
      end
    end
  endfunction

  // active copies of the shadow fields
  localparam integer LOOP_W = 2 * MU_W + TOL_W + SETTLE_W;
  localparam integer FADE_CFG_W = 2 * FADE_FIELD_W + 2 * MU_W;

  wire [LCR_LOG_W-1:0] target_active;
  wire [LOOP_W-1:0] loop_active;
  wire [FADE_CFG_W-1:0] fade_cfg_active;
  wire [EXIT_W-1:0] fade_exit_n_active;

  wire [MU_W-1:0] mu_acq_active = loop_active[0+:MU_W];
  wire [MU_W-1:0] mu_trk_active = loop_active[MU_W+:MU_W];
  wire [TOL_W-1:0] tol_active = loop_active[2*MU_W+:TOL_W];
  wire [SETTLE_W-1:0] settle_n_active = loop_active[2*MU_W+TOL_W+:SETTLE_W];
  wire [FADE_FIELD_W-1:0] fade_depth_active = fade_cfg_active[0+:FADE_FIELD_W];
  wire [FADE_FIELD_W-1:0] fade_hyst_active = fade_cfg_active[FADE_FIELD_W+:FADE_FIELD_W];
  wire [MU_W-1:0] fade_avg_sh_active = fade_cfg_active[2*FADE_FIELD_W+:MU_W];
  wire [MU_W-1:0] fade_ref_sh_active = fade_cfg_active[2*FADE_FIELD_W+MU_W+:MU_W];

  // edge 2 sideband
  reg valid_s2;
  reg first_s2;
  reg gap_s2;
  reg commit_s2;
  reg [LCR_BLK_W-1:0] blk_s2;
  reg [SHIFT_W-1:0] gain_shift_s2;

  // edge 3 and 4 state
  reg [POW_W-1:0] power_s3;
  reg [SETTLE_W-1:0] settle_count;

  wire [LCR_GAIN_MANT_W-1:0] gain_mant;
  wire signed [LCR_GAIN_MANT_W:0] gain_mant_signed = $signed({1'b0, gain_mant});
  wire [LANES*LANE_POW_W-1:0] lane_power_s2;
  wire [LANES*LCR_LANE_SMP_W-1:0] scaled_data;

  // gain mantissa, one lookup for all lanes
  lcr_gain_rom u_gain_rom (
      .addr(agc_gain[LCR_GAIN_FRAC-1:LCR_GAIN_FRAC-6]),
      .mant(gain_mant)
  );

  // per-lane multiply, square and scale
  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [LCR_IN_W-1:0] in_i = ing_data_s1[LCR_LANE_IN_W*k+:LCR_IN_W];
      wire signed [LCR_IN_W-1:0] in_q = ing_data_s1[LCR_LANE_IN_W*k+LCR_IN_W+:LCR_IN_W];
      reg signed [PROD_W-1:0] prod_i_s2;
      reg signed [PROD_W-1:0] prod_q_s2;
      reg [LANE_POW_W-1:0] power_s2;

      always @(posedge clk) begin
        prod_i_s2 <= in_i * gain_mant_signed;
        prod_q_s2 <= in_q * gain_mant_signed;
        power_s2  <= in_i * in_i + in_q * in_q;
      end

      assign lane_power_s2[LANE_POW_W*k+:LANE_POW_W] = power_s2;
      assign scaled_data[LCR_LANE_SMP_W*k+:LCR_SMP_W] = scale_sample(prod_i_s2, gain_shift_s2);
      assign scaled_data[LCR_LANE_SMP_W*k+LCR_SMP_W+:LCR_SMP_W] = scale_sample(
          prod_q_s2, gain_shift_s2
      );
    end
  endgenerate

  // block power
  reg     [POW_W-1:0] power_sum;
  reg     [POW_W-1:0] lane_power;
  integer             lane;
  always @* begin
    power_sum = {POW_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_power = {{(POW_W - LANE_POW_W) {1'b0}}, lane_power_s2[LANE_POW_W*lane+:LANE_POW_W]};
      power_sum  = power_sum + lane_power;
    end
  end

  // edge 2 and 3 sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= 1'b0;
      first_s2      <= 1'b0;
      gap_s2        <= 1'b0;
      commit_s2     <= 1'b0;
      blk_s2        <= {LCR_BLK_W{1'b0}};
      gain_shift_s2 <= {SHIFT_W{1'b0}};
      agc_valid_s3  <= 1'b0;
      agc_first_s3  <= 1'b0;
      agc_gap_s3    <= 1'b0;
      agc_commit_s3 <= 1'b0;
      agc_blk_s3    <= {LCR_BLK_W{1'b0}};
    end else begin
      valid_s2      <= ing_valid_s1;
      first_s2      <= ing_first_s1;
      gap_s2        <= ing_gap_s1;
      commit_s2     <= ing_commit_s1;
      blk_s2        <= ing_blk_s1;
      gain_shift_s2 <= 4'd7 - agc_gain[LCR_GAIN_W-1:LCR_GAIN_FRAC];
      agc_valid_s3  <= valid_s2;
      agc_first_s3  <= first_s2;
      agc_gap_s3    <= gap_s2;
      agc_commit_s3 <= commit_s2;
      agc_blk_s3    <= blk_s2;
    end
  end

  // edge 3 datapath
  always @(posedge clk) begin
    agc_data_s3 <= scaled_data;
    power_s3    <= power_sum;
  end

  // The loop fields load as the marker enters the edge-3 register and the fade fields as
  // it enters the edge-4 register, one clock before the stage that reads them, so block B
  // is the first to see them. The CSR holds the shadow registers while a commit is in
  // flight, so both loads take the values of the same commit.
  // Every group is read only after the marker has passed, so the used outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  lcr_commit_reg #(
      .WIDTH      (LCR_LOG_W),
      .RESET_VALUE(RST_AGC_TARGET)
  ) u_target_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s2),
      .shadow(csr_agc_target),
      .active(target_active),
      .used  ()
  );

  lcr_commit_reg #(
      .WIDTH(LOOP_W),
      .RESET_VALUE({
        LCR_RST_AGC_LOOP[LCR_AGC_SETTLE_LSB+:SETTLE_W],
        LCR_RST_AGC_LOOP[LCR_AGC_TOL_LSB+:TOL_W],
        LCR_RST_AGC_LOOP[LCR_AGC_MU_TRK_LSB+:MU_W],
        LCR_RST_AGC_LOOP[LCR_AGC_MU_ACQ_LSB+:MU_W]
      })
  ) u_loop_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s2),
      .shadow({csr_agc_settle_n, csr_agc_tol, csr_agc_mu_trk, csr_agc_mu_acq}),
      .active(loop_active),
      .used  ()
  );

  lcr_commit_reg #(
      .WIDTH(FADE_CFG_W),
      .RESET_VALUE({
        LCR_RST_FADE_CFG[LCR_FADE_REF_SH_LSB+:MU_W],
        LCR_RST_FADE_CFG[LCR_FADE_AVG_SH_LSB+:MU_W],
        LCR_RST_FADE_CFG[LCR_FADE_HYST_LSB+:FADE_FIELD_W],
        LCR_RST_FADE_CFG[LCR_FADE_DEPTH_LSB+:FADE_FIELD_W]
      })
  ) u_fade_cfg_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(agc_commit_s3),
      .shadow({csr_fade_ref_sh, csr_fade_avg_sh, csr_fade_hyst, csr_fade_depth}),
      .active(fade_cfg_active),
      .used  ()
  );

  lcr_commit_reg #(
      .WIDTH      (EXIT_W),
      .RESET_VALUE(LCR_RST_FADE_EXIT[LCR_FADE_EXIT_N_LSB+:EXIT_W])
  ) u_fade_exit_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(agc_commit_s3),
      .shadow(csr_fade_exit_n),
      .active(fade_exit_n_active),
      .used  ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // log2 normalizer
  reg     [POW_W-1:0] norm_power;
  reg     [LZC_W-1:0] lead_zeros;
  integer             stage;
  always @* begin
    norm_power = power_s3;
    lead_zeros = {LZC_W{1'b0}};
    for (stage = LZC_W - 1; stage >= 0; stage = stage - 1) begin
      if ((norm_power >> (POW_W - (1 << stage))) == {POW_W{1'b0}}) begin
        norm_power = norm_power << (1 << stage);
        lead_zeros[stage] = 1'b1;
      end
    end
  end

  wire [LZC_W-1:0] lead_index = POW_W[LZC_W-1:0] - 1'b1 - lead_zeros;
  wire [5:0] log_frac;
  wire [LCR_LOG_W-1:0] log_power;

  lcr_log2_rom u_log2_rom (
      .addr(norm_power[POW_W-2-:6]),
      .frac(log_frac)
  );

  assign log_power = (power_s3 == {POW_W{1'b0}}) ? {LCR_LOG_W{1'b0}} :
      {{(LCR_LOG_W - LZC_W - 6) {1'b0}}, lead_index, log_frac};

  // loop error and gain step
  wire signed [ERR_W-1:0] target_ext = {{(ERR_W - LCR_LOG_W) {1'b0}}, target_active};
  wire signed [ERR_W-1:0] log_ext = {{(ERR_W - LCR_LOG_W) {1'b0}}, log_power};
  wire signed [ERR_W-1:0] gain_log = {
    {(ERR_W - LCR_GAIN_W + 5) {agc_gain[LCR_GAIN_W-1]}}, agc_gain[LCR_GAIN_W-1:5]
  };
  wire signed [ERR_W-1:0] agc_error = target_ext - log_ext - gain_log;

  wire [MU_W-1:0] mu = (pll_state == LCR_ST_TRACK) ? mu_trk_active : mu_acq_active;
  wire signed [STEP_W-1:0] gain_step = $signed({agc_error, 6'b000000}) >>> mu;
  wire signed [SUM_W-1:0] gain_ext = {{(SUM_W - LCR_GAIN_W) {agc_gain[LCR_GAIN_W-1]}}, agc_gain};
  wire signed [SUM_W-1:0] step_ext = {gain_step[STEP_W-1], gain_step};
  wire signed [SUM_W-1:0] gain_sum = gain_ext + step_ext;
  wire [SUM_W-LCR_GAIN_W:0] gain_top = gain_sum[SUM_W-1:LCR_GAIN_W-1];
  wire gain_in_range = (gain_top == {(SUM_W - LCR_GAIN_W + 1) {gain_sum[SUM_W-1]}});
  wire [LCR_GAIN_W-1:0] gain_next =
      gain_in_range ? gain_sum[LCR_GAIN_W-1:0] : (gain_sum[SUM_W-1] ? GAIN_MIN : GAIN_MAX);

  wire holdover = (pll_state == LCR_ST_HOLDOVER);

  // gain update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_gain <= {LCR_GAIN_W{1'b0}};
    end else if (agc_valid_s3 && !holdover) begin
      agc_gain <= gain_next;
    end
  end

  // settled detector
  wire signed [ERR_W-1:0] tol_signed = $signed({{(ERR_W - TOL_W) {1'b0}}, tol_active});
  wire in_tolerance = (agc_error <= tol_signed) && (agc_error >= -tol_signed);
  reg [SETTLE_W-1:0] settle_count_next;
  wire settled_next = (settle_count_next >= settle_n_active);

  always @* begin
    settle_count_next = settle_count;
    if (pll_state == LCR_ST_IDLE || pll_agc_restart) begin
      settle_count_next = {SETTLE_W{1'b0}};
    end else if (agc_valid_s3 && !holdover) begin
      if (!in_tolerance) begin
        settle_count_next = {SETTLE_W{1'b0}};
      end else if (settle_count != {SETTLE_W{1'b1}}) begin
        settle_count_next = settle_count + 1'b1;
      end
    end
  end

  // The flag compares the next count with the active SETTLE_N, not the shadow value of the
  // marker's clock, because that clock still steps block B - 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= {SETTLE_W{1'b0}};
      agc_settled  <= 1'b0;
    end else begin
      settle_count <= settle_count_next;
      agc_settled  <= settled_next;
    end
  end

  // edge-4 registers of the detector's inputs
  reg fade_valid_s4;
  reg [LCR_LOG_W-1:0] fade_log_s4;
  reg fade_settle_rise_s4;
  reg fade_lock_gained_s4;
  reg fade_clear_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_valid_s4       <= 1'b0;
      fade_settle_rise_s4 <= 1'b0;
      fade_lock_gained_s4 <= 1'b0;
      fade_clear_s4       <= 1'b0;
    end else begin
      fade_valid_s4       <= agc_valid_s3;
      fade_settle_rise_s4 <= settled_next && !agc_settled;
      fade_lock_gained_s4 <= dec_lock_gained;
      fade_clear_s4       <= (pll_state == LCR_ST_IDLE) || pll_agc_restart;
    end
  end

  always @(posedge clk) begin
    fade_log_s4 <= log_power;
  end

  // short average, FA <= FA + ((16 L - FA) >>> AVG_SH)
  reg signed [FADE_W-1:0] agc_fade_avg;
  reg signed [REF_W-1:0] agc_fade_ref;
  reg agc_fade_ref_valid;
  reg [EXIT_W-1:0] agc_fade_exit_count;

  wire signed [FADE_SUM_W-1:0] log_level = $signed(
      {{(FADE_SUM_W - LCR_LOG_W - 4) {1'b0}}, fade_log_s4, 4'b0000}
  );
  wire signed [FADE_SUM_W-1:0] avg_ext = {agc_fade_avg[FADE_W-1], agc_fade_avg};
  wire signed [FADE_SUM_W-1:0] avg_diff = log_level - avg_ext;
  wire signed [FADE_SUM_W-1:0] avg_step = avg_diff >>> fade_avg_sh_active;
  // FA and REF move toward a value inside their range, so the sums need no top bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FADE_SUM_W-1:0] avg_sum = avg_ext + avg_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [FADE_W-1:0] avg_next = fade_valid_s4 ? avg_sum[FADE_W-1:0] : agc_fade_avg;

  // slow reference
  // REF carries 15 more fraction bits than FA. With the step floored at FA's own
  // resolution it could only fall, and it would follow every slow fade down.
  wire signed [REF_SUM_W-1:0] ref_ext = {agc_fade_ref[REF_W-1], agc_fade_ref};
  wire signed [REF_W-1:0] avg_next_scaled = {avg_next, {REF_FRAC{1'b0}}};
  wire signed [REF_SUM_W-1:0] avg_next_ext = {avg_next_scaled[REF_W-1], avg_next_scaled};
  wire signed [REF_SUM_W-1:0] ref_diff = avg_next_ext - ref_ext;
  wire signed [REF_SUM_W-1:0] ref_step = ref_diff >>> fade_ref_sh_active;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [REF_SUM_W-1:0] ref_sum = ref_ext + ref_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [FADE_W-1:0] ref_whole = agc_fade_ref[REF_W-1:REF_FRAC];

  // A settle with a valid reference takes no new one, because the settled flag can fall
  // and rise again in the middle of a slow fade.
  wire ref_take = (fade_settle_rise_s4 && !agc_fade_ref_valid) || fade_lock_gained_s4;
  wire ref_track = fade_valid_s4 && !agc_fade;

  // entry and exit levels, from the reference of before the edge
  wire signed [LEVEL_W-1:0] depth_level = $signed(
      {{(LEVEL_W - FADE_FIELD_W - 4) {1'b0}}, fade_depth_active, 4'b0000}
  );
  wire signed [LEVEL_W-1:0] hyst_level = $signed(
      {{(LEVEL_W - FADE_FIELD_W - 4) {1'b0}}, fade_hyst_active, 4'b0000}
  );
  wire signed [LEVEL_W-1:0] ref_level = {{(LEVEL_W - FADE_W) {ref_whole[FADE_W-1]}}, ref_whole};
  wire signed [LEVEL_W-1:0] avg_level = {{(LEVEL_W - FADE_W) {avg_next[FADE_W-1]}}, avg_next};
  wire signed [LEVEL_W-1:0] enter_level = ref_level - depth_level;
  wire signed [LEVEL_W-1:0] exit_level = enter_level + hyst_level;
  wire fade_below = avg_level < enter_level;
  wire fade_above = avg_level > exit_level;

  // EXIT_N of 0 ends the fade after one slot, as 1 does.
  wire [EXIT_W-1:0] exit_count_inc = agc_fade_exit_count + 1'b1;
  wire exit_done = (exit_count_inc >= fade_exit_n_active);

  // The reference clears in IDLE as well as on the restart, and the fade flag goes with
  // it without an end event, so that a stale fade never meets the next acquisition.
  wire fade_sense = fade_valid_s4 && agc_fade_ref_valid && !fade_clear_s4;
  wire fade_begins = fade_sense && !agc_fade && fade_below;
  wire fade_ends = fade_sense && agc_fade && fade_above && exit_done;

  // average and reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_fade_avg <= {FADE_W{1'b0}};
      agc_fade_ref <= {REF_W{1'b0}};
    end else begin
      agc_fade_avg <= avg_next;
      if (ref_take) begin
        agc_fade_ref <= avg_next_scaled;
      end else if (ref_track) begin
        agc_fade_ref <= ref_sum[REF_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_fade_ref_valid <= 1'b0;
    end else if (fade_clear_s4) begin
      agc_fade_ref_valid <= 1'b0;
    end else if (ref_take) begin
      agc_fade_ref_valid <= 1'b1;
    end
  end

  // fade flag and exit count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_fade            <= 1'b0;
      agc_fade_exit_count <= {EXIT_W{1'b0}};
    end else if (fade_clear_s4 || fade_begins || fade_ends) begin
      agc_fade            <= fade_begins;
      agc_fade_exit_count <= {EXIT_W{1'b0}};
    end else if (fade_sense && agc_fade) begin
      agc_fade_exit_count <= fade_above ? exit_count_inc : {EXIT_W{1'b0}};
    end
  end

  // flag edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_fade_start <= 1'b0;
      agc_fade_end   <= 1'b0;
    end else begin
      agc_fade_start <= fade_begins;
      agc_fade_end   <= fade_ends;
    end
  end

endmodule
