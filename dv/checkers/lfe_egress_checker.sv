// Bound checker for lfe_egress
module lfe_egress_checker #(
    parameter int LANES = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pol_valid_s5,
    input logic                pol_touch_s5,
    input logic [16*LANES-1:0] pol_zx_s5,
    input logic [16*LANES-1:0] pol_zy_s5,
    input logic                csr_enable,
    input logic [         1:0] cma_mode,
    input logic                cma_gate_open,
    input logic                m_axis_x_tvalid,
    input logic [16*LANES-1:0] m_axis_x_tdata,
    input logic                m_axis_y_tvalid,
    input logic [16*LANES-1:0] m_axis_y_tdata
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [1:0] MODE_SINGLE = 2'd0;

  wire  beat_valid = csr_enable && pol_valid_s5 && !pol_touch_s5 && cma_gate_open;

  // A property that looks back is held off until the second edge after a reset, because
  // a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // verilog_format: off

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_x_tvalid && !m_axis_y_tvalid);

  a_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> m_axis_x_tvalid == $past(beat_valid));

  a_y_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> m_axis_y_tvalid == $past(beat_valid && cma_mode != MODE_SINGLE));

  a_y_not_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && $past(cma_mode == MODE_SINGLE) |-> !m_axis_y_tvalid);

  a_y_with_x :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_y_tvalid |-> m_axis_x_tvalid);

  a_x_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && m_axis_x_tvalid |-> m_axis_x_tdata == $past(pol_zx_s5));

  a_y_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && m_axis_y_tvalid |-> m_axis_y_tdata == $past(pol_zy_s5));

  // verilog_format: on

endmodule
