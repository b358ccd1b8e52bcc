// Loop filter and sequencer properties of lcr_pll.

module lcr_pll_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        pll_valid_s7,
    input logic        pll_gap_s7,
    input logic        csr_enable,
    input logic        csr_reacquire,
    input logic [31:0] pll_delta,
    input logic [47:0] pll_nu,
    input logic [ 2:0] pll_state,
    input logic        pll_lock_clear
);

  `include "lcr_defs.vh"

  wire in_loop = (pll_state == LCR_ST_PLL_ACQ) || (pll_state == LCR_ST_TRACK);
  wire loop_run = pll_valid_s7 && in_loop;

  // loop filter
  a_delta_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !loop_run |=> pll_delta == 32'd0);

  a_nu_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!csr_enable || pll_state == LCR_ST_IDLE) |=> pll_nu == 48'd0);

  a_nu_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_enable && pll_state != LCR_ST_IDLE && !loop_run) |=> $stable(
      pll_nu
  ));

  // state encoding
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC || pll_state == LCR_ST_PLL_ACQ ||
      pll_state == LCR_ST_TRACK);

  a_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_IDLE |=> pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC);

  a_from_agc :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_AGC |=> pll_state != LCR_ST_TRACK);

  a_from_acq :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_PLL_ACQ |=> pll_state != LCR_ST_AGC);

  a_from_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_state == LCR_ST_TRACK |=> pll_state != LCR_ST_AGC);

  // sequencer rules
  a_disable :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_enable |=> pll_state == LCR_ST_IDLE);

  a_reacquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_enable && in_loop && (csr_reacquire || (pll_valid_s7 && pll_gap_s7))) |=>
      (pll_state == LCR_ST_PLL_ACQ && pll_lock_clear));

  // lock clear
  a_clear_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC) |-> pll_lock_clear);

  a_clear_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pll_state == LCR_ST_PLL_ACQ
  ) |-> pll_lock_clear);

  a_clear_where :
  assert property (@(posedge clk) disable iff (!rst_n)
      pll_lock_clear |->
      (pll_state == LCR_ST_IDLE || pll_state == LCR_ST_AGC || pll_state == LCR_ST_PLL_ACQ));

  a_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pll_lock_clear && pll_state == LCR_ST_PLL_ACQ) |->
      ($past(
      pll_state
  ) != LCR_ST_PLL_ACQ || $past(
      csr_reacquire
  ) || $past(
      pll_valid_s7
  )));

endmodule
