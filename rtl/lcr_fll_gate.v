// Coherence gate of the FLL, 256 (|ZR| + |ZI|) >= GATE * ZM. The magnitudes are taken in
// the first solve clock and summed in the second, and the compare is registered in the
// clock before the update. The magnitudes also give the CORDIC its normalising shift.

module lcr_fll_gate (
    clk,
    rst_n,
    fll_solving,
    fll_solve_clock,
    fll_prep,
    fll_zr,
    fll_zi,
    fll_zm,
    fll_gate,
    fll_mag_any,
    fll_coherent
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GATE_W = 8;
  localparam integer TIMER_W = 5;
  localparam integer MAG_W = LCR_FLL_ACC_W + 1;
  localparam integer GATE_PROD_W = LCR_FLL_ACC_W + GATE_W;

  localparam [TIMER_W-1:0] MAG_CLOCK = 0;
  localparam [TIMER_W-1:0] SUM_CLOCK = 1;

  input clk;
  input rst_n;
  input fll_solving;
  input [TIMER_W-1:0] fll_solve_clock;
  input fll_prep;
  input [LCR_FLL_ACC_W-1:0] fll_zr;
  input [LCR_FLL_ACC_W-1:0] fll_zi;
  input [LCR_FLL_ACC_W-1:0] fll_zm;
  input [GATE_W-1:0] fll_gate;
  output [LCR_FLL_ACC_W-1:0] fll_mag_any;
  output reg fll_coherent;

  // magnitudes
  reg [LCR_FLL_ACC_W-1:0] fll_zr_mag;
  reg [LCR_FLL_ACC_W-1:0] fll_zi_mag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_zr_mag <= {LCR_FLL_ACC_W{1'b0}};
      fll_zi_mag <= {LCR_FLL_ACC_W{1'b0}};
    end else if (fll_solving && fll_solve_clock == MAG_CLOCK) begin
      fll_zr_mag <= fll_zr[LCR_FLL_ACC_W-1] ? -fll_zr : fll_zr;
      fll_zi_mag <= fll_zi[LCR_FLL_ACC_W-1] ? -fll_zi : fll_zi;
    end
  end

  assign fll_mag_any = fll_zr_mag | fll_zi_mag;

  reg [MAG_W-1:0] fll_mag_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_mag_sum <= {MAG_W{1'b0}};
    end else if (fll_solving && fll_solve_clock == SUM_CLOCK) begin
      fll_mag_sum <= {1'b0, fll_zr_mag} + {1'b0, fll_zi_mag};
    end
  end

  // gate
  // ZM is a sum of squares, so it is read as unsigned.
  wire [GATE_PROD_W-1:0] fll_gate_level = fll_gate * fll_zm;
  wire fll_coherent_next = {fll_mag_sum, {GATE_W{1'b0}}} >= {1'b0, fll_gate_level};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_coherent <= 1'b0;
    end else if (fll_prep) begin
      fll_coherent <= fll_coherent_next;
    end
  end

endmodule
