// Target measurements of lfe_tb, included in the module body

  localparam longint TARGET_ACQUIRE_BLOCKS = 1 << 14;
  localparam real TARGET_SOP_RATE = 10.0e3;
  localparam real TARGET_SQRT_HALF = 0.7071067811865476;

  chandle targets;
  bit targets_measure;
  bit targets_phi;
  bit targets_taps;

  // Figures of every cycle

  always @(posedge clk) begin
    longint input_index, output_index;
    #(SAMPLE_DELAY);
    if (targets != null && stream != null) begin
      input_index = input_clock[cycle%HISTORY];
      if (input_index >= 0) begin
        lfe_targets_input(targets, input_index, int'(targets_measure));
        if (targets_measure && targets_phi)
          lfe_targets_phi(targets, input_index,
                          real'(dut.u_timing.u_loop.tim_phi) / real'(64'h1 << LFE_NU_FRAC));
      end
      if (targets_measure && cycle >= LFE_LATENCY) begin
        output_index = input_clock[(cycle-LFE_LATENCY)%HISTORY];
        if (m_axis_x_tvalid === 1'b1)
          lfe_targets_output(targets, 0, output_index, m_axis_x_tdata);
        if (m_axis_y_tvalid === 1'b1)
          lfe_targets_output(targets, 1, output_index, m_axis_y_tdata);
      end
      if (targets_measure && targets_taps) lfe_targets_taps(targets, dut.cma_taps);
    end
  end

  // Common steps

  task automatic target_attach();
    if (targets == null) targets = lfe_targets_new(channel, LANES);
    else lfe_targets_attach(targets, channel);
    if (targets == null) $fatal(1, "target figures cannot be built");
  endtask

  task automatic target_measure(input longint count, output longint off_track);
    off_track = 0;
    targets_measure = 1'b1;
    repeat (count) begin
      tick();
      if (dut_state() != int'(LFE_ST_T_TRACK)) off_track++;
    end
    targets_measure = 1'b0;
  endtask

  function automatic real target_figure(string name);
    return lfe_targets_figure(targets, name);
  endfunction

  function automatic bit target_missing(real value);
    return value != value;
  endfunction

  function automatic real ratio_db(real measured, real reference);
    return 20.0 * $log10(measured / reference);
  endfunction

  function automatic string padded(string text, int width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  // The row that the make targets gather into their tables
  task automatic target_row(input string target, input string text);
    $display("TARGET%s %s", target, text);
  endtask

  // Target 2: acquisition at the reset settings, from the stimulus that the seed draws

  // 1/8 symbol rms, the bound that the smoke tests put on a locked loop at 32 lanes
  localparam real TARGET_LOCK_STEPS = 32.0;

  function automatic string acquire_text(bit dual, real start, string sop);
    return $sformatf("%s seed %2d  %7.2f ppm  %7.2f MHz  start %.3f  SOP %s",
                     dual ? "DUAL  " : "SINGLE", seed, ppm, df_mhz, start, padded(sop, 10));
  endfunction

  task automatic target_acquire();
    int mode = mode_code(mode_given ? mode_name : "single");
    bit dual = mode == int'(LFE_MODE_DUAL);
    string sop = "random";
    real start, mer;
    longint settled = -1, locked = -1, opened = -1, waited = 0, losses = 0;
    int trib_x, trib_y;
    logic was_locked = 1'b0;

    void'($value$plusargs("SOP=%s", sop));

    // every fourth seed takes the ends of both offset ranges
    if (seed % 4 == 0) begin
      ppm = lfe_targets_uniform(seed, 0) < 0.5 ? -100.0 : 100.0;
      df_mhz = lfe_targets_uniform(seed, 1) < 0.5 ? -300.0 : 300.0;
    end else begin
      ppm = -100.0 + 200.0 * lfe_targets_uniform(seed, 0);
      df_mhz = -300.0 + 600.0 * lfe_targets_uniform(seed, 1);
    end
    start = lfe_targets_uniform(seed, 2);

    watchdog = 60000 + 4 * TARGET_ACQUIRE_BLOCKS;
    start_block(mode);
    open_stream(dual, 1'b0);
    lfe_ch_set_start(channel, start);
    if (sop == "quadrature")
      set_jones(TARGET_SQRT_HALF, 0.0, 0.0, TARGET_SQRT_HALF, 0.0, TARGET_SQRT_HALF,
                TARGET_SQRT_HALF, 0.0);
    start_stream();
    enable_block();

    while (dut.lvl_settled !== 1'b1) begin
      tick();
      if (++waited > 20000) begin
        check(0, "level not settled within 20000 cycles");
        finish_test();
      end
    end
    settled = cycle;

    // a late gate is still timed, up to four times the bound
    while (dut.cma_gate_open !== 1'b1 && cycle - settled <= 4 * TARGET_ACQUIRE_BLOCKS) begin
      if (dut.tim_locked === 1'b1 && locked < 0) locked = cycle - settled;
      if (was_locked === 1'b1 && dut.tim_locked === 1'b0) losses++;
      was_locked = dut.tim_locked;
      tick();
    end
    if (dut.cma_gate_open === 1'b1) opened = cycle - settled;
    if (locked < 0 && dut.tim_locked === 1'b1) locked = cycle - settled;

    if (opened < 0) begin
      target_row("2", $sformatf("%s  lock %6s  gate >%0d  bound %0d", acquire_text(dual, start, sop),
                                locked < 0 ? "never" : $sformatf("%0d", locked),
                                4 * TARGET_ACQUIRE_BLOCKS, TARGET_ACQUIRE_BLOCKS));
      check(0, $sformatf("gate not open within %0d blocks of level settling (%0d lock losses)",
                         4 * TARGET_ACQUIRE_BLOCKS, losses));
      finish_test();
    end

    // The gate must open on a loop that has pulled in and on separated outputs, so the
    // sampling error and the decoded bits of the next 1024 blocks are checked as well. The
    // MER of those blocks is shown.
    target_attach();
    targets_measure = 1'b1;
    decode_run(1024);
    targets_measure = 1'b0;
    mer = target_figure("mer_x");
    if (dual && target_figure("mer_y") < mer) mer = target_figure("mer_y");
    target_row("2", $sformatf(
        "%s  lock %6s  gate %6s  bound %0d  then sampling %.1f rms (mean %.1f) steps, MER %.1f dB",
        acquire_text(dual, start, sop), locked < 0 ? "never" : $sformatf("%0d", locked), $sformatf(
        "%0d", opened), TARGET_ACQUIRE_BLOCKS, phase_rms(), phase_mean(), mer));
    check(opened <= TARGET_ACQUIRE_BLOCKS,
          $sformatf("gate open %0d blocks after level settling, bound %0d", opened,
                    TARGET_ACQUIRE_BLOCKS));
    check(phase_rms() < TARGET_LOCK_STEPS,
          $sformatf("sampling error %.1f steps rms over 1024 blocks after the gate opened, bound %.0f",
                    phase_rms(), TARGET_LOCK_STEPS));
    check_bits((1024 - 64) * LANES, "after the gate opened", trib_x, trib_y);
    if (!dual) check(trib_x == 0, "SINGLE: X does not carry the transmitted tributary");
    figures = $sformatf("%s seed %0d: timing lock %0d and gate %0d blocks after level settling",
                        dual ? "DUAL" : "SINGLE", seed, locked, opened);
  endtask

  // Target 3: jitter of phi and of the sampling phase in the tracking gear

  // At -5 dB the reset acquisition gear, set for the K_u of 10 dB, took up to 60,000
  // blocks to pull in 100 ppm, so the runs wait far longer than the acquisition bound.
  localparam longint TARGET_TRACK_WAIT = 1 << 18;

  task automatic target_jitter();
    int mode = mode_code(mode_given ? mode_name : "single");
    int base_seed = seed;
    bit [31:0] kp_trk = LFE_RST_TKP_TRK, ki_trk = LFE_RST_TKI_TRK;
    real bl_hz = 50.0e3, phi_theory = 0.0, code_rate, code_term, sample_theory;
    real phi_rms, sample_rms;
    longint warmup, per_run, off_track, off_total = 0, entered;
    string runs_text = "";

    void'($value$plusargs("TKP_TRK=%h", kp_trk));
    void'($value$plusargs("TKI_TRK=%h", ki_trk));
    void'($value$plusargs("BL_HZ=%f", bl_hz));
    void'($value$plusargs("PHI_THEORY=%f", phi_theory));
    check(phi_theory > 0.0, "no +PHI_THEORY, the linear theory of the double model");
    if (phi_theory <= 0.0) finish_test();

    code_rate = 256.0 * LANES * 1.0e-6 * ppm;
    code_term = 1.0 / 6.0 + code_rate * code_rate / 12.0;
    sample_theory = $sqrt(phi_theory * phi_theory + code_term);

    // Eleven time constants of the tracking gear, so that the phase error left by the
    // acquisition gear (some tens of steps) has died out before the figures start.
    warmup = longint'(16384.0 * 50.0e3 / bl_hz);
    per_run = blocks / 4;
    watchdog = 4 * (TARGET_TRACK_WAIT + warmup + per_run + 20000);

    // At 0 ppm the code dither depends on the static phase f, as f (1 - f) q^2, so we
    // pool four runs at f = 1/8, 3/8, 5/8 and 7/8 to match the theory's average over f.
    for (int run = 0; run < 4; run++) begin
      seed = base_seed + 7919 * run;
      power_on_reset();
      write(LFE_REG_TKP_TRK, kp_trk);
      write(LFE_REG_TKI_TRK, ki_trk);
      configure(mode);
      open_stream(1'b0, 1'b0);
      lfe_ch_set_start(channel, (64.0 + (2.0 * run + 1.0) / 8.0) / 256.0);
      start_stream();
      target_attach();
      enable_block();
      wait_state(LFE_ST_T_TRACK, TARGET_TRACK_WAIT, "tracking gear");
      entered = cycle;
      tick(warmup);
      targets_phi = 1'b1;
      target_measure(per_run, off_track);
      targets_phi = 1'b0;
      off_total += off_track;
      runs_text = {runs_text, $sformatf(" %0d", entered - state_entered[LFE_ST_LEVEL])};
      figures = $sformatf("T_TRACK reached%s blocks after LEVEL", runs_text);
    end
    seed = base_seed;

    phi_rms = target_figure("phi_rms");
    sample_rms = target_figure("sample_rms");
    target_row("3", $sformatf(
        "%5.1f dB  BL %3.0f kHz  %3.0f ppm  phi %.3f (theory %.3f, %.2f dB, mean %.3f)  sampling %.3f (theory %.3f, %.2f dB, mean %.3f)  steps rms",
        esn0_db, bl_hz / 1.0e3, ppm, phi_rms, phi_theory, ratio_db(phi_rms, phi_theory),
        target_figure("phi_mean"), sample_rms, sample_theory, ratio_db(sample_rms, sample_theory),
        target_figure("sample_mean")));
    check(!target_missing(phi_rms) && !target_missing(sample_rms), "no jitter measured");
    check(off_total == 0, $sformatf("%0d measured blocks outside T_TRACK", off_total));
    check(ratio_db(phi_rms, phi_theory) <= 1.0 && ratio_db(phi_rms, phi_theory) >= -1.0,
          $sformatf("phi %.3f steps rms, %.2f dB from the theory %.3f", phi_rms,
                    ratio_db(phi_rms, phi_theory), phi_theory));
    check(ratio_db(sample_rms, sample_theory) <= 1.0 && ratio_db(sample_rms, sample_theory) >= -1.0,
          $sformatf("sampling phase %.3f steps rms, %.2f dB from the theory %.3f", sample_rms,
                    ratio_db(sample_rms, sample_theory), sample_theory));
    figures = $sformatf("jitter over 4 x %0d blocks after %0d blocks of warm-up, %s", per_run,
                        warmup, figures);
  endtask

  // One acquisition and measurement for the SOP and MER targets: the stream is opened
  // by the caller, and the figures are taken NBLK blocks long after the taps settle.
  task automatic target_settle_and_measure(input bit taps, input bit ideal);
    longint settled, opened, off_track;
    target_attach();
    acquire(settled, opened);
    tick(8192);
    targets_taps = taps;
    lfe_targets_ideal(targets, int'(ideal));
    target_measure(blocks, off_track);
    targets_taps = 1'b0;
    check(off_track == 0, $sformatf("%0d measured blocks outside T_TRACK", off_track));
  endtask

  // Target 4: MER with the SOP turning against the same stream with a static SOP, and
  // the crosstalk of the live taps through the channel in DUAL

  task automatic target_sop();
    int mode = mode_code(mode_given ? mode_name : "single");
    bit dual = mode == int'(LFE_MODE_DUAL);
    string sop = "random";
    real axis[3], norm = 0.0;
    real mer[2][2], xtalk[2], xtalk_worst[2], data_xtalk[2], loss;
    string text = "";

    void'($value$plusargs("SOP=%s", sop));
    for (int k = 0; k < 3; k++) begin
      axis[k] = 2.0 * lfe_targets_uniform(seed, 3 + k) - 1.0;
      norm += axis[k] * axis[k];
    end
    for (int k = 0; k < 3; k++) axis[k] /= $sqrt(norm);
    watchdog = 2 * (4 * TARGET_ACQUIRE_BLOCKS + 8192 + blocks + 30000);

    // static, then turning
    for (int turning = 0; turning < 2; turning++) begin
      start_block(mode);
      open_stream(dual, 1'b0);
      if (sop == "quadrature")
        set_jones(TARGET_SQRT_HALF, 0.0, 0.0, TARGET_SQRT_HALF, 0.0, TARGET_SQRT_HALF,
                  TARGET_SQRT_HALF, 0.0);
      if (turning != 0) lfe_targets_sop_turn(channel, TARGET_SOP_RATE, axis[0], axis[1], axis[2]);
      start_stream();
      if (targets != null) lfe_targets_clear(targets);
      target_settle_and_measure(dual, 1'b0);
      mer[turning][0] = target_figure("mer_x");
      mer[turning][1] = dual ? target_figure("mer_y") : 0.0;
      xtalk[turning] = target_figure("xtalk_mean");
      xtalk_worst[turning] = target_figure("xtalk_worst");
      data_xtalk[turning] = dual ? (target_figure("data_xtalk_x") > target_figure("data_xtalk_y") ?
                                    target_figure("data_xtalk_x") : target_figure("data_xtalk_y"))
                                 : 0.0;
      check(!target_missing(mer[turning][0]) && !target_missing(mer[turning][1]),
            "no output MER measured");
    end

    // MER loss to the turning SOP, the worse output
    loss = mer[0][0] - mer[1][0];
    if (dual && mer[0][1] - mer[1][1] > loss) loss = mer[0][1] - mer[1][1];

    text = $sformatf("%s %5.1f dB  SOP %s  MER X static %.2f turning %.2f dB",
                     dual ? "DUAL  " : "SINGLE", esn0_db, padded(sop, 10), mer[0][0], mer[1][0]);
    if (dual)
      text = {text, $sformatf(", Y static %.2f turning %.2f dB", mer[0][1], mer[1][1])};
    text = {text, $sformatf(", loss %.2f dB", loss)};
    if (dual)
      text = {text, $sformatf("  crosstalk static %.1f (worst %.1f, data %.1f) turning %.1f (worst %.1f, data %.1f) dB",
                              xtalk[0], xtalk_worst[0], data_xtalk[0], xtalk[1], xtalk_worst[1],
                              data_xtalk[1])};
    target_row("4", text);

    // the target states the MER loss at 0 dB and the crosstalk in DUAL at 10 dB
    if (esn0_db <= 0.0)
      check(loss <= 0.5, $sformatf("turning SOP costs %.2f dB of MER", loss));
    if (dual && esn0_db >= 10.0)
      check(xtalk[0] < -20.0 && xtalk[1] < -20.0,
            $sformatf("crosstalk %.1f dB static and %.1f dB turning", xtalk[0], xtalk[1]));
    figures = $sformatf("SOP turning at %.0f krad/s about (%.2f, %.2f, %.2f), %0d blocks each",
                        TARGET_SOP_RATE / 1.0e3, axis[0], axis[1], axis[2], blocks);
  endtask

  // Target 5: output MER against the ideal receiver on the same symbols and noise

  task automatic target_mer();
    int mode = mode_code(mode_given ? mode_name : "single");
    bit dual = mode == int'(LFE_MODE_DUAL);
    real mer[2], ideal[2], loss, timing_error;
    string text;

    // The ideal receiver samples at the symbol centres with code 0, which needs a whole
    // symbol of start time and no rate offset.
    ppm = 0.0;
    df_mhz = 0.0;
    watchdog = 4 * TARGET_ACQUIRE_BLOCKS + 8192 + blocks + 30000;
    start_block(mode);
    open_stream(dual, 1'b0);
    lfe_ch_set_start(channel, 0.0);
    start_stream();
    target_settle_and_measure(dual, 1'b1);

    mer[0] = target_figure("mer_x");
    ideal[0] = target_figure("ideal_x");
    mer[1] = dual ? target_figure("mer_y") : 0.0;
    ideal[1] = dual ? target_figure("ideal_y") : 0.0;
    timing_error = target_figure("ideal_timing_error");
    check(!target_missing(mer[0]) && !target_missing(ideal[0]) && !target_missing(mer[1]) &&
          !target_missing(ideal[1]), "no MER measured");
    check(timing_error < 1.0e-9,
          $sformatf("ideal receiver sampled %.2e symbols off the centres", timing_error));

    loss = ideal[0] - mer[0];
    if (dual && ideal[1] - mer[1] > loss) loss = ideal[1] - mer[1];
    text = $sformatf("%s %5.1f dB  X %.2f dB (ideal %.2f)", dual ? "DUAL  " : "SINGLE", esn0_db,
                     mer[0], ideal[0]);
    if (dual) text = {text, $sformatf("  Y %.2f dB (ideal %.2f)", mer[1], ideal[1])};
    text = {text, $sformatf("  loss %.2f dB", loss)};
    target_row("5", text);
    check(loss <= 0.5, $sformatf("implementation loss %.2f dB", loss));
    figures = $sformatf("MER over %0d blocks, channel Es/N0 %.2f dB from its noise sigma", blocks,
                        -10.0 * $log10(2.0 * lfe_targets_sigma(channel) ** 2));
  endtask
