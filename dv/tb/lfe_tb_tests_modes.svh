// Tests of lfe_tb, included in the module body: polarization modes, taps, slew and commits

  typedef struct {
    real re[4];
    real im[4];
  } taps_t;

  task automatic snapshot_taps(output taps_t taps);
    bit [31:0] value;
    command(LFE_CMD_SNAPSHOT);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_SNAP_TAP_A + 4 * t, value);
      taps.re[t] = real'($signed(value[11:0])) / 512.0;
      taps.im[t] = real'($signed(value[27:16])) / 512.0;
    end
  endtask

  function automatic string taps_text(taps_t taps);
    return $sformatf("a (%.3f, %.3f) b (%.3f, %.3f) c (%.3f, %.3f) d (%.3f, %.3f)", taps.re[0],
                     taps.im[0], taps.re[1], taps.im[1], taps.re[2], taps.im[2], taps.re[3],
                     taps.im[3]);
  endfunction

  function automatic bit taps_equal(taps_t first, taps_t second);
    for (int t = 0; t < 4; t++)
      if (first.re[t] != second.re[t] || first.im[t] != second.im[t]) return 1'b0;
    return 1'b1;
  endfunction

  // distance of the Y row from the orthogonal complement c = -conj(b), d = conj(a)
  function automatic real complement_error(taps_t taps);
    real e = 0.0;
    e += magnitude(taps.re[2] + taps.re[1]) + magnitude(taps.im[2] - taps.im[1]);
    e += magnitude(taps.re[3] - taps.re[0]) + magnitude(taps.im[3] + taps.im[0]);
    return e;
  endfunction

  // DUAL from the SOP that CMA alone cannot separate, a singularity re-initialization,
  // and SINGLE from an SOP with most power on Y

  task automatic test_sop();
    int mode = mode_code(mode_given ? mode_name : "dual");
    localparam real R2 = 0.7071067811865476;
    longint settled, opened, waited;
    int trib_x, trib_y, count;
    bit [31:0] value;
    taps_t taps;

    watchdog = 150000 + 2 * blocks;
    start_block(mode);
    open_stream(mode == int'(LFE_MODE_DUAL), 1'b0);
    if (mode == int'(LFE_MODE_DUAL)) set_jones(R2, 0.0, 0.0, R2, 0.0, R2, R2, 0.0);
    else set_jones(0.3, 0.0, 0.9539392014169456, 0.0, -0.9539392014169456, 0.0, 0.3, 0.0);
    start_stream();

    if (mode != int'(LFE_MODE_DUAL)) begin
      enable_block();
      wait_state(LFE_ST_T_ACQ, 20000, "T_ACQ");
      snapshot_taps(taps);
      check(dut.u_level.lvl_y_gt_x === 1'b1, "Y power not seen above X");
      check(taps.re[0] == 0.0 && taps.im[0] == 0.0 && taps.re[1] > 0.25 && taps.im[1] == 0.0,
            $sformatf("starting taps not the swapped identity: %s", taps_text(taps)));
      write(LFE_REG_CTRL, 0);
      tick(16);
    end
    acquire(settled, opened);
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "SOP", trib_x, trib_y);
    if (mode != int'(LFE_MODE_DUAL)) begin
      check(trib_x == 0, "SINGLE: X does not carry the tributary");
      figures = $sformatf("SINGLE from a Y-heavy SOP, gate open %0d blocks after settling",
                          opened - settled);
      return;
    end

    // Firmware puts the X row into the Y row, so the matrix is singular when DUAL resumes
    // and the monitor must re-initialize the Y row after SING_CFG.COUNT blocks.
    clear_events();
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN)));
    read(LFE_REG_TAP_A, value);
    write(LFE_REG_TAP_C, value);
    read(LFE_REG_TAP_B, value);
    write(LFE_REG_TAP_D, value);
    commit();
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    command(LFE_CMD_COMMIT);
    count = int'(field(LFE_RST_SING_CFG, LFE_SING_COUNT_LSB, 16));
    waited = 0;
    while (dut.u_cma.cma_singular !== 1'b1 && waited < 4 * count + 64) begin
      tick();
      waited++;
    end
    // The monitor counts the blocks that reach its edge 8 in DUAL, a few of them still in
    // flight at the commit, and fires at the COUNT-th, so within COUNT - 6 and COUNT + 8
    // clocks of the commit.
    check(dut.u_cma.cma_singular === 1'b1 && waited >= count - 6 && waited <= count + 8,
          $sformatf("Y row re-initialized %0d clocks after DUAL resumed on a singular matrix, COUNT %0d",
                    waited, count));
    snapshot_taps(taps);
    check(complement_error(taps) < 0.05,
          $sformatf("Y row not the complement of X after re-initialization: %s", taps_text(taps)));
    read(LFE_REG_CNT_SINGULAR, value);
    check(value >= 1, "CNT_SINGULAR 0 after a re-initialization");
    expect_interrupts(32'h1 << LFE_INT_SINGULAR, 32'h1 << LFE_INT_SINGULAR, "singularity");

    // and the separation comes back
    tick(ACQUIRE_LIMIT / 2);
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "after re-initialization", trib_x, trib_y);
    figures = $sformatf("DUAL from [[1, j], [j, 1]] / sqrt(2): gate open %0d blocks after settling, Y row re-initialized %0d clocks after DUAL resumed on a singular matrix",
                        opened - settled, waited);
  endtask

  // MAX_STEP at +-100 ppm: the code never moves more than MAX_STEP and wraps freely

  task automatic test_maxstep();
    longint settled, opened, wraps_expected;
    int trib_x, trib_y, limit_moves;

    if (!ppm_given) ppm = 100.0;
    watchdog = 60000 + 2 * blocks;
    slew_limit = max_step == 0 ? 1 : max_step;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    code_wraps = 0;
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "MAX_STEP", trib_x, trib_y);
    check(slew_violations == 0, $sformatf("%0d code moves beyond MAX_STEP", slew_violations));
    wraps_expected = longint'(magnitude(256.0 * LANES * 1.0e-6 * ppm) * blocks / 128.0);
    check(code_wraps >= wraps_expected / 2 && code_wraps <= wraps_expected + 2,
          $sformatf("%0d code wraps, the offset gives %0d", code_wraps, wraps_expected));
    check(phase_rms() < PHASE_RMS_LIMIT,
          $sformatf("rms sampling error %.2f steps with MAX_STEP %0d", phase_rms(), slew_limit));
    if (slew_limit == 3) slew_burst(limit_moves);
    figures = $sformatf("MAX_STEP %0d at %.0f ppm: gate open %0d blocks after settling, %0d wraps, rms error %.2f steps%s",
                        slew_limit, ppm, opened - settled, code_wraps, phase_rms(),
                        slew_limit == 3 ? $sformatf(", %0d full-limit moves at 32 times TKP_ACQ", limit_moves) : "");
  endtask

  // T_ACQ with TKP_ACQ raised 32 times (EXP 13 to 8) gives 14.7 steps per unit u, so the
  // proportional term alone passes 3 steps once |u| exceeds 0.2 and the loop rings against
  // the clamp. The code must then move by the full 3 steps in some blocks and never by more.
  task automatic slew_burst(output int limit_moves);
    int step, state_before;
    logic [6:0] code_before;

    write(LFE_REG_TKP_ACQ, put(LFE_RST_TKP_ACQ, 16, 5, 8));
    commit();
    command(LFE_CMD_REACQUIRE);
    tick();
    expect_state(LFE_ST_T_ACQ, "REACQUIRE with the raised gain");
    limit_moves = 0;
    for (int k = 0; k < 2048; k++) begin
      state_before = dut_state();
      code_before = phase_code;
      tick();
      step = (int'(phase_code) - int'(code_before)) & 127;
      if (step >= 64) step -= 128;
      if ((state_before == int'(LFE_ST_T_ACQ) || state_before == int'(LFE_ST_T_TRACK)) &&
          (step == 3 || step == -3))
        limit_moves++;
    end
    check(limit_moves > 0, "no code move of 3 steps with 32 times TKP_ACQ");
    check(slew_violations == 0, $sformatf("%0d code moves beyond 3 steps with 32 times TKP_ACQ",
                                          slew_violations));

    // design gain again
    write(LFE_REG_TKP_ACQ, LFE_RST_TKP_ACQ);
    commit();
    command(LFE_CMD_REACQUIRE);
    tick(16);
    wait_gate(ACQUIRE_LIMIT + 1024, "gate after the raised gain");
  endtask

  // FROZEN from a converged DUAL with one commit, then firmware taps with the mode

  task automatic test_frozen();
    longint settled, opened;
    int trib_x, trib_y, trib_x2, trib_y2;
    bit [31:0] shadow[4], value;
    taps_t first, later;

    watchdog = 120000 + 4 * blocks;
    start_block(int'(LFE_MODE_DUAL));
    open_stream(1'b1);
    acquire(settled, opened);
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "DUAL", trib_x, trib_y);

    // the tap shadows stop following the live taps when the shadow mode is FROZEN
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN)));
    for (int t = 0; t < 4; t++) read(LFE_REG_TAP_A + 4 * t, shadow[t]);
    commit();
    tick(16);
    snapshot_taps(first);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_SNAP_TAP_A + 4 * t, value);
      check(value == shadow[t], $sformatf("tap %0d in use 0x%08h, shadow at the mode write 0x%08h",
                                          t, value, shadow[t]));
    end
    tick(2000);
    snapshot_taps(later);
    check(taps_equal(first, later), $sformatf("taps moved in FROZEN: %s, then %s", taps_text(first),
                                    taps_text(later)));
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "FROZEN", trib_x2, trib_y2);
    check(trib_x2 == trib_x, "FROZEN changed the tributary on X");

    // rows swapped by firmware: X and Y trade tributaries
    write(LFE_REG_TAP_A, shadow[2]);
    write(LFE_REG_TAP_B, shadow[3]);
    write(LFE_REG_TAP_C, shadow[0]);
    write(LFE_REG_TAP_D, shadow[1]);
    commit();
    tick(16);
    command(LFE_CMD_SNAPSHOT);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_SNAP_TAP_A + 4 * t, value);
      check(value == shadow[(t + 2) % 4], $sformatf("tap %0d 0x%08h after the firmware commit", t, value));
    end
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "firmware taps", trib_x2, trib_y2);
    check(trib_x2 == trib_y && trib_y2 == trib_x, "swapped rows did not swap the tributaries");
    figures = $sformatf("FROZEN with the taps in use (%s), and swapped rows from firmware",
                        taps_text(first));
  endtask

  // SINGLE to DUAL and back in mid-stream. CMA alone may settle on a mixture of the two
  // tributaries, so SINGLE on this two-tributary stream is judged by its Y row and its Y
  // stream, and by X only after DUAL has separated the tributaries.

  task automatic test_modes();
    longint settled, opened;
    int trib_x, trib_y, trib_single;
    taps_t taps, frozen_taps;
    bit [31:0] status, value, shadow[4];

    watchdog = 150000 + 4 * blocks;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b1);
    acquire(settled, opened);
    tick(blocks);
    snapshot_taps(taps);
    check(complement_error(taps) <= 4.0 / 512.0,
          $sformatf("SINGLE: Y row not the complement of X: %s", taps_text(taps)));
    check(scoreboard.y_in_single == 0, $sformatf("%0d Y beats in SINGLE", scoreboard.y_in_single));

    scoreboard.clear();
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    commit();
    scoreboard.single_mode = 1'b0;
    tick(ACQUIRE_LIMIT / 2);
    read_status(status);
    check(field(status, LFE_STATUS_MODE_LSB, 2) == LFE_MODE_DUAL, "STATUS.MODE not DUAL");
    check(scoreboard.beats[1] > 0 && scoreboard.gaps[0] == 0,
          $sformatf("after the DUAL commit: %0d Y beats, %0d gaps in X", scoreboard.beats[1],
                    scoreboard.gaps[0]));
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "DUAL", trib_x, trib_y);

    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_SINGLE)));
    commit();
    tick(16);
    scoreboard.clear();
    scoreboard.single_mode = 1'b1;
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "SINGLE again", trib_single, trib_y);
    check(trib_single == trib_x, "X changed its tributary on the return to SINGLE");
    check(scoreboard.y_in_single == 0, $sformatf("%0d Y beats in SINGLE", scoreboard.y_in_single));
    check(scoreboard.gaps[0] == 0, $sformatf("%0d gaps in X after the return", scoreboard.gaps[0]));
    snapshot_taps(taps);
    check(complement_error(taps) <= 4.0 / 512.0,
          $sformatf("SINGLE again: Y row not the complement of X: %s", taps_text(taps)));

    // SINGLE to FROZEN keeps the taps in use at the mode write, complement included
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN)));
    for (int t = 0; t < 4; t++) read(LFE_REG_TAP_A + 4 * t, shadow[t]);
    commit();
    tick(16);
    read_status(status);
    check(field(status, LFE_STATUS_MODE_LSB, 2) == LFE_MODE_FROZEN, "STATUS.MODE not FROZEN");
    snapshot_taps(frozen_taps);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_SNAP_TAP_A + 4 * t, value);
      check(value == shadow[t], $sformatf("SINGLE to FROZEN: tap %0d in use 0x%08h, shadow at the mode write 0x%08h",
                                          t, value, shadow[t]));
    end
    tick(1000);
    snapshot_taps(taps);
    check(taps_equal(frozen_taps, taps), $sformatf("taps moved in FROZEN after SINGLE: %s, then %s",
                                                   taps_text(frozen_taps), taps_text(taps)));
    figures = "SINGLE, DUAL and SINGLE again without a gap in X, then FROZEN from SINGLE";
  endtask

  // Commits during traffic

  task automatic test_commits();
    longint settled, opened;
    int trib_x, trib_y, commits;
    bit [31:0] ints;

    if (!ppm_given) ppm = 40.0;
    watchdog = 120000 + 2 * blocks;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    scoreboard.clear();
    lfe_tb_decode_clear(stream);
    scoreboard.decode = 1'b1;
    for (int k = 0; k < 24; k++) begin
      write(LFE_REG_INT_STATUS, 32'h1 << LFE_INT_COMMIT_DONE);
      case (k % 4)
        0: write(LFE_REG_TKP_TRK, k % 8 == 0 ? LFE_RST_TKP_TRK + 32'h0001_0000 : LFE_RST_TKP_TRK);
        1: write(LFE_REG_DESKEW, 0);
        2: write(LFE_REG_CMA_CFG, cma_cfg);
        default: write(LFE_REG_LEVEL_CFG, LFE_RST_LEVEL_CFG);
      endcase
      commit();
      tick(2);
      read(LFE_REG_INT_STATUS, ints);
      check(ints[LFE_INT_COMMIT_DONE], $sformatf("commit %0d not done", k));
      commits++;
      tick(40 + 13 * k);
    end
    write(LFE_REG_TKP_TRK, LFE_RST_TKP_TRK);
    commit();
    tick(64);
    scoreboard.decode = 1'b0;

    // a commit whose block B is a missing beat still applies from block B on
    write(LFE_REG_TDWELL, put(LFE_RST_TDWELL, LFE_TDWELL_UNLOCK_LSB, 16, 7));
    source.skip = 1;
    command(LFE_CMD_COMMIT);
    tick(2);
    check(dut.u_csr.csr_tdwell == put(LFE_RST_TDWELL, LFE_TDWELL_UNLOCK_LSB, 16, 7),
          "TDWELL shadow not on its bus");
    tick(16);
    expect_counter(LFE_REG_CNT_MISSING, 1, "CNT_MISSING after the commit on a missing beat");
    write(LFE_REG_TLOCK_CFG, put(put(LFE_RST_TLOCK_CFG, LFE_TLOCK_ON_LSB, 8, 255),
                                 LFE_TLOCK_OFF_LSB, 8, 255));
    commit();
    wait_state(LFE_ST_T_ACQ, 64, "T_ACQ with UNLOCK 7 from a commit on a missing beat");
    tick();
    check(state_entered[LFE_ST_T_ACQ] - lock_fell_cycle == 7,
          $sformatf("T_ACQ %0d blocks after the lock flag fell, UNLOCK 7 committed on a missing beat",
                    state_entered[LFE_ST_T_ACQ] - lock_fell_cycle));
    check(scoreboard.gaps[0] == 1,
          $sformatf("%0d gaps in X during the commits, one missing beat", scoreboard.gaps[0]));
    check_bits(1000 * LANES, "commits", trib_x, trib_y);
    figures = $sformatf("%0d commits in traffic without a gap", commits);
  endtask

  // Adaptation settings and modes changed under traffic in DUAL. The model compare checks
  // every clock of it, and the counts below make sure each change reached its effect.

  longint singular_pulses;
  longint flag_rises;
  longint flag_falls;
  longint rail_taps;
  logic last_flag;

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (dut.u_cma.cma_singular === 1'b1) singular_pulses++;
    if (last_flag === 1'b0 && dut.u_cma.cma_converged === 1'b1) flag_rises++;
    if (last_flag === 1'b1 && dut.u_cma.cma_converged === 1'b0) flag_falls++;
    last_flag = dut.u_cma.cma_converged;
    rail_taps += taps_at_bound();
  end

  function automatic int taps_at_bound();
    logic [4*LFE_CTAP_W-1:0] taps = dut.u_cma.cma_taps;
    int count = 0;
    for (int k = 0; k < 8; k++) count += int'(taps[12*k+:12] == 12'h7FF || taps[12*k+:12] == 12'h801);
    return count;
  endfunction

  task automatic commit_setting(input bit [11:0] address, input bit [31:0] value);
    write(address, value);
    commit();
  endtask

  function automatic bit [31:0] cma_setting(int mu_acq, int mu_trk, int mu_sep, int sep_sh,
                                            int conv_sh);
    return 32'(mu_acq | mu_trk << 4 | mu_sep << 8 | sep_sh << 12 | conv_sh << 16);
  endfunction

  task automatic test_settings();
    longint settled, opened, earlier;
    bit [31:0] value;

    check(!nomodel, "the settings test checks through the model compare, which is off");
    watchdog = 150000;
    start_block(int'(LFE_MODE_DUAL));
    open_stream(1'b1);
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");
    tick(512);
    clear_events();

    // Monitor: with FRAC 0 it never fires. Then firmware copies the X row into the Y row,
    // and with FRAC 255 and COUNT 0 the first counted block in DUAL fires.
    earlier = singular_pulses;
    commit_setting(LFE_REG_SING_CFG, 32'h0001_0000);
    tick(200);
    check(singular_pulses == earlier, "re-initialization with FRAC 0");
    write(LFE_REG_SING_CFG, 32'h0000_00FF);
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN)));
    read(LFE_REG_TAP_A, value);
    write(LFE_REG_TAP_C, value);
    read(LFE_REG_TAP_B, value);
    write(LFE_REG_TAP_D, value);
    commit();
    commit_setting(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    tick(200);
    check(singular_pulses > earlier,
          $sformatf("%0d re-initializations of equal rows with FRAC 255 and COUNT 0",
                    singular_pulses - earlier));
    commit_setting(LFE_REG_SING_CFG, LFE_RST_SING_CFG);
    wait_gate(ACQUIRE_LIMIT, "gate after the re-initialization");
    tick(512);

    // separation weight, reference and convergence averages changed in flight
    commit_setting(LFE_REG_CMA_CFG, cma_setting(7, 10, 3, 2, 4));
    tick(300);

    // The flag falls with DISP_ON and DISP_OFF at 0. With CONV_SH 15 the hold-off needs
    // 2^15 updates, so it must not rise again, and with CONV_SH 4 it must.
    earlier = flag_falls;
    commit_setting(LFE_REG_CONV_CFG, LFE_RST_CONV_CFG & 32'hFFFF_0000);
    tick(64);
    check(flag_falls > earlier && dut.u_cma.cma_converged === 1'b0,
          "convergence flag kept with DISP_ON and DISP_OFF 0");
    write(LFE_REG_CMA_CFG, cma_setting(7, 10, 0, 5, 15));
    commit_setting(LFE_REG_CONV_CFG, LFE_RST_CONV_CFG);
    earlier = flag_rises;
    tick(600);
    check(flag_rises == earlier, "convergence flag rose with CONV_SH 15 before 2^15 updates");
    commit_setting(LFE_REG_CMA_CFG, cma_setting(7, 10, 0, 5, 4));
    tick(600);
    check(flag_rises > earlier, "convergence flag did not rise again with CONV_SH 4");

    // a fade in DUAL
    add_fade(lfe_tb_stream_clocks(stream) + 20, 15.0, 300);
    wait_state(LFE_ST_HOLDOVER, 300, "fade in DUAL");
    wait_state(LFE_ST_T_TRACK, 1200, "return from the fade in DUAL");
    tick(200);

    // SINGLE and back, then the reserved mode with taps of -2048, and SINGLE from it with
    // a unit tap written in the reserved mode
    commit_setting(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_SINGLE)));
    tick(200);
    commit_setting(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    tick(200);
    write(LFE_REG_MODE_CFG, put(mode_cfg(int'(LFE_MODE_DUAL)), LFE_MODE_LSB, 2, 3));
    write(LFE_REG_TAP_A, 32'h0000_0800);
    write(LFE_REG_TAP_B, 32'h0800_0000);
    commit();
    tick(16);
    check(dut.u_cma.cma_mode === LFE_MODE_FROZEN, "reserved mode 3 not shown as FROZEN");
    check(dut.u_cma.cma_taps[11:0] === 12'h801 && dut.u_cma.cma_taps[47:36] === 12'h801,
          "a tap component of -2048 not loaded as -2047");
    write(LFE_REG_TAP_A, 32'h0000_0200);
    write(LFE_REG_TAP_B, 32'h0000_0000);
    commit();
    commit_setting(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_SINGLE)));
    tick(200);

    // steps of 2^-1 in DUAL drive the accumulators to their bounds
    check(taps_at_bound() == 0, "a tap at its bound before the large steps");
    earlier = rail_taps;
    write(LFE_REG_CMA_CFG, cma_setting(0, 0, 0, 5, 8));
    commit_setting(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    tick(200);
    check(rail_taps > earlier, "no tap at its bound with MU 0");
    commit_setting(LFE_REG_CMA_CFG, LFE_RST_CMA_CFG);
    tick(64);
    read(LFE_REG_CNT_SINGULAR, value);
    figures = $sformatf("%0d re-initializations counted, flag rose %0d and fell %0d times, %0d tap components at a bound",
                        value, flag_rises, flag_falls, rail_taps);
  endtask
