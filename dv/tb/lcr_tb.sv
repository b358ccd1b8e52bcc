// Top-level testbench of looper-CR
module lcr_tb;
  import lcr_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pps = 1'b0;

  logic s_axis_tvalid;
  logic [IN_W-1:0] s_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [KEEP_W-1:0] m_axis_tkeep;
  logic [USER_W-1:0] m_axis_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Design under test, the RTL or in netlist mode the synthesized netlist

`ifdef LCR_TB_NETLIST
  `define LCR_TB_DUT lcr_tb_netlist_dut
`else
  `define LCR_TB_DUT lcr_top
`endif

  `LCR_TB_DUT #(
      .LANES(LANES)
  ) dut (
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

  // Drivers, scoreboard and model comparison

  lcr_tb_apb apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lcr_tb_source source (
      .clk          (clk),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata)
  );

  lcr_tb_sink sink (
      .clk          (clk),
      .m_axis_tready(m_axis_tready)
  );

  lcr_tb_scoreboard scoreboard (
      .clk          (clk),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser)
  );

  lcr_tb_compare compare (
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

  // Cycle count and reset as the block sees it

  int release_edges;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge rst_n) begin
    in_reset = 1'b1;
    enable_reg = 1'b0;
    release_edges = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      release_edges = 0;
    end else if (in_reset) begin
      release_edges++;
      if (release_edges == 2) in_reset = 1'b0;
    end
  end

  // Plusargs

  string test_name = "smoke";
  int seed = 1;
  real df_mhz = 1.0;
  real esn0_db = 10.0;
  real blt = 0.001;
  longint nsym = 131072;
  real linewidth_hz;
  int slip_sh;
  int agc_tol = int'(48.0 * $sqrt(32.0 / LANES));
  bit nomodel;
  bit df_given, esn0_given, blt_given, nsym_given, linewidth_given, slip_sh_given;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    df_given = $value$plusargs("DF_MHZ=%f", df_mhz);
    esn0_given = $value$plusargs("ESN0_DB=%f", esn0_db);
    blt_given = $value$plusargs("BLT=%f", blt);
    nsym_given = $value$plusargs("NSYM=%d", nsym);
    linewidth_given = $value$plusargs("LINEWIDTH_HZ=%f", linewidth_hz);
    slip_sh_given = $value$plusargs("SLIP_SH=%d", slip_sh);
    void'($value$plusargs("AGC_TOL=%d", agc_tol));
    nomodel = $test$plusargs("NOMODEL");
  end

  // Watchdog and results

  longint watchdog = 400000;
  int failures;
  string figures;

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
      $fatal(1, "test %s hung", test_name);
    end
  end

  // Failed checks are printed and counted, so a run reports them all before it stops.
  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test();
    string model_note = nomodel ? ", model compare off (+NOMODEL)" :
        $sformatf(", %0d cycles equal to the model", compare.compared);
    tick(16);
    failures += apb.unexpected_errors;
    if (scoreboard.errors > 0) failures++;
    if (failures == 0) begin
      $display("PASS %s: %s%s", test_name, figures, model_note);
      $finish;
    end else begin
      $display("FAIL %s: %0d failed checks, %0d output errors; %s%s", test_name, failures,
               scoreboard.errors, figures, model_note);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Common steps

  // advance to the drive point n cycles on
  task automatic tick(input longint n = 1);
    if (n <= 0) return;
    repeat (n) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // rst_n is asserted and released away from the clock edges, as a board reset would be
  task automatic power_on_reset();
    #(CLK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(CLK_PERIOD * 0.43);
    rst_n = 1'b1;
    wait (!in_reset);
    tick();
  endtask

  task automatic read(input reg_e id, output bit [31:0] data);
    apb.read(id, data);
  endtask

  task automatic write(input reg_e id, input bit [31:0] data);
    apb.write(id, data);
  endtask

  task automatic command(input field_e bit_name);
    write(R_CMD, mask(bit_name));
  endtask

  task automatic commit();
    bit [31:0] status;
    command(F_CMD_COMMIT);
    do read(R_STATUS, status); while (field_get(status, F_STATUS_COMMIT_BUSY) != 0);
  endtask

  // The log2 block power of 32 lanes varies by about 7 LSB rms at 10 dB and 16 LSB at
  // -5 dB, so the reset TOL of 10 seldom holds for SETTLE_N blocks in a row. We widen it
  // to 48 unless +AGC_TOL says otherwise, and by sqrt(32 / N) for fewer lanes, whose
  // block power spreads that much more.
  task automatic program_agc();
    write(R_AGC_LOOP, field_put(lcr_tb_reg_reset(int'(R_AGC_LOOP)), F_AGC_TOL, agc_tol));
  endtask

  task automatic open_stream(input real freq_mhz, input real es_n0, input int noise = 1);
    stream = lcr_tb_stream_new(LANES, es_n0, freq_mhz * 1.0e6, seed, noise);
    if (stream == null) $fatal(1, "channel model cannot be built");
    source.running = 1'b1;
  endtask

  task automatic enable_block();
    write(R_INT_ENABLE, mask(F_INT_ALL));
    write(R_CTRL, mask(F_CTRL_ENABLE));
  endtask

  task automatic wait_state(input int state, input int limit, input string why);
    int waited = 0;
    while (int'(dut.pll_state) != state) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: no %s within %0d cycles (state %s)", why, state_name(state),
                           limit, state_name(int'(dut.pll_state))));
        finish_test();
      end
    end
  endtask

  task automatic count_bit_errors(input bit on);
    scoreboard.first_locked_cycle = -1;
    scoreboard.count_errors = on;
  endtask

  task automatic wait_lock(input int limit, input string why);
    int waited = 0;
    while (dut.dec_locked !== 1'b1) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: no lock within %0d cycles", why, limit));
        finish_test();
      end
    end
  endtask

  // Loop gains for a noise bandwidth at an operating point, from the coefficient routine
  task automatic program_gains(input real blt_acq, input real blt_trk, input real es_n0);
    int kp, ki, comp;
    if (lcr_tb_coeffs(blt_acq, es_n0, 0, kp, ki, comp) != 0)
      check(0, $sformatf("no gain codes for BLT %g at %g dB", blt_acq, es_n0));
    write(R_KP_ACQ, kp);
    write(R_KI_ACQ, ki);
    write(R_COMP, comp);
    if (lcr_tb_coeffs(blt_trk, es_n0, 0, kp, ki, comp) != 0)
      check(0, $sformatf("no gain codes for BLT %g at %g dB", blt_trk, es_n0));
    write(R_KP_TRK, kp);
    write(R_KI_TRK, ki);
  endtask

  // Lock thresholds at 0.6 and 0.3 of the in-lock ratio, which is the signal share of the power
  // times the mean of cos 2 phi (1 unless phase noise spreads the phase error)
  task automatic program_lock_thresholds(input real es_n0, input real cos_level = 1.0);
    real rho = 10.0 ** (es_n0 / 10.0);
    real share = cos_level * rho / (1.0 + rho);
    bit [31:0] value = lcr_tb_reg_reset(int'(R_LOCK_CFG));
    value = field_put(value, F_LOCK_ON, $rtoi(256.0 * 0.6 * share + 0.5));
    value = field_put(value, F_LOCK_OFF, $rtoi(256.0 * 0.3 * share + 0.5));
    write(R_LOCK_CFG, value);
  endtask

  function automatic real nco_freq_hz();
    return real'($signed(dut.nco_freq)) / 4294967296.0 * SYMBOL_RATE;
  endfunction

  // Decoded bit errors allowed: the coherent DBPSK rate at 1 dB below the operating
  // point, plus five standard deviations and three errors.
  function automatic longint bit_error_bound(longint bits, real es_n0);
    real rho = 10.0 ** ((es_n0 - 1.0) / 10.0);
    real mean = real'(bits) * 2.0 * qfunc($sqrt(2.0 * rho));
    return longint'($floor(mean + 5.0 * $sqrt(mean) + 3.0));
  endfunction

  // Phase error monitor: lane phases of a block are formed at its edge 3, so the NCO
  // state in cycle t belongs to the beat sent in cycle t - 3.

  bit phase_monitor;
  bit phase_accumulate;
  real phase_offset;
  real phase_offset_max;

  always @(posedge clk) begin
    int seq;
    #(SAMPLE_DELAY);
    if (phase_monitor && !in_reset && stream != null && cycle >= 3) begin
      seq = seq_ring[(cycle-3)%8];
      if (seq >= 0) begin
        phase_offset = lcr_tb_stream_phase(stream, seq, int'(dut.nco_phase), int'(dut.nco_freq),
                                           int'(phase_accumulate));
        if (magnitude(phase_offset) > phase_offset_max) phase_offset_max = magnitude(phase_offset);
      end
    end
  end

  // irq and state history for edge-exact checks
  bit irq_trace[longint];
  int state_trace[longint];

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    irq_trace[cycle] = irq === 1'b1;
    state_trace[cycle] = int'(dut.pll_state);
    if (irq_trace.size() > 256) begin
      longint oldest;
      void'(irq_trace.first(oldest));
      irq_trace.delete(oldest);
      state_trace.delete(oldest);
    end
  end

  // Tests

  initial begin
    #0;
    for (int k = 0; k < 8; k++) seq_ring[k] = -1;
    $display("looper-CR top-level test %s, seed %0d", test_name, seed);
    case (test_name)
      "smoke": test_smoke();
      "latency": test_latency();
      "errors": test_errors();
      "reset": test_reset();
      "pullin": test_pullin();
      "variance": test_variance();
      "pijump": test_pijump();
      "acquire": test_acquire();
      "doppler": test_doppler();
      "handoff": test_handoff();
      "clamp": test_clamp();
      "fade": test_fade();
      "misc": test_misc();
      "modes": test_modes();
      "nco": test_nco();
      "slips": test_slips();
      "phasenoise": test_phasenoise();
      "settle": test_settle();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    finish_test();
  end

  `include "lcr_tb_tests.svh"
  `include "lcr_tb_tests_units.svh"
  `include "lcr_tb_tests_modes.svh"
  `include "lcr_tb_tests_nco.svh"
  `include "lcr_tb_tests_slips.svh"
  `include "lcr_tb_tests_settle.svh"

endmodule
