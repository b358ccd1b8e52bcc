// Lock thresholds of lcr_lockdet, 256 LA >= LOCK_ON * LB and 256 LA >= LOCK_OFF * LB. We keep
// the two products and their compares in a module of their own, so that the equivalence
// checker meets the multipliers alone and the lock detector sees them as a box.

module lcr_lock_compare (
    dec_la,
    dec_lb,
    lock_on,
    lock_off,
    dec_above_on,
    dec_above_off
);

  // Only part of the shared definitions applies here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = LCR_LOCK_ACC_W;
  localparam integer LEVEL_W = ACC_W + 9;

  input [ACC_W-1:0] dec_la;
  input [ACC_W-1:0] dec_lb;
  input [7:0] lock_on;
  input [7:0] lock_off;
  output dec_above_on;
  output dec_above_off;

  wire signed [LEVEL_W-1:0] la_level = {dec_la[ACC_W-1], dec_la, 8'd0};
  wire signed [LEVEL_W-1:0] lb_wide = {{9{dec_lb[ACC_W-1]}}, dec_lb};
  wire signed [LEVEL_W-1:0] on_level = $signed({{(LEVEL_W - 8) {1'b0}}, lock_on}) * lb_wide;
  wire signed [LEVEL_W-1:0] off_level = $signed({{(LEVEL_W - 8) {1'b0}}, lock_off}) * lb_wide;

  assign dec_above_on  = la_level >= on_level;
  assign dec_above_off = la_level >= off_level;

endmodule
