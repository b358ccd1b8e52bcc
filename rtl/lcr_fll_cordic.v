// Vectoring CORDIC of the FLL. It finds the angle of the window sum ZR + j ZI in 18
// clocks, following the solve clock count that lcr_fll starts when a window closes. The
// second clock finds the normalising shift from the magnitudes that lcr_fll takes in the
// first, the third scales the sums and folds them into the right half-plane, and one
// rotation per clock follows. The angle then holds until the next window is solved.

module lcr_fll_cordic (
    clk,
    rst_n,
    fll_solving,
    fll_solve_clock,
    fll_zr,
    fll_zi,
    fll_mag_any,
    fll_angle
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLOCK_W = 5;
  localparam integer STEP_W = 4;
  localparam integer KEEP_BITS = 20;
  localparam integer SHIFT_W = 5;
  localparam integer BITS_W = 6;
  localparam integer FIRST_ROTATION = 3;
  localparam integer W = LCR_FLL_CORDIC_W;
  localparam integer A = LCR_FLL_ANGLE_W;

  localparam integer LAST_ROTATION = FIRST_ROTATION + LCR_FLL_CORDIC_STEPS - 2;
  localparam integer LAST_STEP = LCR_FLL_CORDIC_STEPS - 1;

  localparam [CLOCK_W-1:0] CLOCK_SHIFT = 1;
  localparam [CLOCK_W-1:0] CLOCK_LOAD = 2;
  localparam [CLOCK_W-1:0] CLOCK_FIRST = FIRST_ROTATION[CLOCK_W-1:0];
  localparam [CLOCK_W-1:0] CLOCK_LAST = LAST_ROTATION[CLOCK_W-1:0];
  localparam [BITS_W-1:0] KEEP = KEEP_BITS[BITS_W-1:0];
  localparam signed [A-1:0] HALF_TURN = 1 << (A - 2);
  localparam [STEP_W-1:0] LAST_STEP_INDEX = LAST_STEP[STEP_W-1:0];

  input clk;
  input rst_n;
  input fll_solving;
  input [CLOCK_W-1:0] fll_solve_clock;
  input [LCR_FLL_ACC_W-1:0] fll_zr;
  input [LCR_FLL_ACC_W-1:0] fll_zi;
  input [LCR_FLL_ACC_W-1:0] fll_mag_any;
  output reg [A-1:0] fll_angle;

  integer bit_index;

  // round(2^24 atan(2^-i) / (2 pi))
  function [A-1:0] atan_step;
    input [STEP_W-1:0] step;
    begin
      case (step)
        4'd0: atan_step = 25'd2097152;
        4'd1: atan_step = 25'd1238021;
        4'd2: atan_step = 25'd654136;
        4'd3: atan_step = 25'd332050;
        4'd4: atan_step = 25'd166669;
        4'd5: atan_step = 25'd83416;
        4'd6: atan_step = 25'd41718;
        4'd7: atan_step = 25'd20860;
        4'd8: atan_step = 25'd10430;
        4'd9: atan_step = 25'd5215;
        4'd10: atan_step = 25'd2608;
        4'd11: atan_step = 25'd1304;
        4'd12: atan_step = 25'd652;
        4'd13: atan_step = 25'd326;
        4'd14: atan_step = 25'd163;
        default: atan_step = 25'd81;
      endcase
    end
  endfunction

  // normalising shift
  // bits(max(|ZR|, |ZI|)) is the leading one of |ZR| | |ZI|, which needs no compare.
  reg [BITS_W-1:0] fll_mag_bits;

  always @(*) begin
    fll_mag_bits = {BITS_W{1'b0}};
    for (bit_index = 0; bit_index < LCR_FLL_ACC_W; bit_index = bit_index + 1) begin
      if (fll_mag_any[bit_index]) begin
        fll_mag_bits = bit_index[BITS_W-1:0] + 1'b1;
      end
    end
  end

  wire [SHIFT_W-1:0] fll_shift_next =
      (fll_mag_bits > KEEP) ? fll_mag_bits[SHIFT_W-1:0] - KEEP[SHIFT_W-1:0] : {SHIFT_W{1'b0}};
  reg [SHIFT_W-1:0] fll_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_shift <= {SHIFT_W{1'b0}};
    end else if (fll_solving && fll_solve_clock == CLOCK_SHIFT) begin
      fll_shift <= fll_shift_next;
    end
  end

  // scale and fold
  // Only the low bits of the scaled sums are kept, the shift has made the rest a sign
  // extension.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LCR_FLL_ACC_W-1:0] fll_zr_scaled = $signed(fll_zr) >>> fll_shift;
  wire signed [LCR_FLL_ACC_W-1:0] fll_zi_scaled = $signed(fll_zi) >>> fll_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W-1:0] fll_x_scaled = fll_zr_scaled[W-1:0];
  wire signed [W-1:0] fll_y_scaled = fll_zi_scaled[W-1:0];
  wire fll_fold = fll_x_scaled[W-1];
  wire signed [A-1:0] fll_fold_angle = fll_y_scaled[W-1] ? -HALF_TURN : HALF_TURN;

  // rotations
  // The last step only needs the sign of y after the one before it, so both share the
  // last rotation clock and the angle is ready a clock earlier.
  reg signed [W-1:0] fll_x;
  reg signed [W-1:0] fll_y;
  wire [STEP_W-1:0] fll_step = fll_solve_clock[STEP_W-1:0] - CLOCK_FIRST[STEP_W-1:0];
  wire signed [W-1:0] fll_x_part = fll_x >>> fll_step;
  wire signed [W-1:0] fll_y_part = fll_y >>> fll_step;
  wire [A-1:0] fll_atan = atan_step(fll_step);
  wire [A-1:0] fll_atan_last = atan_step(LAST_STEP_INDEX);
  wire fll_y_neg = fll_y[W-1];
  wire fll_rotating = fll_solving && (fll_solve_clock >= CLOCK_FIRST) &&
      (fll_solve_clock <= CLOCK_LAST);
  wire fll_last = (fll_solve_clock == CLOCK_LAST);

  wire signed [W-1:0] fll_x_next = fll_y_neg ? fll_x - fll_y_part : fll_x + fll_y_part;
  wire signed [W-1:0] fll_y_next = fll_y_neg ? fll_y + fll_x_part : fll_y - fll_x_part;
  wire [A-1:0] fll_angle_next = fll_y_neg ? fll_angle - fll_atan : fll_angle + fll_atan;
  wire [A-1:0] fll_angle_down = fll_angle_next - fll_atan_last;
  wire [A-1:0] fll_angle_up = fll_angle_next + fll_atan_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_x     <= {W{1'b0}};
      fll_y     <= {W{1'b0}};
      fll_angle <= {A{1'b0}};
    end else if (fll_solving && fll_solve_clock == CLOCK_LOAD) begin
      fll_x     <= fll_fold ? -fll_x_scaled : fll_x_scaled;
      fll_y     <= fll_fold ? -fll_y_scaled : fll_y_scaled;
      fll_angle <= fll_fold ? fll_fold_angle : {A{1'b0}};
    end else if (fll_rotating) begin
      fll_x <= fll_x_next;
      fll_y <= fll_y_next;
      if (!fll_last) begin
        fll_angle <= fll_angle_next;
      end else if (fll_y_next[W-1]) begin
        fll_angle <= fll_angle_down;
      end else begin
        fll_angle <= fll_angle_up;
      end
    end
  end

endmodule
