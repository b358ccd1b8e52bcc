// One looper-CR instance of the chain with its register port and monitors
module lfe_chain_cr
  import lfe_chain_pkg::*;
#(
    parameter string NAME = "looper-CR"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_axis_tvalid,
    input logic [BEAT_W-1:0] s_axis_tdata
);

  logic m_axis_tvalid;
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

  // The sink never stalls, so every output beat leaves 8 clocks after its input beat.
  lcr_top #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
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
      .pps          (1'b0),
      .irq          (irq)
  );

  lfe_chain_apb #(
      .NAME(NAME)
  ) apb (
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

  // run state
  bit enabled;
  chandle tracker;
  bit watch;
  bit hold_watch;
  bit locked_before;
  int lock_drops;
  bit count_bits;
  int tributary = -1;
  longint bits_checked;
  longint bit_errors[2];
  int scoreboard_errors;

  // Checks of this instance, summed by the testbench at the end

  int failures;
  string summary;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("ERROR cycle %0d: %s: %s", cycle, NAME, what);
    end
  endfunction

  // Registers

  task automatic write_reg(input string name, input bit [31:0] value);
    apb.write(reg_of(CR, name), value);
  endtask

  task automatic read_reg(input string name, output bit [31:0] value);
    apb.read(reg_of(CR, name), value);
  endtask

  task automatic commit();
    bit [31:0] status;
    write_reg("CMD", reg_of(CR, "CMD_COMMIT"));
    do read_reg("STATUS", status); while (field_get(CR, status, "STATUS_COMMIT_BUSY") != 0);
  endtask

  // The reset AGC tolerance of 48 is set for 32 lanes. Fewer lanes make the block power
  // noisier, so we widen it by sqrt(32 / N) as looper-CR's own runs do (96 at 8 lanes).
  task automatic program_agc();
    int tolerance = int'(48.0 * $sqrt(32.0 / LANES));
    write_reg("AGC_LOOP", field_put(CR, reg_of(CR, "AGC_LOOP_RESET"), "AGC_TOL", tolerance));
  endtask

  // Both gears at one noise bandwidth, lock thresholds at 0.6 and 0.3 of the in-lock ratio
  // rho / (1 + rho), and the FLL off, as looper-CR is set up below its reset range.
  task automatic program_low_snr(input real blt, input real es_n0, output bit ok);
    int kp, ki, comp;
    real rho = 10.0 ** (es_n0 / 10.0);
    real share = rho / (1.0 + rho);
    bit [31:0] lock_cfg;
    ok = lfe_chain_lcr_gains(blt, es_n0, kp, ki, comp) == 0;
    write_reg("KP_ACQ", kp);
    write_reg("KI_ACQ", ki);
    write_reg("KP_TRK", kp);
    write_reg("KI_TRK", ki);
    write_reg("COMP", comp);
    read_reg("LOCK_CFG", lock_cfg);
    lock_cfg = field_put(CR, lock_cfg, "LOCK_ON", $rtoi(256.0 * 0.6 * share + 0.5));
    lock_cfg = field_put(CR, lock_cfg, "LOCK_OFF", $rtoi(256.0 * 0.3 * share + 0.5));
    write_reg("LOCK_CFG", lock_cfg);
    write_reg("LOOP_CFG", reg_of(CR, "LOOP_FLL_DISABLE"));
  endtask

  task automatic enable();
    write_reg("INT_ENABLE", reg_of(CR, "INT_ALL"));
    write_reg("CTRL", reg_of(CR, "CTRL_ENABLE"));
    enabled = 1'b1;
  endtask

  task automatic bring_up(input bit low_snr, input real es_n0, input real noise_bandwidth);
    bit ok = 1'b1;
    if (low_snr) program_low_snr(noise_bandwidth, es_n0, ok);
    check(ok, $sformatf("no gain codes for BLT %g at %g dB", noise_bandwidth, es_n0));
    program_agc();
    commit();
    enable();
    tracker = lfe_chain_tracker_new(stream);
    watch = 1'b1;
  endtask

  function automatic real nco_freq_hz();
    return real'($signed(dut.nco_freq)) / 4294967296.0 * SYMBOL_RATE;
  endfunction

  // Input beats, by cycle, and the ADC clock behind each

  longint beat_clock[RING];
  bit [BEAT_W-1:0] beat_data[RING];
  longint pending[$];

  initial foreach (beat_clock[k]) beat_clock[k] = -1;

  always @(posedge clk) begin
    longint clock;
    int slot, earlier;
    #(SAMPLE_DELAY);
    slot = int'(cycle % RING);
    clock = -1;
    if (rst_n === 1'b1 && s_axis_tvalid === 1'b1 && cycle >= FE_LATENCY)
      clock = adc_clock[(cycle-FE_LATENCY)%RING];
    beat_clock[slot] = clock;
    beat_data[slot] = s_axis_tdata;
    if (clock >= 0 && enabled && !in_reset) pending.push_back(clock);

    earlier = int'((cycle - CR_PHASE_DELAY) % RING);
    if (tracker != null && cycle >= CR_PHASE_DELAY && beat_clock[earlier] >= 0)
      void'(lfe_chain_tracker_step(tracker, beat_clock[earlier], beat_data[earlier],
                                   int'(dut.nco_phase), int'(dut.nco_freq)));
  end

  // Acquisition: the first AGC settling and the first lock after it

  longint settle_cycle = -1;
  longint lock_cycle = -1;

  function automatic bit in_lock();
    return dut.dec_locked === 1'b1 && (int'(dut.pll_state) == CR_ST_PLL_ACQ
                                       || int'(dut.pll_state) == CR_ST_TRACK);
  endfunction

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (watch) begin
      if (settle_cycle < 0 && dut.agc_settled === 1'b1) settle_cycle = cycle;
      if (settle_cycle >= 0 && lock_cycle < 0 && in_lock()) lock_cycle = cycle;
    end
  end

  // Decoded bits, against the tracked tributary and against the other

  always @(posedge clk) begin
    int beats;
    #(SAMPLE_DELAY);
    if (m_axis_tvalid === 1'b1) begin
      beats = m_axis_tkeep[KEEP_W-1] === 1'b1 ? 2 : 1;
      for (int h = 0; h < beats; h++) begin
        if (pending.size() == 0) begin
          scoreboard_errors++;
          $display("ERROR cycle %0d: %s output beat without an input beat", cycle, NAME);
        end else begin
          check_beat(pending.pop_front(), h);
        end
      end
    end
  end

  task automatic check_beat(input longint clock, input int h);
    bit [LANES-1:0] bits = m_axis_tdata[h*5*LANES+:LANES];
    bit [LANES-1:0] erased = m_axis_tuser[h*(LANES+8)+:LANES];
    bit locked = m_axis_tuser[h*(LANES+8)+LANES];
    bit [63:0] sent[2];
    if (!count_bits || tributary < 0 || !locked) return;
    for (int t = 0; t < 2; t++)
      if (lfe_chain_bits(stream, clock, t, sent[t]) != 0) begin
        scoreboard_errors++;
        $display("ERROR cycle %0d: %s clock %0d no longer kept for the bit check", cycle, NAME,
                 clock);
        return;
      end
    for (int k = 0; k < LANES; k++) begin
      if (erased[k] !== 1'b0) continue;
      bits_checked++;
      if (bits[k] !== sent[tributary][k]) bit_errors[0]++;
      if (bits[k] !== sent[1-tributary][k]) bit_errors[1]++;
    end
  endtask

  task automatic clear_bits();
    bits_checked = 0;
    bit_errors[0] = 0;
    bit_errors[1] = 0;
  endtask

  // Acquisition figures, after the testbench has waited for lock or for the limit

  task automatic report_acquisition(input longint limit, input real df_mhz);
    real error_hz = nco_freq_hz() - df_mhz * 1.0e6;
    bit [31:0] status;
    if (settle_cycle < 0) begin
      check(0, "AGC never settled");
      summary = $sformatf("%s: AGC never settled", NAME);
      return;
    end
    if (lock_cycle < 0) begin
      check(0, $sformatf("no lock within %0d symbols of AGC settling", limit * LANES));
      summary = $sformatf("%s: no lock within %0d symbols of AGC settling", NAME, limit * LANES);
      return;
    end
    read_reg("STATUS", status);
    check(field_get(CR, status, "STATUS_LOCKED") == 1, "STATUS.LOCKED clear after lock");
    check(magnitude(error_hz) < 1.0e6, $sformatf("NCO %.0f Hz from the offset after lock",
                                                 error_hz));
    summary = $sformatf("%s: lock %0d symbols after AGC settling (limit %0d), NCO %.0f Hz from the offset",
                        NAME, (lock_cycle - settle_cycle) * LANES, limit * LANES, error_hz);
  endtask

  // Measurement window: counters at its start, then slips, lock and bits over it

  bit [31:0] slips_pos_start, slips_neg_start, losses_start, missing_start;
  int carrier_pos, carrier_neg;

  task automatic start_window();
    read_reg("CNT_SLIP_POS", slips_pos_start);
    read_reg("CNT_SLIP_NEG", slips_neg_start);
    read_reg("CNT_LOCK_LOSS", losses_start);
    read_reg("CNT_MISSING", missing_start);
    tributary = lfe_chain_tracker_start(tracker);
    clear_bits();
    lock_drops = 0;
    locked_before = dut.dec_locked === 1'b1;
    lfe_chain_tracker_pause(tracker, int'(!locked_before));
    hold_watch = 1'b1;
    count_bits = 1'b1;
  endtask

  function automatic void stop_window();
    count_bits = 1'b0;
    hold_watch = 1'b0;
    carrier_pos = lfe_chain_tracker_slips(tracker, 0);
    carrier_neg = lfe_chain_tracker_slips(tracker, 1);
  endfunction

  // Errors up to the ambiguity of differential decoding, which would invert every bit
  function automatic longint errors_up_to_inversion();
    return bit_errors[0] <= bits_checked - bit_errors[0] ? bit_errors[0]
                                                         : bits_checked - bit_errors[0];
  endfunction

  function automatic string bit_text(longint bound);
    return $sformatf("%0d bit errors in %0d bits (bound %0d%s), %0d against the other tributary",
                     errors_up_to_inversion(), bits_checked, bound,
                     errors_up_to_inversion() < bit_errors[0] ? ", every bit inverted" : "",
                     bit_errors[1]);
  endfunction

  // Judged a window of W blocks after it closed, so that a slip near its end is counted.
  task automatic judge_window(input real es_n0, input bit hold_lock, output string text);
    bit [31:0] slips_pos, slips_neg, losses, missing;
    int counted_pos, counted_neg;
    longint bound;
    read_reg("CNT_SLIP_POS", slips_pos);
    read_reg("CNT_SLIP_NEG", slips_neg);
    read_reg("CNT_LOCK_LOSS", losses);
    read_reg("CNT_MISSING", missing);
    counted_pos = int'(slips_pos - slips_pos_start);
    counted_neg = int'(slips_neg - slips_neg_start);
    bound = bit_error_bound(bits_checked, es_n0, carrier_pos + carrier_neg);

    check(missing == missing_start, $sformatf("%0d missing input beats, the gate closed",
                                              missing - missing_start));
    check(counted_pos == carrier_pos && counted_neg == carrier_neg,
          $sformatf("slips counted +%0d/-%0d, of the carrier +%0d/-%0d", counted_pos,
                    counted_neg, carrier_pos, carrier_neg));
    check(bits_checked > 0 && errors_up_to_inversion() <= bound,
          $sformatf("%0d bit errors in %0d bits, bound %0d", errors_up_to_inversion(),
                    bits_checked, bound));
    if (hold_lock)
      check(losses == losses_start && lock_drops == 0 && dut.dec_locked === 1'b1,
            $sformatf("lock lost %0d times (flag dropped %0d times)", losses - losses_start,
                      lock_drops));
    text = $sformatf("lock %s, %0d lock losses, slips counted +%0d/-%0d against +%0d/-%0d of the carrier, %s, phase error rms %.4f max %.4f cycles",
                     losses == losses_start && lock_drops == 0 ? "held" : "lost",
                     losses - losses_start, counted_pos, counted_neg, carrier_pos, carrier_neg,
                     bit_text(bound), lfe_chain_tracker_rms(tracker),
                     lfe_chain_tracker_max(tracker));
  endtask

  // Lock drops over the window

  // The carrier tracker follows the lock flag, so slips are compared where looper-CR counts.
  always @(posedge clk) begin
    bit locked;
    #(SAMPLE_DELAY);
    locked = dut.dec_locked === 1'b1;
    if (hold_watch && locked_before && !locked) lock_drops++;
    if (hold_watch && locked != locked_before) lfe_chain_tracker_pause(tracker, int'(!locked));
    locked_before = locked;
  end

endmodule
