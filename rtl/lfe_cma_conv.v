// Convergence flag. The block dispersion of the used rows updates an exponential average at
// edge 8, and one clock later the flag sets or clears against the CONV_CFG thresholds with
// hysteresis. In DUAL both rows must also show a separated output for the flag to set, and
// in every mode the average must have taken 2^CONV_SH updates since it was last cleared.

module lfe_cma_conv #(
    parameter integer DISP_W = 25
) (
    input clk,
    input rst_n,

    input              clear,
    input              update,
    input              dual_s7,
    input [DISP_W-1:0] disp_x_s7,
    input [DISP_W-1:0] disp_y_s7,
    input [       3:0] conv_sh,
    input [       3:0] conv_sh_active,

    input        dual,
    input [15:0] disp_cfg,
    input [ 1:0] rho_on,
    input [ 1:0] rho_off,

    output reg converged,
    output reg converged_rise
);

  // Only the CONV_CFG field positions apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BLK_W = DISP_W - 3;
  localparam integer AVG_FRAC = 8;
  localparam integer AVG_W = BLK_W + AVG_FRAC;
  localparam integer THR_SHIFT = 14;
  localparam integer FIELD_W = 8;
  localparam integer COUNT_W = 16;

  // block dispersion
  // The block dispersion drops the low bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DISP_W:0] disp_both = {1'b0, disp_x_s7} + {1'b0, disp_y_s7};
  wire [BLK_W-1:0] disp_block = dual_s7 ? disp_both[DISP_W:4] : disp_x_s7[DISP_W-1:3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AVG_W-1:0] disp_scaled = {disp_block, {AVG_FRAC{1'b0}}};

  // average
  reg [AVG_W-1:0] average;
  reg [COUNT_W-1:0] update_count;
  reg primed;
  reg updated;

  wire signed [AVG_W:0] step = $signed({1'b0, disp_scaled}) - $signed({1'b0, average});
  wire signed [AVG_W:0] step_shifted = step >>> conv_sh;
  // The average never leaves its range, so the carry out is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AVG_W:0] average_next = {1'b0, average} + step_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average      <= {AVG_W{1'b0}};
      update_count <= {COUNT_W{1'b0}};
      primed       <= 1'b0;
      updated      <= 1'b0;
    end else begin
      updated <= update && !clear;
      if (clear) begin
        average      <= {AVG_W{1'b0}};
        update_count <= {COUNT_W{1'b0}};
        primed       <= 1'b0;
      end else if (update) begin
        average <= primed ? average_next[AVG_W-1:0] : disp_scaled;
        primed  <= 1'b1;
        if (!update_count[COUNT_W-1]) begin
          update_count <= update_count + 1'b1;
        end
      end
    end
  end

  // threshold compares in the cycle after the update, flag one edge later beside the rho
  // compare
  wire [FIELD_W-1:0] disp_on = disp_cfg[LFE_CONV_DISP_ON_LSB+:FIELD_W];
  wire [FIELD_W-1:0] disp_off = disp_cfg[LFE_CONV_DISP_OFF_LSB+:FIELD_W];
  reg disp_low_s9;
  reg disp_high_s9;
  reg held_s9;
  reg updated_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_low_s9  <= 1'b0;
      disp_high_s9 <= 1'b0;
      held_s9      <= 1'b0;
      updated_s9   <= 1'b0;
    end else begin
      disp_low_s9 <= average < {{(AVG_W - FIELD_W - THR_SHIFT) {1'b0}}, disp_on, {THR_SHIFT{1'b0}}};
      disp_high_s9 <= average > {{(AVG_W - FIELD_W - THR_SHIFT) {1'b0}}, disp_off, {THR_SHIFT{1'b0}}};
      held_s9 <= (update_count >> conv_sh_active) != {COUNT_W{1'b0}};
      updated_s9 <= updated && !clear;
    end
  end

  // The hold-off keeps the flag down until the average has seen 2^CONV_SH blocks. The first
  // block loads the average whole and can read as converged from the starting taps alone.
  wire flag_on = held_s9 && disp_low_s9 && (!dual || &rho_on);
  wire flag_off = disp_high_s9 || (dual && |rho_off);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converged      <= 1'b0;
      converged_rise <= 1'b0;
    end else begin
      converged_rise <= 1'b0;
      if (clear) begin
        converged <= 1'b0;
      end else if (updated_s9 && !converged && flag_on) begin
        converged      <= 1'b1;
        converged_rise <= 1'b1;
      end else if (updated_s9 && converged && flag_off) begin
        converged <= 1'b0;
      end
    end
  end

endmodule
