// Synthesized netlist of lcr_top in the place of the RTL, for netlist simulation
module lcr_tb_netlist_dut
  import lcr_tb_pkg::*;
#(
    parameter int LANES = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axis_tvalid,
    input  logic [   16*LANES-1:0] s_axis_tdata,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [   10*LANES-1:0] m_axis_tdata,
    output logic [ 10*LANES/8-1:0] m_axis_tkeep,
    output logic [2*(LANES+8)-1:0] m_axis_tuser,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [           11:0] paddr,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic [           31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    input  logic                   pps,
    output logic                   irq
);

  // the netlist is synthesized for one lane count and has no parameters
  lcr_top netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .pps          (pps),
      .irq          (irq)
  );

  // Names of lcr_top that the tests and the compare read. The netlist keeps none of them,
  // so they stay unknown here, except the three that the tests wait on: those follow the
  // model, which the ports are compared with every clock. A name that the testbench
  // starts to read must be added here, or netlist mode no longer compiles.
  logic [2:0] pll_state;
  logic dec_locked;
  logic agc_settled;

  logic [31:0] fll_f_fll, pll_delta, nco_freq, nco_phase, dop_f_eph, fll_handoff_step;
  logic [31:0] fll_estimate;
  logic [47:0] pll_nu, ing_blkcnt, ing_blk_s1, rot_blk_s5, agc_blk_s3, ing_pps_capture;
  logic [20*LANES-1:0] rot_data_s5, agc_data_s3;
  logic [16*LANES-1:0] ing_data_s1;
  logic [14*LANES-1:0] pll_sens_s6, pll_power_s6;
  logic [15*LANES-1:0] pll_cross_s6;
  logic [14+$clog2(LANES)-1:0] pll_sens_sum_s7;
  logic [15:0] agc_gain;
  logic [3:0] dop_count;
  logic pll_fll_restart, fll_handoff_req, pll_handoff_ack, pll_stale, pll_gear_trk, agc_fade;
  logic rot_valid_s5, dop_late, dop_applied, pll_hold, ing_commit_s1, fll_update;
  logic dec_slip_neg, dec_slip, agc_valid_s3, rot_gap_s5, rot_first_s5, rot_commit_s5;
  logic pll_lock_clear, pll_agc_restart, ing_valid_s1, ing_running, ing_pps_event;
  logic ing_missing, ing_gap_s1, ing_first_s1, dop_full, dop_empty, dec_overflow;
  logic dec_lock_lost, dec_lock_gained, dec_drop, agc_gap_s3, agc_first_s3;
  logic agc_fade_start, agc_fade_end, agc_commit_s3;

  // The compare samples the model at SAMPLE_DELAY, so we read it half a nanosecond later.
  always @(posedge clk) begin
    #(SAMPLE_DELAY + 0.5ns);
    pll_state   = 3'(lcr_tb.compare.model_signal("pll_state"));
    dec_locked  = 1'(lcr_tb.compare.model_signal("dec_locked"));
    agc_settled = 1'(lcr_tb.compare.model_signal("agc_settled"));
  end

endmodule
