// Tests of lfe_chain_tb, included in the module body

`ifdef LFE_CHAIN_DUAL
`define LFE_CHAIN_EACH(call) begin cr_x.call; cr_y.call; end
`else
`define LFE_CHAIN_EACH(call) begin cr_x.call; end
`endif

  // Front end

  longint fe_settle_cycle = -1;
  longint fe_gate_cycle = -1;
  bit [31:0] fe_losses_start;

  task automatic open_chain(input bit dual, input real es_n0, input real df_hz);
    power_on_reset();
    stream = lfe_chain_open(LANES, int'(dual), es_n0, ppm, df_hz, synth_latency, seed);
    if (stream == null) $fatal(1, "channel model cannot be built");
  endtask

  // Every setting stays at reset but the mode and, when asked, the averaging of the timing
  // lock detector, so the output gate also waits for polarization convergence.
  task automatic enable_front_end(input bit dual);
    if (dual) fe_write("MODE_CFG", field_put(FE, reg_of(FE, "MODE_CFG_RESET"), "MODE_MODE", 1));
    if (tlock_sh_given)
      fe_write("TLOCK_CFG", field_put(FE, reg_of(FE, "TLOCK_CFG_RESET"), "TLOCK_SH", tlock_sh));
    if (dual || tlock_sh_given) fe_commit();
    fe_write("INT_ENABLE", reg_of(FE, "INT_ALL"));
    fe_write("CTRL", reg_of(FE, "CTRL_ENABLE"));
  endtask

  task automatic wait_gate(input longint limit);
    bit [31:0] status;
    forever begin
      fe_read("STATUS", status);
      if (fe_settle_cycle < 0 && field_get(FE, status, "STATUS_LEVEL_SETTLED") == 1)
        fe_settle_cycle = cycle;
      if (field_get(FE, status, "STATUS_GATE_OPEN") == 1) begin
        fe_gate_cycle = cycle;
        break;
      end
      if (fe_settle_cycle < 0 && cycle > 40000) begin
        check(0, "looper-FE level never settled");
        finish_test();
      end
      if (fe_settle_cycle >= 0 && cycle - fe_settle_cycle > limit) begin
        check(0, $sformatf("looper-FE gate not open within %0d blocks of level settling (state %0d)",
                           limit, field_get(FE, status, "STATUS_STATE")));
        finish_test();
      end
    end
    fe_read("CNT_LOCK_LOSS", fe_losses_start);
  endtask

  task automatic judge_front_end(input bit dual, output string text);
    bit [31:0] status, losses, missing;
    fe_read("STATUS", status);
    fe_read("CNT_LOCK_LOSS", losses);
    fe_read("CNT_MISSING", missing);
    check(field_get(FE, status, "STATUS_GATE_OPEN") == 1, "looper-FE gate closed");
    check(field_get(FE, status, "STATUS_T_LOCKED") == 1, "looper-FE timing unlocked at the end");
    check(losses == fe_losses_start, $sformatf("looper-FE lost timing lock %0d times",
                                               losses - fe_losses_start));
    check(missing == 0, $sformatf("looper-FE counted %0d missing ADC beats", missing));
    check(dual || y_beats == 0, $sformatf("%0d valid Y beats in SINGLE", y_beats));
    text = $sformatf("looper-FE: gate open %0d blocks after level settling, state %0d, %0d timing lock losses",
                     fe_gate_cycle - fe_settle_cycle, field_get(FE, status, "STATUS_STATE"),
                     losses - fe_losses_start);
  endtask

  // looper-CR instances

  function automatic bit all_acquired(input longint limit);
    bit done = cr_x.lock_cycle >= 0 || (cr_x.settle_cycle >= 0
                                        && cycle - cr_x.settle_cycle > limit);
`ifdef LFE_CHAIN_DUAL
    done &= cr_y.lock_cycle >= 0 || (cr_y.settle_cycle >= 0 && cycle - cr_y.settle_cycle > limit);
`endif
    return done;
  endfunction

  task automatic wait_acquired(input longint limit);
    while (!all_acquired(limit) && cycle - fe_gate_cycle <= limit + 40000) tick();
  endtask

  function automatic real crosstalk_db(input chandle tracker);
    real purity = lfe_chain_tracker_purity(tracker);
    return purity >= 1.0 ? -99.0 : 10.0 * $log10(1.0 / purity - 1.0);
  endfunction

  // The tracker's correlation with the tributary it does not follow gives the crosstalk.
  // Below 5 dB the noise of its 256-symbol average hides a crosstalk of -20 dB, so the
  // figure is only judged above.
  function automatic string check_tributaries(input bit dual, input real es_n0);
    if (!dual) begin
      check(cr_x.tributary == 0, "looper-CR X follows the tributary that was never sent");
      return "";
    end
`ifdef LFE_CHAIN_DUAL
    check(cr_x.tributary != cr_y.tributary,
          $sformatf("both outputs carry tributary %0d", cr_x.tributary));
    if (es_n0 >= 5.0) begin
      check(crosstalk_db(cr_x.tracker) <= -20.0,
            $sformatf("X output crosstalk %.1f dB", crosstalk_db(cr_x.tracker)));
      check(crosstalk_db(cr_y.tracker) <= -20.0,
            $sformatf("Y output crosstalk %.1f dB", crosstalk_db(cr_y.tracker)));
    end
    return $sformatf("; X carries tributary %0d and Y %0d, crosstalk %.1f and %.1f dB",
                     cr_x.tributary, cr_y.tributary, crosstalk_db(cr_x.tracker),
                     crosstalk_db(cr_y.tracker));
