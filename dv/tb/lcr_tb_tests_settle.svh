// Tests of the AGC settled flag across commits, included in the module body

  localparam bit [31:0] LOOP_SETTLE_HELD = 32'hFFFF_3062;
  localparam bit [31:0] LOOP_SETTLE_SHORT = 32'h0010_3062;
  localparam int SETTLE_LAST = 10;
  localparam int SETTLE_COMMITS = 200;

  // AGC_LOOP with the reset gains and the given TOL and SETTLE_N
  function automatic bit [31:0] agc_loop_value(int tol, int settle_n);
    return {16'(settle_n), 8'(tol), 8'h62};
  endfunction

  // Reads STATUS back to back from the drive point offset cycles after the commit edge e.
  // An access takes two cycles, so offsets 0 and 1 together see every cycle from e + 1 to
  // e + SETTLE_LAST. Entry k is STATUS in the cycle after edge e + k.
  task automatic settle_reads(input longint e, input int offset, ref bit [31:0] seen[int]);
    bit [31:0] status;
    tick(offset);
    while (cycle < e + SETTLE_LAST) begin
      read(R_STATUS, status);
      seen[int'(apb.done_cycle - 1 - e)] = status;
    end
  endtask

  task automatic settle_commit(input bit [31:0] loop, input int offset, ref bit [31:0] seen[int]);
    longint e;
    write(R_AGC_LOOP, loop);
    command(F_CMD_COMMIT);
    e = apb.done_cycle;
    settle_reads(e, offset, seen);
  endtask

  // Block B of a commit completing at edge e is formed at e + 1, so its AGC step is at
  // e + 4 and the step at e + 3 still belongs to block B - 1 and the old SETTLE_N. The
  // sequencer takes the settled register at its next step, e + 5.
  task automatic settle_judge(input string name, input bit rise, ref bit [31:0] seen[int],
                              output int flag_edge, output int state_edge);
    int settled, state, old_settled, old_state;
    flag_edge = -1;
    state_edge = -1;
    old_settled = rise ? 0 : 1;
    old_state = rise ? ST_AGC : ST_FLL;
    for (int k = 1; k <= SETTLE_LAST; k++) begin
      if (!seen.exists(k)) begin
        check(0, $sformatf("%s: STATUS not read in the cycle after e+%0d", name, k));
        continue;
      end
      settled = field_get(seen[k], F_STATUS_AGC_SETTLED);
      state = field_get(seen[k], F_STATUS_STATE);
      if (flag_edge < 0 && settled != old_settled) flag_edge = k;
      if (state_edge < 0 && state != old_state) state_edge = k;
      check(settled == (rise ? k >= 4 : k < 4),
            $sformatf("%s: STATUS.AGC_SETTLED %0d after edge e+%0d, the flag changes at e+4",
                      name, settled, k));
      if (rise)
        check(state == (k >= 5 ? ST_FLL : ST_AGC),
              $sformatf("%s: state %s after edge e+%0d, AGC is left at e+5", name,
                        state_name(state), k));
      else
        check(state == ST_FLL, $sformatf("%s: state %s after edge e+%0d, FLL is kept", name,
                                         state_name(state), k));
    end
  endtask

  // Flag changes and AGC exits during the random commits
  bit settle_watch;
  int settle_changes;
  int settle_exits;
  int settle_at_block_b;
  longint settle_commit_edge = -1;

  logic settle_last_flag;
  int settle_last_state;

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (settle_watch) begin
      if (dut.agc_settled !== settle_last_flag) begin
        settle_changes++;
        if (cycle == settle_commit_edge + 4) settle_at_block_b++;
      end
      if (settle_last_state == ST_AGC && int'(dut.pll_state) == ST_FLL) settle_exits++;
    end
    settle_last_flag = dut.agc_settled;
    settle_last_state = int'(dut.pll_state);
  end

  task automatic test_settle();
    bit [31:0] status;
    bit [31:0] rise_seen[int];
    bit [31:0] fall_seen[int];
    int rise_flag, rise_state, fall_flag, fall_state;
    int tol_span, commits;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 10.0;
    watchdog = 60000;

    // A noise-free stream holds the AGC error within TOL, so the settled count grows by
    // one every block once the gain has converged.
    power_on_reset();
    open_stream(df_mhz, esn0_db, 0);

    for (int offset = 0; offset < 2; offset++) begin
      write(R_CTRL, 0);
      write(R_AGC_LOOP, LOOP_SETTLE_HELD);
      commit();
      enable_block();
      wait_state(ST_AGC, 100, "ENABLE");
      tick(200);
      read(R_STATUS, status);
      check(field_get(status, F_STATUS_STATE) == ST_AGC
            && field_get(status, F_STATUS_AGC_SETTLED) == 0,
            $sformatf("STATUS 0x%08h after 200 blocks with SETTLE_N 65535", status));

      // rise in AGC, SETTLE_N 65535 to 16
      settle_commit(LOOP_SETTLE_SHORT, offset, rise_seen);

      // fall in FLL, SETTLE_N 16 to 65535
      read(R_STATUS, status);
      check(field_get(status, F_STATUS_STATE) == ST_FLL
            && field_get(status, F_STATUS_AGC_SETTLED) == 1,
            $sformatf("STATUS 0x%08h before the SETTLE_N 65535 commit", status));
      settle_commit(LOOP_SETTLE_HELD, offset, fall_seen);
    end
    settle_judge("SETTLE_N 65535 to 16 in AGC", 1'b1, rise_seen, rise_flag, rise_state);
    settle_judge("SETTLE_N 16 to 65535 in FLL", 1'b0, fall_seen, fall_flag, fall_state);

    // Random TOL and SETTLE_N on a noisy stream, judged by the model compare. TOL goes up
    // to four times the spread of the AGC error, so the count clears often at a small TOL
    // and seldom at a large one, and every third commit follows a restart through IDLE so
    // that many land in AGC.
    tol_span = int'(28.0 * $sqrt(32.0 / LANES));
    stream = lcr_tb_stream_new(LANES, esn0_db, df_mhz * 1.0e6, seed, 1);
    if (stream == null) $fatal(1, "channel model cannot be built");
    settle_watch = 1'b1;
    for (int n = 0; n < SETTLE_COMMITS; n++) begin
      if (n % 3 == 0) begin
        write(R_CTRL, 0);
        write(R_CTRL, mask(F_CTRL_ENABLE));
      end
      tick($urandom_range(0, 20));
      write(R_AGC_LOOP, agc_loop_value($urandom_range(0, tol_span), $urandom_range(1, 32)));
      command(F_CMD_COMMIT);
      settle_commit_edge = apb.done_cycle;
      commits++;
    end
    tick(200);
    settle_watch = 1'b0;
    check(settle_changes >= SETTLE_COMMITS / 2 && settle_at_block_b >= SETTLE_COMMITS / 20
          && settle_exits >= SETTLE_COMMITS / 12,
          $sformatf("random commits moved the flag %0d times (%0d at block B) and left AGC %0d times",
                    settle_changes, settle_at_block_b, settle_exits));

    figures = $sformatf(
        "STATUS read after every edge e+1..e+%0d: flag rose at e+%0d and AGC was left at e+%0d, flag fell at e+%0d in FLL; %0d random commits of TOL (0..%0d) and SETTLE_N (1..32), %0d flag changes (%0d at block B's step), %0d AGC exits",
        SETTLE_LAST, rise_flag, rise_state, fall_flag, commits, tol_span, settle_changes,
        settle_at_block_b, settle_exits);
  endtask
