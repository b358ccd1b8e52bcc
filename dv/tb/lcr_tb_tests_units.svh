// Tests of acquisition, Doppler segments, fades and holdover, included in the module body

  localparam bit [31:0] CLAMP_RESET = 32'h2155_5555;
  localparam longint FAR_BLOCK = 64'h0000_7FFF_0000_0000;

  // Block index of the beat on s_axis in the current cycle, read at a drive point
  function automatic longint block_now();
    return longint'(dut.ing_blkcnt);
  endfunction

  function automatic longint cycle_of_block(longint n);
    return cycle + n - block_now();
  endfunction

  // Channel symbol of the first lane of block n, once the stream has started
  longint stream_block0;

  function automatic longint symbol_of_block(longint n);
    return LANES * (n - stream_block0);
  endfunction

  // The previous cycle's beat is read because the source writes the current one at the
  // drive point too.
  task automatic locate_stream();
    int seq;
    tick(2);
    seq = seq_ring[(cycle-1)%8];
    if (seq < 0) begin
      check(0, "stream not running after it was opened");
      finish_test();
    end
    stream_block0 = block_now() - 1 - seq;
  endtask

  // Runs that must repeat a previous one stop the source first, so that the new stream
  // starts on the same block as it did from time 0. Nothing is clocked before the first
  // reset, where the DUT outputs are still unknown.
  task automatic stop_stream();
    if (!source.running) return;
    source.running = 1'b0;
    tick(2);
  endtask

  // decoded bit errors over the next beats, counted afresh
  task automatic count_window(input longint beats);
    scoreboard.bits_checked = 0;
    scoreboard.bit_errors = 0;
    count_bit_errors(1'b1);
    tick(beats + 16);
    count_bit_errors(1'b0);
  endtask

  task automatic wait_settled(input int limit);
    int waited = 0;
    while (dut.agc_settled !== 1'b1) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("AGC not settled within %0d cycles", limit));
        finish_test();
      end
    end
  endtask

  // Limits are in clocks. Acquisition takes a number of symbols, so a wait for lock
  // after an FLL entry scales with 32 / LANES.
  task automatic wait_in_lock(input longint limit, input string why);
    longint waited = 0;
    while (!(dut.dec_locked === 1'b1 && (int'(dut.pll_state) == ST_PLL_ACQ
             || int'(dut.pll_state) == ST_TRACK))) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: no lock within %0d cycles (state %s)", why, limit,
                           state_name(int'(dut.pll_state))));
        finish_test();
      end
    end
  endtask

  // APB access completing at the given edge, which holds while no commit is in flight
  task automatic access_at(input longint due, input bit write_access, input reg_e id,
                           input bit [31:0] data, output bit error);
    bit [31:0] unused;
    if (due - 2 < cycle) begin
      check(0, $sformatf("access to %s due at edge %0d, too late at cycle %0d", id.name(), due,
                         cycle));
      error = 1'b1;
      return;
    end
    tick(due - 2 - cycle);
    apb.access(write_access, addr(id), data, 4'hf, unused);
    error = apb.error;
    check(apb.done_cycle == due, $sformatf("access to %s completed at edge %0d, wanted %0d",
                                            id.name(), apb.done_cycle, due));
  endtask

  // Doppler queue reference

  typedef struct {
    longint start;
    bit [31:0] freq;
    bit [31:0] rate;
  } segment_t;

  typedef struct {
    longint due;
    bit flush;
    bit push;
    segment_t segment;
  } dq_request_t;

  segment_t dq_queue[$];
  dq_request_t dq_requests[$];
  bit [51:0] eph_acc;
  bit [51:0] eph_rate;
  longint eph_block;
  bit dq_monitor;
  bit dq_live;
  int dq_mismatches;
  longint dq_applied_blocks[$];
  longint dq_late_blocks[$];

  // The unit steps at edge 2 of every slot with the block index of the slot at edge 1,
  // and a push or flush written at edge e acts at edge e + 1 on the queue left by the step.
  always @(posedge clk) begin
    bit applied, late;
    longint n;
    #(SAMPLE_DELAY);
    if (in_reset) begin
      dq_queue.delete();
      dq_requests.delete();
      eph_acc = '0;
      eph_rate = '0;
      dq_live = 1'b0;
    end else if (!dq_live) begin
      dq_live = 1'b1;
    end else begin
      n = longint'(dut.ing_blkcnt) - 2;
      eph_block = n;
      applied = 1'b0;
      late = 1'b0;
      if (dq_queue.size() > 0 && dq_queue[0].start <= n) begin
        applied = 1'b1;
        late = dq_queue[0].start < n;
        eph_acc = {dq_queue[0].freq, 20'h0};
        eph_rate = 52'($signed(dq_queue[0].rate));
        dq_queue.pop_front();
        dq_applied_blocks.push_back(n);
        if (late) dq_late_blocks.push_back(n);
      end else begin
        eph_acc += eph_rate;
      end
      while (dq_requests.size() > 0 && dq_requests[0].due <= cycle) begin
        if (dq_requests[0].due == cycle) begin
          if (dq_requests[0].flush) dq_queue.delete();
          if (dq_requests[0].push) dq_queue.push_back(dq_requests[0].segment);
        end
        void'(dq_requests.pop_front());
      end
      if (dq_monitor && (dut.dop_f_eph !== eph_acc[51:20] || dut.dop_applied !== applied
          || dut.dop_late !== late || int'(dut.dop_count) != dq_queue.size())) begin
        dq_mismatches++;
        if (dq_mismatches <= 10)
          check(0, $sformatf(
              "block %0d: f_eph 0x%08h applied %b late %b count %0d, expected 0x%08h %b %b %0d",
              n, dut.dop_f_eph, dut.dop_applied, dut.dop_late, dut.dop_count, eph_acc[51:20],
              applied, late, dq_queue.size()));
      end
    end
  end

  // f_eph that the reference gives block n, with no segment applied in between
  function automatic bit [31:0] eph_at(longint n);
    bit [51:0] acc = eph_acc + eph_rate * 52'(n - eph_block);
    return acc[51:20];
  endfunction

  task automatic dq_stage(input segment_t segment);
    write(R_DQ_START_LO, segment.start[31:0]);
    write(R_DQ_START_HI, 32'(segment.start[47:32]));
    write(R_DQ_FREQ, segment.freq);
    write(R_DQ_RATE, segment.rate);
  endtask

  // CMD write with DQ bits, refused exactly when the reference queue is full
  task automatic dq_command(input bit [31:0] bits, input segment_t segment, input longint due = -1);
    bit error;
    bit [31:0] unused;
    bit push = (bits & mask(F_CMD_DQ_PUSH)) != 0;
    bit flush = (bits & mask(F_CMD_DQ_FLUSH)) != 0;
    int queued;
    if (due >= 0) begin
      tick(due - 2 - cycle);
    end
    queued = dq_queue.size();
    foreach (dq_requests[k]) begin
      if (dq_requests[k].flush) queued = 0;
      if (dq_requests[k].push) queued++;
    end
    apb.access(1'b1, addr(R_CMD), bits, 4'hf, unused);
    error = apb.error;
    check(error == (push && !flush && queued >= 8),
          $sformatf("CMD 0x%02h with %0d segments queued: pslverr %b", bits, queued, error));
    if (due >= 0)
      check(apb.done_cycle == due, $sformatf("CMD completed at edge %0d, wanted %0d",
                                              apb.done_cycle, due));
    if (!error && (push || flush))
      dq_requests.push_back('{due: apb.done_cycle + 1, flush: flush, push: push,
                              segment: segment});
  endtask

  task automatic dq_push(input segment_t segment);
    dq_stage(segment);
    dq_command(mask(F_CMD_DQ_PUSH), segment);
  endtask

  // Hand-off and clamp monitors

  bit fade_trace[longint];

  bit [31:0] freq_clamp = CLAMP_RESET;
  longint handoffs_checked;
  int clamp_crossings;
  longint clamp_max_excess;
  bit clamp_pinned_exact = 1'b1;

  // signed f_fll + nu[47:16]
  function automatic longint loop_sum();
    return longint'($signed(dut.fll_f_fll)) + (longint'($signed(dut.pll_nu)) >>> 16);
  endfunction

  // A hand-off step changes f_fll + nu[47:16] by exactly the step it carries, unless the
  // clamp cuts it, and clears f_fll.
  bit handoff_seen;
  longint handoff_sum;
  longint handoff_step;

  always @(posedge clk) begin
    longint sum, limit;
    #(SAMPLE_DELAY);
    if (in_reset) begin
      handoff_seen = 1'b0;
    end else begin
      sum = loop_sum();
      limit = longint'(freq_clamp);
      if (handoff_seen) begin
        handoffs_checked++;
        check(dut.fll_f_fll == 0, "f_fll not cleared by the hand-off");
        if (magnitude(real'(handoff_sum + handoff_step)) <= real'(limit))
          check(sum - handoff_sum == handoff_step,
                $sformatf("hand-off moved f_fll + nu by %0d, step %0d", sum - handoff_sum,
                          handoff_step));
        else
          check(magnitude(real'(sum)) <= real'(limit),
                $sformatf("hand-off left f_fll + nu at %0d, clamp %0d", sum, limit));
      end
      handoff_seen = dut.pll_handoff_ack === 1'b1;
      if (handoff_seen) begin
        check(dut.fll_handoff_req === 1'b1 && int'(dut.pll_state) == ST_FLL,
              $sformatf("hand-off acknowledged with request %b in state %s",
                        dut.fll_handoff_req, state_name(int'(dut.pll_state))));
        handoff_sum = sum;
        handoff_step = longint'($signed(dut.fll_handoff_step));
      end
    end
  end

  // f_fll + nu[47:16] stays within the clamp, or beyond it by the one integrator step that
  // crossed it, and the next integrator step puts nu exactly on the limit.
  longint clamp_previous;
  bit [47:0] nu_previous;
  bit [31:0] fll_previous;
  bit clamp_live;

  always @(posedge clk) begin
    longint sum, limit, excess, target;
    #(SAMPLE_DELAY);
    if (in_reset) begin
      clamp_live = 1'b0;
    end else begin
      sum = loop_sum();
      limit = longint'(freq_clamp);
      excess = (sum < 0 ? -sum : sum) - limit;
      if (clamp_live) begin
        if (excess > 0) begin
          if ((clamp_previous < 0 ? -clamp_previous : clamp_previous) > limit)
            check(dut.pll_nu == nu_previous && dut.fll_f_fll == fll_previous,
                  $sformatf("f_fll + nu %0d beyond the clamp %0d for a second step", sum, limit));
          else clamp_crossings++;
          if (excess > clamp_max_excess) clamp_max_excess = excess;
        end
        if ((clamp_previous < 0 ? -clamp_previous : clamp_previous) > limit
            && dut.pll_nu != nu_previous && dut.fll_f_fll == fll_previous) begin
          target = (clamp_previous > 0 ? limit : -limit) - longint'($signed(fll_previous));
          if (dut.pll_nu != 48'(target <<< 16)) begin
            clamp_pinned_exact = 1'b0;
            check(0, $sformatf("integrator step beyond the clamp gave nu 0x%012h, expected 0x%012h",
                               dut.pll_nu, 48'(target <<< 16)));
          end
        end
        if (dut.fll_update === 1'b1 && int'(dut.pll_state) == ST_FLL)
          check(excess <= 0, $sformatf("FLL update left f_fll + nu at %0d, clamp %0d", sum, limit));
      end
      clamp_previous = sum;
      nu_previous = dut.pll_nu;
      fll_previous = dut.fll_f_fll;
      clamp_live = 1'b1;
    end
  end

  // Acquisition with the FLL, Target 2

  task automatic test_acquire();
    longint limit, settle_cycle, handoff_cycle, lock_cycle, bound;
    real f_error;
    bit [31:0] status;
    string result;

    if (!df_given) df_mhz = 300.0;
    if (!esn0_given) esn0_db = 10.0;
    limit = (longint'(1) << 18) / LANES;
    watchdog = 60000 + limit;
    handoff_cycle = -1;
    lock_cycle = -1;

    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_settled(20000);
    settle_cycle = cycle;

    while (cycle - settle_cycle <= limit) begin
      if (handoff_cycle < 0 && dut.pll_handoff_ack === 1'b1) handoff_cycle = cycle;
      if (dut.dec_locked === 1'b1 && (int'(dut.pll_state) == ST_PLL_ACQ
          || int'(dut.pll_state) == ST_TRACK)) begin
        lock_cycle = cycle;
        break;
      end
      tick();
    end

    if (lock_cycle < 0) begin
      result = $sformatf("ACQUIRE seed %0d offset %.2f MHz lock none within %0d symbols, hand-off %0d symbols",
                         seed, df_mhz, limit * LANES,
                         handoff_cycle < 0 ? -1 : (handoff_cycle - settle_cycle) * LANES);
      $display("%s", result);
      check(0, "no lock within 2^18 symbols of AGC settling");
      figures = result;
      return;
    end

    read(R_STATUS, status);
    check(field_get(status, F_STATUS_LOCKED) == 1, "STATUS.LOCKED clear after lock");
    check(handoff_cycle >= 0, "lock without an FLL hand-off");

    // decoded bits after lock, against the sent bits
    count_window(2048);
    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("%0d bit errors in %0d bits after lock, bound %0d", scoreboard.bit_errors,
                    scoreboard.bits_checked, bound));
    f_error = nco_freq_hz() - df_mhz * 1.0e6;
    check(magnitude(f_error) < 1.0e6, $sformatf("NCO %.0f Hz from the offset after lock", f_error));

    result = $sformatf("ACQUIRE seed %0d offset %.2f MHz lock %0d symbols after settling, hand-off %0d symbols",
                       seed, df_mhz, (lock_cycle - settle_cycle) * LANES,
                       (handoff_cycle - settle_cycle) * LANES);
    $display("%s", result);
    figures = $sformatf("%s (limit %0d), %0d bit errors in %0d bits after lock (bound %0d), NCO %.0f Hz from the offset",
                        result.substr(8, result.len() - 1), limit * LANES, scoreboard.bit_errors,
                        scoreboard.bits_checked, bound, f_error);
  endtask

  // Doppler segments

  // One bring-up for both passes, so the APB traffic and the stream are the same up to the
  // gear shift and only the segment starts differ.
  task automatic doppler_bring_up(input segment_t first, input segment_t second);
    stop_stream();
    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    locate_stream();
    enable_block();
    dq_monitor = 1'b1;
    dq_push(first);
    dq_push(second);
  endtask

  task automatic test_doppler();
    real ramp_hz_s;
    bit [31:0] rate, value, status;
    bit [51:0] climb;
    longint gear_block, gear_block_again, apex, applied_at, late_start, head_start, commit_block,
        e, run_end;
    bit [31:0] loss0, pos0, neg0, loss1, pos1, neg1;
    segment_t first, second, late_segment, head, filler, commit_segment, none;
    real variance, mean, max_abs;
    longint count;
    int slips, soft_before, soft_after;
    bit found;

    if (!df_given) df_mhz = 2.0 * RATE_SCALE;
    if (!esn0_given) esn0_db = 10.0;
    ramp_hz_s = 5.0e10 * RATE_SCALE * RATE_SCALE;
    rate = rate_code(ramp_hz_s);
    watchdog = 200000;

    // pass 1 finds the gear-shift block with both segments out of reach
    doppler_bring_up('{start: FAR_BLOCK, freq: 0, rate: rate},
                     '{start: FAR_BLOCK + 1, freq: 0, rate: -rate});
    wait_state(ST_TRACK, 40000, "gear shift, first pass");
    gear_block = block_now() - 8;

    // pass 2 starts the ramp in that block and turns it at the apex
    apex = gear_block + 8000;
    climb = 52'($signed(rate)) * 52'(apex - gear_block);
    first = '{start: gear_block, freq: 0, rate: rate};
    second = '{start: apex, freq: climb[51:20], rate: -rate};
    doppler_bring_up(first, second);
    void'(lcr_tb_stream_add_rate(stream, symbol_of_block(gear_block), ramp_hz_s));
    void'(lcr_tb_stream_add_rate(stream, symbol_of_block(apex), -ramp_hz_s));
    wait_state(ST_TRACK, 40000, "gear shift, second pass");
    gear_block_again = block_now() - 8;
    check(gear_block_again == gear_block,
          $sformatf("gear shift in block %0d, first pass %0d", gear_block_again, gear_block));
    applied_at = dq_applied_blocks.size() > 0 ? dq_applied_blocks[0] : -1;
    check(applied_at == gear_block,
          $sformatf("first segment applied in block %0d, gear shift in %0d", applied_at, gear_block));

    // V profile through the apex, with lock and phase followed
    read(R_CNT_LOCK_LOSS, loss0);
    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);
    phase_monitor = 1'b1;
    tick(64);
    lcr_tb_stream_clear_stats(stream);
    phase_offset_max = 0.0;
    run_end = cycle_of_block(apex + 4000);
    tick(run_end - cycle);
    phase_monitor = 1'b0;
    lcr_tb_stream_stats(stream, variance, mean, max_abs, count, slips);
    read(R_CNT_LOCK_LOSS, loss1);
    read(R_CNT_SLIP_POS, pos1);
    read(R_CNT_SLIP_NEG, neg1);
    check(dq_applied_blocks.size() == 2 && dq_applied_blocks[1] == apex,
          "second segment not applied at the apex");
    check(loss1 == loss0 && dut.dec_locked === 1'b1 && int'(dut.pll_state) == ST_TRACK,
          $sformatf("lock lost across the V profile (%0d losses)", loss1 - loss0));
    check(slips == 0 && pos1 == pos0 && neg1 == neg0,
          $sformatf("slips across the V profile: %0d seen, %0d and %0d counted", slips,
                    pos1 - pos0, neg1 - neg0));

    // late segment, continuing the ramp from where the reference stands
    write(R_INT_STATUS, '1);
    // four staging writes of two cycles each, then the push is applied two edges after it
    late_start = block_now() - 100;
    late_segment = '{start: late_start, freq: eph_at(block_now() + 10), rate: -rate};
    dq_stage(late_segment);
    dq_command(mask(F_CMD_DQ_PUSH), late_segment);
    tick(8);
    read(R_CNT_LATE, value);
    check(value == 1, $sformatf("CNT_LATE %0d after one late segment", value));
    check(dq_late_blocks.size() == 1, $sformatf("%0d late applications seen by the reference",
                                                dq_late_blocks.size()));
    read(R_INT_STATUS, value);
    check((value & mask(F_INT_DQ_EVENT)) != 0, "INT_STATUS.DQ_EVENT clear after a late segment");
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_DQ_EMPTY) == 1, "STATUS.DQ_EMPTY clear after the late segment");

    // eight segments fill the queue, a ninth is refused along with the rest of its write
    write(R_INT_STATUS, '1);
    head_start = block_now() + 700;
    head = '{start: head_start, freq: eph_at(head_start), rate: -rate};
    dq_push(head);
    for (int k = 1; k < 8; k++) begin
      filler = '{start: FAR_BLOCK + k, freq: 32'h0, rate: 32'h0};
      dq_push(filler);
    end
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_DQ_FULL) == 1 && field_get(status, F_STATUS_DQ_COUNT) == 8
          && field_get(status, F_STATUS_DQ_EMPTY) == 0,
          $sformatf("STATUS 0x%08h with eight segments queued", status));
    filler = '{start: FAR_BLOCK + 9, freq: 32'h0, rate: 32'h0};
    dq_stage(filler);
    dq_command(mask(F_CMD_DQ_PUSH) | mask(F_CMD_REACQUIRE), filler);
    e = apb.done_cycle;
    tick(12);
    found = 1'b0;
    for (longint c = e; c <= e + 10; c++)
      if (state_trace.exists(c) && state_trace[c] != ST_TRACK) found = 1'b1;
    check(!found, "the refused CMD write still sent the loop back to acquisition");
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_DQ_ERROR) == 1 && field_get(status, F_STATUS_DQ_COUNT) == 8,
          $sformatf("STATUS 0x%08h after a refused push", status));
    read(R_INT_STATUS, value);
    check((value & mask(F_INT_DQ_EVENT)) != 0, "INT_STATUS.DQ_EVENT clear after a refused push");
    command(F_CMD_ERR_CLEAR);
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_DQ_ERROR) == 0, "STATUS.DQ_ERROR set after ERR_CLEAR");

    // FLUSH on the edge that applies the head: the head is applied, the rest goes
    e = cycle_of_block(head_start) + 1;
    dq_command(mask(F_CMD_DQ_FLUSH), none, e);
    tick(6);
    check(dq_applied_blocks.size() > 0 && dq_applied_blocks[$] == head_start,
          "head not applied in the block of the flush");
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_DQ_EMPTY) == 1 && field_get(status, F_STATUS_DQ_COUNT) == 0,
          $sformatf("STATUS 0x%08h after a flush with the head applied", status));

    // COMMIT whose block B is a segment start
    commit_block = block_now() + 400;
    commit_segment = '{start: commit_block, freq: eph_at(commit_block), rate: -rate};
    dq_push(commit_segment);
    write(R_DECIDE_CFG, field_put(lcr_tb_reg_reset(int'(R_DECIDE_CFG)), F_DECIDE_SOFT_SCALE, 32));
    e = cycle_of_block(commit_block);
    tick(e - 2 - cycle);
    command(F_CMD_COMMIT);
    check(apb.done_cycle == e, "COMMIT not written on the edge of the segment start");
    tick(40);
    check(dq_applied_blocks[$] == commit_block, "segment not applied in block B of the commit");
    e = cycle_of_block(commit_block);
    if (scoreboard.soft_sum.exists(e - 1) && scoreboard.soft_sum.exists(e)) begin
      soft_before = scoreboard.soft_sum[e-1];
      soft_after = scoreboard.soft_sum[e];
      check(soft_before > 120 * LANES / 32 && soft_after < 80 * LANES / 32,
            $sformatf("soft value sums %0d before and %0d from block B", soft_before, soft_after));
    end else check(0, "blocks B-1 and B not seen at the output");

    tick(200);
    check(dq_mismatches == 0, $sformatf("%0d cycles with f_eph or queue off the reference",
                                        dq_mismatches));
    figures = $sformatf(
        "gear shift and segment start in block %0d, V profile at %.0e Hz/s turning at block %0d with lock held and %0d slips (phase error up to %.4f cycles), late segment counted, refused push with PSLVERR and no reacquire, flush on the head's edge, commit and segment in block %0d (soft sums %0d then %0d), f_eph equal to the reference in every cycle",
        gear_block, ramp_hz_s, apex, slips, phase_offset_max, commit_block, soft_before, soft_after);
  endtask

  // FLL hand-off against fades, gaps, REACQUIRE and ENABLE

  localparam int HO_FADE = 1;
  localparam int HO_GAP = 2;
  localparam int HO_REACQUIRE = 4;
  localparam int HO_DISABLE = 8;

  typedef struct {
    longint request_block;
    longint fade_block;
    bit ack;
    int state_next;
    int state_after;
    bit restart_next;
    longint sum_before;
    longint sum_next;
    bit [31:0] fll_before;
    bit [31:0] fll_next;
    bit [31:0] fll_after;
    bit [47:0] nu_next;
    bit request_next;
    bit request_seen;
    bit returned;
    bit restarted_in_hold;
    bit handed_off_on_return;
  } handoff_result_t;

  // One bring-up to the first hand-off request, with the given events aimed at the step
  // that would take it. request_block < 0 asks for a reference pass that finds it.
  task automatic handoff_pass(input int events, input longint request_block,
                              input longint fade_start, input real fade_depth,
                              output handoff_result_t result);
    longint request_cycle, limit, model_request;
    bit error;

    result = '{default: 0};
    result.fade_block = -1;
    stop_stream();
    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    locate_stream();
    if (events & HO_FADE)
      void'(lcr_tb_stream_add_fade(stream, symbol_of_block(fade_start), fade_depth, 32,
                                   300 * LANES, 32));
    enable_block();

    // reference pass: the request edge as the model has it, or as the DUT has it with +NOMODEL
    if (request_block < 0) begin
      limit = cycle + 20000;
      while (cycle < limit) begin
        tick();
        model_request = compare.model_unit("fll_handoff_req");
        if (model_request == 1) begin
          request_cycle = cycle - 1;
          break;
        end
        if (model_request < 0 && dut.fll_handoff_req === 1'b1) begin
          request_cycle = cycle;
          break;
        end
      end
      if (cycle >= limit) begin
        check(0, "no hand-off request within 20000 cycles");
        finish_test();
      end
      result.request_block = block_now() - (cycle - request_cycle);
      return;
    end

    request_cycle = cycle_of_block(request_block);
    result.request_block = request_block;
    if (events & HO_GAP) begin
      tick(request_cycle - 9 - cycle);
      source.skip = 1;
    end
    if (events & HO_REACQUIRE) access_at(request_cycle, 1'b1, R_CMD, mask(F_CMD_REACQUIRE), error);
    if (events & HO_DISABLE) access_at(request_cycle, 1'b1, R_CTRL, 32'h0, error);
    tick(request_cycle - cycle);

    // cycle X: the request is up and the step at the next edge decides
    result.request_seen = dut.fll_handoff_req === 1'b1 && int'(dut.pll_state) == ST_FLL;
    result.ack = dut.pll_handoff_ack === 1'b1;
    result.sum_before = loop_sum();
    result.fll_before = dut.fll_f_fll;
    tick();
    result.state_next = int'(dut.pll_state);
    result.restart_next = dut.pll_fll_restart === 1'b1;
    result.sum_next = loop_sum();
    result.fll_next = dut.fll_f_fll;
    result.nu_next = dut.pll_nu;
    result.request_next = dut.fll_handoff_req === 1'b1;
    tick();
    result.state_after = int'(dut.pll_state);
    result.fll_after = dut.fll_f_fll;

    // fade detector timing, from the rise of the flag
    for (longint c = request_cycle - 40; c <= request_cycle + 2; c++)
      if (fade_trace.exists(c) && fade_trace[c] && result.fade_block < 0)
        result.fade_block = c - request_cycle + request_block;

    // with a fade alone the loop returns to FLL and takes the request at the next step
    if (events == HO_FADE && result.state_next == ST_HOLDOVER) begin
      limit = cycle + 2000;
      while (cycle < limit && int'(dut.pll_state) == ST_HOLDOVER) begin
        if (dut.pll_fll_restart === 1'b1) result.restarted_in_hold = 1'b1;
        tick();
      end
      result.returned = int'(dut.pll_state) == ST_FLL;
      if (result.returned) begin
        result.handed_off_on_return = dut.pll_handoff_ack === 1'b1;
        if (dut.pll_fll_restart === 1'b1) result.restarted_in_hold = 1'b1;
        tick();
        result.handed_off_on_return &= int'(dut.pll_state) == ST_PLL_ACQ;
      end
    end
  endtask



  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    fade_trace[cycle] = dut.agc_fade === 1'b1;
    if (fade_trace.size() > 256) begin
      longint oldest;
      void'(fade_trace.first(oldest));
      fade_trace.delete(oldest);
    end
  end

  // The fade flag rises a few blocks after the channel fade starts, in steps that depend on
  // the noise, so the start and the depth are moved until the flag rises exactly in cycle X.
  task automatic aim_fade(input int events, input longint request_block,
                          output handoff_result_t result);
    real depths[4] = '{30.0, 26.0, 34.0, 22.0};
    foreach (depths[d]) begin
      bit tried[longint];
      longint start = request_block - 8;
      while (!tried.exists(start) && start > request_block - 30 && start < request_block) begin
        tried[start] = 1'b1;
        handoff_pass(events, request_block, start, depths[d], result);
        if (result.fade_block == request_block) return;
        if (result.fade_block < 0) start -= 2;
        else start += request_block - result.fade_block;
      end
    end
    check(0, $sformatf("events 0x%0h: fade flag not placed on block %0d (last %0d)", events,
                       request_block, result.fade_block));
  endtask

  task automatic test_handoff();
    handoff_result_t reference, result;
    longint request_block;
    int cases;

    if (!df_given) df_mhz = 20.0;
    if (!esn0_given) esn0_db = 10.0;
    watchdog = 400000;

    // reference pass and a plain hand-off, whose step the hand-off monitor checks
    handoff_pass(0, -1, 0, 0.0, reference);
    request_block = reference.request_block;
    handoff_pass(0, request_block, 0, 0.0, result);
    check(result.request_seen && result.ack && result.state_next == ST_PLL_ACQ
          && result.fll_next == 0,
          $sformatf("plain hand-off at block %0d: request %b, ack %b, state %s, f_fll 0x%08h",
                    request_block, result.request_seen, result.ack, state_name(result.state_next),
                    result.fll_next));
    cases++;

    // ENABLE cleared: IDLE with nu cleared in the step, f_fll one edge later because lcr_fll
    // learns of it from the state
    handoff_pass(HO_DISABLE, request_block, 0, 0.0, result);
    check(result.request_seen && !result.ack && result.state_next == ST_IDLE
          && result.fll_after == 0 && result.nu_next == 0,
          $sformatf("ENABLE against the hand-off: ack %b, state %s, f_fll 0x%08h, nu 0x%012h",
                    result.ack, state_name(result.state_next), result.fll_after, result.nu_next));
    cases++;

    // REACQUIRE and a gap slot restart FLL and keep the frequency
    for (int k = 0; k < 2; k++) begin
      handoff_pass(k == 0 ? HO_REACQUIRE : HO_GAP, request_block, 0, 0.0, result);
      check(result.request_seen && !result.ack && result.state_next == ST_FLL && result.restart_next
            && result.sum_next == result.sum_before && result.fll_next == result.fll_before,
            $sformatf("%s against the hand-off: ack %b, state %s, restart %b, f_fll + nu %0d to %0d",
                      k == 0 ? "REACQUIRE" : "gap slot", result.ack, state_name(result.state_next),
                      result.restart_next, result.sum_before, result.sum_next));
      cases++;
    end

    // a fade wins over the hand-off, which is taken at the step after the return
    aim_fade(HO_FADE, request_block, result);
    check(result.request_seen && !result.ack && result.state_next == ST_HOLDOVER && result.request_next
          && result.sum_next == result.sum_before,
          $sformatf("fade against the hand-off: ack %b, state %s, request %b", result.ack,
                    state_name(result.state_next), result.request_next));
    check(result.returned && result.handed_off_on_return && !result.restarted_in_hold,
          $sformatf("after the fade: returned to FLL %b, hand-off at the next step %b, FLL restarted %b",
                    result.returned, result.handed_off_on_return, result.restarted_in_hold));
    cases++;

    // REACQUIRE over a fade: FLL restarted, then holdover at the next step
    aim_fade(HO_FADE | HO_REACQUIRE, request_block, result);
    check(result.request_seen && !result.ack && result.state_next == ST_FLL && result.restart_next
          && result.state_after == ST_HOLDOVER,
          $sformatf("REACQUIRE and fade against the hand-off: ack %b, states %s then %s",
                    result.ack, state_name(result.state_next), state_name(result.state_after)));
    cases++;

    // everything at once: ENABLE wins
    aim_fade(HO_FADE | HO_GAP | HO_DISABLE, request_block, result);
    check(result.request_seen && !result.ack && result.state_next == ST_IDLE,
          $sformatf("ENABLE, gap and fade against the hand-off: ack %b, state %s", result.ack,
                    state_name(result.state_next)));
    cases++;

    check(handoffs_checked >= 2, $sformatf("only %0d hand-offs checked", handoffs_checked));
    figures = $sformatf(
        "request at block %0d of each run, a plain hand-off and %0d collisions (ENABLE, REACQUIRE, gap, fade, REACQUIRE with fade, ENABLE with gap and fade), %0d hand-offs moved f by exactly their step; REACQUIRE and ENABLE cannot complete on one edge through one APB port, not run together",
        request_block, cases - 1, handoffs_checked);
  endtask

  // Frequency clamp

  task automatic test_clamp();
    bit [31:0] small_clamp, loop_cfg;
    longint run, bound, pinned_sum, locked_cycles;
    real df_fll, df_pll, f_error;
    int kp, ki, comp;

    df_fll = df_given ? df_mhz : 30.0 * RATE_SCALE;
    df_pll = -8.0 * RATE_SCALE;
    if (!esn0_given) esn0_db = 10.0;
    run = 8000;
    watchdog = 400000;

    // FLL against a 10 MHz clamp from +30 MHz
    small_clamp = freq_code(10.0e6 * RATE_SCALE);
    power_on_reset();
    program_agc();
    write(R_FREQ_CLAMP, small_clamp);
    commit();
    freq_clamp = small_clamp;
    open_stream(df_fll, esn0_db);
    enable_block();
    wait_state(ST_FLL, 20000, "AGC");
    for (longint k = 0; k < run; k++) begin
      tick();
      if (dut.dec_locked === 1'b1) locked_cycles++;
    end
    pinned_sum = loop_sum();
    check(pinned_sum == longint'(small_clamp),
          $sformatf("FLL left f_fll + nu at %0d, clamp %0d", pinned_sum, small_clamp));
    check(locked_cycles == 0, $sformatf("lock claimed for %0d cycles outside the clamp",
                                        locked_cycles));

    // PLL alone against a 3 MHz clamp from -8 MHz, then released
    small_clamp = freq_code(3.0e6 * RATE_SCALE);
    power_on_reset();
    program_agc();
    loop_cfg = mask(F_LOOP_FLL_DISABLE);
    write(R_LOOP_CFG, loop_cfg);
    write(R_FREQ_CLAMP, small_clamp);
    commit();
    freq_clamp = small_clamp;
    open_stream(df_pll, esn0_db);
    enable_block();
    wait_state(ST_PLL_ACQ, 20000, "AGC, PLL alone");
    tick(3 * run);
    pinned_sum = loop_sum();
    check(dut.fll_f_fll == 0, "f_fll moved with the FLL disabled");
    check(-pinned_sum <= longint'(small_clamp) + clamp_max_excess
          && -pinned_sum > longint'(small_clamp) / 2,
          $sformatf("integrator at %0d, clamp %0d", pinned_sum, small_clamp));
    check(clamp_crossings > 0, "the integrator never reached the clamp");

    write(R_FREQ_CLAMP, CLAMP_RESET);
    commit();
    freq_clamp = CLAMP_RESET;
    wait_in_lock(60000, "lock after the clamp was released");
    tick(2000);
    count_window(2048);
    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("%0d bit errors in %0d bits after release, bound %0d", scoreboard.bit_errors,
                    scoreboard.bits_checked, bound));
    f_error = nco_freq_hz() - df_pll * 1.0e6;
    check(magnitude(f_error) < 1.0e6 * RATE_SCALE,
          $sformatf("NCO %.0f Hz from the offset", f_error));

    figures = $sformatf(
        "FLL from %.1f MHz held at exactly the %.1f MHz clamp with no lock, PLL alone from %.1f MHz held at the %.2f MHz clamp (%0d crossings, at most %0d LSB beyond, each pulled back exactly), after release lock with %0d bit errors in %0d bits (bound %0d)",
        df_fll, 10.0 * RATE_SCALE, df_pll, 3.0 * RATE_SCALE, clamp_crossings, clamp_max_excess, scoreboard.bit_errors,
        scoreboard.bits_checked, bound);
  endtask

  // Fades and holdover

  // Watches one holdover: frequency, delta and FLL held, and where it went afterwards.
  typedef struct {
    longint entered;
    longint left;
    int from_state;
    int to_state;
    bit held;
    longint sum_entry;
    longint sum_exit;
  } holdover_t;

  task automatic watch_holdover(input longint limit, output holdover_t hold);
    bit [47:0] nu;
    bit [31:0] fll;
    hold = '{default: 0};
    hold.entered = -1;
    hold.left = -1;
    hold.from_state = int'(dut.pll_state);
    while (int'(dut.pll_state) != ST_HOLDOVER) begin
      hold.from_state = int'(dut.pll_state);
      tick();
      if (--limit < 0) return;
    end
    hold.entered = cycle;
    hold.held = 1'b1;
    // the step that entered holdover was still a loop step, so its delta is not 0
    nu = dut.pll_nu;
    fll = dut.fll_f_fll;
    hold.sum_entry = loop_sum();
    tick();
    while (int'(dut.pll_state) == ST_HOLDOVER) begin
      if (dut.pll_nu != nu || dut.fll_f_fll != fll || dut.pll_delta != 0 || dut.pll_hold !== 1'b1)
        hold.held = 1'b0;
      tick();
      if (--limit < 0) return;
    end
    hold.left = cycle;
    hold.to_state = int'(dut.pll_state);
    hold.sum_exit = loop_sum();
  endtask

  // Time in each state from the AGC restart at the holdover limit to lock, in clocks
  typedef struct {
    longint state_cycles[6];
    longint total;
    int estimates;
    int estimates_within;
    real estimate_square_sum;
    int handoffs;
    int fll_entries;
  } relock_t;

  task automatic watch_relock(input longint limit, input string why, output relock_t relock);
    int previous;
    real estimate;
    real threshold = real'(lcr_tb_reg_reset(int'(R_FLL_THRESH)));
    relock = '{default: 0};
    previous = int'(dut.pll_state);
    while (!(dut.dec_locked === 1'b1 && (int'(dut.pll_state) == ST_PLL_ACQ
             || int'(dut.pll_state) == ST_TRACK))) begin
      relock.state_cycles[int'(dut.pll_state) % 6]++;
      if (dut.fll_update === 1'b1) begin
        estimate = real'($signed(dut.fll_estimate));
        relock.estimates++;
        relock.estimate_square_sum += estimate * estimate;
        if (magnitude(estimate) < threshold) relock.estimates_within++;
      end
      if (dut.pll_handoff_ack === 1'b1) relock.handoffs++;
      tick();
      if (int'(dut.pll_state) == ST_FLL && previous != ST_FLL) relock.fll_entries++;
      previous = int'(dut.pll_state);
      if (++relock.total > limit) begin
        check(0, $sformatf("%s: no lock within %0d cycles (state %s)", why, limit,
                           state_name(int'(dut.pll_state))));
        finish_test();
      end
    end
  endtask

  // relock figures, with the FLL estimates as rms in cycles per symbol
  function automatic string relock_summary(relock_t relock);
    real rms = relock.estimates > 0 ?
        $sqrt(relock.estimate_square_sum / relock.estimates) / 4294967296.0 : 0.0;
    return $sformatf(
        "AGC %0d, FLL %0d with %0d estimates (rms %.2e, %0d within FLL_THRESH), %0d FLL entries and %0d hand-offs, PLL_ACQ %0d, TRACK %0d, HOLDOVER %0d",
        relock.state_cycles[ST_AGC], relock.state_cycles[ST_FLL], relock.estimates, rms,
        relock.estimates_within, relock.fll_entries, relock.handoffs,
        relock.state_cycles[ST_PLL_ACQ], relock.state_cycles[ST_TRACK],
        relock.state_cycles[ST_HOLDOVER]);
  endfunction

  task automatic fade_bring_up(input real df, input real es_n0, input bit [31:0] hold_limit,
                               input int ref_sh = -1, input bit hold_fll = 1'b0);
    power_on_reset();
    program_agc();
    write(R_HOLD_CFG, hold_limit);
    if (ref_sh >= 0)
      write(R_FADE_CFG, field_put(lcr_tb_reg_reset(int'(R_FADE_CFG)), F_FADE_REF_SH, ref_sh));
    if (hold_fll) write(R_FLL_THRESH, 0);
    commit();
    open_stream(df, es_n0);
    locate_stream();
    scoreboard.holdover_beats = 0;
    scoreboard.holdover_unerased = 0;
    enable_block();
  endtask

  // One 20 dB fade with the given onset, in FLL or in TRACK. In FLL the hand-off threshold
  // is 0 until the fade is over, so the loop cannot leave FLL under it. With the noise
  // power held, a 20 dB fade at 6 dB lowers the input power by 6.8 dB only. The reset
  // REF_SH of 15 lets the reference follow a 2,000-block onset by less than 0.1 dB, so the
  // 4 dB reset depth is crossed about 600 blocks into the onset.
  task automatic fade_case(input string name, input int in_state, input longint onset_blocks,
                           input real es_n0, output holdover_t hold, output string summary);
    longint start, bound;
    bit [31:0] loss0, loss1, fades;
    real df = in_state == ST_FLL ? 50.0 : 2.0;

    fade_bring_up(df, es_n0, lcr_tb_reg_reset(int'(R_HOLD_CFG)), -1, in_state == ST_FLL);
    if (in_state == ST_FLL) begin
      wait_state(ST_FLL, 20000, name);
      tick(300);
    end else begin
      wait_state(ST_TRACK, 60000, name);
      tick(500);
    end
    read(R_CNT_LOCK_LOSS, loss0);
    start = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 20.0, onset_blocks * LANES,
                                 400 * LANES, 64 * LANES));
    watch_holdover(onset_blocks + 4000, hold);
    check(hold.entered >= 0, $sformatf("%s: no holdover", name));
    if (hold.entered < 0) begin
      summary = $sformatf("%s: no holdover", name);
      return;
    end
    check(hold.from_state == in_state && hold.to_state == in_state && hold.held
          && hold.sum_exit == hold.sum_entry,
          $sformatf("%s: holdover from %s back to %s, frequency and loop held %b", name,
                    state_name(hold.from_state), state_name(hold.to_state), hold.held));
    check(scoreboard.holdover_beats > 0 && scoreboard.holdover_unerased == 0,
          $sformatf("%s: %0d holdover beats, %0d of them with bits not erased", name,
                    scoreboard.holdover_beats, scoreboard.holdover_unerased));
    read(R_CNT_FADE, fades);
    check(fades == 1, $sformatf("%s: CNT_FADE %0d", name, fades));

    // back to lock on the held frequency, decoded bits checked
    if (in_state == ST_FLL) begin
      write(R_FLL_THRESH, lcr_tb_reg_reset(int'(R_FLL_THRESH)));
      commit();
    end
    wait_in_lock(60000, name);
    tick(300);
    read(R_CNT_LOCK_LOSS, loss1);
    if (in_state == ST_TRACK && onset_blocks < 100)
      check(loss1 == loss0, $sformatf("%s: %0d lock losses counted", name, loss1 - loss0));
    count_window(2048);
    bound = bit_error_bound(scoreboard.bits_checked, es_n0);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("%s: %0d bit errors in %0d bits after recovery, bound %0d", name,
                    scoreboard.bit_errors, scoreboard.bits_checked, bound));
    summary = $sformatf("%s: holdover %0d blocks after the fade began, %0d blocks long, %0d lock losses, %0d/%0d bit errors",
                        name, hold.entered - cycle_of_block(start), hold.left - hold.entered,
                        loss1 - loss0, scoreboard.bit_errors, scoreboard.bits_checked);
  endtask

  task automatic test_fade();
    holdover_t hold;
    relock_t relock;
    string summary, all;
    longint start, entered, stale_cycle, restart_cycle, lock_cycle, bound, limit, drift_blocks;
    bit [31:0] status, value, hold_limit;
    bit enable_before;
    real drift_hz_s;

    if (!esn0_given) esn0_db = 6.0;
    watchdog = 2000000;

    fade_case("fast fade in FLL", ST_FLL, 1, esn0_db, hold, summary);
    all = summary;
    fade_case("slow fade in FLL", ST_FLL, 2000, esn0_db, hold, summary);
    all = {all, "; ", summary};
    fade_case("fast fade in TRACK", ST_TRACK, 1, esn0_db, hold, summary);
    all = {all, "; ", summary};
    fade_case("slow fade in TRACK", ST_TRACK, 2000, esn0_db, hold, summary);
    all = {all, "; ", summary};

    // a fade longer than the holdover limit while the carrier drifts by about 3 MHz
    hold_limit = 4000;
    drift_hz_s = 1.0e11;
    drift_blocks = 3000;
    fade_bring_up(2.0, esn0_db, hold_limit);
    wait_state(ST_TRACK, 60000, "long fade");
    tick(500);
    write(R_INT_STATUS, '1);
    start = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 20.0, 32, 8000 * LANES, 32));
    void'(lcr_tb_stream_add_rate(stream, symbol_of_block(start + 100), drift_hz_s));
    void'(lcr_tb_stream_add_rate(stream, symbol_of_block(start + 100 + drift_blocks), 0.0));
    wait_state(ST_HOLDOVER, 2000, "long fade");
    entered = cycle;
    wait_state(ST_AGC, hold_limit + 100, "holdover limit");
    stale_cycle = cycle;
    check(stale_cycle - entered == longint'(hold_limit),
          $sformatf("holdover ended after %0d slots, limit %0d", stale_cycle - entered, hold_limit));
    tick(2);
    check(dut.pll_stale === 1'b1 && dut.agc_fade === 1'b0,
          $sformatf("at the limit: stale %b, fade %b", dut.pll_stale, dut.agc_fade));
    read(R_STATUS, status);
    check(field_get(status, F_STATUS_STALE) == 1, "STATUS.STALE clear after the holdover limit");
    read(R_INT_STATUS, value);
    check((value & mask(F_INT_FADE_END)) == 0, "the AGC restart raised FADE_END");
    wait_in_lock(80000 * 32 / LANES, "lock after the long fade");
    lock_cycle = cycle;
    tick(4);
    check(dut.pll_stale === 1'b0, "STALE still set after lock");
    tick(300);
    count_window(2048);
    bound = bit_error_bound(scoreboard.bits_checked, esn0_db);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("after the long fade: %0d bit errors in %0d bits, bound %0d",
                    scoreboard.bit_errors, scoreboard.bits_checked, bound));
    all = {all, $sformatf("; fade past the %0d-slot limit with %.1f MHz drift: stale at the limit, relock %0d blocks later with %0d/%0d bit errors (bound %0d)",
                          hold_limit, drift_hz_s * drift_blocks / BLOCK_RATE / 1.0e6,
                          lock_cycle - stale_cycle, scoreboard.bit_errors,
                          scoreboard.bits_checked, bound)};

    // A 7.6 dB signal fade at 10 dB lowers the input power by 6 dB for good. Its first 100
    // blocks dip 6 dB further, because a drop of exactly the depth need not start a fade.
    // The exit level is 5 dB down, so only the holdover limit can end this one.
    fade_bring_up(2.0, 10.0, hold_limit);
    wait_state(ST_TRACK, 60000, "lasting drop");
    tick(500);
    enable_before = enable_reg;
    start = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 7.6, 32, 64'h0000_0100_0000_0000,
                                 0));
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 6.0, 32, 100 * LANES, 32));
    wait_state(ST_HOLDOVER, 2000, "lasting drop");
    entered = cycle;
    wait_state(ST_AGC, hold_limit + 100, "holdover limit on the lasting drop");
    restart_cycle = cycle;
    watch_relock(20000 + 80000 * 32 / LANES, "lock on the weaker signal", relock);
    lock_cycle = cycle;
    check(relock.state_cycles[ST_AGC] <= 20000
          && relock.total - relock.state_cycles[ST_AGC] <= 80000 * 32 / LANES,
          $sformatf("lasting drop: relock took %0d clocks in AGC and %0d after it",
                    relock.state_cycles[ST_AGC], relock.total - relock.state_cycles[ST_AGC]));
    check(enable_reg == enable_before && enable_reg, "ENABLE changed during the lasting drop");
    tick(300);
    count_window(2048);
    bound = bit_error_bound(scoreboard.bits_checked, 10.0 - 7.6);
    check(scoreboard.bit_errors <= bound && scoreboard.bits_checked > 0,
          $sformatf("lasting drop: %0d bit errors in %0d bits, bound %0d", scoreboard.bit_errors,
                    scoreboard.bits_checked, bound));
    all = {all, $sformatf("; lasting 6 dB drop at 10 dB: holdover ended by the limit after %0d slots, lock on the weaker signal %0d blocks after the AGC restart (%s)",
                          restart_cycle - entered, lock_cycle - restart_cycle,
                          relock_summary(relock))};
    figures = all;
  endtask

  // A forced pi phase jump costs exactly one decoded bit

  task automatic test_pijump();
    longint jump_symbols[2];
    longint beats, base_seq;
    int matched;
    bit [31:0] pos0, neg0, pos1, neg1;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 20.0;
    beats = 4096;
    watchdog = 200000;

    power_on_reset();
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_TRACK, 60000, "gear shift");
    tick(300);
    read(R_CNT_SLIP_POS, pos0);
    read(R_CNT_SLIP_NEG, neg0);

    // one jump inside a beat and one on a beat boundary
    base_seq = seq_ring[(cycle-1)%8] + 64;
    jump_symbols[0] = (base_seq + 100) * LANES + 13 % LANES;
    jump_symbols[1] = (base_seq + 2000) * LANES;
    foreach (jump_symbols[k]) void'(lcr_tb_stream_add_phase_jump(stream, jump_symbols[k], 0.5));
    tick(16);
    scoreboard.error_seq.delete();
    scoreboard.error_lane.delete();
    scoreboard.record_errors = 1'b1;
    count_bit_errors(1'b1);
    tick(beats + 16);
    count_bit_errors(1'b0);
    scoreboard.record_errors = 1'b0;
    read(R_CNT_SLIP_POS, pos1);
    read(R_CNT_SLIP_NEG, neg1);

    foreach (scoreboard.error_seq[k])
      foreach (jump_symbols[j])
        if (scoreboard.error_seq[k] * LANES + scoreboard.error_lane[k] == jump_symbols[j])
          matched++;
    check(scoreboard.bit_errors == 2 && matched == 2,
          $sformatf("%0d bit errors for two pi jumps, %0d at a jump symbol", scoreboard.bit_errors,
                    matched));
    check(dut.dec_locked === 1'b1 && pos1 == pos0 && neg1 == neg0,
          $sformatf("pi jumps counted as %0d positive and %0d negative slips", pos1 - pos0,
                    neg1 - neg0));
    figures = $sformatf(
        "two pi jumps (symbol %0d, lane %0d, and %0d, lane 0) cost %0d decoded bits in %0d, each at its jump, lock held",
        jump_symbols[0], 13 % LANES, jump_symbols[1], scoreboard.bit_errors, scoreboard.bits_checked);
  endtask

  // PPS capture

  // pps rises inside cycle k and is first high at the edge that ends it, so the capture
  // holds the block counter of cycle k + 2, the same convention as a beat in cycle k.
  task automatic pps_capture_check(input real fraction, output bit ok);
    longint first_high, expected;
    bit [31:0] low, high, status;
    write(R_INT_STATUS, mask(F_INT_PPS));
    tick(3);
    first_high = cycle;
    expected = block_now() + 2;
    #(CLK_PERIOD * fraction);
    pps = 1'b1;
    tick(8);
    pps = 1'b0;
    tick(4);
    read(R_PPS_LO, low);
    read(R_PPS_HI, high);
    read(R_INT_STATUS, status);
    ok = {high[15:0], low} == expected[47:0] && (status & mask(F_INT_PPS)) != 0;
    check(ok, $sformatf("pps rising %.1f ns into cycle %0d: capture %0d, expected %0d, INT_STATUS.PPS %b",
                        (1.0 + CLK_PERIOD / 1ns * fraction), first_high, {high[15:0], low}, expected,
                        (status & mask(F_INT_PPS)) != 0));
  endtask

  // Reset in pull-in and in holdover, W1C and masks of the new events, PPS

  task automatic reset_then_access(input string when);
    bit [31:0] id_value;
    #(1.7ns);
    rst_n = 1'b0;
    tick(3);
    #(3.3ns);
    rst_n = 1'b1;
    tick(2);
    check(!in_reset, $sformatf("%s: testbench reset tracking out of step", when));
    check(source.running && s_axis_tvalid === 1'b1, $sformatf("%s: no input beat in the first cycle",
                                                              when));
    read(R_ID, id_value);
    check(apb.waits == 0 && id_value == lcr_tb_reg_reset(int'(R_ID)),
          $sformatf("%s: first access read ID 0x%08h with %0d wait states", when, id_value,
                    apb.waits));
    check_reset_values(when);
  endtask

  task automatic irq_follows(input field_e bit_name, input string what);
    bit [31:0] value;
    read(R_INT_STATUS, value);
    check((value & mask(bit_name)) != 0, $sformatf("%s: INT_STATUS bit not set", what));
    write(R_INT_STATUS, mask(F_INT_ALL) & ~mask(bit_name));
    write(R_INT_ENABLE, mask(F_INT_ALL) & ~mask(bit_name));
    check(irq === 1'b0, $sformatf("%s: irq high with only this bit set and masked", what));
    write(R_INT_ENABLE, mask(bit_name));
    check(irq === 1'b1, $sformatf("%s: irq low in the cycle after the enable write", what));
    write(R_INT_STATUS, 32'h0);
    read(R_INT_STATUS, value);
    check((value & mask(bit_name)) != 0, $sformatf("%s: cleared by a write of 0", what));
    write(R_INT_STATUS, mask(bit_name));
    check(irq === 1'b0, $sformatf("%s: irq high after W1C", what));
    read(R_INT_STATUS, value);
    check((value & mask(bit_name)) == 0, $sformatf("%s: not cleared by W1C", what));
    write(R_INT_ENABLE, mask(F_INT_ALL));
  endtask

  task automatic test_misc();
    bit [31:0] value;
    longint start;
    int pps_ok;
    bit ok;
    segment_t late_segment;

    if (!df_given) df_mhz = 40.0;
    if (!esn0_given) esn0_db = 10.0;
    watchdog = 400000;

    // reset during pull-in, first with the FLL running, then in PLL_ACQ
    power_on_reset();
    check_reset_values("power-on");
    program_agc();
    commit();
    open_stream(df_mhz, esn0_db);
    enable_block();
    wait_state(ST_FLL, 20000, "AGC");
    tick(200);
    reset_then_access("reset in FLL");
    program_agc();
    commit();
    enable_block();
    wait_state(ST_PLL_ACQ, 40000, "hand-off after reset");
    tick(20);
    reset_then_access("reset in PLL_ACQ");

    // reset during holdover
    program_agc();
    write(R_INT_STATUS, '1);
    commit();
    locate_stream();
    enable_block();
    wait_state(ST_TRACK, 60000, "gear shift");
    tick(200);
    start = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 20.0, 32, 600 * LANES, 32));
    wait_state(ST_HOLDOVER, 2000, "fade");
    tick(100);
    irq_follows(F_INT_FADE_START, "FADE_START");
    reset_then_access("reset in HOLDOVER");

    // FADE_END, then DQ_EVENT from a late segment
    program_agc();
    commit();
    locate_stream();
    enable_block();
    wait_state(ST_TRACK, 60000, "gear shift after the holdover reset");
    tick(200);
    start = block_now() + 20;
    void'(lcr_tb_stream_add_fade(stream, symbol_of_block(start), 20.0, 32, 300 * LANES, 32));
    wait_state(ST_HOLDOVER, 2000, "second fade");
    while (int'(dut.pll_state) == ST_HOLDOVER) tick();
    tick(4);
    irq_follows(F_INT_FADE_END, "FADE_END");
    late_segment = '{start: block_now() - 10, freq: 32'h0, rate: 32'h0};
    dq_push(late_segment);
    tick(6);
    irq_follows(F_INT_DQ_EVENT, "DQ_EVENT");

    // PPS at four points of a cycle
    for (int k = 0; k < 4; k++) begin
      pps_capture_check(0.1 + 0.18 * k, ok);
      if (ok) pps_ok++;
      tick(20);
    end
    figures = $sformatf(
        "resets in FLL, PLL_ACQ and HOLDOVER each with an access and a beat in the first cycle, W1C and masks of FADE_START, FADE_END and DQ_EVENT, PPS capture %0d of 4; counter saturation takes 2^32 events, which traffic cannot reach here, and is covered by a formal proof",
        pps_ok);
  endtask
