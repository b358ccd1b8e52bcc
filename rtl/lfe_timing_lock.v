// Timing lock detector. We average the on-time and mid-sample block powers at edge 6 and
// compare their difference with their sum at edge 7, against the ON fraction to gain
// lock and the OFF fraction to keep it, so no divider is needed. IDLE clears the
// averages and HOLDOVER freezes them together with the flag.

module lfe_timing_lock (
    clk,
    rst_n,
    tim_commit_s4,
    tim_commit_s5,
    lvl_pow_valid_s5,
    lvl_pow_on_s5,
    lvl_pow_mid_s5,
    seq_state,
    csr_tlock_cfg,
    tim_locked,
    tim_lock_gained,
    tim_lock_lost
);

  parameter LANES = 32;

  // Only the state codes and the TLOCK_CFG layout apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The largest block power is N 2^16, so the bits above POW_W are always 0.
  localparam integer POW_W = 17 + $clog2(LANES);
  localparam integer AVG_FRAC = 16;
  localparam integer AVG_W = POW_W + AVG_FRAC;
  localparam integer SH_W = 4;
  localparam integer FRAC_W = 8;
  localparam integer CMP_W = AVG_W + FRAC_W + 1;

  input clk;
  input rst_n;
  input tim_commit_s4;
  input tim_commit_s5;
  input lvl_pow_valid_s5;
  // Only the bits a block power can reach are read, and TLOCK_CFG has spare bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] lvl_pow_on_s5;
  input [31:0] lvl_pow_mid_s5;
  input [31:0] csr_tlock_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LFE_STATE_W-1:0] seq_state;
  output reg tim_locked;
  output reg tim_lock_gained;
  output reg tim_lock_lost;

  // active TLOCK_CFG
  // Each part loads one edge before it is read, SH at edge 5 and ON and OFF at edge 6, so
  // the average and the compare read registers. The shadow is held while a commit is in
  // flight.
  localparam integer THRESH_W = 2 * FRAC_W;

  // Nothing reads the used copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SH_W-1:0] shift_used;
  wire [THRESH_W-1:0] thresh_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SH_W-1:0] avg_shift;
  wire [THRESH_W-1:0] thresh_active;

  lcr_commit_reg #(
      .WIDTH      (SH_W),
      .RESET_VALUE(LFE_RST_TLOCK_CFG[LFE_TLOCK_SH_LSB+:SH_W])
  ) u_shift_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(tim_commit_s4),
      .shadow(csr_tlock_cfg[LFE_TLOCK_SH_LSB+:SH_W]),
      .active(avg_shift),
      .used  (shift_used)
  );

  lcr_commit_reg #(
      .WIDTH(THRESH_W),
      .RESET_VALUE({
        LFE_RST_TLOCK_CFG[LFE_TLOCK_OFF_LSB+:FRAC_W], LFE_RST_TLOCK_CFG[LFE_TLOCK_ON_LSB+:FRAC_W]
      })
  ) u_thresh_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(tim_commit_s5),
      .shadow({csr_tlock_cfg[LFE_TLOCK_OFF_LSB+:FRAC_W], csr_tlock_cfg[LFE_TLOCK_ON_LSB+:FRAC_W]}),
      .active(thresh_active),
      .used  (thresh_used)
  );

  wire [FRAC_W-1:0] lock_on = thresh_active[0+:FRAC_W];
  wire [FRAC_W-1:0] lock_off = thresh_active[FRAC_W+:FRAC_W];

  wire in_idle = (seq_state == LFE_ST_IDLE);
  wire in_hold = (seq_state == LFE_ST_HOLDOVER);

  // averages, edge 6
  reg [AVG_W-1:0] avg_on;
  reg [AVG_W-1:0] avg_mid;

  // A + floor((2^16 x - A) / 2^SH) is taken as A + 2^(16 - SH) x + floor(-A / 2^SH), which
  // is exact because SH is at most 15. We form floor(-A / 2^SH) as (~A >>> SH) plus 1 when
  // the bits shifted out of A are all 0, so the recurrence is one shift and one carry-save
  // add rather than a subtract, a shift and an add in a row.
  function [AVG_W-1:0] average;
    input [AVG_W-1:0] previous;
    input [POW_W-1:0] power;
    input [SH_W-1:0] shift;
    reg [AVG_W-1:0] raised;
    reg signed [AVG_W:0] inverted;
    // The sum wraps to the width of the average, so the sign bit of the leak is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [AVG_W:0] leak;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [AVG_W-1:0] dropped;
    reg exact;
    begin
      raised = {power, {AVG_FRAC{1'b0}}} >> shift;
      inverted = ~$signed({1'b0, previous});
      leak = inverted >>> shift;
      dropped = previous & ~({AVG_W{1'b1}} << shift);
      exact = (dropped == {AVG_W{1'b0}});
      average = previous + raised + leak[AVG_W-1:0] + {{(AVG_W - 1) {1'b0}}, exact};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_on  <= {AVG_W{1'b0}};
      avg_mid <= {AVG_W{1'b0}};
    end else if (in_idle) begin
      avg_on  <= {AVG_W{1'b0}};
      avg_mid <= {AVG_W{1'b0}};
    end else if (!in_hold && lvl_pow_valid_s5) begin
      avg_on  <= average(avg_on, lvl_pow_on_s5[POW_W-1:0], avg_shift);
      avg_mid <= average(avg_mid, lvl_pow_mid_s5[POW_W-1:0], avg_shift);
    end
  end

  // lock compare, edge 7
  // 256 (on - mid) > F (on + mid) is compared as (256 - F) on > (256 + F) mid, so the two
  // products start from the averages at once.
  wire [FRAC_W-1:0] threshold = tim_locked ? lock_off : lock_on;
  wire [FRAC_W:0] on_weight = {1'b1, {FRAC_W{1'b0}}} - {1'b0, threshold};
  wire [FRAC_W:0] mid_weight = {1'b1, threshold};
  wire [CMP_W-1:0] on_side = on_weight * avg_on;
  wire [CMP_W-1:0] mid_side = mid_weight * avg_mid;
  wire above = on_side > mid_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_locked      <= 1'b0;
      tim_lock_gained <= 1'b0;
      tim_lock_lost   <= 1'b0;
    end else if (in_idle) begin
      tim_locked      <= 1'b0;
      tim_lock_gained <= 1'b0;
      tim_lock_lost   <= 1'b0;
    end else if (in_hold) begin
      tim_lock_gained <= 1'b0;
      tim_lock_lost   <= 1'b0;
    end else begin
      tim_locked      <= above;
      tim_lock_gained <= above && !tim_locked;
      tim_lock_lost   <= !above && tim_locked;
    end
  end

endmodule
