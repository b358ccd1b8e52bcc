// Natural cycle slips at the reset slip settings, included in the module body

  localparam int SLIP_QUIET_BLOCKS = 512;
  localparam int SLIP_MATCH_BLOCKS = 640;
  localparam int AMBIGUITY_SPAN = 128;
  localparam real AMBIGUITY_HYSTERESIS = 0.15;
  localparam int SLIP_CASES_SHOWN = 6;
  localparam real LINEWIDTH_SHARE = 0.042;
  // Laser phase noise lowers the lock statistic to about E[cos 2 phi] rho / (1 + rho). At the
  // phasenoise operating points it measures 0.77 to 0.80 of its value without phase noise,
  // so the lock thresholds are set from 0.75 of it, as firmware that knows its laser would.
  localparam real PHASE_NOISE_COS_LEVEL = 0.75;

  // Pi rotations of the NCO against the channel's carrier, from the phase monitor's tracker.
  // Every move of its equilibrium by a half cycle is one slip, upward being positive. Each
  // slip also keeps the cycle in which the phase error passed pi/2 on its way there, the
  // first such crossing since it was last within pi/4 of the equilibrium. Lane 0 can dip
  // back under pi/2 for a few blocks after the bits have turned, so the last crossing alone
  // can come after the flip.
  bit slip_trace;
  int slip_trace_equilibrium;
  bit slip_trace_near;
  longint slip_trace_crossing;
  longint tracked_slip_cycle[$];
  bit tracked_slip_negative[$];
  longint tracked_slip_crossing[$];

  always @(posedge clk) begin
    int equilibrium;
    #(SAMPLE_DELAY + 0.5ns);
    if (slip_trace && stream != null) begin
      equilibrium = lcr_tb_stream_equilibrium(stream);
      while (equilibrium != slip_trace_equilibrium) begin
        tracked_slip_cycle.push_back(cycle);
        tracked_slip_negative.push_back(equilibrium < slip_trace_equilibrium);
        tracked_slip_crossing.push_back(slip_trace_crossing);
        slip_trace_equilibrium += equilibrium > slip_trace_equilibrium ? 1 : -1;
      end
      if (magnitude(phase_offset) <= 0.125) begin
        slip_trace_near = 1'b1;
      end else if (slip_trace_near && magnitude(phase_offset) > 0.25) begin
        slip_trace_near = 1'b0;
        slip_trace_crossing = cycle;
      end
    end
  end

  // Lock statistic A / B from the PLL's sums, for valid slots while slips are traced. The
  // level is the ratio of the run's sums, and the running ratio uses the lock averages'
  // time constant of 2^LOCK_SH blocks.
  real lock_sum_a, lock_sum_b, lock_avg_a, lock_avg_b, lock_ratio_min;
  int lock_avg_shift;
  longint lock_samples;
  bit [2:0] lock_valid_ring;
  longint lock_power_s7;

  always @(posedge clk) begin
    longint power;
    #(SAMPLE_DELAY + 0.5ns);
    if (slip_trace && lock_valid_ring[1]) begin
      lock_sum_a += real'($signed(dut.pll_sens_sum_s7));
      lock_sum_b += real'(lock_power_s7);
      lock_avg_a += (real'($signed(dut.pll_sens_sum_s7)) - lock_avg_a) / (2.0 ** lock_avg_shift);
      lock_avg_b += (real'(lock_power_s7) - lock_avg_b) / (2.0 ** lock_avg_shift);
      lock_samples++;
      if (lock_samples > (4 << lock_avg_shift) && lock_avg_a / lock_avg_b < lock_ratio_min)
        lock_ratio_min = lock_avg_a / lock_avg_b;
    end
    power = 0;
    for (int k = 0; k < LANES; k++) power += longint'(dut.pll_power_s6[14*k+:14]);
    lock_power_s7 = power;
    lock_valid_ring = {lock_valid_ring[1:0], dut.rot_valid_s5 === 1'b1};
  end

  // Lock flag changes while slips are traced, to tell which missed slips had lock held
  bit lock_trace_start;
  bit lock_trace_last;
  longint lock_change_cycle[$];

  always @(posedge clk) begin
    #(SAMPLE_DELAY + 0.5ns);
    if (slip_trace && (dut.dec_locked === 1'b1) != lock_trace_last) begin
      lock_change_cycle.push_back(cycle);
      lock_trace_last = !lock_trace_last;
    end
  end

  function automatic bit locked_through(input longint first, input longint last);
    bit locked = lock_trace_start;
    foreach (lock_change_cycle[k]) begin
      if (lock_change_cycle[k] > last) break;
      if (lock_change_cycle[k] > first) return 1'b0;
      locked = !locked;
    end
    return locked;
  endfunction

  // Slip and lock tracing from the current carrier phase, for any run that reads the slip
  // counters
  task automatic start_slip_trace(input bit [31:0] lock_cfg);
    slip_trace_equilibrium = lcr_tb_stream_equilibrium(stream);
    slip_trace_near = 1'b1;
    slip_trace_crossing = cycle;
    lock_avg_shift = int'(lock_cfg[3:0]);
    lock_avg_a = 0.0;
    lock_avg_b = 0.0;
    lock_samples = 0;
    lock_trace_start = dut.dec_locked === 1'b1;
    lock_trace_last = lock_trace_start;
    lock_change_cycle.delete();
    slip_trace = 1'b1;
  endtask

  function automatic void clear_slip_trace();
    tracked_slip_cycle.delete();
    tracked_slip_negative.delete();
    tracked_slip_crossing.delete();
    slip_event_cycle.delete();
    slip_event_negative.delete();
    scoreboard.slip_beat_cycle.delete();
    scoreboard.slip_beat_negative.delete();
  endfunction

  // tuser slip marks, at the cycle of the slip step that raised them, and decoded-bit flips
  // at the cycle their beat entered
  longint mark_cycle[$];
  bit mark_negative[$];
  longint flip_cycle[$];
  bit flip_negative[$];

  // a beat carries the mark of the slip found six cycles after it entered
  function automatic void collect_slip_marks();
    mark_cycle.delete();
    mark_negative.delete();
    foreach (scoreboard.slip_beat_cycle[k]) begin
      mark_cycle.push_back(scoreboard.slip_beat_cycle[k] + 6);
      mark_negative.push_back(scoreboard.slip_beat_negative[k]);
    end
  endfunction

  // A count may come up to W blocks after its slip, so tracing goes on that long after the
  // last slip
  task automatic stop_slip_trace(input longint limit, input bit [31:0] lock_cfg);
    wait_slip_quiet(limit, "end");
    tick(4 << field_get(lock_cfg, F_LOCK_SLIP_SH));
    slip_trace = 1'b0;
  endtask

  // Events from first[t] to last[t] of each tracked slip t
  longint slip_window_first[$];
  longint slip_window_last[$];

  function automatic void slip_windows_around(input longint window);
    slip_window_first.delete();
    slip_window_last.delete();
    foreach (tracked_slip_cycle[t]) begin
      slip_window_first.push_back(tracked_slip_cycle[t] - window);
      slip_window_last.push_back(tracked_slip_cycle[t] + window);
    end
  endfunction

  // The decoded bits turn as the phase error passes pi/2, and the flip detector sees that
  // within 2 * AMBIGUITY_SPAN symbols, so a slip's flip is looked for from its pi/2
  // crossing to the tracked slip with that many symbols of slack on each side. The phase
  // monitor reads the beat sent 3 cycles earlier, and both ends are moved back by that.
  function automatic void slip_windows_flips();
    longint slack = 2 * AMBIGUITY_SPAN / LANES;
    slip_window_first.delete();
    slip_window_last.delete();
    foreach (tracked_slip_cycle[t]) begin
      slip_window_first.push_back(tracked_slip_crossing[t] - 3 - slack);
      slip_window_last.push_back(tracked_slip_cycle[t] - 3 + slack);
    end
  endfunction

  function automatic longint last_tracked_slip();
    return tracked_slip_cycle.size() > 0 ? tracked_slip_cycle[$] : -1;
  endfunction

  task automatic wait_slip_quiet(input longint limit, input string why);
    longint waited = 0;
    while (last_tracked_slip() >= 0 && cycle - last_tracked_slip() < SLIP_QUIET_BLOCKS) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: no %0d blocks without a slip within %0d cycles", why,
                           SLIP_QUIET_BLOCKS, limit));
        finish_test();
      end
    end
  endtask

  // Ambiguity flips seen in the decoded bits. A decoded bit is d_k xor d_(k-1), so the
  // running parity of the bit errors is the carrier's pi ambiguity plus the decision error
  // of the newest symbol. An average over AMBIGUITY_SPAN symbols removes the decision
  // errors, and every change of its sign is one pi slip. At -10 dB the average sits near
  // 0.35 with a spread of 0.06, so a change must pass AMBIGUITY_HYSTERESIS to count. Bits
  // must all have been checked, which holds while the block is locked with ERASE_THR at 0.
  function automatic int ambiguity_flips(input longint first_symbol, input longint last_symbol,
                                         ref longint flip_symbol[$]);
    real average = 0.0;
    bit parity, state;
    int next_error = 0;
    int flips = 0;
    longint warmup = first_symbol + 8 * AMBIGUITY_SPAN;

    while (next_error < scoreboard.error_seq.size()
           && scoreboard.error_seq[next_error] * LANES + scoreboard.error_lane[next_error]
           < first_symbol)
      next_error++;
    for (longint p = first_symbol; p <= last_symbol; p++) begin
      if (next_error < scoreboard.error_seq.size()
          && scoreboard.error_seq[next_error] * LANES + scoreboard.error_lane[next_error] == p) begin
        parity = !parity;
        next_error++;
      end
      average += ((parity == state ? 1.0 : -1.0) - average) / AMBIGUITY_SPAN;
      if (p == warmup && average < 0.0) begin
        state = !state;
        average = -average;
      end else if (p > warmup && average < -AMBIGUITY_HYSTERESIS) begin
        state = !state;
        average = -average;
        flips++;
        flip_symbol.push_back(p);
      end
    end
    return flips;
  endfunction

  // Tracked slips with no counted slip of the same direction within SLIP_MATCH_BLOCKS, and
  // counted slips with no tracked slip, each listed once
  function automatic string unmatched_slips(ref longint counted_cycle[$],
                                            ref bit counted_negative[$], output int missed,
                                            output int extra);
    bit used[$];
    string text = "";
    int shown = 0;
    missed = 0;
    extra = 0;
    foreach (counted_cycle[e]) used.push_back(1'b0);
    foreach (tracked_slip_cycle[t]) begin
      bit found = 1'b0;
      foreach (counted_cycle[e])
        if (!found && !used[e] && counted_negative[e] == tracked_slip_negative[t]
            && counted_cycle[e] >= tracked_slip_cycle[t] - SLIP_MATCH_BLOCKS
            && counted_cycle[e] <= tracked_slip_cycle[t] + SLIP_MATCH_BLOCKS) begin
          used[e] = 1'b1;
          found = 1'b1;
        end
      if (!found) begin
        missed++;
        if (shown++ < SLIP_CASES_SHOWN)
          text = {text, $sformatf(" %s slip at cycle %0d not counted;",
                                  tracked_slip_negative[t] ? "negative" : "positive",
                                  tracked_slip_cycle[t])};
      end
    end
    foreach (counted_cycle[e])
      if (!used[e]) begin
        extra++;
        if (shown++ < SLIP_CASES_SHOWN)
          text = {text, $sformatf(" %s slip counted at cycle %0d without a pi rotation;",
                                  counted_negative[e] ? "negative" : "positive",
                                  counted_cycle[e])};
      end
    return text;
  endfunction

  // A tracked slip with another one within the window, which the averaging may merge with it
  function automatic bit crowded_slip(input int t, input longint window);
    foreach (tracked_slip_cycle[u])
      if (u != t && tracked_slip_cycle[u] >= tracked_slip_cycle[t] - window
          && tracked_slip_cycle[u] <= tracked_slip_cycle[t] + window)
        return 1'b1;
    return 1'b0;
  endfunction

  // Events against the tracked slips, each within the slip's own span of slip_window_first
  // and slip_window_last and of the same direction when directed. An isolated slip without
  // its event is missed, and an event left over is extra. A slip with another within the
  // window may go without one, and an event in its span is not extra.
  function automatic string compare_slips(input string what, ref longint event_cycle[$],
                                          ref bit event_negative[$], input bit directed,
                                          input longint window, output int matched,
                                          output int missed, output int missed_locked,
                                          output int merged, output int extra);
    bit used[$];
    string text = "";
    int shown = 0;
    matched = 0;
    missed = 0;
    missed_locked = 0;
    merged = 0;
    extra = 0;
    foreach (event_cycle[e]) used.push_back(1'b0);
    foreach (tracked_slip_cycle[t]) begin
      bit found = 1'b0;
      foreach (event_cycle[e])
        if (!found && !used[e] && (!directed || event_negative[e] == tracked_slip_negative[t])
            && event_cycle[e] >= slip_window_first[t]
            && event_cycle[e] <= slip_window_last[t]) begin
          used[e] = 1'b1;
          found = 1'b1;
        end
      if (found) begin
        matched++;
      end else if (crowded_slip(t, window)) begin
        merged++;
      end else begin
        missed++;
        missed_locked += locked_through(tracked_slip_cycle[t] - window,
                                        tracked_slip_cycle[t] + window);
        if (shown++ < SLIP_CASES_SHOWN)
          text = {text, $sformatf(" %s slip at cycle %0d without %s;",
                                  tracked_slip_negative[t] ? "negative" : "positive",
                                  tracked_slip_cycle[t], what)};
      end
    end
    foreach (event_cycle[e])
      if (!used[e]) begin
        bit near_crowded = 1'b0;
        foreach (tracked_slip_cycle[t])
          if (event_cycle[e] >= slip_window_first[t] && event_cycle[e] <= slip_window_last[t]
              && crowded_slip(t, window))
            near_crowded = 1'b1;
        if (near_crowded) begin
          merged++;
        end else begin
          extra++;
          if (shown++ < SLIP_CASES_SHOWN)
            text = {text, $sformatf(" %s at cycle %0d without a slip;", what, event_cycle[e])};
        end
      end
    return text;
  endfunction

  // Results of one natural-slip run
  typedef struct {
    longint symbols;
    int slip_sh;
    int tracked_pos;
    int tracked_neg;
    int counted_pos;
    int counted_neg;
    int marked_pos;
    int marked_neg;
    int crowded;
    int flips;
    int lock_losses;
    real lock_level;
    real lock_low;
  } slip_tally_t;

  // Natural slips with SLIP_SH, LOCK_SH and ERASE_THR at their reset values, counted by the
  // testbench from the carrier phase and from the decoded bits, against the block's slip
  // counters and tuser marks. Lock thresholds follow the Es/N0, because the reset ones never
  // lock below about 0 dB.
  task automatic natural_slips(input real linewidth_hz, output slip_tally_t tally);
    real wnt;
    longint settle, blocks, first_symbol, last_symbol, flip_symbol[$];
    bit [31:0] lock_cfg, decide_cfg, pos0, neg0, loss0, pos1, neg1, loss1;

    if (!df_given) df_mhz = 0.0;
    wnt = 2.0 * blt / (XI + 1.0 / (4.0 * XI));
    settle = longint'(40.0 / (XI * wnt)) / LANES + 64;
    blocks = nsym / LANES;
    watchdog = settle + 3 * blocks + 200000;

    power_on_reset();
    program_gains(blt, blt, esn0_db);
    program_lock_thresholds(esn0_db, linewidth_hz > 0.0 ? PHASE_NOISE_COS_LEVEL : 1.0);
    if (slip_sh_given) begin
      read(R_LOCK_CFG, lock_cfg);
      write(R_LOCK_CFG, field_put(lock_cfg, F_LOCK_SLIP_SH, slip_sh));
    end
    program_agc();
    write(R_LOOP_CFG, mask(F_LOOP_FLL_DISABLE));
    commit();
    read(R_LOCK_CFG, lock_cfg);
    read(R_DECIDE_CFG, decide_cfg);

    // +SLIP_SH is for measurements away from the reset value, and such a run never passes
    check(!slip_sh_given && field_get(lock_cfg, F_LOCK_SLIP_SH) ==
          field_get(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_SLIP_SH)
          && decide_cfg == lcr_tb_reg_reset(int'(R_DECIDE_CFG)),
          $sformatf("slip settings not at reset: LOCK_CFG 0x%08h, DECIDE_CFG 0x%08h", lock_cfg,
                    decide_cfg));
    open_stream(df_mhz, esn0_db);
    lcr_tb_stream_set_linewidth(stream, linewidth_hz);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    wait_lock(100000, "slips");
    phase_monitor = 1'b1;
    tick(settle);

    // count from a quiet point to a quiet point, so no slip straddles either end
    start_slip_trace(lock_cfg);
    wait_slip_quiet(blocks, "start");
    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);
    read(R_CNT_LOCK_LOSS, loss0);
    clear_slip_trace();
    scoreboard.error_seq.delete();
    scoreboard.error_lane.delete();
    scoreboard.bits_checked = 0;
    scoreboard.bit_errors = 0;
    scoreboard.record_errors = 1'b1;
    lock_sum_a = 0.0;
    lock_sum_b = 0.0;
    lock_ratio_min = 1.0;
    count_bit_errors(1'b1);
    first_symbol = (seq_ring[(cycle-1)%8] + 16) * LANES;

    tick(blocks);
    wait_slip_quiet(blocks, "end");
    last_symbol = (seq_ring[(cycle-1)%8] - 16) * LANES;
    tick(16);
    count_bit_errors(1'b0);
    scoreboard.record_errors = 1'b0;
    slip_trace = 1'b0;
    read(R_CNT_SLIP_POS, pos1);
    read(R_CNT_SLIP_NEG, neg1);
    read(R_CNT_LOCK_LOSS, loss1);

    collect_slip_marks();

    tally = '{default: 0};
    tally.symbols = last_symbol - first_symbol + 1;
    tally.slip_sh = field_get(lock_cfg, F_LOCK_SLIP_SH);
    foreach (tracked_slip_negative[k])
      if (tracked_slip_negative[k]) tally.tracked_neg++;
      else tally.tracked_pos++;
    foreach (mark_negative[k])
      if (mark_negative[k]) tally.marked_neg++;
      else tally.marked_pos++;
    foreach (tracked_slip_cycle[k]) tally.crowded += crowded_slip(k, 4 << tally.slip_sh);
    tally.counted_pos = pos1 - pos0;
    tally.counted_neg = neg1 - neg0;
    tally.lock_losses = loss1 - loss0;
    tally.lock_level = lock_sum_b > 0.0 ? lock_sum_a / lock_sum_b : 0.0;
    tally.lock_low = lock_ratio_min;
    tally.flips = ambiguity_flips(first_symbol, last_symbol, flip_symbol);
    flip_cycle.delete();
    flip_negative.delete();
    foreach (flip_symbol[k]) begin
      flip_cycle.push_back(flip_symbol[k] / LANES + (cycle - 1 - seq_ring[(cycle-1)%8]));
      flip_negative.push_back(1'b0);
    end

    foreach (tracked_slip_cycle[k])
      $display("carrier slip %s at cycle %0d, phase error past pi/2 from cycle %0d",
               tracked_slip_negative[k] ? "negative" : "positive", tracked_slip_cycle[k],
               tracked_slip_crossing[k]);
    foreach (mark_cycle[k])
      $display("block slip %s at cycle %0d", mark_negative[k] ? "negative" : "positive",
               mark_cycle[k]);
    foreach (flip_symbol[k]) $display("decoded-bit flip at symbol %0d", flip_symbol[k]);
    foreach (lock_change_cycle[k])
      $display("lock flag %s at cycle %0d", lock_trace_start ^ k[0] ? "dropped" : "set",
               lock_change_cycle[k]);

    check(tally.lock_losses == 0 && dut.dec_locked === 1'b1,
          $sformatf("lock lost %0d times, so slips went uncounted", tally.lock_losses));
    check(tally.tracked_pos + tally.tracked_neg > 0,
          "no natural slip in the run, the comparison is empty");
    check(tally.marked_pos == tally.counted_pos && tally.marked_neg == tally.counted_neg,
          $sformatf("tuser marks %0d positive and %0d negative slips, the counters %0d and %0d",
                    tally.marked_pos, tally.marked_neg, tally.counted_pos, tally.counted_neg));
  endtask

  // Natural slips at -10 dB, which the block must count exactly
  task automatic test_slips();
    slip_tally_t tally;
    int missed, extra;
    string cases;

    if (!esn0_given) esn0_db = -10.0;
    if (!nsym_given) nsym = 1048576;
    natural_slips(0.0, tally);
    check(tally.flips == tally.tracked_pos + tally.tracked_neg,
          $sformatf("the decoded bits show %0d pi flips and the carrier phase %0d slips",
                    tally.flips, tally.tracked_pos + tally.tracked_neg));
    cases = unmatched_slips(mark_cycle, mark_negative, missed, extra);
    check(tally.counted_pos == tally.tracked_pos && tally.counted_neg == tally.tracked_neg,
          $sformatf("block counted %0d positive and %0d negative slips, the carrier made %0d and %0d;%s",
                    tally.counted_pos, tally.counted_neg, tally.tracked_pos, tally.tracked_neg,
                    cases));
    figures = $sformatf(
        "BLT %g at %.1f dB over %0d symbols, SLIP_SH %0d: carrier slips %0d positive and %0d negative, %0d pi flips in the decoded bits, block counted %0d and %0d (%0d slips missed, %0d extra); lock statistic %.4f (lowest %.4f), lock lost %0d times",
        blt, esn0_db, tally.symbols, tally.slip_sh, tally.tracked_pos, tally.tracked_neg,
        tally.flips, tally.counted_pos, tally.counted_neg, missed, extra, tally.lock_level,
        tally.lock_low, tally.lock_losses);
  endtask

  // Natural slips at -5 dB from laser phase noise, with the linewidth from +LINEWIDTH_HZ or
  // else a share of the loop noise bandwidth. Slips closer together than four averaging
  // time constants of the slip detector may merge, in the decoded bits as in the block's
  // count, and every other slip must be counted once.
  task automatic test_phasenoise();
    slip_tally_t tally;
    int matched, missed, missed_locked, merged, extra;
    int flips_matched, flips_missed, flips_missed_locked, flips_merged, flips_extra;
    longint window;
    string cases, flip_cases;
    real linewidth;

    if (!esn0_given) esn0_db = -5.0;
    if (!nsym_given) nsym = 16777216;
    linewidth = linewidth_given ? linewidth_hz : LINEWIDTH_SHARE * blt * SYMBOL_RATE;
    natural_slips(linewidth, tally);
    window = 4 << tally.slip_sh;
    slip_windows_flips();
    flip_cases = compare_slips("a decoded-bit flip", flip_cycle, flip_negative, 1'b0, window,
                               flips_matched, flips_missed, flips_missed_locked, flips_merged,
                               flips_extra);
    slip_windows_around(window);
    cases = compare_slips("a count", mark_cycle, mark_negative, 1'b1, window, matched, missed,
                          missed_locked, merged, extra);
    check(tally.tracked_pos + tally.tracked_neg >= 10,
          $sformatf("only %0d natural slips in the run", tally.tracked_pos + tally.tracked_neg));
    // A flip without a slip is an excursion past pi/2 that turned back, so only missing
    // flips fail.
    check(flips_missed == 0,
          $sformatf("%0d isolated slips of the carrier phase not in the decoded bits;%s",
                    flips_missed, flip_cases));
    check(missed == 0 && extra == 0,
          $sformatf("block counted %0d positive and %0d negative slips, the carrier made %0d and %0d: %0d isolated slips missed, %0d extra counts;%s",
                    tally.counted_pos, tally.counted_neg, tally.tracked_pos, tally.tracked_neg,
                    missed, extra, cases));
    figures = $sformatf(
        "BLT %g at %.1f dB over %0d symbols, linewidth %.1f kHz, SLIP_SH %0d: carrier slips %0d positive and %0d negative (%0d within %0d blocks of another), %0d pi flips in the decoded bits (%0d without a slip), block counted %0d and %0d: %0d matched, %0d missed (%0d with lock held), %0d merged, %0d extra; lock statistic %.4f (lowest %.4f), lock lost %0d times",
        blt, esn0_db, tally.symbols, linewidth / 1.0e3, tally.slip_sh, tally.tracked_pos,
        tally.tracked_neg, tally.crowded, window, tally.flips, flips_extra, tally.counted_pos,
        tally.counted_neg, matched, missed, missed_locked, merged, extra, tally.lock_level,
        tally.lock_low, tally.lock_losses);
  endtask

  // Slip counts of a run with no slips made on purpose, judged by the same rule as the
  // phasenoise test. A count with no slip of the carrier within W blocks fails the run, and
  // so does an isolated slip that was not counted.
  task automatic check_slip_counts(input bit [31:0] lock_cfg, input int counted_pos,
                                   input int counted_neg, output string text);
    int matched, missed, missed_locked, merged, extra, tracked_neg;
    longint window = 4 << field_get(lock_cfg, F_LOCK_SLIP_SH);
    string cases;

    collect_slip_marks();
    slip_windows_around(window);
    cases = compare_slips("a count", mark_cycle, mark_negative, 1'b1, window, matched, missed,
                          missed_locked, merged, extra);
    foreach (tracked_slip_negative[k]) tracked_neg += tracked_slip_negative[k];
    check(mark_cycle.size() == counted_pos + counted_neg,
          $sformatf("%0d tuser slip marks, the counters %0d", mark_cycle.size(),
                    counted_pos + counted_neg));
    check(missed == 0 && extra == 0,
          $sformatf("block counted %0d positive and %0d negative slips, the carrier made %0d and %0d: %0d isolated slips missed, %0d extra counts;%s",
                    counted_pos, counted_neg, tracked_slip_cycle.size() - tracked_neg,
                    tracked_neg, missed, extra, cases));
    text = $sformatf(
        "SLIP_SH %0d: carrier slips %0d positive and %0d negative, block counted %0d and %0d: %0d matched, %0d missed, %0d merged, %0d extra",
        field_get(lock_cfg, F_LOCK_SLIP_SH), tracked_slip_cycle.size() - tracked_neg,
        tracked_neg, counted_pos, counted_neg, matched, missed, merged, extra);
  endtask
