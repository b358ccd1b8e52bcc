// Tests of lfe_tb, included in the module body: fades, lock loss, commands and collisions

  task automatic expect_state(input int state, input string what);
    check(dut_state() == state, $sformatf("%s: state %s, expected %s", what,
                                          state_name(dut_state()), state_name(state)));
  endtask

  task automatic clear_events();
    command(LFE_CMD_CNT_CLEAR);
    write(LFE_REG_INT_STATUS, '1);
  endtask

  task automatic expect_interrupts(input bit [31:0] expected, input bit [31:0] care,
                                   input string what);
    bit [31:0] value;
    read(LFE_REG_INT_STATUS, value);
    check((value & care) == (expected & care),
          $sformatf("%s: INT_STATUS 0x%03h, expected 0x%03h under 0x%03h", what, value & care,
                    expected & care, care));
  endtask

  // a channel fade from stream clock `start`, with 16-clock edges
  task automatic add_fade(input longint start, input real depth_db, input longint length);
    check(lfe_ch_add_fade(channel, start, depth_db, 16, length) == 0, "fade table full");
  endtask

  task automatic wait_fade_over(input longint start, input longint length);
    while (lfe_tb_stream_clocks(stream) < start + length + 64) tick();
  endtask

  // cycles in which seq_stale is set, while a test counts them
  bit count_stale;
  longint stale_cycles;

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (count_stale && dut.u_timing.seq_stale === 1'b1) stale_cycles++;
  end

  // Fade in T_TRACK and in T_ACQ, recovering on the held rate, and a lasting drop past
  // the limit

  // The noise does not fade, so at 10 dB a drop of the signal by 10 dB lowers the total
  // power by about 6 dB, clear of the 4 dB fade depth, and leaves 0 dB to acquire at.
  localparam real DROP_DB = 10.0;

  task automatic test_fade();
    longint settled, opened, start, held_blocks, length = 3000;
    int hold_limit = 600;
    bit [31:0] status;
    real held_rms, coast, moved;
    bit [31:0] code[2], nu[2];
    longint snap_cycle[2];
    localparam bit [31:0] FADE_INTS = 32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_FADE_END |
                                      32'h1 << LFE_INT_HOLD_LIMIT | 32'h1 << LFE_INT_LOCK_LOST;

    if (!ppm_given) ppm = 100.0;
    watchdog = 200000;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");
    tick(256);

    // T_TRACK: the code turns on at the held rate and the gate stays open
    clear_events();
    scoreboard.clear();
    start = lfe_tb_stream_clocks(stream) + 100;
    add_fade(start, 15.0, length);
    wait_state(LFE_ST_HOLDOVER, 400, "fade in T_TRACK");
    clear_phase();
    phase_accumulate = 1'b1;

    // in HOLDOVER nu is frozen and the code moves by exactly nu per block, within the
    // rounding of phi
    tick(100);
    command(LFE_CMD_SNAPSHOT);
    snap_cycle[0] = apb.done_cycle;
    read(LFE_REG_SNAP_CODE, code[0]);
    read(LFE_REG_SNAP_NU, nu[0]);
    tick(length / 2);
    command(LFE_CMD_SNAPSHOT);
    snap_cycle[1] = apb.done_cycle;
    read(LFE_REG_SNAP_CODE, code[1]);
    read(LFE_REG_SNAP_NU, nu[1]);
    expect_state(LFE_ST_HOLDOVER, "second snapshot in the fade");
    coast = real'(snap_cycle[1] - snap_cycle[0]) * real'($signed(nu[0])) / 268435456.0;
    moved = real'(int'(code[1]) - int'(code[0])) - coast;
    moved -= 128.0 * $floor(moved / 128.0 + 0.5);
    check(nu[1] == nu[0] && magnitude(moved) <= 1.0,
          $sformatf("HOLDOVER: nu 0x%08h then 0x%08h, code %0d then %0d over %0d blocks (%.1f steps off the held rate)",
                    nu[0], nu[1], code[0], code[1], snap_cycle[1] - snap_cycle[0], moved));

    // The held rate is off by the integrator's own jitter, some hundredths of a step per
    // block, so the sampling phase may drift by tens of steps over the fade. A quarter
    // symbol rms bounds that, where a code that stopped would drift by 0.8 steps per block.
    while (lfe_tb_stream_clocks(stream) < start + length) tick();
    phase_accumulate = 1'b0;
    held_rms = phase_rms();
    check(held_rms < 64.0,
          $sformatf("rms sampling error %.1f steps over the holdover", held_rms));
    wait_state(LFE_ST_T_TRACK, 400, "return from the fade in T_TRACK");
    tick(300);
    expect_state(LFE_ST_T_TRACK, "after the fade");
    check(scoreboard.gaps[0] == 0, $sformatf("%0d gaps in X through the fade", scoreboard.gaps[0]));
    expect_counter(LFE_REG_CNT_FADE, 1, "CNT_FADE after a fade in T_TRACK");
    expect_counter(LFE_REG_CNT_LOCK_LOSS, 0, "CNT_LOCK_LOSS after a fade in T_TRACK");
    expect_interrupts(32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_FADE_END, FADE_INTS,
                      "fade in T_TRACK");

    // T_ACQ: the holdover returns to T_ACQ
    clear_events();
    command(LFE_CMD_REACQUIRE);
    tick(16);
    expect_state(LFE_ST_T_ACQ, "REACQUIRE");
    start = lfe_tb_stream_clocks(stream) + 20;
    add_fade(start, 15.0, 800);
    wait_state(LFE_ST_HOLDOVER, 300, "fade in T_ACQ");
    wait_state(LFE_ST_T_ACQ, 1200, "return from the fade in T_ACQ");
    expect_counter(LFE_REG_CNT_FADE, 1, "CNT_FADE after a fade in T_ACQ");
    wait_state(LFE_ST_T_TRACK, ACQUIRE_LIMIT, "tracking after the fade in T_ACQ");

    // A lasting drop past the holdover limit: the HOLD + 1-th step in HOLDOVER goes to
    // IDLE with HOLD_LIMIT and a gate clear, LEVEL follows at the next step, and the block
    // acquires again at the lower level. The drop never ends, so FADE_END must stay clear.
    write(LFE_REG_HOLD_CFG, hold_limit);
    commit();
    tick(64);
    clear_events();
    start = lfe_tb_stream_clocks(stream) + 50;
    add_fade(start, DROP_DB, 64'h0000_7FFF_FFFF_FFFF);
    wait_state(LFE_ST_HOLDOVER, 300, "lasting drop");
    stale_cycles = 0;
    count_stale = 1'b1;
    wait_state(LFE_ST_IDLE, hold_limit + 8, "restart after the holdover limit");
    held_blocks = cycle - state_entered[LFE_ST_HOLDOVER];
    check(held_blocks == hold_limit + 1,
          $sformatf("IDLE %0d steps after HOLDOVER was entered, HOLD %0d", held_blocks, hold_limit));
    check(dut.u_timing.seq_hold_limit === 1'b1 && dut.u_timing.seq_gate_clear === 1'b1,
          "no hold limit or gate clear pulse with the entry to IDLE");
    check(dut.u_cma.cma_gate_open === 1'b1, "gate closed before the restart");
    tick();
    expect_state(LFE_ST_LEVEL, "step after the restart");
    check(dut.u_cma.cma_gate_open === 1'b0, "gate open after the restart");
    tick(8);
    check(dut.u_level.lvl_fade === 1'b0, "fade flag kept through the restart");
    read_status(status);
    check(!status[LFE_STATUS_GATE_OPEN] && status_state(status) == int'(LFE_ST_LEVEL),
          $sformatf("STATUS 0x%08h after the restart", status));
    expect_interrupts(32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_HOLD_LIMIT, FADE_INTS,
                      "lasting drop past the limit");

    acquire(settled, opened, "acquisition at the lower level", 1'b0);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking at the lower level");
    tick(256);
    count_stale = 1'b0;
    check(stale_cycles == 0, $sformatf("seq_stale set in %0d cycles of the drop", stale_cycles));
    read_status(status);
    check(!status[LFE_STATUS_STALE] && status_state(status) == int'(LFE_ST_T_TRACK),
          $sformatf("STATUS 0x%08h at the lower level", status));
    check(dut.u_level.lvl_fade === 1'b0, "fade seen again at the lower level");
    expect_counter(LFE_REG_CNT_FADE, 1, "CNT_FADE after the lasting drop");
    // At 0 dB the lock flag can rise and fall while T_ACQ pulls in, so LOCK_LOST is not
    // looked at here.
    expect_interrupts(32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_HOLD_LIMIT,
                      FADE_INTS & ~(32'h1 << LFE_INT_LOCK_LOST), "lasting drop, acquired again");
    figures = $sformatf("fade of %0d clocks held with %.2f steps rms at %.0f ppm, fade in T_ACQ, lasting %.0f dB drop restarted after %0d blocks of holdover, gate open again %0d blocks after settling",
                        length, held_rms, ppm, DROP_DB, held_blocks, opened - settled);
  endtask

  // Timing lock loss and REACQUIRE

  task automatic test_lockloss();
    longint settled, opened, lost_at;
    bit [31:0] nu_before, nu_after, value;
    real rate, nu_steps;
    int unlock_blocks = 100;

    if (!ppm_given) ppm = 100.0;
    watchdog = 150000;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");

    // nu follows the offset, once the tracking gear has settled, and REACQUIRE keeps it
    tick(4096);
    nu_steps = 0.0;
    for (int k = 0; k < 8; k++) begin
      command(LFE_CMD_SNAPSHOT);
      read(LFE_REG_SNAP_NU, nu_before);
      nu_steps += real'($signed(nu_before)) / 268435456.0 / 8.0;
      tick(256);
    end
    rate = 256.0 * LANES * 1.0e-6 * ppm;
    check(magnitude(nu_steps - rate) < 0.02 + 0.05 * magnitude(rate),
          $sformatf("nu %.4f steps per block, the offset needs %.4f", nu_steps, rate));
    clear_events();
    command(LFE_CMD_SNAPSHOT);
    read(LFE_REG_SNAP_NU, nu_before);
    command(LFE_CMD_REACQUIRE);
    command(LFE_CMD_SNAPSHOT);
    read(LFE_REG_SNAP_NU, nu_after);
    check(magnitude(real'($signed(nu_after) - $signed(nu_before))) < 0.01 * 268435456.0,
          $sformatf("nu 0x%08h before REACQUIRE, 0x%08h after", nu_before, nu_after));
    expect_state(LFE_ST_T_ACQ, "REACQUIRE");
    tick(8);
    check(dut.u_cma.cma_gate_open === 1'b0 && m_axis_x_tvalid === 1'b0,
          "gate open after REACQUIRE");
    wait_gate(ACQUIRE_LIMIT, "gate after REACQUIRE");
    expect_counter(LFE_REG_CNT_LOCK_LOSS, 0, "CNT_LOCK_LOSS after REACQUIRE");
    wait_state(LFE_ST_T_TRACK, 8192, "tracking after REACQUIRE");

    // thresholds out of reach: the flag falls and UNLOCK blocks later T_ACQ is entered
    clear_events();
    write(LFE_REG_TDWELL, put(LFE_RST_TDWELL, LFE_TDWELL_UNLOCK_LSB, 16, unlock_blocks));
    write(LFE_REG_TLOCK_CFG, put(put(LFE_RST_TLOCK_CFG, LFE_TLOCK_ON_LSB, 8, 255),
                                 LFE_TLOCK_OFF_LSB, 8, 255));
    commit();
    wait_state(LFE_ST_T_ACQ, unlock_blocks + 64, "T_ACQ after lock loss");
    tick();
    lost_at = state_entered[LFE_ST_T_ACQ] - lock_fell_cycle;
    check(lock_fell_cycle > 0 && lost_at == unlock_blocks,
          $sformatf("T_ACQ %0d blocks after the lock flag fell, UNLOCK %0d", lost_at, unlock_blocks));
    tick(16);
    expect_counter(LFE_REG_CNT_LOCK_LOSS, 1, "CNT_LOCK_LOSS");
    expect_interrupts(32'h1 << LFE_INT_LOCK_LOST, 32'h1 << LFE_INT_LOCK_LOST, "lock loss");
    check(m_axis_x_tvalid === 1'b0, "output valid after lock loss");

    write(LFE_REG_TLOCK_CFG, LFE_RST_TLOCK_CFG);
    commit();
    wait_gate(ACQUIRE_LIMIT, "gate after lock loss");
    figures = $sformatf("nu %.4f steps per block at %.0f ppm, kept by REACQUIRE; T_ACQ %0d blocks after the flag fell",
                        nu_steps, ppm, lost_at);
  endtask

  // ENABLE cleared and set in mid-stream

  task automatic test_enable();
    longint settled, opened;
    bit [6:0] held_code;
    bit [31:0] value;
    int trib_x, trib_y, moves;

    if (!ppm_given) ppm = -60.0;
    watchdog = 120000;
    start_block(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    tick(300);

    write(LFE_REG_CTRL, 0);
    check(m_axis_x_tvalid === 1'b1 || scoreboard.beats[0] > 0, "no output before ENABLE clear");
    tick(1);
    check(m_axis_x_tvalid === 1'b0 && m_axis_y_tvalid === 1'b0, "output valid after ENABLE clear");
    tick(8);
    expect_state(LFE_ST_IDLE, "ENABLE clear");
    held_code = phase_code;
    for (int k = 0; k < 300; k++) begin
      tick();
      if (phase_code !== held_code) moves++;
    end
    check(moves == 0, $sformatf("phase_code moved in %0d of 300 IDLE cycles", moves));
    command(LFE_CMD_SNAPSHOT);
    for (int t = 0; t < 4; t++) begin
      read(LFE_REG_SNAP_TAP_A + 4 * t, value);
      check(value == 0, $sformatf("tap %0d is 0x%08h in IDLE", t, value));
    end
    read(LFE_REG_SNAP_NU, value);
    check(value == 0, $sformatf("nu 0x%08h in IDLE", value));

    acquire(settled, opened, "acquisition after ENABLE");
    decode_run(blocks);
    check_bits((blocks - 64) * LANES, "after ENABLE", trib_x, trib_y);
    figures = $sformatf("code held at %0d in IDLE, gate open again %0d blocks after settling",
                        held_code, opened - settled);
  endtask

  // Requests that meet in one step of the sequencer

  // Each pass repeats the same stimulus from reset, so the block takes the same steps
  // until the pass adds its requests: REACQUIRE or ENABLE clear in the step that sees the
  // fade, and a lock loss whose unlocked count reaches UNLOCK in that step. Shadow writes
  // change nothing before their commit, and the lock flag does not steer the loop, so
  // neither moves the fade.
  typedef enum int {
    FADE_ALONE,
    WITH_REACQUIRE,
    WITH_LOCK_LOSS,
    WITH_REACQUIRE_AND_LOCK_LOSS,
    WITH_ENABLE_CLEAR_AND_LOCK_LOSS
  } collision_e;

  localparam int COLLIDE_UNLOCK = 64;

  task automatic collide_pass(input collision_e request, input longint step_at,
                              output longint hold_at, output int returned);
    longint settled, opened, base, start;
    bit lock_loss = request inside {WITH_LOCK_LOSS, WITH_REACQUIRE_AND_LOCK_LOSS,
                                    WITH_ENABLE_CLEAR_AND_LOCK_LOSS};
    power_on_reset();
    configure(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    base = cycle;
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");
    tick(200);
    start = lfe_tb_stream_clocks(stream) + 150;
    add_fade(start, 15.0, 1200);

    // the flag falls at edge 7 of block B and T_ACQ would follow UNLOCK steps later
    if (lock_loss) begin
      write(LFE_REG_TDWELL, put(LFE_RST_TDWELL, LFE_TDWELL_UNLOCK_LSB, 16, COLLIDE_UNLOCK));
      write(LFE_REG_TLOCK_CFG, put(put(LFE_RST_TLOCK_CFG, LFE_TLOCK_ON_LSB, 8, 255),
                                   LFE_TLOCK_OFF_LSB, 8, 255));
      while (cycle - base < step_at - COLLIDE_UNLOCK - 9) tick();
      command(LFE_CMD_COMMIT);
    end

    // a CTRL or CMD write that starts 3 clocks ahead lands in the fade step
    case (request)
      WITH_REACQUIRE, WITH_REACQUIRE_AND_LOCK_LOSS: begin
        while (cycle - base < step_at - 3) tick();
        command(LFE_CMD_REACQUIRE);
        tick();
        expect_state(LFE_ST_T_ACQ, "REACQUIRE with the fade start");
        wait_state(LFE_ST_HOLDOVER, 8, "HOLDOVER after REACQUIRE with the fade start");
      end
      WITH_ENABLE_CLEAR_AND_LOCK_LOSS: begin
        while (cycle - base < step_at - 3) tick();
        write(LFE_REG_CTRL, 0);
        tick();
        expect_state(LFE_ST_IDLE, "ENABLE clear with the fade start");
      end
      WITH_LOCK_LOSS: wait_state(LFE_ST_HOLDOVER, COLLIDE_UNLOCK + 16, "HOLDOVER with the lock loss");
      default: wait_state(LFE_ST_HOLDOVER, 400, "fade");
    endcase
    if (lock_loss)
      check(lock_fell_cycle - base == step_at - COLLIDE_UNLOCK,
            $sformatf("lock flag fell at cycle %0d of the pass, %0d before the fade step",
                      lock_fell_cycle - base, step_at - (lock_fell_cycle - base)));
    if (request == WITH_LOCK_LOSS)
      expect_counter(LFE_REG_CNT_LOCK_LOSS, 1, "CNT_LOCK_LOSS with the fade start");
    tick();

    // IDLE holds through the fade, so it must never reach HOLDOVER
    if (request == WITH_ENABLE_CLEAR_AND_LOCK_LOSS) begin
      hold_at = state_entered[LFE_ST_IDLE] - base;
      tick(1400);
      check(state_entered[LFE_ST_HOLDOVER] < base,
            $sformatf("HOLDOVER at cycle %0d of the pass after ENABLE clear",
                      state_entered[LFE_ST_HOLDOVER] - base));
    end else begin
      hold_at = state_entered[LFE_ST_HOLDOVER] - base;
      while (dut_state() == int'(LFE_ST_HOLDOVER)) tick();
    end
    returned = dut_state();
    stream = null;
    source.running = 1'b0;
  endtask

  task automatic test_collide();
    longint hold_at, hold_again, settled, opened;
    int returned;
    bit [31:0] status;

    watchdog = 400000;

    // the fade alone, then REACQUIRE and a lock loss in its step
    collide_pass(FADE_ALONE, 0, hold_at, returned);
    check(returned == int'(LFE_ST_T_TRACK),
          $sformatf("a fade in T_TRACK returned to %s", state_name(returned)));
    collide_pass(WITH_REACQUIRE, hold_at, hold_again, returned);
    check(returned == int'(LFE_ST_T_ACQ),
          $sformatf("REACQUIRE with the fade start: the holdover returned to %s", state_name(returned)));
    check(hold_again == hold_at + 1,
          $sformatf("REACQUIRE with the fade start: HOLDOVER at cycle %0d, the fade alone at %0d",
                    hold_again, hold_at));
    collide_pass(WITH_LOCK_LOSS, hold_at, hold_again, returned);
    check(hold_again == hold_at && returned == int'(LFE_ST_T_TRACK),
          $sformatf("lock loss with the fade start: HOLDOVER at cycle %0d (alone %0d), returned to %s",
                    hold_again, hold_at, state_name(returned)));

    // three requests in the fade step, where the highest one decides
    collide_pass(WITH_REACQUIRE_AND_LOCK_LOSS, hold_at, hold_again, returned);
    check(hold_again == hold_at + 1 && returned == int'(LFE_ST_T_ACQ),
          $sformatf("REACQUIRE with the fade start and a lock loss: HOLDOVER at cycle %0d (alone %0d), returned to %s",
                    hold_again, hold_at, state_name(returned)));
    collide_pass(WITH_ENABLE_CLEAR_AND_LOCK_LOSS, hold_at, hold_again, returned);
    check(hold_again == hold_at && returned == int'(LFE_ST_IDLE),
          $sformatf("ENABLE clear with the fade start and a lock loss: IDLE at cycle %0d (HOLDOVER alone %0d), then %s",
                    hold_again, hold_at, state_name(returned)));

    // REACQUIRE during HOLDOVER makes the return an entry, and ENABLE clear ends it
    power_on_reset();
    configure(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    acquire(settled, opened);
    wait_state(LFE_ST_T_TRACK, 8192, "tracking");
    tick(200);
    add_fade(lfe_tb_stream_clocks(stream) + 20, 15.0, 800);
    wait_state(LFE_ST_HOLDOVER, 400, "fade");
    tick(50);
    command(LFE_CMD_REACQUIRE);
    tick(16);
    expect_state(LFE_ST_HOLDOVER, "REACQUIRE in HOLDOVER");
    wait_state(LFE_ST_T_ACQ, 1200, "return after REACQUIRE in HOLDOVER");
    wait_state(LFE_ST_T_TRACK, ACQUIRE_LIMIT, "tracking after the second fade");
    add_fade(lfe_tb_stream_clocks(stream) + 20, 15.0, 800);
    wait_state(LFE_ST_HOLDOVER, 400, "third fade");
    write(LFE_REG_CTRL, 0);
    tick(16);
    expect_state(LFE_ST_IDLE, "ENABLE clear in HOLDOVER");
    read_status(status);
    check(!status[LFE_STATUS_STALE] && !status[LFE_STATUS_GATE_OPEN],
          $sformatf("STATUS 0x%08h in IDLE", status));

    // ENABLE cleared with a commit in flight: the commit completes and applies
    write(LFE_REG_INT_STATUS, '1);
    write(LFE_REG_MODE_CFG, mode_cfg(int'(LFE_MODE_DUAL)));
    write(LFE_REG_CTRL, 32'h1 << LFE_CTRL_ENABLE);
    command(LFE_CMD_COMMIT);
    write(LFE_REG_CTRL, 0);
    tick(16);
    expect_state(LFE_ST_IDLE, "ENABLE clear with a commit in flight");
    read_status(status);
    check(!status[LFE_STATUS_COMMIT_BUSY] && field(status, LFE_STATUS_MODE_LSB, 2) == LFE_MODE_DUAL,
          $sformatf("STATUS 0x%08h after a commit with ENABLE cleared", status));
    expect_interrupts(32'h1 << LFE_INT_COMMIT_DONE, 32'h1 << LFE_INT_COMMIT_DONE,
                      "commit with ENABLE cleared");
    figures = $sformatf("fade start seen at cycle %0d of the pass, REACQUIRE in that step, in HOLDOVER, ENABLE clear in HOLDOVER and during a commit",
                        hold_at);
  endtask

  // Holdover limit in a missing beat

  // A lasting 20 dB drop in T_ACQ with the stream stopping for good a few clocks before the
  // fade flag rises, so that the step in which the holdover limit acts has no beat. Each
  // pass runs the same stimulus from reset, and a first pass without a gap finds the clock
  // at which the flag rises. The gap cannot move that clock, because the flag comes from a
  // block some clocks ahead of the gap.
  localparam int HOLDGAP_HOLD = 3;
  localparam bit [31:0] HOLDGAP_TLOCK_CFG = 32'h0003_040A;
  localparam real HOLDGAP_DROP_DB = 20.0;

  // what the sequencer does from the fade on, seen at the sample point
  bit holdgap_watch;
  longint holdgap_rise;
  longint holdgap_gap;
  int holdgap_last;
  int holdgap_states[$];
  longint holdgap_cycles[$];
  bit holdgap_restarted;
  bit holdgap_step_valid;
  logic holdgap_limit_pulse, holdgap_clear_pulse;
  logic holdgap_fade_after, holdgap_settled_after, holdgap_locked_after, holdgap_gate_after;
  logic [6:0] holdgap_code;
  int holdgap_code_moves;

  always @(posedge clk) begin
    int state;
    #(SAMPLE_DELAY);
    if (holdgap_watch) begin
      state = int'(dut.u_timing.seq_state);
      if (holdgap_rise < 0 && dut.u_level.lvl_fade === 1'b1) holdgap_rise = cycle;
      if (holdgap_gap < 0 && s_axis_tvalid !== 1'b1) holdgap_gap = cycle;
      if (holdgap_restarted && (state == int'(LFE_ST_IDLE) || state == int'(LFE_ST_LEVEL)) &&
          phase_code !== holdgap_code)
        holdgap_code_moves++;
      if (state != holdgap_last) begin
        holdgap_states.push_back(state);
        holdgap_cycles.push_back(cycle);

        // the step that entered IDLE is that of the beat LFE_EDGE_CODE clocks earlier
        if (state == int'(LFE_ST_IDLE) && !holdgap_restarted) begin
          holdgap_restarted = 1'b1;
          holdgap_code = phase_code;
          holdgap_limit_pulse = dut.u_timing.seq_hold_limit;
          holdgap_clear_pulse = dut.u_timing.seq_gate_clear;
          holdgap_step_valid = input_valid[(cycle - LFE_EDGE_CODE) % HISTORY];
        end
        if (state == int'(LFE_ST_LEVEL) && holdgap_last == int'(LFE_ST_IDLE)) begin
          holdgap_fade_after = dut.u_level.lvl_fade;
          holdgap_settled_after = dut.u_level.lvl_settled;
          holdgap_locked_after = dut.u_timing.tim_locked;
          holdgap_gate_after = dut.u_cma.cma_gate_open;
        end
        holdgap_last = state;
      end
    end
  end

  // lead 0 runs without a gap and returns the clock of the flag, counted from the stream
  // start; otherwise s_axis_tvalid falls lead clocks ahead of that clock
  task automatic holdgap_pass(input int lead, inout longint rise_offset);
    longint base, target, waited;
    bit [31:0] status, value;
    string pass = lead == 0 ? "no gap" : $sformatf("gap %0d clocks ahead", lead);
    string expected, observed;
    localparam bit [31:0] EVENTS = 32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_FADE_END |
                                   32'h1 << LFE_INT_HOLD_LIMIT | 32'h1 << LFE_INT_MISSING;

    power_on_reset();
    write(LFE_REG_TLOCK_CFG, HOLDGAP_TLOCK_CFG);
    write(LFE_REG_HOLD_CFG, HOLDGAP_HOLD);
    configure(int'(LFE_MODE_SINGLE));
    open_stream(1'b0);
    base = cycle;
    scoreboard.clear();
    enable_block();
    wait_state(LFE_ST_T_ACQ, 20000, $sformatf("%s: T_ACQ", pass));

    holdgap_rise = -1;
    holdgap_gap = -1;
    holdgap_states = {};
    holdgap_cycles = {};
    holdgap_last = dut_state();
    holdgap_restarted = 1'b0;
    holdgap_code_moves = 0;
    holdgap_watch = 1'b1;
    stale_cycles = 0;
    count_stale = 1'b1;
    add_fade(lfe_tb_stream_clocks(stream) + 20, HOLDGAP_DROP_DB, 64'h0000_7FFF_FFFF_FFFF);

    // a source knob set in cycle c acts on the beat of cycle c + 1
    if (lead == 0) begin
      waited = 0;
      while (holdgap_rise < 0) begin
        tick();
        if (++waited > 2000) begin
          check(0, $sformatf("%s: no fade flag within 2000 clocks of the drop", pass));
          finish_test();
        end
      end
      rise_offset = holdgap_rise - base;
    end else begin
      target = base + rise_offset - lead;
      if (cycle >= target - 1) begin
        check(0, $sformatf("%s: T_ACQ only at cycle %0d of the pass, the gap is due at %0d",
                           pass, cycle - base, target - base));
        finish_test();
      end
      while (cycle < target - 1) tick();
      source.running = 1'b0;
    end

    waited = 0;
    while (!holdgap_restarted || dut_state() != int'(LFE_ST_LEVEL)) begin
      tick();
      if (++waited > 400) begin
        check(0, $sformatf("%s: no restart through IDLE to LEVEL within 400 clocks (state %s)",
                           pass, state_name(dut_state())));
        finish_test();
      end
    end
    tick(8);

    // the stimulus itself
    check(holdgap_rise - base == rise_offset,
          $sformatf("%s: fade flag at cycle %0d of the pass, %0d without the gap", pass,
                    holdgap_rise - base, rise_offset));
    if (lead > 0)
      check(holdgap_gap == holdgap_rise - lead,
            $sformatf("%s: first missing beat %0d clocks ahead of the fade flag", pass,
                      holdgap_rise - holdgap_gap));
    check(holdgap_step_valid == (lead == 0),
          $sformatf("%s: the step that entered IDLE had %s beat", pass,
                    holdgap_step_valid ? "a" : "no"));

    // HOLDOVER at the first valid step that sees the flag, IDLE at the HOLD + 1-th step
    // in it and LEVEL at the next
    expected = $sformatf("HOLDOVER at +1, IDLE at +%0d, LEVEL at +%0d", HOLDGAP_HOLD + 2,
                         HOLDGAP_HOLD + 3);
    observed = "";
    for (int k = 0; k < holdgap_states.size() && k < 3; k++)
      observed = {observed, k > 0 ? ", " : "", $sformatf("%s at +%0d",
                  state_name(holdgap_states[k]), holdgap_cycles[k] - holdgap_rise)};
    check(observed == expected, $sformatf("%s: after the fade flag %s, expected %s", pass,
                                          observed, expected));
    $display("%s: after the fade flag at cycle %0d of the pass (%0d in all), %s", pass,
             rise_offset, holdgap_rise, observed);
    check(holdgap_limit_pulse === 1'b1 && holdgap_clear_pulse === 1'b1,
          $sformatf("%s: seq_hold_limit %b and seq_gate_clear %b with the entry to IDLE", pass,
                    holdgap_limit_pulse, holdgap_clear_pulse));
    check(holdgap_fade_after === 1'b0 && holdgap_settled_after === 1'b0 &&
          holdgap_locked_after === 1'b0 && holdgap_gate_after === 1'b0,
          $sformatf("%s: fade %b, settled %b, locked %b and gate %b with the entry to LEVEL",
                    pass, holdgap_fade_after, holdgap_settled_after, holdgap_locked_after,
                    holdgap_gate_after));

    // With beats in LEVEL the lock averages start again from 0, and the flag may rise
    // after a single block, so T_LOCKED is looked at only without beats.
    read_status(status);
    check(status_state(status) == int'(LFE_ST_LEVEL) &&
          !(status[LFE_STATUS_T_LOCKED] && lead > 0) && !status[LFE_STATUS_GATE_OPEN] && !status[LFE_STATUS_LEVEL_SETTLED] &&
          !status[LFE_STATUS_FADE] && !status[LFE_STATUS_STALE] && status[LFE_STATUS_RUNNING],
          $sformatf("%s: STATUS 0x%08h after the restart", pass, status));
    expect_interrupts(32'h1 << LFE_INT_FADE_START | 32'h1 << LFE_INT_HOLD_LIMIT |
                      32'(lead > 0) << LFE_INT_MISSING, EVENTS, pass);
    check(irq === 1'b1, $sformatf("%s: irq low with every event enabled", pass));
    expect_counter(LFE_REG_CNT_FADE, 1, $sformatf("%s: CNT_FADE", pass));

    // without beats LEVEL holds and so does the code
    if (lead > 0) begin
      tick(200);
      expect_state(LFE_ST_LEVEL, $sformatf("%s: 200 clocks after the restart", pass));
      check(holdgap_states.size() == 3,
            $sformatf("%s: %0d state changes after the fade flag, expected 3", pass,
                      holdgap_states.size()));
      read(LFE_REG_CNT_MISSING, value);
      check(value == apb.done_cycle - 2 - holdgap_gap,
            $sformatf("%s: CNT_MISSING %0d, expected %0d", pass, value,
                      apb.done_cycle - 2 - holdgap_gap));
    end
    check(holdgap_code_moves == 0,
          $sformatf("%s: phase_code left %0d in %0d clocks of IDLE and LEVEL", pass,
                    holdgap_code, holdgap_code_moves));
    check(scoreboard.beats[0] == 0 && scoreboard.beats[1] == 0,
          $sformatf("%s: %0d X and %0d Y beats valid without T_TRACK", pass,
                    scoreboard.beats[0], scoreboard.beats[1]));
    check(stale_cycles == 0, $sformatf("%s: seq_stale set in %0d cycles", pass, stale_cycles));

    holdgap_watch = 1'b0;
    count_stale = 1'b0;
    stream = null;
    source.running = 1'b0;
  endtask

  task automatic test_holdgap();
    longint rise_offset;

    if (!esn0_given) esn0_db = 20.0;
    watchdog = 100000;
    holdgap_pass(0, rise_offset);
    for (int lead = 2; lead <= 4; lead++) holdgap_pass(lead, rise_offset);
    figures = $sformatf("fade flag at cycle %0d of each pass, IDLE at the %0dth step in HOLDOVER and LEVEL held without beats, with the stream stopping 2, 3 and 4 clocks ahead of the flag",
                        rise_offset, HOLDGAP_HOLD + 1);
  endtask
