// Loop modes, the sequencer paths out of PLL_ACQ, slips and the register walk

  // Loop step reference

  typedef struct {
    bit [31:0] loop_cfg;
    bit [31:0] kp_acq;
    bit [31:0] ki_acq;
    bit [31:0] kp_trk;
    bit [31:0] ki_trk;
    bit [31:0] comp;
  } loop_settings_t;

  typedef struct {
    longint block;
    loop_settings_t settings;
  } loop_commit_t;

  bit loop_reference;
  loop_settings_t loop_staged;
  loop_settings_t loop_active;
  loop_settings_t loop_previous;
  loop_commit_t loop_pending[$];
  longint marker_blocks[$];
  longint last_commit_block = -1;
  longint loop_steps_checked;
  int loop_mismatches;
  int commits_applied;
  int commits_distinct;
  bit gear_seen[longint];

  int tanh_table[64];

  initial
    for (int i = 0; i < 64; i++) tanh_table[i] = $rtoi(127.0 * $tanh(i / 16.0) + 0.5);

  function automatic loop_settings_t loop_settings_reset();
    loop_settings_t s;
    s.loop_cfg = lcr_tb_reg_reset(int'(R_LOOP_CFG));
    s.kp_acq = lcr_tb_reg_reset(int'(R_KP_ACQ));
    s.ki_acq = lcr_tb_reg_reset(int'(R_KI_ACQ));
    s.kp_trk = lcr_tb_reg_reset(int'(R_KP_TRK));
    s.ki_trk = lcr_tb_reg_reset(int'(R_KI_TRK));
    s.comp = lcr_tb_reg_reset(int'(R_COMP));
    return s;
  endfunction

  function automatic bit same_settings(loop_settings_t a, loop_settings_t b);
    return a.loop_cfg == b.loop_cfg && a.kp_acq == b.kp_acq && a.ki_acq == b.ki_acq
        && a.kp_trk == b.kp_trk && a.ki_trk == b.ki_trk && a.comp == b.comp;
  endfunction

  function automatic longint rnd(longint v, int s);
    if (s == 0) return v;
    return (v + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint saturate(longint v, int w);
    longint high = (longint'(1) <<< (w - 1)) - 1;
    if (v > high) return high;
    if (v < -high - 1) return -high - 1;
    return v;
  endfunction

  typedef logic signed [127:0] wide_t;

  function automatic wide_t wide_rnd(wide_t v, int s);
    if (s == 0) return v;
    return (v + (wide_t'(1) <<< (s - 1))) >>> s;
  endfunction

  // block sums E and S of one block's rotated samples
  function automatic void block_sums(bit [SMP_W-1:0] data, loop_settings_t set, output longint e,
                                     output longint s);
    longint eps, product;
    int i, q, index;
    e = 0;
    s = 0;
    for (int k = 0; k < LANES; k++) begin
      i = int'($signed(data[20*k+:10]));
      q = int'($signed(data[20*k+10+:10]));
      if (set.loop_cfg[0]) begin
        eps = saturate(rnd(longint'(q) * i, 4), 14);
      end else begin
        index = (i < 0 ? -i : i) >> 2;
        product = rnd(longint'(q) * tanh_table[index > 63 ? 63 : index], 5);
        eps = i >= 0 ? product : -product;
      end
      e += eps;
      s += rnd(longint'(i) * i - longint'(q) * q, 6);
    end
  endfunction

  // one filter sum, KM E 2^17 - rnd(S COMP_M KM, 8) D, shifted by the exponent and rounded
  function automatic wide_t filter_sum(longint e, longint s, longint d, bit [31:0] comp,
                                       bit [31:0] gain);
    wide_t mantissa = wide_t'(gain[11:0]);
    wide_t h = wide_rnd(wide_t'(s) * wide_t'(comp[9:0]) * mantissa, 8);
    wide_t t = mantissa * wide_t'(e) * (wide_t'(1) <<< 17) - h * wide_t'(d);
    return wide_rnd(t <<< int'(gain[20:16]), 29);
  endfunction

  function automatic bit tracking_gains(loop_settings_t set, int state);
    // GEAR 3 acts as 0, the automatic gear
    return set.loop_cfg[3:2] == 2 || (set.loop_cfg[3:2] != 1 && state == ST_TRACK);
  endfunction

  // delta of one step, wrapped to 32 bits, and its integrator increment
  function automatic void step_outputs(bit [SMP_W-1:0] data, loop_settings_t set, int state,
                                       longint dq_sum, longint w, output longint delta,
                                       output longint dv);
    longint e, s, d;
    wide_t dv_full;
    bit trk = tracking_gains(set, state);
    block_sums(data, set, e, s);
    d = dq_sum + saturate((LANES * w) >>> 26, 24);
    delta = longint'($signed(32'(filter_sum(e, s, d, set.comp, trk ? set.kp_trk : set.kp_acq))));
    dv_full = filter_sum(e, s, d, set.comp, trk ? set.ki_trk : set.ki_acq);
    if (dv_full > wide_t'(48'sh7FFF_FFFF_FFFF)) dv = 64'sh7FFF_FFFF_FFFF;
    else if (dv_full < -(wide_t'(1) <<< 47)) dv = -(64'sh1 <<< 47);
    else dv = longint'(dv_full);
  endfunction

  function automatic bit [31:0] merged(bit [31:0] old, bit [31:0] bytes, reg_e id);
    return (old & ~bytes | pwdata & bytes) & lcr_tb_reg_writable(int'(id));
  endfunction

  // Shadow writes and commits as the APB port completes them, with block B of each commit
  task automatic loop_watch_apb();
    bit [31:0] bytes;
    if (!(psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1)) return;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = pstrb[b] ? 8'hff : 8'h00;
    case (paddr[11:2])
      addr(R_CMD) >> 2:
        if ((pwdata & bytes & mask(F_CMD_COMMIT)) != 0) begin
          last_commit_block = longint'(dut.ing_blkcnt) + 1;
          loop_pending.push_back('{block: last_commit_block, settings: loop_staged});
          marker_blocks.push_back(last_commit_block);
        end
      addr(R_LOOP_CFG) >> 2: loop_staged.loop_cfg = merged(loop_staged.loop_cfg, bytes, R_LOOP_CFG);
      addr(R_KP_ACQ) >> 2: loop_staged.kp_acq = merged(loop_staged.kp_acq, bytes, R_KP_ACQ);
      addr(R_KI_ACQ) >> 2: loop_staged.ki_acq = merged(loop_staged.ki_acq, bytes, R_KI_ACQ);
      addr(R_KP_TRK) >> 2: loop_staged.kp_trk = merged(loop_staged.kp_trk, bytes, R_KP_TRK);
      addr(R_KI_TRK) >> 2: loop_staged.ki_trk = merged(loop_staged.ki_trk, bytes, R_KI_TRK);
      addr(R_COMP) >> 2: loop_staged.comp = merged(loop_staged.comp, bytes, R_COMP);
      default: ;
    endcase
  endtask

  // The step at edge 8 of a block takes its samples from rot_data_s5 three edges earlier and
  // the sequencer state of the cycle before. History is kept by cycle, with the expected
  // delta and integrator increment of every step (0 outside a loop step).
  bit [SMP_W-1:0] rot_ring[8];
  bit rot_valid_ring[8];
  longint rot_block_ring[8];
  int state_ring[8];
  longint delta_ring[8];
  longint dv_ring[8];
  bit [47:0] nu_ring[8];
  longint clamp_ring[8];
  int reference_age;

  function automatic void loop_reference_clear();
    loop_staged = loop_settings_reset();
    loop_active = loop_staged;
    loop_pending.delete();
    marker_blocks.delete();
    reference_age = 0;
    for (int k = 0; k < 8; k++) begin
      delta_ring[k] = 0;
      dv_ring[k] = 0;
      rot_valid_ring[k] = 0;
      state_ring[k] = ST_IDLE;
    end
  endfunction

  task automatic loop_reference_step();
    int now = int'(cycle % 8);
    int slot = int'((cycle + 5) % 8);
    int previous = int'((cycle + 7) % 8);
    int state = state_ring[previous];
    bit ready = reference_age >= 8 && rot_valid_ring[slot];
    bit loop_step = ready && (state == ST_PLL_ACQ || state == ST_TRACK);
    bit applied = 1'b0;
    longint dq_sum, w, delta, dv, old_delta, old_dv;
    bit [47:0] nu_expected;

    // commit marker against the block the APB write gives
    if (dut.ing_commit_s1 === 1'b1) begin
      if (marker_blocks.size() == 0)
        check(0, $sformatf("commit marker on block %0d with no commit written",
                           longint'(dut.ing_blk_s1)));
      else
        check(longint'(dut.ing_blk_s1) == marker_blocks.pop_front(),
              $sformatf("commit marker on block %0d", longint'(dut.ing_blk_s1)));
    end

    while (ready && loop_pending.size() > 0 && rot_block_ring[slot] >= loop_pending[0].block) begin
      loop_previous = loop_active;
      loop_active = loop_pending[0].settings;
      void'(loop_pending.pop_front());
      applied = loop_step && !same_settings(loop_previous, loop_active);
    end

    delta = 0;
    dv = 0;
    if (loop_step) begin
      dq_sum = 0;
      for (int j = 1; j <= 5; j++) dq_sum += delta_ring[(cycle+8-j)%8] >>> 10;
      w = dv_ring[(cycle+6)%8] + 2 * dv_ring[(cycle+5)%8] + 3 * dv_ring[(cycle+4)%8]
          + 4 * dv_ring[(cycle+3)%8];
      step_outputs(rot_ring[slot], loop_active, state, dq_sum, w, delta, dv);
      nu_expected = nu_ring[previous] + 48'(dv);
      loop_steps_checked++;
      gear_seen[rot_block_ring[slot]] = dut.pll_gear_trk === 1'b1;

      // a commit that changed the settings must change the step of its block B
      if (applied) begin
        commits_applied++;
        step_outputs(rot_ring[slot], loop_previous, state, dq_sum, w, old_delta, old_dv);
        if (old_delta != delta) commits_distinct++;
      end

      // the clamp replaces the integrator step, so nu is only followed inside it
      if (dut.pll_delta !== 32'(delta) || dut.pll_gear_trk !== tracking_gains(loop_active, state)
          || (clamp_ring[previous] <= longint'(freq_clamp) && dut.pll_nu !== nu_expected)) begin
        loop_mismatches++;
        if (loop_mismatches <= 10)
          check(0, $sformatf(
              "loop step of block %0d: delta 0x%08h gear %b nu 0x%012h, expected 0x%08h %b 0x%012h",
              rot_block_ring[slot], dut.pll_delta, dut.pll_gear_trk, dut.pll_nu, 32'(delta),
              tracking_gains(loop_active, state), nu_expected));
      end
    end else if (reference_age >= 8 && dut.pll_delta !== 32'h0) begin
      loop_mismatches++;
      if (loop_mismatches <= 10) check(0, $sformatf("delta 0x%08h outside a loop step", dut.pll_delta));
    end

    delta_ring[now] = delta;
    dv_ring[now] = dv;
    rot_ring[now] = dut.rot_data_s5;
    rot_valid_ring[now] = dut.rot_valid_s5 === 1'b1;
    rot_block_ring[now] = longint'(dut.rot_blk_s5);
    state_ring[now] = int'(dut.pll_state);
    nu_ring[now] = dut.pll_nu;
    clamp_ring[now] = loop_sum() < 0 ? -loop_sum() : loop_sum();
    reference_age++;
    loop_watch_apb();
  endtask

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (loop_reference) begin
      if (in_reset) loop_reference_clear();
      else loop_reference_step();
    end
  end

  localparam int SLIP_RAMP_BLOCKS = 8;

  // Slip events as lcr_decide raises them
  longint slip_event_cycle[$];
  bit slip_event_negative[$];

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (!in_reset && dut.dec_slip === 1'b1) begin
      slip_event_cycle.push_back(cycle);
      slip_event_negative.push_back(dut.dec_slip_neg === 1'b1);
    end
  end

  // Register walk

  task automatic register_walk(output int rw_count, output int ro_count,
                               output int unmapped_count);
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C, 32'h5A3C_A5C3};
    bit [31:0] value, value_at_start, writable, reset_value, expected, unused;
    bit mapped[int];
    reg_e r;

    for (int id = 0; id < int'(R_COUNT); id++) begin
      r = reg_e'(id);
      mapped[addr(r)] = 1'b1;
      writable = lcr_tb_reg_writable(id);
      reset_value = r == R_STATUS ? status_after_reset() : lcr_tb_reg_reset(id);

      // the block counter runs from reset, and BLK_HI is a snapshot taken with BLK_LO
      read(r, value_at_start);
      if (r != R_BLK_LO)
        check(value_at_start == reset_value, $sformatf("walk: %s reads 0x%08h, reset value 0x%08h",
                                               r.name(), value_at_start, reset_value));

      if (writable != 0) begin
        foreach (patterns[p]) begin
          write(r, patterns[p]);
          read(r, value);
          check(value == (patterns[p] & writable),
                $sformatf("walk: %s reads 0x%08h after 0x%08h, mask 0x%08h", r.name(), value,
                          patterns[p], writable));
        end

        // one byte lane at a time, then no lane
        write(r, 32'h0);
        expected = 32'h0;
        for (int b = 0; b < 4; b++) begin
          apb.access(1'b1, addr(r), 32'hFFFF_FFFF, 4'(1 << b), unused);
          check(!apb.error, $sformatf("walk: pslverr on a byte write to %s", r.name()));
          expected |= writable & (32'hFF << (8 * b));
          read(r, value);
          check(value == expected, $sformatf("walk: %s reads 0x%08h after byte %0d, expected 0x%08h",
                                             r.name(), value, b, expected));
        end
        apb.access(1'b1, addr(r), 32'h0, 4'h0, unused);
        read(r, value);
        check(value == writable, $sformatf("walk: %s changed by a write without strobes", r.name()));

        // paddr[1:0] is ignored
        for (int offset = 1; offset < 4; offset++) begin
          apb.access(1'b0, addr(r) + offset, 32'h0, 4'h0, value);
          check(!apb.error && value == writable,
                $sformatf("walk: %s at offset %0d reads 0x%08h", r.name(), offset, value));
        end

        write(r, reset_value);
        read(r, value);
        check(value == reset_value, $sformatf("walk: %s not restored", r.name()));
        rw_count++;
      end else if (r == R_CMD || r == R_INT_STATUS) begin
        write(r, r == R_CMD ? 32'h0 : 32'hFFFF_FFFF);
        read(r, value);
        check(value == 0, $sformatf("walk: %s reads 0x%08h", r.name(), value));
      end else begin
        apb.access(1'b1, addr(r), 32'hFFFF_FFFF, 4'hf, unused);
        check(apb.error, $sformatf("walk: no pslverr for a write to the read-only %s", r.name()));
        read(r, value);
        if (r != R_BLK_LO)
          check(value == value_at_start, $sformatf("walk: read-only %s changed from 0x%08h to 0x%08h",
                                           r.name(), value_at_start, value));
        ro_count++;
      end
    end

    for (int a = 0; a < 'h200; a += 4) begin
      if (mapped.exists(a)) continue;
      apb.access(1'b0, a, 32'h0, 4'h0, value);
      check(apb.error && value == 0, $sformatf("walk: unmapped 0x%03h read 0x%08h, pslverr %b", a,
                                               value, apb.error));
      apb.access(1'b1, a, 32'hFFFF_FFFF, 4'hf, unused);
      check(apb.error, $sformatf("walk: no pslverr for a write to the unmapped 0x%03h", a));
      unmapped_count++;
    end
  endtask

  // Commits of the loop settings

  task automatic commit_loop(input bit [31:0] loop_cfg, output longint block);
    write(R_LOOP_CFG, loop_cfg);
    commit();
    block = last_commit_block;
  endtask

  // the gains a loop step used around block B, from pll_gear_trk
  task automatic check_gear_switch(input longint block, input bit old_gear, input bit new_gear,
                                   input string what);
    tick(40);
    check(gear_seen.exists(block - 1) && gear_seen.exists(block)
          && gear_seen[block-1] == old_gear && gear_seen[block] == new_gear,
          $sformatf("%s: gear_trk %0d in block B-1 and %0d in block B (%0d), expected %0d then %0d",
                    what, gear_seen.exists(block - 1) ? int'(gear_seen[block-1]) : -1,
                    gear_seen.exists(block) ? int'(gear_seen[block]) : -1, block, old_gear, new_gear));
  endtask

  // A phase ramp in TRACK, after which the loop must settle on the other BPSK point. The
  // detector counts a slip only once the averaged y^2 vector has turned through the negative
  // axis and out beyond it, so a ramp is used rather than a step, which jumps past pi/2.
  task automatic slip_case(input real cycles, output string summary);
    bit [31:0] pos0, neg0, loss0, pos1, neg1, loss1, status;
    int equilibrium0, moved, tracked;
    longint jump_block, event_cycle;
    real variance, mean, max_abs;
    longint count;
    bit negative = cycles < 0.0;

    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);
    read(R_CNT_LOCK_LOSS, loss0);
    write(R_INT_STATUS, '1);
    slip_event_cycle.delete();
    slip_event_negative.delete();
    scoreboard.slip_beat_cycle.delete();
    scoreboard.slip_beat_negative.delete();
    phase_monitor = 1'b1;
    tick(16);
    lcr_tb_stream_clear_stats(stream);
    equilibrium0 = lcr_tb_stream_equilibrium(stream);

    jump_block = block_now() + 20;
    for (int k = 0; k < SLIP_RAMP_BLOCKS; k++)
      void'(lcr_tb_stream_add_phase_jump(stream, symbol_of_block(jump_block + k),
                                         cycles / SLIP_RAMP_BLOCKS));
    tick(1500);
    phase_monitor = 1'b0;
    lcr_tb_stream_stats(stream, variance, mean, max_abs, count, tracked);
    moved = lcr_tb_stream_equilibrium(stream) - equilibrium0;

    read(R_CNT_SLIP_POS, pos1);
    read(R_CNT_SLIP_NEG, neg1);
    read(R_CNT_LOCK_LOSS, loss1);
    read(R_INT_STATUS, status);
    check(tracked == 1 && moved == (negative ? -1 : 1),
          $sformatf("ramp of %.2f cycles: the loop moved by %0d half cycles in %0d slips", cycles, moved,
                    tracked));
    check(pos1 - pos0 == (negative ? 0 : 1) && neg1 - neg0 == (negative ? 1 : 0),
          $sformatf("ramp of %.2f cycles: %0d positive and %0d negative slips counted", cycles,
                    pos1 - pos0, neg1 - neg0));
    check(slip_event_cycle.size() == 1 && slip_event_negative[0] == negative,
          $sformatf("ramp of %.2f cycles: %0d slip events", cycles, slip_event_cycle.size()));
    check((status & mask(F_INT_SLIP)) != 0, $sformatf("ramp of %.2f cycles: INT_STATUS.SLIP clear", cycles));
    check(loss1 == loss0 && dut.dec_locked === 1'b1,
          $sformatf("ramp of %.2f cycles: %0d lock losses", cycles, loss1 - loss0));

    // the beat two blocks after the one whose step found the slip carries the mark
    event_cycle = slip_event_cycle.size() > 0 ? slip_event_cycle[0] : -1;
    check(scoreboard.slip_beat_cycle.size() == 1 && event_cycle >= 0
          && scoreboard.slip_beat_cycle[0] == event_cycle - 6
          && scoreboard.slip_beat_negative[0] == negative,
          $sformatf("ramp of %.2f cycles: %0d beats marked, first from cycle %0d, slip found in cycle %0d",
                    cycles, scoreboard.slip_beat_cycle.size(),
                    scoreboard.slip_beat_cycle.size() > 0 ? scoreboard.slip_beat_cycle[0] : -1,
                    event_cycle));
    summary = $sformatf("a ramp of %.2f cycles gave a %s slip %0d blocks after it began", cycles,
                        negative ? "negative" : "positive",
                        event_cycle >= 0 ? event_cycle - 8 - cycle_of_block(jump_block) : -1);
  endtask

  // Modes

  task automatic test_modes();
    int rw_count, ro_count, unmapped_count, kp, ki, comp;
    longint done, skip_cycle, entered, left, block, bound;
    bit [31:0] fll_before, value, status, fades0, fades1, loss0, loss1;
    bit [31:0] timeout, unlock_n;
    longint lost_cycle, limit, unlock_clocks;
    int unlock_state;
    holdover_t hold;
    string summary, slips;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 15.0;
    watchdog = 200000;
    loop_reference = 1'b1;

    power_on_reset();
    register_walk(rw_count, ro_count, unmapped_count);

    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    locate_stream();
    enable_block();

    // REACQUIRE in PLL_ACQ: FLL restarted at the next step, f_fll kept
    wait_state(ST_PLL_ACQ, 20000, "hand-off");
    tick(20);
    command(F_CMD_REACQUIRE);
    done = apb.done_cycle;
    fll_before = dut.fll_f_fll;
    tick();
    check(state_trace[done] == ST_PLL_ACQ && int'(dut.pll_state) == ST_FLL
          && dut.pll_fll_restart === 1'b1 && dut.fll_f_fll == fll_before,
          $sformatf("REACQUIRE in PLL_ACQ: states %s then %s, restart %b, f_fll 0x%08h from 0x%08h",
                    state_name(state_trace[done]), state_name(int'(dut.pll_state)),
                    dut.pll_fll_restart, dut.fll_f_fll, fll_before));

    // a missing beat in PLL_ACQ: the next beat's step goes to FLL
    wait_state(ST_PLL_ACQ, 20000, "hand-off after REACQUIRE");
    tick(20);
    source.skip = 1;
    skip_cycle = cycle;
    tick(12);
    check(state_trace[skip_cycle+9] == ST_PLL_ACQ && state_trace[skip_cycle+10] == ST_FLL,
          $sformatf("gap in PLL_ACQ: states %s then %s at the gap beat's step",
                    state_name(state_trace[skip_cycle+9]), state_name(state_trace[skip_cycle+10])));

    // ACQ_TIMEOUT with a lock threshold that no noisy block reaches
    timeout = 64;
    write(R_ACQ_TIMEOUT, timeout);
    write(R_LOCK_CFG, field_put(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_ON, 255));
    commit();
    wait_state(ST_PLL_ACQ, 20000, "hand-off with ACQ_TIMEOUT");
    entered = cycle;
    while (int'(dut.pll_state) == ST_PLL_ACQ && cycle < entered + 2 * timeout) tick();
    left = cycle;
    check(int'(dut.pll_state) == ST_FLL && left - entered == timeout,
          $sformatf("ACQ_TIMEOUT %0d: PLL_ACQ left for %s after %0d slots", timeout,
                    state_name(int'(dut.pll_state)), left - entered));
    write(R_ACQ_TIMEOUT, 0);
    write(R_LOCK_CFG, lcr_tb_reg_reset(int'(R_LOCK_CFG)));
    commit();

    // a fade in PLL_ACQ returns to PLL_ACQ on the held frequency
    wait_state(ST_PLL_ACQ, 20000, "hand-off value_at_start the fade");
    tick(30);
    read(R_CNT_FADE, fades0);
    block = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(block), 20.0, 32, 300 * LANES, 32));
    watch_holdover(3000, hold);
    read(R_CNT_FADE, fades1);
    check(hold.entered >= 0 && hold.from_state == ST_PLL_ACQ && hold.to_state == ST_PLL_ACQ
          && hold.held && hold.sum_exit == hold.sum_entry && fades1 == fades0 + 1,
          $sformatf("fade in PLL_ACQ: holdover from %s back to %s, held %b, f_fll + nu %0d to %0d, %0d fades",
                    state_name(hold.from_state), state_name(hold.to_state), hold.held,
                    hold.sum_entry, hold.sum_exit, fades1 - fades0));

    // tracking gains forced in PLL_ACQ, acquisition gains forced in TRACK
    wait_in_lock(40000, "lock after the fade");
    check(int'(dut.pll_state) == ST_PLL_ACQ, "lock after the fade outside PLL_ACQ");
    commit_loop(field_put(0, F_LOOP_GEAR, 2), block);
    check_gear_switch(block, 1'b0, 1'b1, "GEAR 2 in PLL_ACQ");
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_STATE) == ST_PLL_ACQ
          && field_get(status, F_STATUS_GEAR_TRK) == 1,
          $sformatf("STATUS 0x%08h with the tracking gains forced in PLL_ACQ", status));

    wait_state(ST_TRACK, 40000, "gear shift with GEAR 2");
    tick(200);
    commit_loop(field_put(0, F_LOOP_GEAR, 1), block);
    check_gear_switch(block, 1'b1, 1'b0, "GEAR 1 in TRACK");
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_STATE) == ST_TRACK && field_get(status, F_STATUS_GEAR_TRK) == 0,
          $sformatf("STATUS 0x%08h with the acquisition gains forced in TRACK", status));
    tick(300);
    commit_loop(field_put(0, F_LOOP_GEAR, 3), block);
    check_gear_switch(block, 1'b0, 1'b1, "GEAR 3 in TRACK, as the automatic gear");
    tick(300);

    // linear detector with gains for its own slope, automatic gear again
    if (lcr_tb_coeffs(blt, esn0_db, 1, kp, ki, comp) != 0)
      check(0, $sformatf("no linear detector gains for BLT %g at %g dB", blt, esn0_db));
    check(comp == 201, $sformatf("COMP_M %0d for the linear detector", comp));
    write(R_KP_ACQ, kp);
    write(R_KI_ACQ, ki);
    write(R_KP_TRK, kp);
    write(R_KI_TRK, ki);
    write(R_COMP, comp);
    read(R_CNT_LOCK_LOSS, loss0);
    commit_loop(mask(F_LOOP_DET_LINEAR), block);
    check_gear_switch(block, 1'b1, 1'b1, "linear detector, automatic gear");
    tick(1000);
    count_window(2048);
    read(R_CNT_LOCK_LOSS, loss1);
    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(loss1 == loss0 && dut.dec_locked === 1'b1 && int'(dut.pll_state) == ST_TRACK,
          $sformatf("linear detector: %0d lock losses, state %s", loss1 - loss0,
                    state_name(int'(dut.pll_state))));
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("linear detector: %0d bit errors in %0d bits, bound %0d", scoreboard.bit_errors,
                    scoreboard.bits_checked, bound));

    // back to tanh, then a phase step each way
    write(R_KP_ACQ, lcr_tb_reg_reset(int'(R_KP_ACQ)));
    write(R_KI_ACQ, lcr_tb_reg_reset(int'(R_KI_ACQ)));
    write(R_KP_TRK, lcr_tb_reg_reset(int'(R_KP_TRK)));
    write(R_KI_TRK, lcr_tb_reg_reset(int'(R_KI_TRK)));
    write(R_COMP, lcr_tb_reg_reset(int'(R_COMP)));
    // The 8-block ramp is as short as the reset average of 2^3 blocks, so SR and SI get
    // SLIP_SH 2 to follow it
    write(R_LOCK_CFG, field_put(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_SLIP_SH, 2));
    commit_loop(0, block);
    tick(500);
    slip_case(0.4, summary);
    slips = summary;
    tick(200);
    slip_case(-0.4, summary);
    slips = {slips, ", ", summary};

    // Lock lost to thresholds that no block reaches. The sequencer sees the flag fall at
    // the next step, so the UNLOCK_N-th unlocked step enters FLL UNLOCK_N clocks later.
    tick(200);
    unlock_n = lcr_tb_reg_reset(int'(R_UNLOCK_N));
    read(R_CNT_LOCK_LOSS, loss0);
    write(R_LOCK_CFG, field_put(field_put(lcr_tb_reg_reset(int'(R_LOCK_CFG)), F_LOCK_ON, 255),
                                F_LOCK_OFF, 255));
    command(F_CMD_COMMIT);
    lost_cycle = -1;
    limit = cycle + 2000;
    while (int'(dut.pll_state) != ST_FLL && cycle < limit) begin
      if (dut.dec_lock_lost === 1'b1 && lost_cycle < 0) lost_cycle = cycle;
      tick();
    end
    unlock_clocks = cycle - lost_cycle;
    unlock_state = int'(dut.pll_state);
    read(R_CNT_LOCK_LOSS, loss1);
    check(lost_cycle >= 0 && unlock_state == ST_FLL && unlock_clocks == longint'(unlock_n)
          && loss1 == loss0 + 1,
          $sformatf("LOCK_OFF 255: %0d lock losses, state %s %0d clocks after the loss, UNLOCK_N %0d",
                    loss1 - loss0, state_name(unlock_state), unlock_clocks, unlock_n));
    write(R_LOCK_CFG, lcr_tb_reg_reset(int'(R_LOCK_CFG)));
    commit();

    check(loop_mismatches == 0, $sformatf("%0d loop steps off the reference", loop_mismatches));
    check(commits_distinct == commits_applied && commits_applied >= 4,
          $sformatf("%0d of %0d loop commits changed the step of block B", commits_distinct,
                    commits_applied));
    figures = $sformatf(
        "register walk over %0d RW, %0d RO and %0d unmapped words; REACQUIRE, a gap and ACQ_TIMEOUT %0d in PLL_ACQ each back to FLL; fade in PLL_ACQ held %0d blocks and back to PLL_ACQ; GEAR 2 in PLL_ACQ, GEAR 1 and GEAR 3 in TRACK and the linear detector (COMP_M %0d) each from block B, %0d bit errors in %0d bits with it (bound %0d); %s; lock lost with LOCK_OFF 255 and FLL %0d clocks later (UNLOCK_N %0d); %0d loop steps equal to the step reference",
        rw_count, ro_count, unmapped_count, timeout, hold.left - hold.entered, comp,
        scoreboard.bit_errors, scoreboard.bits_checked, bound, slips, unlock_clocks, unlock_n,
        loop_steps_checked);
  endtask
