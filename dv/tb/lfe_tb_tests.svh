// Tests of lfe_tb, included in the module body: streams, latency, errors, reset, registers

  // Bring-up

  task automatic start_block(input int mode, input bit gate_pol = 1'b1);
    power_on_reset();
    configure(mode, gate_pol);
  endtask

  // ENABLE, then the level settles and the gate opens within the acquisition bound. The
  // bound is stated for 10 dB, and below it we allow four times as long.
  task automatic acquire(output longint settled_cycle, output longint open_cycle,
                         input string why = "acquisition", input bit enable = 1'b1);
    longint waited = 0;
    longint limit = esn0_db >= 10.0 ? ACQUIRE_LIMIT : 4 * ACQUIRE_LIMIT;
    if (enable) enable_block();
    while (dut.u_level.lvl_settled !== 1'b1) begin
      tick();
      if (++waited > 20000) begin
        check(0, $sformatf("%s: level not settled within 20000 cycles", why));
        finish_test();
      end
    end
    settled_cycle = cycle;
    wait_gate(limit + 1024, why);
    open_cycle = cycle;
    check(open_cycle - settled_cycle <= limit,
          $sformatf("%s: gate opened %0d blocks after the level settled, bound %0d", why,
                    open_cycle - settled_cycle, limit));
  endtask

  task automatic decode_run(input longint count);
    lfe_tb_decode_clear(stream);
    clear_phase();
    scoreboard.decode = 1'b1;
    phase_accumulate = 1'b1;
    tick(count);
    scoreboard.decode = 1'b0;
    phase_accumulate = 1'b0;
  endtask

  task automatic expect_counter(input bit [11:0] address, input longint expected,
                                input string what);
    bit [31:0] value;
    read(address, value);
    check(value == expected, $sformatf("%s: %0d, expected %0d", what, value, expected));
  endtask

  // With timing locked the even samples lie on the symbol centres, which is what this
  // bound checks, not the jitter target. The tracking gear starts from whatever phase
  // error the acquisition gear left, up to some tens of steps, and takes several thousand
  // blocks to pull it in, while the runs start when the gate opens. We allow 1/8 symbol
  // rms at 32 lanes, growing as sqrt(32 / N) because the detector sums N lanes, and never
  // more than 1/4 symbol. Sampling half a symbol off would give 128 steps.
  localparam real PHASE_RMS_LIMIT = 32.0 * $sqrt(32.0 / LANES) < 64.0 ?
      32.0 * $sqrt(32.0 / LANES) : 64.0;

  // Smoke

  task automatic test_smoke();
    int mode = mode_code(mode_given ? mode_name : "single");
    longint settled, opened;
    int trib_x, trib_y;
    bit [31:0] status, acquire_losses;

    watchdog = 100000 + 2 * blocks;
    start_block(mode);
    open_stream(mode != int'(LFE_MODE_SINGLE));
    acquire(settled, opened);
    read(LFE_REG_CNT_LOCK_LOSS, acquire_losses);
    command(LFE_CMD_CNT_CLEAR);
    decode_run(blocks);

    check_bits((blocks - 64) * LANES, "smoke", trib_x, trib_y);
    if (mode == int'(LFE_MODE_SINGLE))
      check(trib_x == 0, "SINGLE: X does not carry the transmitted tributary");
    check(phase_rms() < PHASE_RMS_LIMIT,
          $sformatf("rms sampling error %.2f steps, limit %.1f", phase_rms(), PHASE_RMS_LIMIT));
    check(scoreboard.y_in_single == 0,
          $sformatf("%0d Y beats valid in SINGLE", scoreboard.y_in_single));
    if (mode != int'(LFE_MODE_SINGLE))
      check(scoreboard.beats[0] == scoreboard.beats[1],
            $sformatf("X has %0d beats and Y %0d", scoreboard.beats[0], scoreboard.beats[1]));

    read_status(status);
    check(status_state(status) == int'(LFE_ST_T_TRACK),
          $sformatf("state %s after the run", state_name(status_state(status))));
    check(status[LFE_STATUS_T_LOCKED] && status[LFE_STATUS_GATE_OPEN] &&
          status[LFE_STATUS_LEVEL_SETTLED] && status[LFE_STATUS_CONVERGED] &&
          status[LFE_STATUS_RUNNING] && status[LFE_STATUS_GEAR_TRK],
          $sformatf("STATUS 0x%08h lacks a lock, gate, level, convergence, running or gear bit",
                    status));
    check(field(status, LFE_STATUS_MODE_LSB, 2) == mode,
          $sformatf("STATUS.MODE %0d, expected %0d", field(status, LFE_STATUS_MODE_LSB, 2), mode));
    expect_counter(LFE_REG_CNT_MISSING, 0, "CNT_MISSING on a continuous stream");
    expect_counter(LFE_REG_CNT_LOCK_LOSS, 0, "CNT_LOCK_LOSS with the gate open");
    expect_counter(LFE_REG_CNT_FADE, 0, "CNT_FADE without a fade");

    figures = $sformatf(
        "%s at %.1f dB, %.0f ppm: level settled at cycle %0d, gate open %0d blocks later after %0d lock losses, sampling error %.2f steps rms, mean %.2f, max %.1f, %0d X beats",
        mode_name, esn0_db, ppm, settled, opened - settled, acquire_losses, phase_rms(),
        phase_mean(), phase_max, scoreboard.beats[0]);
  endtask

  // Latency: every beat leaves LFE_LATENCY clocks after it arrived, also around missing
  // beats, and decodes against the symbols of that input beat

  task automatic test_latency();
    longint settled, opened, skipped;
    int trib_x, trib_y;

    watchdog = 60000 + 2 * blocks;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    check(LFE_LATENCY <= 12, $sformatf("latency %0d over the bound of 12", LFE_LATENCY));

    scoreboard.clear();
    lfe_tb_decode_clear(stream);
    scoreboard.decode = 1'b1;
    for (longint k = 0; k < blocks / 61; k++) begin
      tick(37 + (k * 7) % 24);
      source.skip = 1 + int'(k % 3 == 2);
      skipped += 1 + longint'(k % 3 == 2);
    end
    tick(32);
    scoreboard.decode = 1'b0;

    check(scoreboard.bad_beats == 0,
          $sformatf("%0d output beats decode against none of the input beats %0d cycles earlier",
                    scoreboard.bad_beats, LFE_LATENCY));
    check(scoreboard.gaps[0] == blocks / 61,
          $sformatf("%0d gaps in X, expected %0d", scoreboard.gaps[0], blocks / 61));
    check_bits(blocks * LANES / 2, "latency", trib_x, trib_y);
    expect_counter(LFE_REG_CNT_MISSING, skipped, "CNT_MISSING");
    figures = $sformatf("latency %0d for all %0d X beats, %0d missing beats", LFE_LATENCY,
                        scoreboard.beats[0], skipped);
  endtask

  // Converter skew and DC offsets: the deskew delays every converter to the latest one,
  // and a missing beat also spoils the beat after it, whose first samples reach back

  task automatic test_skew();
    int skew[4] = '{3, 0, 7, 5};
    int dc[4] = '{-20, 10, 30, -5};
    bit [31:0] deskew, value;
    longint settled, opened;
    int trib_x, trib_y, estimate;

    watchdog = 80000 + 2 * blocks;
    start_block(int'(LFE_MODE_DUAL));
    for (int c = 0; c < 4; c++) deskew = put(deskew, 4 * c, 3, LFE_SKEW_MAX - skew[c]);
    write(LFE_REG_DESKEW, deskew);
    commit();
    open_stream(1'b1, 1'b0);
    for (int c = 0; c < 4; c++) lfe_ch_set_converter(channel, c, skew[c], real'(dc[c]));
    lfe_tb_decode_delay(stream_pending, LFE_SKEW_MAX);
    start_stream();
    acquire(settled, opened);
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "skew", trib_x, trib_y);

    read(LFE_REG_OBS_DC, value);
    for (int c = 0; c < 4; c++) begin
      estimate = int'($signed(value[8*c+:8]));
      check(estimate >= dc[c] - 1 && estimate <= dc[c] + 1,
            $sformatf("DC estimate of converter %0d is %0d codes, the offset %0d", c, estimate,
                      dc[c]));
    end

    scoreboard.clear();
    source.skip = 1;
    tick(200);
    check(scoreboard.beats[0] == 198 && scoreboard.gaps[0] == 1,
          $sformatf("%0d X beats and %0d gaps in 200 cycles with one missing beat and skew",
                    scoreboard.beats[0], scoreboard.gaps[0]));
    figures = $sformatf("skews %0d %0d %0d %0d taken out, DC estimates 0x%08h, two beats lost to one missing",
                        skew[0], skew[1], skew[2], skew[3], value);
  endtask

  // Missing ADC beats: one, a run, and a run past the holdover limit

  task automatic test_missing();
    longint settled, opened, resumed;
    bit [31:0] status, ints;
    int hold_blocks = 48;

    watchdog = 120000;
    start_block(int'(LFE_MODE_SINGLE));
    write(LFE_REG_HOLD_CFG, hold_blocks);
    commit();
    open_stream(1'b0);
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");
    tick(64);

    // one
    write(LFE_REG_INT_STATUS, '1);
    command(LFE_CMD_CNT_CLEAR);
    scoreboard.clear();
    source.skip = 1;
    tick(40);
    expect_counter(LFE_REG_CNT_MISSING, 1, "CNT_MISSING after one missing beat");
    read(LFE_REG_INT_STATUS, ints);
    check(ints[LFE_INT_MISSING], "INT_STATUS.MISSING clear after a missing beat");
    check(scoreboard.gaps[0] == 1, $sformatf("%0d gaps in X for one missing beat", scoreboard.gaps[0]));
    check(dut_state() == int'(LFE_ST_T_TRACK), "a missing beat changed the state");

    // a run shorter than the limit
    command(LFE_CMD_CNT_CLEAR);
    write(LFE_REG_INT_STATUS, '1);
    source.skip = hold_blocks - 8;
    tick(hold_blocks + 40);
    expect_counter(LFE_REG_CNT_MISSING, hold_blocks - 8, "CNT_MISSING after a run");
    read_status(status);
    check(status_state(status) == int'(LFE_ST_T_TRACK) && !status[LFE_STATUS_STALE],
          $sformatf("after a run under the limit: state %s, STATUS 0x%08h",
                    state_name(status_state(status)), status));
    read(LFE_REG_INT_STATUS, ints);
    check(!ints[LFE_INT_HOLD_LIMIT], "INT_STATUS.HOLD_LIMIT set by a run under the limit");
    expect_counter(LFE_REG_CNT_LOCK_LOSS, 0, "CNT_LOCK_LOSS over missing beats");

    // a run past the limit: the first valid block after it enters T_ACQ
    command(LFE_CMD_CNT_CLEAR);
    write(LFE_REG_INT_STATUS, '1);
    source.skip = hold_blocks + 20;
    tick(hold_blocks + 10);
    read_status(status);
    check(status[LFE_STATUS_STALE], "STATUS.STALE clear during a run past the limit");
    check(status_state(status) == int'(LFE_ST_T_TRACK),
          $sformatf("state %s during the run", state_name(status_state(status))));
    // the first beat after the run arrives in the cycle after skip runs out, and its step
    // at edge 7 enters T_ACQ
    while (source.skip > 0) tick();
    resumed = cycle;
    wait_state(LFE_ST_T_ACQ, 32, "T_ACQ after a run past the limit");
    resumed = cycle - resumed;
    check(resumed == LFE_EDGE_CODE + 1,
          $sformatf("T_ACQ %0d cycles after the stream resumed, expected %0d", resumed,
                    LFE_EDGE_CODE + 1));
    read(LFE_REG_INT_STATUS, ints);
    check(ints[LFE_INT_HOLD_LIMIT], "INT_STATUS.HOLD_LIMIT clear after a run past the limit");
    expect_counter(LFE_REG_CNT_MISSING, hold_blocks + 20, "CNT_MISSING after the long run");
    check(dut.u_cma.cma_gate_open === 1'b0, "gate open after the return to T_ACQ");

    wait_state(LFE_ST_T_TRACK, ACQUIRE_LIMIT, "tracking again");
    read_status(status);
    check(!status[LFE_STATUS_STALE], "STATUS.STALE still set in T_TRACK");
    figures = $sformatf("one, %0d and %0d missing beats, T_ACQ %0d cycles after the long run",
                        hold_blocks - 8, hold_blocks + 20, resumed);
  endtask

  // Clipped codes and saturated outputs, counted against the beats themselves

  task automatic test_clip();
    longint settled, opened, clips_base[4];
    bit [31:0] value;
    string names[4] = '{"XI", "XQ", "YI", "YQ"};

    watchdog = 80000;
    start_block(int'(LFE_MODE_DUAL), 1'b0);
    open_stream(1'b1, 1'b0);
    // A DC offset of 100 codes at an rms of 16 clips about one code in 25, and the DC
    // removal takes it out again behind the clip counters.
    lfe_ch_set_rms(channel, 16.0);
    for (int c = 0; c < 4; c++) lfe_ch_set_converter(channel, c, 0, 100.0);
    lfe_ch_set_carrier(channel, 20.0e6, 0.0);
    start_stream();

    acquire(settled, opened);

    // Taps of exactly 3 make every output component 3 times an integer, so a component at
    // 127 or -128 can only come from saturation.
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN), -1, 1'b0));
    write(LFE_REG_TAP_A, tap_word(3.0, 0.0));
    write(LFE_REG_TAP_B, tap_word(3.0, 0.0));
    write(LFE_REG_TAP_C, tap_word(3.0, 0.0));
    write(LFE_REG_TAP_D, tap_word(-3.0, 0.0));
    commit();
    scoreboard.single_mode = 1'b0;
    tick(16);

    // A count clear at edge e drops the increment of the cycle before it, which holds the
    // clip count of the beat three cycles before the one on the input after e and the
    // saturation count of the output beat shown right after e.
    command(LFE_CMD_CNT_CLEAR);
    clips_base = source.clips_until[(apb.done_cycle - 3) % HISTORY];
    tick();
    scoreboard.clear();
    scoreboard.count_rails = 1'b1;
    tick(500);
    source.running = 1'b0;
    tick(LFE_LATENCY + 8);
    scoreboard.count_rails = 1'b0;

    for (int c = 0; c < 4; c++) begin
      read(LFE_REG_CNT_CLIP_XI + 4 * c, value);
      check(value == source.clips[c] - clips_base[c] && value > 20,
            $sformatf("CNT_CLIP_%s %0d, the beats held %0d", names[c], value,
                      source.clips[c] - clips_base[c]));
    end
    read(LFE_REG_CNT_SAT_X, value);
    check(value == scoreboard.rails[0] && value > 0,
          $sformatf("CNT_SAT_X %0d, %0d components at the rails", value, scoreboard.rails[0]));
    read(LFE_REG_CNT_SAT_Y, value);
    check(value == scoreboard.rails[1] && value > 0,
          $sformatf("CNT_SAT_Y %0d, %0d components at the rails", value, scoreboard.rails[1]));
    check(scoreboard.beats[0] >= 490, $sformatf("only %0d X beats while counting", scoreboard.beats[0]));
    figures = $sformatf("%0d clipped XI codes and %0d and %0d saturated components counted as in the beats",
                        source.clips[0] - clips_base[0], scoreboard.rails[0], scoreboard.rails[1]);
  endtask

  // Reset in mid-acquisition and in mid-traffic, with an access and a beat right after

  task automatic check_reset_values(input string when);
    reg_t regs[$];
    bit [31:0] value;
    reg_table(regs);
    foreach (regs[k]) begin
      read(regs[k].address, value);
      check(value == regs[k].reset, $sformatf("%s: %s reads 0x%08h, reset value 0x%08h", when,
                                              regs[k].name, value, regs[k].reset));
    end
  endtask

  task automatic reset_pulse(output int waits_in, output int waits_first,
                             output bit [31:0] id_in, output bit [31:0] id_first);
    longint released;
    bit [6:0] code_in_reset;
    fork
      begin
        #(2.3ns);
        rst_n = 1'b0;
        #(0.5ns);
        check(m_axis_x_tvalid === 1'b0 && m_axis_y_tvalid === 1'b0 && irq === 1'b0,
              "outputs not low at once in reset");
        tick(3);
        code_in_reset = phase_code;
        check(code_in_reset === 7'd0, $sformatf("phase_code %0d in reset", code_in_reset));
        // this access runs across the end of reset
        apb.access(1'b0, LFE_REG_ID, 32'h0, 4'h0, id_in);
        waits_in = apb.waits;
      end
      begin
        tick(4);
        #(4.1ns);
        rst_n = 1'b1;
      end
    join
    wait (!in_reset);
    released = cycle;
    tick();
    check(s_axis_tvalid === 1'b1, "no input beat in the first cycle after reset");
    apb.access(1'b0, LFE_REG_ID, 32'h0, 4'h0, id_first);
    waits_first = apb.waits;
  endtask

  task automatic test_reset();
    longint settled, opened;
    int waits_in, waits_first, trib_x, trib_y;
    bit [31:0] id_in, id_first, value;

    watchdog = 150000;
    power_on_reset();
    check_reset_values("power-on");

    // mid-acquisition
    configure(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    enable_block();
    wait_state(LFE_ST_T_ACQ, 20000, "T_ACQ");
    tick(100);
    reset_pulse(waits_in, waits_first, id_in, id_first);
    check(id_in == LFE_ID_VALUE && id_first == LFE_ID_VALUE,
          $sformatf("ID reads 0x%08h across and 0x%08h after reset", id_in, id_first));
    check(waits_first == 0, $sformatf("%0d wait states in the first access after reset", waits_first));
    check(waits_in >= 2, $sformatf("an access across the end of reset took %0d wait states", waits_in));
    tick(8);
    check_reset_values("after reset in T_ACQ");
    expect_counter(LFE_REG_CNT_MISSING, 0, "CNT_MISSING with ENABLE clear");
    check(phase_code === 7'd0, $sformatf("phase_code %0d after reset with ENABLE clear", phase_code));

    // mid-traffic, with the gate open
    configure(int'(LFE_MODE_SINGLE));
    acquire(settled, opened, "acquisition after reset");
    tick(200);
    check(scoreboard.beats[0] > 0, "no output before the second reset");
    reset_pulse(waits_in, waits_first, id_in, id_first);
    check(id_first == LFE_ID_VALUE && waits_first == 0,
          $sformatf("first access after the second reset: 0x%08h, %0d wait states", id_first,
                    waits_first));
    tick(8);
    check_reset_values("after reset in T_TRACK");

    // and the block comes back
    configure(int'(LFE_MODE_SINGLE));
    acquire(settled, opened, "acquisition after the second reset");
    decode_run(2048);
    check_bits(1900 * LANES, "after reset", trib_x, trib_y);
    check(trib_x == 0, "X carries no transmitted tributary after reset");
    figures = $sformatf("two resets, access across reset with %0d wait states, lock again %0d blocks after settling",
                        waits_in, opened - settled);
  endtask

  // Register walk

  task automatic test_regs();
    reg_t regs[$];
    bit [31:0] value, unused;
    bit [11:0] unmapped[6] = '{12'h018, 12'h05C, 12'h070, 12'h0E8, 12'h118, 12'hFFC};
    int walked;

    watchdog = 40000;
    power_on_reset();
    check_reset_values("power-on");
    reg_table(regs);

    foreach (regs[k]) begin
      bit [31:0] old_value;
      read(regs[k].address, old_value);
      case (regs[k].kind)
        REG_RW: begin
          write(regs[k].address, 32'hFFFF_FFFF);
          read(regs[k].address, value);
          check(value == regs[k].writable, $sformatf("%s reads 0x%08h after all ones, fields 0x%08h",
                                                     regs[k].name, value, regs[k].writable));
          write(regs[k].address, 32'h0);
          read(regs[k].address, value);
          check(value == 0, $sformatf("%s reads 0x%08h after 0", regs[k].name, value));
          write(regs[k].address, old_value);
          walked++;
        end
        REG_RO: begin
          apb.access(1'b1, regs[k].address, ~old_value, 4'hf, unused);
          check(apb.error, $sformatf("no pslverr for a write to %s", regs[k].name));
          read(regs[k].address, value);
          check(value == old_value, $sformatf("%s changed by a write", regs[k].name));
          walked++;
        end
        REG_CMD: begin
          check(old_value == 0, $sformatf("CMD reads 0x%08h", old_value));
        end
        REG_TAP: begin
          apb.access(1'b1, regs[k].address, 32'h0123_0456, 4'hf, unused);
          check(apb.error, $sformatf("no pslverr for %s outside FROZEN", regs[k].name));
          walked++;
        end
        default: ;
      endcase
    end

    // taps are written once the shadow mode is FROZEN, without a commit
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_FROZEN)));
    for (int t = 0; t < 4; t++) write(LFE_REG_TAP_A + 4 * t, 32'h0ABC_0123 + t);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_TAP_A + 4 * t, value);
      check(value == 32'h0ABC_0123 + t, $sformatf("TAP %0d reads 0x%08h in FROZEN", t, value));
    end
    write(LFE_REG_TAP_A, 32'hF000_F000);
    read(LFE_REG_TAP_A, value);
    check(value == 32'h0000_0000, $sformatf("TAP_A keeps bits outside its fields: 0x%08h", value));
    write(LFE_REG_MODE_CFG, LFE_RST_MODE_CFG);

    // unmapped
    foreach (unmapped[k]) begin
      apb.access(1'b0, unmapped[k], 32'h0, 4'h0, value);
      check(apb.error && value == 0, $sformatf("read of unmapped 0x%03h: 0x%08h, pslverr %0d",
                                               unmapped[k], value, apb.error));
      apb.access(1'b1, unmapped[k], 32'hFFFF_FFFF, 4'hf, value);
      check(apb.error, $sformatf("no pslverr for a write to unmapped 0x%03h", unmapped[k]));
    end

    // byte strobes and the low address bits
    apb.access(1'b1, LFE_REG_TDWELL, 32'hA5A5_A5A5, 4'b0010, unused);
    read(LFE_REG_TDWELL, value);
    check(value == ((LFE_RST_TDWELL & 32'hFFFF_00FF) | 32'h0000_A500),
          $sformatf("TDWELL 0x%08h after a write of byte 1", value));
    write(LFE_REG_TDWELL, LFE_RST_TDWELL);
    apb.access(1'b0, LFE_REG_ID | 12'h3, 32'h0, 4'h0, value);
    check(value == LFE_ID_VALUE && !apb.error, $sformatf("ID at 0x003 reads 0x%08h", value));

    // commit done, interrupt and its clear
    write(LFE_REG_INT_ENABLE, 32'h1 << LFE_INT_COMMIT_DONE);
    commit();
    tick(2);
    read(LFE_REG_INT_STATUS, value);
    check(value == 32'h1 << LFE_INT_COMMIT_DONE, $sformatf("INT_STATUS 0x%08h after a commit", value));
    check(irq === 1'b1, "irq low with COMMIT_DONE enabled");
    write(LFE_REG_INT_STATUS, 32'h1 << LFE_INT_COMMIT_DONE);
    tick();
    read(LFE_REG_INT_STATUS, value);
    check(value == 0 && irq === 1'b0, $sformatf("INT_STATUS 0x%08h, irq %b after the clear", value, irq));

    // a shadow write while the commit is in flight waits for it
    command(LFE_CMD_COMMIT);
    write(LFE_REG_TDWELL, 32'h0100_0100);
    check(apb.waits >= 4, $sformatf("a shadow write during a commit took %0d wait states", apb.waits));
    read_status(value);
    check(!value[LFE_STATUS_COMMIT_BUSY], "COMMIT_BUSY after a held write completed");
    read(LFE_REG_TDWELL, value);
    check(value == 32'h0100_0100, "held write lost");
    figures = $sformatf("%0d registers walked, %0d unmapped addresses", walked, 6);
  endtask