`else
    return "";
`endif
  endfunction

  // Open a window once the tracker averages (256 / N blocks) have settled, run it, and
  // judge it W = 1024 symbols later.
  task automatic measure(input longint blocks);
    tick(4 * 256 / LANES + 16);
    `LFE_CHAIN_EACH(start_window())
    tick(blocks);
    `LFE_CHAIN_EACH(stop_window())
    tick(1024 / LANES + 16);
  endtask

  function automatic string results(input string front_end);
    string text = $sformatf("%s; %s", front_end, cr_x.summary);
`ifdef LFE_CHAIN_DUAL
    text = $sformatf("%s; %s", text, cr_y.summary);
`endif
    return text;
  endfunction

  // Acquisition of looper-CR behind the front end, looper-CR's Target 2

  task automatic test_acquire(input bit dual);
    longint limit = (longint'(1) << 18) / LANES;
    string fe_text, window_text, tributary_text;
    if (!df_given) df_mhz = 300.0 * LANES / 32.0;
    if (!esn0_given) esn0_db = 10.0;
    if (!nsym_given) nsym = 65536;
    watchdog = 120000 + 2 * limit + nsym / LANES;

    open_chain(dual, esn0_db, df_mhz * 1.0e6);
    `LFE_CHAIN_EACH(bring_up(1'b0, esn0_db, blt))
    enable_front_end(dual);
    wait_gate(1 << 14);
    wait_acquired(limit);
    `LFE_CHAIN_EACH(report_acquisition(limit, df_mhz))
    $display("ACQUIRE seed %0d offset %.2f MHz at %.1f dB: %s", seed, df_mhz, esn0_db,
             results("looper-FE gate open"));
    if (cr_x.lock_cycle < 0) finish_test();
`ifdef LFE_CHAIN_DUAL
    if (cr_y.lock_cycle < 0) finish_test();
`endif

    measure(nsym / LANES);
    cr_x.judge_window(esn0_db, 1'b1, window_text);
    cr_x.summary = {cr_x.summary, ", ", window_text};
`ifdef LFE_CHAIN_DUAL
    cr_y.judge_window(esn0_db, 1'b1, window_text);
    cr_y.summary = {cr_y.summary, ", ", window_text};
`endif
    tributary_text = check_tributaries(dual, esn0_db);
    judge_front_end(dual, fe_text);
    figures = $sformatf("%.2f MHz, %.1f dB, %g ppm, %s: %s%s", df_mhz, esn0_db, ppm,
                        dual ? "DUAL" : "SINGLE", results(fe_text), tributary_text);
  endtask

  // Lock held at low Es/N0, looper-CR set up as its own tests do at -5 dB

  task automatic test_lowsnr(input bit dual);
    real wnt;
    longint settle, blocks, limit;
    string fe_text, window_text, tributary_text;
    if (!df_given) df_mhz = 0.0;
    if (!esn0_given) esn0_db = -5.0;
    if (!nsym_given) nsym = longint'(1) << 22;
    wnt = 2.0 * blt / (XI + 1.0 / (4.0 * XI));
    settle = longint'(40.0 / (XI * wnt)) / LANES + 64;
    blocks = nsym / LANES;
    limit = 100000;
    watchdog = 120000 + (1 << 18) + limit + settle + blocks + 4000;

    open_chain(dual, esn0_db, df_mhz * 1.0e6);
    `LFE_CHAIN_EACH(bring_up(1'b1, esn0_db, blt))
    enable_front_end(dual);
    wait_gate(1 << 18);
    wait_acquired(limit);
    `LFE_CHAIN_EACH(report_acquisition(limit, df_mhz))
    if (cr_x.lock_cycle < 0) finish_test();
`ifdef LFE_CHAIN_DUAL
    if (cr_y.lock_cycle < 0) finish_test();
`endif

    tick(settle);
    measure(blocks);
    cr_x.judge_window(esn0_db, 1'b1, window_text);
    cr_x.summary = {"looper-CR X: ", window_text};
`ifdef LFE_CHAIN_DUAL
    cr_y.judge_window(esn0_db, 1'b1, window_text);
    cr_y.summary = {"looper-CR Y: ", window_text};
`endif
    tributary_text = check_tributaries(dual, esn0_db);
    judge_front_end(dual, fe_text);
    figures = $sformatf("BLT %g, %.1f dB, %.2f MHz, %g ppm, %s, %0d symbols: %s%s", blt,
                        esn0_db, df_mhz, ppm, dual ? "DUAL" : "SINGLE", blocks * LANES,
                        results(fe_text), tributary_text);
  endtask
