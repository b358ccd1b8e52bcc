// Lock and slip detectors of lcr_decide, updated at edge 8 from the block sums and held in
// holdover. LA and LB average A and B, and the lock flag compares them with hysteresis, so
// no divider is needed. SR and SI average A and C with a shorter time constant. A crossing
// of the negative real axis, well left of the origin and while locked, arms the slip
// detector with its direction. The slip is counted when SR comes back to zero or above with
// SI still on the far side, even if the lock flag dropped in between.

module lcr_lockdet #(
    parameter integer LANES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        dec_valid_s7,
    input wire        dec_commit_s7,
    input wire [19:0] dec_a_s7,
    input wire [19:0] dec_b_s7,
    input wire [19:0] dec_c_s7,
    input wire        dec_slip_take,

    input wire [3:0] csr_lock_sh,
    input wire [3:0] csr_slip_sh,
    input wire [7:0] csr_lock_on,
    input wire [7:0] csr_lock_off,
    input wire       pll_lock_clear,
    input wire       pll_hold,

    output reg dec_locked,
    output reg dec_lock_gained,
    output reg dec_lock_lost,
    output reg dec_slip,
    output reg dec_slip_neg,
    output reg dec_slip_pending,
    output reg dec_slip_pending_neg
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = LCR_LOCK_ACC_W;
  localparam integer FILL_W = LCR_LOCK_FILL_W;
  localparam integer GUARD_SH = 4;
  localparam [31:0] RST_LOCK_CFG = lcr_rst_lock_cfg(LANES);

  // active copies of LOCK_CFG
  wire [3:0] lock_sh;
  wire [3:0] slip_sh;
  wire [7:0] lock_on;
  wire [7:0] lock_off;

  // Every stage of the detectors acts in the marker's own clock, so only used is read.
  /* verilator lint_off PINCONNECTEMPTY */
  lcr_commit_reg #(
      .WIDTH(24),
      .RESET_VALUE({
        RST_LOCK_CFG[LCR_LOCK_SH_LSB+:4],
        RST_LOCK_CFG[LCR_SLIP_SH_LSB+:4],
        RST_LOCK_CFG[LCR_LOCK_ON_LSB+:8],
        RST_LOCK_CFG[LCR_LOCK_OFF_LSB+:8]
      })
  ) u_lock_cfg (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(dec_commit_s7),
      .shadow({csr_lock_sh, csr_slip_sh, csr_lock_on, csr_lock_off}),
      .active(),
      .used  ({lock_sh, slip_sh, lock_on, lock_off})
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // No lock until the averages hold 2^LOCK_SH blocks. Right after a clear LA / LB is the
  // ratio of a few blocks, which a loop still pulling in passes by chance.
  reg [FILL_W-1:0] dec_lock_fill;
  wire [FILL_W:0] fill_need = {{FILL_W{1'b0}}, 1'b1} << lock_sh;
  wire lock_filled = {1'b0, dec_lock_fill} >= fill_need;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_lock_fill <= {FILL_W{1'b0}};
    end else if (pll_lock_clear) begin
      dec_lock_fill <= {FILL_W{1'b0}};
    end else if (dec_valid_s7 && !pll_hold && !(&dec_lock_fill)) begin
      dec_lock_fill <= dec_lock_fill + 1'b1;
    end
  end

  // exponential average, acc + ((target - acc) >>> shift)
  // The new value lies between acc and target, so it needs no saturation.
  function [ACC_W-1:0] average;
    input [ACC_W-1:0] acc;
    input [ACC_W-1:0] target;
    input [3:0] shift;
    reg signed [ACC_W:0] diff;
    // the sum is taken modulo 2^ACC_W, so the top bit of the step drops out
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ACC_W:0] step;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      diff = {target[ACC_W-1], target} - {acc[ACC_W-1], acc};
      step = diff >>> shift;
      average = acc + step[ACC_W-1:0];
    end
  endfunction

  // block sums times 256
  wire [ACC_W-1:0] target_a = {dec_a_s7, 8'd0};
  wire [ACC_W-1:0] target_b = {dec_b_s7, 8'd0};
  wire [ACC_W-1:0] target_c = {dec_c_s7, 8'd0};

  reg [ACC_W-1:0] dec_la;
  reg [ACC_W-1:0] dec_lb;
  reg [ACC_W-1:0] dec_sr;
  reg [ACC_W-1:0] dec_si;
  reg dec_slip_arm;
  reg dec_slip_arm_neg;

  wire [ACC_W-1:0] la_next = average(dec_la, target_a, lock_sh);
  wire [ACC_W-1:0] lb_next = average(dec_lb, target_b, lock_sh);
  wire [ACC_W-1:0] sr_next = average(dec_sr, target_a, slip_sh);
  wire [ACC_W-1:0] si_next = average(dec_si, target_c, slip_sh);

  // lock hysteresis on the averages before the update
  wire above_on;
  wire above_off;

  lcr_lock_compare u_lock_compare (
      .dec_la       (dec_la),
      .dec_lb       (dec_lb),
      .lock_on      (lock_on),
      .lock_off     (lock_off),
      .dec_above_on (above_on),
      .dec_above_off(above_off)
  );

  wire lb_positive = !dec_lb[ACC_W-1] && (|dec_lb);
  wire lock_set = lock_filled && lb_positive && above_on;
  wire lock_keep = above_off;
  wire locked_next = dec_locked ? lock_keep : lock_set;

  // crossings of the negative real axis
  wire sr_negative_next = sr_next[ACC_W-1];
  wire si_negative = dec_si[ACC_W-1];
  wire si_negative_next = si_next[ACC_W-1];
  wire crossing = sr_negative_next && (si_negative ^ si_negative_next);

  // arming guard, -SR >= LB >>> 4
  // Compare in ACC_W + 1 bits because -SR of the most negative SR does not fit in ACC_W.
  // A negative LB gives a negative guard, which every crossing passes.
  wire signed [ACC_W:0] sr_left_next = -$signed({sr_next[ACC_W-1], sr_next});
  wire signed [ACC_W:0] lb_guard = $signed({dec_lb[ACC_W-1], dec_lb}) >>> GUARD_SH;
  wire far_left = sr_left_next >= lb_guard;

  // arm, disarm and count
  // While armed, SI sits on the far side, so any crossing is one back the way it came.
  wire arm_set = dec_locked && !dec_slip_arm && crossing && far_left;
  wire arm_keep = dec_slip_arm && sr_negative_next && !crossing;
  wire far_side = si_negative_next ^ dec_slip_arm_neg;
  wire slip_found = dec_slip_arm && !sr_negative_next && far_side;

  wire update = dec_valid_s7 && !pll_lock_clear && !pll_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_la     <= {ACC_W{1'b0}};
      dec_lb     <= {ACC_W{1'b0}};
      dec_sr     <= {ACC_W{1'b0}};
      dec_si     <= {ACC_W{1'b0}};
      dec_locked <= 1'b0;
    end else if (pll_lock_clear) begin
      dec_la     <= {ACC_W{1'b0}};
      dec_lb     <= {ACC_W{1'b0}};
      dec_sr     <= {ACC_W{1'b0}};
      dec_si     <= {ACC_W{1'b0}};
      dec_locked <= 1'b0;
    end else if (dec_valid_s7 && !pll_hold) begin
      dec_la     <= la_next;
      dec_lb     <= lb_next;
      dec_sr     <= sr_next;
      dec_si     <= si_next;
      dec_locked <= locked_next;
    end
  end

  // slip arm and its direction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_slip_arm     <= 1'b0;
      dec_slip_arm_neg <= 1'b0;
    end else if (pll_lock_clear) begin
      dec_slip_arm     <= 1'b0;
      dec_slip_arm_neg <= 1'b0;
    end else if (update) begin
      dec_slip_arm     <= arm_set || arm_keep;
      dec_slip_arm_neg <= arm_set ? si_negative : dec_slip_arm_neg;
    end
  end

  // events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_lock_gained <= 1'b0;
      dec_lock_lost   <= 1'b0;
      dec_slip        <= 1'b0;
      dec_slip_neg    <= 1'b0;
    end else begin
      dec_lock_gained <= update && !dec_locked && locked_next;
      dec_lock_lost   <= update && dec_locked && !locked_next;
      dec_slip        <= update && slip_found;
      dec_slip_neg    <= update && slip_found && dec_slip_arm_neg;
    end
  end

  // A slip found at this edge is not yet visible to the slot packed at the same edge, so
  // setting the flag takes priority over the take.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_slip_pending     <= 1'b0;
      dec_slip_pending_neg <= 1'b0;
    end else if (update && slip_found) begin
      dec_slip_pending     <= 1'b1;
      dec_slip_pending_neg <= dec_slip_arm_neg;
    end else if (dec_slip_take) begin
      dec_slip_pending     <= 1'b0;
      dec_slip_pending_neg <= 1'b0;
    end
  end

endmodule
