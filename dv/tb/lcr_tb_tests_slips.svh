// Natural cycle slips at the reset slip settings, included in the module body

  localparam int SLIP_QUIET_BLOCKS = 512;
  localparam int SLIP_MATCH_BLOCKS = 640;
  localparam int AMBIGUITY_SPAN = 128;
  localparam real AMBIGUITY_HYSTERESIS = 0.15;
  localparam int SLIP_CASES_SHOWN = 6;

  // Pi rotations of the NCO against the channel's carrier, from the phase monitor's tracker.
  // Every move of its equilibrium by a half cycle is one slip, upward being positive.
  bit slip_trace;
  int slip_trace_equilibrium;
  longint tracked_slip_cycle[$];
  bit tracked_slip_negative[$];

  always @(posedge clk) begin
    int equilibrium;
    #(SAMPLE_DELAY + 0.5ns);
    if (slip_trace && stream != null) begin
      equilibrium = lcr_tb_stream_equilibrium(stream);
      while (equilibrium != slip_trace_equilibrium) begin
        tracked_slip_cycle.push_back(cycle);
        tracked_slip_negative.push_back(equilibrium < slip_trace_equilibrium);
        slip_trace_equilibrium += equilibrium > slip_trace_equilibrium ? 1 : -1;
      end
    end
  end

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

  // Tracked slips with no block slip event of the same direction within SLIP_MATCH_BLOCKS,
  // and block events with no tracked slip, each listed once
  function automatic string unmatched_slips(output int missed, output int extra);
    bit used[$];
    string text = "";
    int shown = 0;
    missed = 0;
    extra = 0;
    foreach (slip_event_cycle[e]) used.push_back(1'b0);
    foreach (tracked_slip_cycle[t]) begin
      bit found = 1'b0;
      foreach (slip_event_cycle[e])
        if (!found && !used[e] && slip_event_negative[e] == tracked_slip_negative[t]
            && slip_event_cycle[e] >= tracked_slip_cycle[t] - SLIP_MATCH_BLOCKS
            && slip_event_cycle[e] <= tracked_slip_cycle[t] + SLIP_MATCH_BLOCKS) begin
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
    foreach (slip_event_cycle[e])
      if (!used[e]) begin
        extra++;
        if (shown++ < SLIP_CASES_SHOWN)
          text = {text, $sformatf(" %s slip counted at cycle %0d without a pi rotation;",
                                  slip_event_negative[e] ? "negative" : "positive",
                                  slip_event_cycle[e])};
      end
    return text;
  endfunction

  // Natural slips at low Es/N0 with SLIP_SH, LOCK_SH and ERASE_THR at their reset values,
  // counted by the testbench from the carrier phase and from the decoded bits, against the
  // block's slip counters. Lock thresholds follow the Es/N0, because the reset ones never
  // lock below about 0 dB.
  task automatic test_slips();
    real wnt;
    longint settle, blocks, first_symbol, last_symbol, flip_symbol[$];
    bit [31:0] lock_cfg, decide_cfg, pos0, neg0, loss0, pos1, neg1, loss1;
    int tracked_pos, tracked_neg, flips, missed, extra;
    string cases;

    if (!df_given) df_mhz = 0.0;
    if (!esn0_given) esn0_db = -10.0;
    if (!nsym_given) nsym = 1048576;
    wnt = 2.0 * blt / (XI + 1.0 / (4.0 * XI));
    settle = longint'(40.0 / (XI * wnt)) / LANES + 64;
    blocks = nsym / LANES;
    watchdog = settle + 3 * blocks + 200000;

    power_on_reset();
    program_gains(blt, blt, esn0_db);
    program_lock_thresholds(esn0_db);
    program_agc();
    write(R_LOOP_CFG, mask(F_LOOP_FLL_DISABLE));
    commit();
    read(R_LOCK_CFG, lock_cfg);
    read(R_DECIDE_CFG, decide_cfg);
    check(field_get(lock_cfg, F_LOCK_SLIP_SH) ==
          field_get(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_SLIP_SH)
          && decide_cfg == lcr_tb_reg_reset(int'(R_DECIDE_CFG)),
          $sformatf("slip settings not at reset: LOCK_CFG 0x%08h, DECIDE_CFG 0x%08h", lock_cfg,
                    decide_cfg));
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC");
    wait_lock(100000, "slips");
    phase_monitor = 1'b1;
    tick(settle);

    // count from a quiet point to a quiet point, so no slip straddles either end
    slip_trace_equilibrium = lcr_tb_stream_equilibrium(stream);
    slip_trace = 1'b1;
    wait_slip_quiet(blocks, "start");
    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);
    read(R_CNT_LOCK_LOSS, loss0);
    tracked_slip_cycle.delete();
    tracked_slip_negative.delete();
    slip_event_cycle.delete();
    slip_event_negative.delete();
    scoreboard.error_seq.delete();
    scoreboard.error_lane.delete();
    scoreboard.bits_checked = 0;
    scoreboard.bit_errors = 0;
    scoreboard.record_errors = 1'b1;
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

    foreach (tracked_slip_negative[k])
      if (tracked_slip_negative[k]) tracked_neg++;
      else tracked_pos++;
    flips = ambiguity_flips(first_symbol, last_symbol, flip_symbol);
    foreach (tracked_slip_cycle[k])
      $display("carrier slip %s at cycle %0d", tracked_slip_negative[k] ? "negative" : "positive",
               tracked_slip_cycle[k]);
    foreach (slip_event_cycle[k])
      $display("block slip %s at cycle %0d", slip_event_negative[k] ? "negative" : "positive",
               slip_event_cycle[k]);
    foreach (flip_symbol[k]) $display("decoded-bit flip at symbol %0d", flip_symbol[k]);
    cases = unmatched_slips(missed, extra);

    check(loss1 == loss0 && dut.dec_locked === 1'b1,
          $sformatf("lock lost %0d times, so slips went uncounted", loss1 - loss0));
    check(tracked_pos + tracked_neg > 0, "no natural slip in the run, the comparison is empty");
    check(flips == tracked_pos + tracked_neg,
          $sformatf("the decoded bits show %0d pi flips and the carrier phase %0d slips", flips,
                    tracked_pos + tracked_neg));
    check(pos1 - pos0 == tracked_pos && neg1 - neg0 == tracked_neg,
          $sformatf("block counted %0d positive and %0d negative slips, the carrier made %0d and %0d;%s",
                    pos1 - pos0, neg1 - neg0, tracked_pos, tracked_neg, cases));

    figures = $sformatf(
        "BLT %g at %.1f dB over %0d symbols, SLIP_SH %0d: carrier slips %0d positive and %0d negative, %0d pi flips in the decoded bits, block counted %0d and %0d (%0d slips missed, %0d extra)",
        blt, esn0_db, last_symbol - first_symbol + 1, field_get(lock_cfg, F_LOCK_SLIP_SH),
        tracked_pos, tracked_neg, flips, pos1 - pos0, neg1 - neg0, missed, extra);
  endtask
