// Sample ingress. Every clock forms one slot from the s_axis beat, valid while ENABLE is
// set, and flags missing beats once the stream runs. At edge 2 each converter is delayed
// by its own skew of 0 to 7 samples, reaching into the beat before, and its rounded DC
// estimate is subtracted. The estimates follow the block means of the raw codes at edge 3.

module lfe_ingress #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                s_axis_tvalid,
    input [64*LANES-1:0] s_axis_tdata,
    input                csr_enable,
    input                csr_commit_req,
    // The buses carry whole registers, and only the fields below are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [        31:0] csr_deskew,
    input [        31:0] csr_dc_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input                seq_hold,

    output reg                             ing_valid_s2,
    output reg                             ing_prev_valid_s2,
    output reg                             ing_touch_s2,
    output reg                             ing_commit_s2,
    output reg [             64*LANES-1:0] ing_smp_s2,
    output reg                             ing_running,
    output reg                             ing_missing,
    output reg [4*($clog2(2*LANES)+1)-1:0] ing_clip_count,
    output reg [                     31:0] ing_dc
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit-local widths
  localparam integer SAMPLES = 2 * LANES;  // per converter and beat
  localparam integer CONV_BITS = SAMPLES * LFE_SMP_W;
  localparam integer SAMPLES_LOG2 = $clog2(SAMPLES);
  localparam integer CLIP_W = SAMPLES_LOG2 + 1;
  localparam integer HIST = LFE_SKEW_MAX;  // samples kept from the slot before
  localparam integer HIST_BITS = HIST * LFE_SMP_W;
  localparam integer SUM_W = SAMPLES_LOG2 + LFE_SMP_W;
  localparam integer MEAN_SHIFT = LFE_DC_FRAC - SAMPLES_LOG2;
  localparam integer DIFF_W = LFE_DC_W + 2;  // x - DC plus the rounding half
  localparam integer DC_SH_W = 4;
  localparam integer DESKEW_W = 4 * LFE_SKEW_W;

  localparam signed [LFE_SMP_W-1:0] SMP_MAX = LFE_SMP_MAX[LFE_SMP_W-1:0];
  localparam signed [LFE_SMP_W-1:0] SMP_MIN = LFE_SMP_MIN[LFE_SMP_W-1:0];
  localparam signed [DIFF_W-1:0] DIFF_ONE = 1;
  localparam signed [LFE_DC_W:0] DC_ROUND = 1 << (LFE_DC_FRAC - 1);

  function [LFE_SMP_W-1:0] sat_sample;
    input signed [LFE_SMP_W:0] value;
    begin
      if (value > $signed({1'b0, SMP_MAX})) begin
        sat_sample = SMP_MAX;
      end else if (value < $signed({1'b1, SMP_MIN})) begin
        sat_sample = SMP_MIN;
      end else begin
        sat_sample = value[LFE_SMP_W-1:0];
      end
    end
  endfunction

  // active copies of the shadow fields
  reg commit_s1;

  wire [DESKEW_W-1:0] deskew_shadow = {
    csr_deskew[LFE_DESKEW_YQ_LSB+:LFE_SKEW_W],
    csr_deskew[LFE_DESKEW_YI_LSB+:LFE_SKEW_W],
    csr_deskew[LFE_DESKEW_XQ_LSB+:LFE_SKEW_W],
    csr_deskew[LFE_DESKEW_XI_LSB+:LFE_SKEW_W]
  };
  localparam [DESKEW_W-1:0] DESKEW_RESET = {
    LFE_RST_DESKEW[LFE_DESKEW_YQ_LSB+:LFE_SKEW_W],
    LFE_RST_DESKEW[LFE_DESKEW_YI_LSB+:LFE_SKEW_W],
    LFE_RST_DESKEW[LFE_DESKEW_XQ_LSB+:LFE_SKEW_W],
    LFE_RST_DESKEW[LFE_DESKEW_XI_LSB+:LFE_SKEW_W]
  };

  wire [DESKEW_W-1:0] deskew_used;
  wire dc_enable_used;
  wire [DC_SH_W-1:0] dc_sh_used;

  // Each stage reads the shadow value in the clock the marker passes it, so the active
  // outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lcr_commit_reg #(
      .WIDTH      (DESKEW_W + 1),
      .RESET_VALUE({LFE_RST_DC_CFG[LFE_DC_ENABLE], DESKEW_RESET})
  ) u_deskew_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(commit_s1),
      .shadow({csr_dc_cfg[LFE_DC_ENABLE], deskew_shadow}),
      .active(),
      .used  ({dc_enable_used, deskew_used})
  );

  lcr_commit_reg #(
      .WIDTH      (DC_SH_W),
      .RESET_VALUE(LFE_RST_DC_CFG[LFE_DC_SH_LSB+:DC_SH_W])
  ) u_dc_sh_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(ing_commit_s2),
      .shadow(csr_dc_cfg[LFE_DC_SH_LSB+:DC_SH_W]),
      .active(),
      .used  (dc_sh_used)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // stream state and edge-1 sideband
  reg valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_running <= 1'b0;
      ing_missing <= 1'b0;
      valid_s1    <= 1'b0;
      commit_s1   <= 1'b0;
    end else begin
      ing_missing <= csr_enable & ing_running & ~s_axis_tvalid;
      valid_s1    <= csr_enable & s_axis_tvalid;
      commit_s1   <= csr_commit_req;
      if (!csr_enable) begin
        ing_running <= 1'b0;
      end else if (s_axis_tvalid) begin
        ing_running <= 1'b1;
      end
    end
  end

  // Beats load only when tvalid is high, so an undriven bus never enters the datapath.
  // No reset, because a slot reads these samples only when it is valid.
  reg [64*LANES-1:0] beat_s1;

  always @(posedge clk) begin
    if (s_axis_tvalid) begin
      beat_s1 <= s_axis_tdata;
    end
  end

  // edge-2 sideband
  wire skew_any = |deskew_used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s2      <= 1'b0;
      ing_prev_valid_s2 <= 1'b0;
      ing_touch_s2      <= 1'b1;
      ing_commit_s2     <= 1'b0;
    end else begin
      ing_valid_s2      <= valid_s1;
      ing_prev_valid_s2 <= ing_valid_s2;
      ing_touch_s2      <= ~valid_s1 | (~ing_valid_s2 & skew_any);
      ing_commit_s2     <= commit_s1;
    end
  end

  // per-converter datapath
  reg [4*HIST_BITS-1:0] history;
  reg [4*SUM_W-1:0] sum_s2;
  reg valid_sum_s2;
  reg [4*LFE_DC_W-1:0] dc_estimate;

  genvar c;
  genvar m;
  generate
    for (c = 0; c < LFE_CONV; c = c + 1) begin : g_conv
      wire [CONV_BITS-1:0] raw = beat_s1[CONV_BITS*c+:CONV_BITS];
      wire [LFE_SKEW_W-1:0] skew = deskew_used[LFE_SKEW_W*c+:LFE_SKEW_W];
      wire [CONV_BITS+HIST_BITS-1:0] extended = {raw, history[HIST_BITS*c+:HIST_BITS]};
      wire [LFE_SKEW_W-1:0] reach = HIST[LFE_SKEW_W-1:0] - skew;
      wire [CONV_BITS-1:0] deskewed = extended[LFE_SMP_W*reach+:CONV_BITS];
      wire signed [LFE_SMP_W-1:0] dc_code = ing_dc[LFE_SMP_W*c+:LFE_SMP_W];

      // deskew and DC removal
      for (m = 0; m < SAMPLES; m = m + 1) begin : g_smp
        wire signed [LFE_SMP_W-1:0] sample = deskewed[LFE_SMP_W*m+:LFE_SMP_W];
        wire signed [  LFE_SMP_W:0] removed = sample - dc_code;

        always @(posedge clk) begin
          ing_smp_s2[CONV_BITS*c+LFE_SMP_W*m+:LFE_SMP_W] <= dc_enable_used ? sat_sample(removed) :
              sample;
        end
      end

      // raw block sum and clipped codes
      reg signed [SUM_W-1:0] block_sum;
      reg [CLIP_W-1:0] clipped;
      reg signed [LFE_SMP_W-1:0] code;
      integer i;
      always @* begin
        block_sum = {SUM_W{1'b0}};
        clipped   = {CLIP_W{1'b0}};
        for (i = 0; i < SAMPLES; i = i + 1) begin
          code      = raw[LFE_SMP_W*i+:LFE_SMP_W];
          block_sum = block_sum + {{(SUM_W - LFE_SMP_W) {code[LFE_SMP_W-1]}}, code};
          clipped   = clipped + {{(CLIP_W - 1) {1'b0}}, (code == SMP_MAX) || (code == SMP_MIN)};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          history[HIST_BITS*c+:HIST_BITS]  <= {HIST_BITS{1'b0}};
          ing_clip_count[CLIP_W*c+:CLIP_W] <= {CLIP_W{1'b0}};
        end else begin
          history[HIST_BITS*c+:HIST_BITS] <= valid_s1 ? raw[CONV_BITS-1-:HIST_BITS] :
              {HIST_BITS{1'b0}};
          ing_clip_count[CLIP_W*c+:CLIP_W] <= valid_s1 ? clipped : {CLIP_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        sum_s2[SUM_W*c+:SUM_W] <= block_sum;
      end

      // DC estimate, stepped by rnd(x - DC, SH)
      wire signed [SUM_W-1:0] sum = sum_s2[SUM_W*c+:SUM_W];
      wire signed [LFE_DC_W-1:0] dc_old = dc_estimate[LFE_DC_W*c+:LFE_DC_W];
      wire signed [LFE_DC_W-1:0] block_mean;
      if (MEAN_SHIFT > 0) begin : g_scale
        assign block_mean = {sum, {MEAN_SHIFT{1'b0}}};
      end else begin : g_noscale
        assign block_mean = sum;
      end
      wire signed [DIFF_W-1:0] mean_ext = {
        {(DIFF_W - LFE_DC_W) {block_mean[LFE_DC_W-1]}}, block_mean
      };
      wire signed [DIFF_W-1:0] dc_ext = {{(DIFF_W - LFE_DC_W) {dc_old[LFE_DC_W-1]}}, dc_old};
      wire signed [DIFF_W-1:0] dc_diff = mean_ext - dc_ext;
      wire signed [DIFF_W-1:0] dc_half = (DIFF_ONE <<< dc_sh_used) >>> 1;
      wire signed [DIFF_W-1:0] dc_step = (dc_diff + dc_half) >>> dc_sh_used;
      // The new estimate lies between the old one and the block mean.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIFF_W-1:0] dc_sum = dc_ext + dc_step;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LFE_DC_W-1:0] dc_new = dc_sum[LFE_DC_W-1:0];
      // The fraction bits only carry the rounding half into the code.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [LFE_DC_W:0] dc_half_code = {dc_new[LFE_DC_W-1], dc_new} + DC_ROUND;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LFE_DC_W-LFE_DC_FRAC:0] dc_rounded = dc_half_code[LFE_DC_W:LFE_DC_FRAC];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_estimate[LFE_DC_W*c+:LFE_DC_W] <= {LFE_DC_W{1'b0}};
          ing_dc[LFE_SMP_W*c+:LFE_SMP_W]    <= {LFE_SMP_W{1'b0}};
        end else if (!csr_enable) begin
          dc_estimate[LFE_DC_W*c+:LFE_DC_W] <= {LFE_DC_W{1'b0}};
          ing_dc[LFE_SMP_W*c+:LFE_SMP_W]    <= {LFE_SMP_W{1'b0}};
        end else if (valid_sum_s2 && !seq_hold) begin
          dc_estimate[LFE_DC_W*c+:LFE_DC_W] <= dc_new;
          ing_dc[LFE_SMP_W*c+:LFE_SMP_W]    <= sat_sample(dc_rounded);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sum_s2 <= 1'b0;
    end else begin
      valid_sum_s2 <= valid_s1;
    end
  end

endmodule
