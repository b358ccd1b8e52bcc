// Assertions on lcr_nco_rot: sideband delay, phase and frequency recurrences.

// The asynchronous reset of the design is also the disable of the assertions.
/* verilator lint_off SYNCASYNCNET */
module lcr_nco_rot_checker #(
    parameter int LANES = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                agc_valid_s3,
    input logic                agc_first_s3,
    input logic                agc_gap_s3,
    input logic                agc_commit_s3,
    input logic [        47:0] agc_blk_s3,
    input logic [20*LANES-1:0] agc_data_s3,
    input logic [        31:0] pll_delta,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frequency part of the integrator reaches the NCO.
    input logic [        47:0] pll_nu,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [        31:0] f_eph,
    input logic [        31:0] f_fll,
    input logic                rot_valid_s5,
    input logic                rot_first_s5,
    input logic                rot_gap_s5,
    input logic                rot_commit_s5,
    input logic [        47:0] rot_blk_s5,
    input logic [20*LANES-1:0] rot_data_s5,
    input logic [        31:0] nco_phase,
    input logic [        31:0] nco_freq,
    input logic [        31:0] nco_base
);

  // clocks since reset, so that $past never reaches into reset
  logic [1:0] clocks_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks_out_of_reset <= 2'd0;
    else if (clocks_out_of_reset != 2'd3) clocks_out_of_reset <= clocks_out_of_reset + 2'd1;
  end

  wire one_back = clocks_out_of_reset >= 2'd1;
  wire two_back = clocks_out_of_reset >= 2'd2;

  // slot sideband, two clocks from edge 3 to edge 5
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) two_back |-> rot_valid_s5 == $past(
      agc_valid_s3, 2
  ));
  a_first_delay :
  assert property (@(posedge clk) disable iff (!rst_n) two_back |-> rot_first_s5 == $past(
      agc_first_s3, 2
  ));
  a_gap_delay :
  assert property (@(posedge clk) disable iff (!rst_n) two_back |-> rot_gap_s5 == $past(
      agc_gap_s3, 2
  ));
  a_commit_delay :
  assert property (@(posedge clk) disable iff (!rst_n) two_back |-> rot_commit_s5 == $past(
      agc_commit_s3, 2
  ));
  a_blk_delay :
  assert property (@(posedge clk) disable iff (!rst_n) two_back |-> rot_blk_s5 == $past(
      agc_blk_s3, 2
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rot_valid_s5, rot_first_s5, rot_gap_s5, rot_commit_s5, nco_phase, nco_freq}
  ));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid_s5 |-> !$isunknown(rot_data_s5));

  // phase and frequency advance on every clock, valid slot or not
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) one_back |-> nco_phase == $past(
      32'(nco_phase + LANES * nco_freq + pll_delta)
  ));
  a_freq_step :
  assert property (@(posedge clk) disable iff (!rst_n) one_back |-> nco_freq == $past(
      32'(f_eph + f_fll + pll_nu[47:16])
  ));

  // The lane trees read nco_base in place of theta_reg + N f_reg, plus the rounding half.
  a_base_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_base == 32'(nco_phase + LANES * nco_freq + 32'h0020_0000));

  // a zero sample stays zero at every angle
  a_zero_sample :
  assert property (@(posedge clk) disable iff (!rst_n) agc_data_s3 == '0 |-> ##2 rot_data_s5 == '0);

endmodule
