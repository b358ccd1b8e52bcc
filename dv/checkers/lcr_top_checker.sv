// Assertions on the ports of lcr_top and the wiring of its side units

module lcr_top_checker #(
    parameter int LANES = 32
) (
    input                   clk,
    input                   core_rst_n,
    input                   psel,
    input                   penable,
    input                   pwrite,
    input [           11:0] paddr,
    input [           31:0] pwdata,
    input [            3:0] pstrb,
    input [           31:0] prdata,
    input                   pready,
    input                   pslverr,
    input                   irq,
    input                   m_axis_tvalid,
    input                   m_axis_tready,
    input [   10*LANES-1:0] m_axis_tdata,
    input [ 10*LANES/8-1:0] m_axis_tkeep,
    input [2*(LANES+8)-1:0] m_axis_tuser,
    input                   ing_valid_s1,
    input                   ing_first_s1,
    input                   ing_gap_s1,
    input                   ing_commit_s1,
    input                   csr_commit_req,
    input                   csr_commit_busy,
    input [            3:0] obuf_count,
    input [           31:0] nco_phase,
    input [           31:0] nco_freq,
    input [           31:0] pll_delta,
    input [           31:0] pll_nu_high,
    input [            2:0] pll_state,
    input                   pll_hold,
    input                   pll_stale,
    input                   pll_handoff_ack,
    input                   agc_fade,
    input                   fll_handoff_req,
    input [           31:0] fll_f_fll,
    input [           31:0] dop_f_eph,
    input [            3:0] dop_count,
    input                   dop_full,
    input                   dop_empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BEAT_W = 5 * LANES;
  localparam int USER_W = LANES + LCR_TU_STATUS_W;
  localparam int HALF_KEEP = BEAT_W / 8;

  // A slot registered at edge 1 is presented 7 clocks later, after edge 8.
  localparam int PIPE = LCR_LATENCY - 1;

  wire  [HALF_KEEP-1:0] keep_low = m_axis_tkeep[HALF_KEEP-1:0];
  wire  [HALF_KEEP-1:0] keep_high = m_axis_tkeep[2*HALF_KEEP-1:HALF_KEEP];
  wire                  one_beat = m_axis_tvalid && (keep_high == '0);
  wire                  first_low = m_axis_tuser[LANES+LCR_TU_FIRST];
  wire                  gap_low = m_axis_tuser[LANES+LCR_TU_GAP_IN];
  wire                  read_access = psel && penable && !pwrite;
  wire                  busy = csr_commit_busy;

  // slot flags delayed to the cycle in which the beat is presented
  logic [     PIPE-1:0] valid_pipe;
  logic [     PIPE-1:0] first_pipe;
  logic [     PIPE-1:0] gap_pipe;
  logic [          4:0] ready_run;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_pipe <= '0;
      first_pipe <= '0;
      gap_pipe   <= '0;
      ready_run  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE-2:0], ing_valid_s1};
      first_pipe <= {first_pipe[PIPE-2:0], ing_first_s1};
      gap_pipe   <= {gap_pipe[PIPE-2:0], ing_gap_s1};
      if (!m_axis_tready) begin
        ready_run <= '0;
      end else if (ready_run != '1) begin
        ready_run <= ready_run + 1'b1;
      end
    end
  end

  wire beat_due = valid_pipe[PIPE-2];
  wire beat_now = valid_pipe[PIPE-1];
  wire beat_flags = first_low == first_pipe[PIPE-1] && gap_low == gap_pipe[PIPE-1];
  wire drained = ready_run >= 5'(LCR_OBUF_DEPTH);

  wire [31:0] phase_next = nco_phase + 32'(LANES) * nco_freq + pll_delta;
  wire [31:0] freq_next = dop_f_eph + fll_f_fll + pll_nu_high;
  wire [9:0] read_word = paddr[11:2];

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // The formatter splits system calls inside properties, so it skips the assertions.
  // verilog_format: off

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !core_rst_n |=> !pready);

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      pslverr |-> psel && penable && pready);

  // pready stays low in the first cycle after the reset release, so this skips it.
  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      armed && read_access |-> pready);

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (psel && !penable) ##1 armed |-> psel && penable && $stable(paddr) && $stable(pwrite));

  a_apb_wait_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (psel && penable && !pready) ##1 armed |->
        psel && penable && $stable(paddr) && $stable(pwrite)
      && $stable(pwdata) && $stable(pstrb));

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !read_access |-> prdata == 32'd0);

  a_prdata_id :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      read_access && paddr[11:2] == LCR_REG_ID[11:2] |-> prdata == LCR_ID_VALUE);

  a_irq_reset :
  assert property (@(posedge clk) !core_rst_n |=> !irq);

  // m_axis
  a_tvalid_reset :
  assert property (@(posedge clk) !core_rst_n |=> !m_axis_tvalid);

  a_stall_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (m_axis_tvalid && !m_axis_tready) ##1 armed |-> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tuser) && $stable(m_axis_tkeep));

  a_keep_idle :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !m_axis_tvalid |-> m_axis_tkeep == '0);

  a_keep_low :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      m_axis_tvalid |-> &keep_low);

  a_keep_high :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      m_axis_tvalid |-> (&keep_high) || (keep_high == '0));

  a_unused_half_zero :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      one_beat |-> m_axis_tdata[2*BEAT_W-1:BEAT_W] == '0
      && m_axis_tuser[2*USER_W-1:USER_W] == '0);

  // fixed latency
  a_latency_empty :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (beat_due && obuf_count == '0) ##1 armed |-> one_beat && beat_flags);

  // Eight clocks with tready high empty a full buffer, even after a stall that held one beat.
  a_latency_drained :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      beat_now && drained |-> one_beat && beat_flags);

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !beat_now && drained |-> !m_axis_tvalid);

  // commit
  a_commit_marker :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      csr_commit_req ##1 armed |-> ing_commit_s1);

  a_commit_req_pulse :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      csr_commit_req ##1 armed |-> !csr_commit_req);

  a_commit_req_busy :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      armed && csr_commit_req |-> $rose(busy));

  // A reset ends the window early, so each of its clocks is checked only while armed.
  for (genvar k = 1; k <= 8; k++) begin : g_busy_length
    a_commit_busy_length :
    assert property (@(posedge clk) disable iff (!core_rst_n)
        armed && $rose(busy) ##1 armed [*k] |-> busy == (k < 8));
  end

  // NCO phase continuity
  a_phase_step :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      armed |-> nco_phase == $past(phase_next));

  // NCO frequency from the Doppler ramp, the FLL and the integrator
  a_freq_sum :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      armed |-> nco_freq == $past(freq_next));

  // side units
  a_handoff_ack_req :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      pll_handoff_ack |-> fll_handoff_req);

  a_hold_state :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      pll_hold == (pll_state == LCR_ST_HOLDOVER));

  a_status_units :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      read_access && read_word == LCR_REG_STATUS[11:2] |->
      prdata[LCR_STATUS_HOLDOVER] == pll_hold && prdata[LCR_STATUS_FADE] == agc_fade
      && prdata[LCR_STATUS_STALE] == pll_stale && prdata[LCR_STATUS_DQ_FULL] == dop_full
      && prdata[LCR_STATUS_DQ_EMPTY] == dop_empty
      && prdata[LCR_STATUS_DQ_COUNT_LSB+:4] == dop_count);

  a_obs_ffll :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      read_access && read_word == LCR_REG_OBS_FFLL[11:2] |-> prdata == fll_f_fll);

  a_obs_feph :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      read_access && read_word == LCR_REG_OBS_FEPH[11:2] |-> prdata == dop_f_eph);

  // verilog_format: on

endmodule
