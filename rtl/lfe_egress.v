// Output streams at edge 6: the butterfly outputs pass every clock, and a beat is valid
// only when ENABLE is set, the slot was delivered without touching a missing beat and the
// output gate is open. The Y stream stays invalid in SINGLE.

module lfe_egress #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                pol_valid_s5,
    input                pol_touch_s5,
    input [16*LANES-1:0] pol_zx_s5,
    input [16*LANES-1:0] pol_zy_s5,
    input                csr_enable,
    input [         1:0] cma_mode,
    input                cma_gate_open,

    output reg                m_axis_x_tvalid,
    output reg [16*LANES-1:0] m_axis_x_tdata,
    output reg                m_axis_y_tvalid,
    output reg [16*LANES-1:0] m_axis_y_tdata
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire beat_valid = csr_enable && pol_valid_s5 && !pol_touch_s5 && cma_gate_open;
  wire dual_output = cma_mode != LFE_MODE_SINGLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_x_tvalid <= 1'b0;
      m_axis_y_tvalid <= 1'b0;
    end else begin
      m_axis_x_tvalid <= beat_valid;
      m_axis_y_tvalid <= beat_valid && dual_output;
    end
  end

  // Data is loaded on every slot and left without reset, because a sink reads it only
  // with tvalid.
  always @(posedge clk) begin
    m_axis_x_tdata <= pol_zx_s5;
    m_axis_y_tdata <= pol_zy_s5;
  end

endmodule
