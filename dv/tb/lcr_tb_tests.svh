// Tests of lcr_tb, included in the module body

  // Smoke

  task automatic test_smoke();
    longint beats, bound, settled_cycle, lock_cycle;
    bit [31:0] status, missing, dropped;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 10.0;
    beats = nsym / LANES;
    watchdog = 80000 + 2 * beats;

    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_settled(20000);
    settled_cycle = cycle;
    wait_lock(40000, "smoke");
    lock_cycle = cycle;

    count_bit_errors(1'b1);
    tick(beats + 16);
    count_bit_errors(1'b0);

    read(R_STATUS, status);
    read(R_CNT_MISSING, missing);
    read(R_CNT_DROPPED, dropped);
    check(field_get(status, F_STATUS_LOCKED) == 1, "lock lost during the run");
    check(field_get(status, F_STATUS_RUNNING) == 1, "STATUS.RUNNING clear with the stream on");
    check(field_get(status, F_STATUS_AGC_SETTLED) == 1, "STATUS.AGC_SETTLED clear");
    check(missing == 0, $sformatf("CNT_MISSING %0d on a continuous stream", missing));
    check(dropped == 0, $sformatf("CNT_DROPPED %0d without backpressure", dropped));

    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(scoreboard.bits_checked >= (beats - 16) * (LANES - 1),
          $sformatf("only %0d decoded bits checked", scoreboard.bits_checked));
    check(scoreboard.bit_errors <= bound,
          $sformatf("%0d bit errors, bound %0d", scoreboard.bit_errors, bound));

    figures = $sformatf(
        "%.2f MHz at %.1f dB: AGC settled at cycle %0d, lock at %0d, state %s, %0d bits after lock, %0d errors (bound %0d)",
        df_mhz, esn0_db, settled_cycle, lock_cycle, state_name(field_get(status, F_STATUS_STATE)),
        scoreboard.bits_checked, scoreboard.bit_errors, bound);
  endtask

  // Latency, backpressure and overflow

  task automatic test_latency();
    int drops_before, recovered, sparse_stalls;
    longint base_beats, run;
    bit [31:0] value;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 20.0;
    run = nsym / LANES > 20000 ? nsym / LANES : 20000;
    watchdog = 80000 + run;

    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    wait_lock(40000, "latency");
    tick(300);
    scoreboard.identity = 1'b1;

    // unstalled
    scoreboard.clear_latency();
    base_beats = scoreboard.beats_out;
    tick(1000);
    base_beats = scoreboard.beats_out - base_beats;
    check(scoreboard.latency_min == 8 && scoreboard.latency_max == 8,
          $sformatf("unstalled latency %0d to %0d", scoreboard.latency_min,
                    scoreboard.latency_max));

    // a stall of s clocks, then latency back to 8 within s + 1 clocks because the beat on
    // show when the stall began stays alone until it is taken; eight beats fill the buffer,
    // so the eighth stalled clock drops one beat
    write(R_INT_STATUS, '1);
    for (int s = 1; s <= 8; s++) begin
      drops_before = scoreboard.drops;
      scoreboard.clear_latency();
      sink.stall(s);
      tick(2 * s + 2);
      check(scoreboard.latency_max <= 9 + s,
            $sformatf("stall %0d: latency up to %0d", s, scoreboard.latency_max));
      scoreboard.clear_latency();
      tick(40);
      if (scoreboard.latency_min == 8 && scoreboard.latency_max == 8) recovered++;
      else
        check(0, $sformatf("stall %0d: latency %0d to %0d after %0d clocks", s,
                           scoreboard.latency_min, scoreboard.latency_max, s + 1));
      check(scoreboard.drops - drops_before == (s > 7 ? s - 7 : 0),
            $sformatf("stall %0d: %0d beats dropped", s, scoreboard.drops - drops_before));
    end

    // overflow state after the first drop
    read(R_CNT_DROPPED, value);
    check(value == 1, $sformatf("CNT_DROPPED %0d after one drop", value));
    read(R_STATUS, value);
    check(field_get(value, F_STATUS_OVERFLOW) == 1, "STATUS.OVERFLOW clear after a drop");
    read(R_INT_STATUS, value);
    check((value & mask(F_INT_OVERFLOW)) != 0, "INT_STATUS.OVERFLOW clear after a drop");
    check(scoreboard.status_seen[TU_GAP_OUT], "no beat carried gap_out");
    command(F_CMD_OVF_CLEAR);
    read(R_STATUS, value);
    check(field_get(value, F_STATUS_OVERFLOW) == 0, "STATUS.OVERFLOW set after OVF_CLEAR");

    // several drops in a row
    sink.stall(12);
    tick(80);
    read(R_CNT_DROPPED, value);
    check(scoreboard.drops == 6 && value == 6,
          $sformatf("after a 12-clock stall: %0d drops, CNT_DROPPED %0d, expected 6",
                    scoreboard.drops, value));

    // sparse single-clock stalls
    drops_before = scoreboard.drops;
    sparse_stalls = sink.stalled_cycles;
    scoreboard.clear_latency();
    sink.sparse_period = 1000;
    tick(run);
    sink.sparse_period = 0;
    tick(40);
    sparse_stalls = sink.stalled_cycles - sparse_stalls;
    check(scoreboard.drops == drops_before,
          $sformatf("%0d drops with sparse stalls", scoreboard.drops - drops_before));
    check(scoreboard.latency_max <= 9,
          $sformatf("latency up to %0d with sparse stalls", scoreboard.latency_max));
    check(sparse_stalls >= run / 2000, $sformatf("only %0d sparse stalls", sparse_stalls));

    // random backpressure, checked by the scoreboard alone
    sink.stall_percent = 30;
    tick(3000);
    sink.stall_percent = 0;
    tick(40);
    read(R_CNT_DROPPED, value);
    check(value == scoreboard.drops,
          $sformatf("CNT_DROPPED %0d, scoreboard %0d", value, scoreboard.drops));

    figures = $sformatf(
        "latency 8 over %0d unstalled beats, stalls 1..8 recovered %0d of 8, %0d drops counted, %0d sparse stalls over %0d clocks with no drop",
        base_beats, recovered, scoreboard.drops, sparse_stalls, run);
  endtask

  // Errors and commands

  task automatic test_errors();
    longint missing_cycle, event_delay, e, write_start, skip_cycle, target;
    bit [31:0] value, status;
    bit [31:0] unused;
    int busy_checked, race_ok, soft_before, soft_after, commit_waits;
    longint delivered;
    real f_before, f_after, phase_max;
    longint slips_count;
    real variance, mean;
    int slips;
    bit found;
    int trk_kp, trk_ki, comp;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 15.0;
    watchdog = 200000;

    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    wait_lock(40000, "errors");
    wait_state(ST_TRACK, 40000, "first gear shift");
    tick(200);

    // pslverr for an unmapped address, a reserved unit's register and a read-only register
    apb.access(1'b0, 12'h200, 32'h0, 4'h0, value);
    check(apb.error, "no pslverr for a read of 0x200");
    apb.access(1'b1, 12'h070, 32'h1, 4'hf, value);
    check(apb.error, "no pslverr for a write to the reserved 0x070");
    apb.access(1'b1, addr(R_ID), 32'h0, 4'hf, value);
    check(apb.error, "no pslverr for a write to ID");
    read(R_ID, value);
    check(value == lcr_tb_reg_reset(int'(R_ID)), "ID changed by a write");

    // missing beat
    write(R_INT_STATUS, '1);
    source.skip = 1;
    missing_cycle = cycle + 1;
    tick(20);
    read(R_CNT_MISSING, value);
    check(value == 1, $sformatf("CNT_MISSING %0d after one missing beat", value));
    read(R_INT_STATUS, value);
    check((value & mask(F_INT_MISSING)) != 0, "INT_STATUS.MISSING clear after a missing beat");
    found = 1'b0;
    for (longint c = missing_cycle; c <= missing_cycle + 12; c++)
      if (state_trace.exists(c) && state_trace[c] == ST_FLL) found = 1'b1;
    check(found, "no return to FLL after a missing beat");
    check(scoreboard.status_seen[TU_GAP_IN], "no beat carried gap_in");

    // edge at which a missing beat sets INT_STATUS.MISSING, seen through irq
    write(R_INT_ENABLE, mask(F_INT_MISSING));
    write(R_INT_STATUS, '1);
    source.skip = 1;
    missing_cycle = cycle + 1;
    tick(16);
    event_delay = -1;
    for (longint c = missing_cycle + 12; c >= missing_cycle; c--)
      if (irq_trace.exists(c) && irq_trace[c]) event_delay = c - missing_cycle;
    check(event_delay == 2, $sformatf("INT_STATUS.MISSING set %0d edges after the missing beat",
                                      event_delay));

    // W1C completing one edge before, at and after the event edge
    for (int offset = -1; offset <= 1 && event_delay >= 0; offset++) begin
      write(R_INT_STATUS, '1);
      tick(20);
      skip_cycle = cycle + 6;
      target = skip_cycle + event_delay + offset;
      write_start = target - 2;
      fork
        begin
          tick(skip_cycle - 1 - cycle);
          source.skip = 1;
        end
        begin
          tick(write_start - cycle);
          apb.access(1'b1, addr(R_INT_STATUS), mask(F_INT_MISSING), 4'hf, unused);
        end
      join
      check(apb.done_cycle == target, $sformatf("W1C completed at edge %0d, wanted %0d",
                                                apb.done_cycle, target));
      tick(4);
      read(R_INT_STATUS, value);
      if (((value & mask(F_INT_MISSING)) != 0) == (offset <= 0)) race_ok++;
      else
        check(0, $sformatf("W1C %0d edge(s) from the event: INT_STATUS.MISSING %0d", offset,
                           (value & mask(F_INT_MISSING)) != 0));
    end
    write(R_INT_STATUS, '1);
    write(R_INT_ENABLE, mask(F_INT_ALL));
    wait_lock(40000, "relock after the missing beats");
    tick(500);

    // COMMIT mid-traffic: a shadow field in each unit changes at block B
    write(R_DECIDE_CFG, field_put(lcr_tb_reg_reset(int'(R_DECIDE_CFG)), F_DECIDE_SOFT_SCALE,
                                  32));
    write(R_AGC_LOOP, field_put(lcr_tb_reg_reset(int'(R_AGC_LOOP)), F_AGC_MU_TRK, 7));
    write(R_LOCK_CFG, field_put(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_SLIP_SH, 5));
    void'(lcr_tb_coeffs(0.0005, esn0_db, 0, trk_kp, trk_ki, comp));
    write(R_KP_TRK, trk_kp);
    write(R_KI_TRK, trk_ki);
    write(R_INT_STATUS, '1);
    write(R_INT_ENABLE, mask(F_INT_COMMIT_DONE));
    command(F_CMD_COMMIT);
    e = apb.done_cycle;
    write(R_GEAR_DWELL, lcr_tb_reg_reset(int'(R_GEAR_DWELL)));
    commit_waits = apb.waits;
    check(apb.waits == 7 && apb.done_cycle == e + 9,
          $sformatf("shadow write during a commit: %0d wait states, done at edge e+%0d",
                    apb.waits, apb.done_cycle - e));
    tick(30);
    check(irq_trace.exists(e + 8) && !irq_trace[e+7] && irq_trace[e+8],
          "INT_STATUS.COMMIT_DONE not raised exactly at edge e+8");
    if (scoreboard.soft_sum.exists(e - 1) && scoreboard.soft_sum.exists(e)) begin
      soft_before = scoreboard.soft_sum[e-1];
      soft_after = scoreboard.soft_sum[e];
      check(soft_before > 120 * LANES / 32 && soft_after < 80 * LANES / 32,
            $sformatf("soft value sums %0d before and %0d from block B", soft_before,
                      soft_after));
    end else check(0, "blocks B-1 and B not seen at the output");

    // STATUS.COMMIT_BUSY in the cycles after the commit edge, odd then even offsets
    for (int gap = 0; gap < 2; gap++) begin
      command(F_CMD_COMMIT);
      e = apb.done_cycle;
      tick(gap);
      repeat (5) begin
        longint seen_cycle;
        read(R_STATUS, status);
        seen_cycle = apb.done_cycle - 1;
        busy_checked++;
        check(field_get(status, F_STATUS_COMMIT_BUSY) == (seen_cycle < e + 8),
              $sformatf("STATUS.COMMIT_BUSY %0d in cycle e+%0d",
                        field_get(status, F_STATUS_COMMIT_BUSY), seen_cycle - e));
      end
    end
    write(R_INT_ENABLE, mask(F_INT_ALL));

    // ENABLE cleared and set
    write(R_CTRL, 0);
    tick(20);
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_STATE) == ST_IDLE && field_get(status, F_STATUS_RUNNING) == 0,
          $sformatf("STATUS 0x%03h after ENABLE was cleared", status));
    delivered = scoreboard.beats_out;
    tick(50);
    check(scoreboard.beats_out == delivered, "beats delivered while ENABLE was clear");
    write(R_CTRL, mask(F_CTRL_ENABLE));
    wait_lock(40000, "relock after ENABLE");
    wait_state(ST_TRACK, 40000, "gear shift after ENABLE");
    tick(300);

    // REACQUIRE keeps the frequency
    f_before = nco_freq_hz();
    command(F_CMD_REACQUIRE);
    e = apb.done_cycle;
    tick(12);
    found = 1'b0;
    for (longint c = e; c <= e + 10; c++)
      if (state_trace.exists(c) && state_trace[c] == ST_FLL) found = 1'b1;
    check(found, "no FLL after REACQUIRE");
    f_after = nco_freq_hz();
    check(magnitude(f_after - f_before) < 0.02 * magnitude(df_mhz * 1.0e6) + 20.0e3,
          $sformatf("NCO frequency %.0f Hz before REACQUIRE and %.0f Hz after", f_before,
                    f_after));

    // gear shift PLL_ACQ to TRACK with the carrier phase followed throughout
    wait_state(ST_PLL_ACQ, 40000, "hand-off after REACQUIRE");
    wait_lock(40000, "lock after REACQUIRE");
    phase_monitor = 1'b1;
    tick(8);
    lcr_tb_stream_clear_stats(stream);
    phase_offset_max = 0.0;
    wait_state(ST_TRACK, 40000, "gear shift after REACQUIRE");
    tick(300);
    phase_monitor = 1'b0;
    lcr_tb_stream_stats(stream, variance, mean, phase_max, slips_count, slips);
    check(slips == 0 && phase_offset_max < 0.05,
          $sformatf("across the gear shift: %0d slips, phase error up to %.4f cycles", slips,
                    phase_offset_max));

    figures = $sformatf(
        "missing beat counted and flagged, W1C race %0d of 3, commit waits %0d, %0d COMMIT_BUSY reads, soft sums %0d then %0d at block B, gear shift phase error up to %.4f cycles; counter saturation not reachable by traffic, not run here",
        race_ok, commit_waits, busy_checked, soft_before, soft_after, phase_offset_max);
  endtask

  // Reset in mid-traffic

  // The Doppler queue is empty after reset, so STATUS.DQ_EMPTY reads 1 although the
  // register table gives STATUS a reset value of 0.
  function automatic bit [31:0] status_after_reset();
    return lcr_tb_reg_reset(int'(R_STATUS)) | mask(F_STATUS_DQ_EMPTY);
  endfunction

  task automatic check_reset_values(input string when);
    reg_e ids[$] = '{
        R_ID, R_CTRL, R_STATUS, R_INT_STATUS, R_INT_ENABLE, R_LOOP_CFG, R_KP_ACQ, R_KI_ACQ,
        R_KP_TRK, R_KI_TRK, R_COMP, R_GEAR_DWELL, R_ACQ_TIMEOUT, R_UNLOCK_N, R_AGC_TARGET,
        R_AGC_LOOP, R_LOCK_CFG, R_DECIDE_CFG, R_CNT_MISSING, R_CNT_DROPPED, R_CNT_SLIP_POS,
        R_CNT_SLIP_NEG, R_CNT_LOCK_LOSS, R_PPS_LO, R_PPS_HI, R_OBS_FREQ, R_OBS_NU, R_OBS_GAIN,
        R_OBS_PHASE
    };
    bit [31:0] value, expected;
    for (int id = int'(R_UNITS_FIRST); id < int'(R_COUNT); id++) ids.push_back(reg_e'(id));
    foreach (ids[k]) begin
      read(ids[k], value);
      expected = ids[k] == R_STATUS ? status_after_reset() : lcr_tb_reg_reset(int'(ids[k]));
      check(value == expected, $sformatf("%s: %s reads 0x%08h, reset value 0x%08h", when,
                                         ids[k].name(), value, expected));
    end
  endtask

  task automatic test_reset();
    longint k, beats, bound;
    bit [31:0] value, id_value;
    int waits_first, waits_spanning;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 10.0;
    beats = 2048;
    watchdog = 200000;

    power_on_reset();
    check_reset_values("power-on");
    open_stream(df_mhz, esn0_db);
    program_agc();
    commit();
    write(R_KP_ACQ, lcr_tb_reg_reset(int'(R_KP_ACQ)) + 1);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    tick(100);
    write(R_DECIDE_CFG, 32'h0000_0040);

    // asserted 2.3 ns into a cycle, released 5.1 ns into another
    #(2.3ns);
    rst_n = 1'b0;
    #(0.5ns);
    check(m_axis_tvalid === 1'b0 && irq === 1'b0, "outputs not low at once in reset");
    tick(3);
    #(4.1ns);
    rst_n = 1'b1;
    tick(2);
    check(!in_reset, "testbench reset tracking out of step");

    // first cycle out of reset: an APB read and an input beat
    check(source.running && s_axis_tvalid === 1'b1, "no input beat in the first cycle");
    read(R_ID, id_value);
    waits_first = apb.waits;
    check(waits_first == 0 && id_value == lcr_tb_reg_reset(int'(R_ID)),
          $sformatf("first access after reset: ID 0x%08h with %0d wait states", id_value,
                    waits_first));
    check_reset_values("after reset in PLL_ACQ");

    // an access started in reset waits until pready is back
    program_agc();
    commit();
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC after reset");
    tick(50);
    k = cycle;
    fork
      begin
        #(2.7ns);
        rst_n = 1'b0;
      end
      begin
        tick(2);
        apb.access(1'b0, addr(R_ID), 32'h0, 4'h0, id_value);
      end
      begin
        tick(3);
        #(4.2ns);
        rst_n = 1'b1;
      end
    join
    // pready is low in the two reset cycles and, being a register, in the first cycle after
    waits_spanning = apb.waits;
    check(waits_spanning == 3 && apb.done_cycle == k + 7 && id_value == lcr_tb_reg_reset(int'(R_ID)),
          $sformatf("access across the end of reset: ID 0x%08h, %0d wait states, done at k+%0d",
                    id_value, waits_spanning, apb.done_cycle - k));
    read(R_STATUS, value);
    check(value == status_after_reset(), $sformatf("STATUS 0x%08h after reset", value));
    read(R_CNT_MISSING, value);
    check(value == 0, "beats in reset or with ENABLE clear counted as missing");

    // clean lock after reset during pull-in
    program_agc();
    commit();
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC after the second reset");
    wait_lock(40000, "lock after reset");
    count_bit_errors(1'b1);
    tick(beats + 16);
    count_bit_errors(1'b0);
    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("%0d bit errors in %0d bits after reset, bound %0d", scoreboard.bit_errors,
                    scoreboard.bits_checked, bound));

    figures = $sformatf(
        "two resets in mid-traffic, first access after reset %0d wait states, access across reset end %0d, relock with %0d errors in %0d bits (bound %0d)",
        waits_first, waits_spanning, scoreboard.bit_errors, scoreboard.bits_checked, bound);
  endtask

  // Pull-in of the PLL alone, against (8) of the DPLL design reference

  task automatic test_pullin();
    real wnt, wn, tp, hold_s, run_s, block_s, alpha, df_hz, average, tolerance, measured, ratio;
    longint blocks, last_outside, start;

    if (!df_given) df_mhz = 5.0;
    if (!esn0_given) esn0_db = 10.0;
    df_hz = df_mhz * 1.0e6;
    wnt = 2.0 * blt / (XI + 1.0 / (4.0 * XI));
    wn = wnt * SYMBOL_RATE;
    tp = 8.0 * (PI * df_hz) ** 2 / (XI * wn ** 3);
    hold_s = tp + 65536.0 / SYMBOL_RATE;
    run_s = 4.0 * tp + hold_s;
    block_s = LANES / SYMBOL_RATE;
    blocks = longint'($ceil(run_s / block_s));
    alpha = block_s * XI * wn;
    if (alpha > 1.0) alpha = 1.0;
    tolerance = 0.02 * magnitude(df_hz);
    watchdog = blocks + 60000;

    power_on_reset();
    program_gains(blt, blt, esn0_db);
    program_agc();
    write(R_LOOP_CFG, mask(F_LOOP_FLL_DISABLE));
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");

    // averaged frequency error, last block outside 2 % of the offset
    start = cycle;
    average = df_hz;
    for (longint b = 0; b < blocks; b++) begin
      tick();
      average += alpha * (df_hz - nco_freq_hz() - average);
      if (magnitude(average) > tolerance) last_outside = b + 1;
    end

    measured = last_outside * block_s;
    ratio = measured / tp;
    check(measured <= run_s - hold_s,
          $sformatf("no pull-in: frequency error %.0f Hz after %.1f us", average, run_s * 1.0e6));
    check(ratio >= 0.5 && ratio <= 2.0, $sformatf("pull-in %.2f times (8)", ratio));
    figures = $sformatf(
        "df %.2f MHz, BLT %g, Es/N0 %.1f dB: pull-in measured %.2f us, predicted %.2f us by (8), ratio %.2f, final error %.0f Hz",
        df_mhz, blt, esn0_db, measured * 1.0e6, tp * 1.0e6, ratio, average);
  endtask

  // Phase-error variance against (12) as the specification reads it, or lock at -5 dB

  task automatic test_variance();
    real wnt, rho, theory, variance, mean, max_abs, diff_db;
    longint settle, blocks, count;
    int slips;
    bit critical;
    bit [31:0] lock_cfg, pos0, neg0, loss0, pos1, neg1, loss1;
    string slip_text;

    if (!df_given) df_mhz = 0.0;
    if (!nsym_given) nsym = 262144;
    critical = esn0_db <= -4.5;
    wnt = 2.0 * blt / (XI + 1.0 / (4.0 * XI));
    settle = longint'(40.0 / (XI * wnt)) / LANES + 64;
    blocks = nsym / LANES;
    watchdog = settle + 2 * blocks + 120000;

    power_on_reset();
    program_gains(blt, blt, esn0_db);
    program_lock_thresholds(esn0_db);
    if (slip_sh_given) begin
      read(R_LOCK_CFG, lock_cfg);
      write(R_LOCK_CFG, field_put(lock_cfg, F_LOCK_SLIP_SH, slip_sh));
    end
    program_agc();
    write(R_LOOP_CFG, mask(F_LOOP_FLL_DISABLE));
    commit();
    read(R_LOCK_CFG, lock_cfg);
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    wait_lock(100000, "variance");
    phase_monitor = 1'b1;
    tick(settle);

    start_slip_trace(lock_cfg);
    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);
    read(R_CNT_LOCK_LOSS, loss0);
    clear_slip_trace();
    lcr_tb_stream_clear_stats(stream);
    phase_accumulate = 1'b1;
    tick(blocks);
    phase_accumulate = 1'b0;
    lcr_tb_stream_stats(stream, variance, mean, max_abs, count, slips);
    stop_slip_trace(blocks, lock_cfg);
    read(R_CNT_SLIP_POS, pos1);
    read(R_CNT_SLIP_NEG, neg1);
    read(R_CNT_LOCK_LOSS, loss1);

    rho = 10.0 ** (esn0_db / 10.0);
    theory = blt / rho * (1.0 + 1.0 / (2.0 * rho));
    diff_db = 10.0 * $log10(variance / theory);
    check(count >= blocks * LANES - 16 * LANES, $sformatf("only %0d phase samples", count));
    check_slip_counts(lock_cfg, pos1 - pos0, neg1 - neg0, slip_text);

    if (critical) begin
      check(loss1 == loss0 && dut.dec_locked === 1'b1,
            $sformatf("lock lost %0d times", loss1 - loss0));
      figures = $sformatf(
          "BLT %g at %.1f dB over %0d symbols: lock held, %s, variance %.4g rad^2",
          blt, esn0_db, count, slip_text, variance);
    end else begin
      check(slips == 0, $sformatf("%0d cycle slips", slips));
      check(magnitude(diff_db) <= 1.0, $sformatf("variance %.2f dB from (12)", diff_db));
      figures = $sformatf(
          "BLT %g at %.1f dB over %0d symbols: variance %.4g rad^2, (12) gives %.4g, %.2f dB, mean %.4f rad, %0d slips, %s",
          blt, esn0_db, count, variance, theory, diff_db, mean, slips, slip_text);
    end
  endtask
