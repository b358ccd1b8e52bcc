// Lane phases on the rounding boundary of the NCO table index

  localparam bit [31:0] HALF_STEP = 32'h0020_0000;
  localparam bit [31:0] LOW_22 = 32'h003F_FFFF;
  localparam int NCO_ROUNDS = 4;
  localparam longint NCO_LEAD = 300;

  int nco_sin[256];
  int nco_cos[256];

  initial
    for (int a = 0; a < 256; a++) begin
      nco_sin[a] = $rtoi($floor(256.0 * $sin(2.0 * PI * a / 1024.0) + 0.5));
      nco_cos[a] = $rtoi($floor(256.0 * $cos(2.0 * PI * a / 1024.0) + 0.5));
    end

  // Phase reference

  segment_t nco_plan[$];

  function automatic bit [31:0] planned_freq(longint n);
    bit [31:0] f = 0;
    foreach (nco_plan[i]) if (nco_plan[i].start <= n) f = nco_plan[i].freq;
    return f;
  endfunction

  // theta of block n, the sum of N f over every block before it
  function automatic bit [31:0] planned_phase(longint n);
    longint theta = 0;
    longint stop;
    foreach (nco_plan[i]) begin
      if (nco_plan[i].start >= n) break;
      stop = i + 1 < nco_plan.size() && nco_plan[i+1].start < n ? nco_plan[i+1].start : n;
      theta += LANES * longint'(nco_plan[i].freq) * (stop - nco_plan[i].start);
    end
    return 32'(theta);
  endfunction

  function automatic bit [31:0] odd_inverse(bit [31:0] k);
    bit [31:0] x = k;
    repeat (5) x = x * (32'd2 - k * x);
    return x;
  endfunction

  // Frequency, modulo 2^22, that puts lane k (odd) of the segment's first block on target
  function automatic bit [31:0] freq_onto(bit [31:0] theta, bit [31:0] target, int lane);
    return ((target - theta) * odd_inverse(lane)) & LOW_22;
  endfunction

  // Frequency, modulo 2^17, that brings theta to target modulo 2^22 after one block
  function automatic bit [31:0] freq_steer(bit [31:0] theta, bit [31:0] target);
    return ((target - theta) & LOW_22) >> 5;
  endfunction

  function automatic bit [9:0] table_index(bit [31:0] phi);
    bit [31:0] sum = phi + HALF_STEP;
    return sum[31:22];
  endfunction

  function automatic bit [19:0] table_rotate(bit [19:0] sample, bit [9:0] index);
    longint i = longint'($signed(sample[9:0]));
    longint q = longint'($signed(sample[19:10]));
    int a = int'(index[7:0]);
    longint c, s;
    case (index[9:8])
      2'd0: begin c = nco_cos[a]; s = nco_sin[a]; end
      2'd1: begin c = -nco_sin[a]; s = nco_cos[a]; end
      2'd2: begin c = -nco_cos[a]; s = -nco_sin[a]; end
      default: begin c = nco_sin[a]; s = -nco_cos[a]; end
    endcase
    return {10'(saturate(rnd(q * c - i * s, 8), 10)), 10'(saturate(rnd(i * c + q * s, 8), 10))};
  endfunction

  // Boundary monitor

  bit nco_watch;
  longint nco_first_block = -1;
  longint nco_last_block = -1;
  bit [SMP_W-1:0] nco_agc_data[longint];
  longint nco_blocks_seen;
  longint nco_lanes_seen;
  int nco_lower;
  int nco_upper;
  int nco_lower_sensitive;
  int nco_upper_sensitive;
  int nco_phase_errors;
  int nco_rotation_errors;
  int nco_state_errors;

  always @(posedge clk) begin
    longint m;
    bit [31:0] theta, freq, phi;
    bit [19:0] sample, seen, wanted, wrong;
    bit [9:0] index;
    #(SAMPLE_DELAY);
    if (nco_watch && !in_reset) begin

      // lane-phase stage, beside the AGC at edge 3
      if (dut.agc_valid_s3 === 1'b1) begin
        m = longint'(dut.agc_blk_s3);
        theta = planned_phase(m);
        freq = planned_freq(m);
        if (dut.nco_phase !== theta || dut.nco_freq !== freq) begin
          nco_phase_errors++;
          if (nco_phase_errors <= 10)
            check(0, $sformatf("block %0d: theta 0x%08h f 0x%08h, formulas give 0x%08h 0x%08h",
                               m, dut.nco_phase, dut.nco_freq, theta, freq));
        end
        if (nco_first_block >= 0 && m >= nco_first_block) nco_agc_data[m] = dut.agc_data_s3;
      end

      // rotated samples at edge 5
      if (dut.rot_valid_s5 === 1'b1) begin
        m = longint'(dut.rot_blk_s5);
        if (nco_agc_data.exists(m)) begin
          theta = planned_phase(m);
          freq = planned_freq(m);
          if (m <= nco_last_block || nco_last_block < 0) begin
            nco_blocks_seen++;
            if (int'(dut.pll_state) != ST_AGC || dut.agc_settled === 1'b1) nco_state_errors++;
          end
          for (int k = 0; k < LANES; k++) begin
            phi = theta + 32'(k) * freq;
            index = table_index(phi);
            sample = nco_agc_data[m][20*k+:20];
            seen = dut.rot_data_s5[20*k+:20];
            wanted = table_rotate(sample, index);
            nco_lanes_seen++;
            if (seen !== wanted) begin
              nco_rotation_errors++;
              if (nco_rotation_errors <= 10)
                check(0, $sformatf("block %0d lane %0d: rotated 0x%05h, table gives 0x%05h",
                                   m, k, seen, wanted));
            end
            if (nco_last_block >= 0 && m > nco_last_block) continue;

            // A phase one LSB high moves index up at 2^21 - 1, and one LSB low moves it
            // down at 2^21, so each case is checked against its own wrong neighbour.
            if ((phi & LOW_22) == HALF_STEP - 1) begin
              nco_lower++;
              wrong = table_rotate(sample, index + 10'd1);
              if (wrong != wanted) nco_lower_sensitive++;
            end else if ((phi & LOW_22) == HALF_STEP) begin
              nco_upper++;
              wrong = table_rotate(sample, index - 10'd1);
              if (wrong != wanted) nco_upper_sensitive++;
            end
          end
          nco_agc_data.delete(m);
        end
      end
    end
  end

  // Test

  task automatic test_nco();
    bit [31:0] agc_loop, theta, freq, state;
    longint start, block;
    int lower_segments;
    int boundary, sensitive;
    segment_t segment;

    if (!df_given) df_mhz = 1.0;
    if (!esn0_given) esn0_db = 10.0;
    watchdog = 20000;

    // Loop held still: FLL off, and an AGC that can never settle keeps the sequencer in AGC
    power_on_reset();
    write(R_LOOP_CFG, mask(F_LOOP_FLL_DISABLE));
    agc_loop = field_put(lcr_tb_reg_reset(int'(R_AGC_LOOP)), F_AGC_TOL, 0);
    agc_loop[31:16] = 16'hFFFF;
    write(R_AGC_LOOP, agc_loop);

    // The AGC target is raised by 9 dB to about 181 LSB of amplitude. At the usual 64 one
    // table step moves a rotated sample by 0.4 LSB, so most boundary lanes would hide a
    // wrong index in the rounding.
    write(R_AGC_TARGET, lcr_tb_reg_reset(int'(R_AGC_TARGET)) + 192);
    commit();
    open_stream(df_mhz, esn0_db);
    locate_stream();
    enable_block();
    dq_monitor = 1'b1;
    nco_watch = 1'b1;

    // Each round is eight one-block segments: 2^21 - 1 on one lane, theta steered to 0,
    // 2^21 on every odd lane, theta steered to 2^21, 2^21 on lane 0 and 2^21 - 1 on lane 1,
    // then single lanes again. With delta at 0 theta stays a multiple of N, so 2^21 - 1 is
    // reached on one lane of a block at most and needs a segment of its own.
    for (int round = 0; round < NCO_ROUNDS; round++) begin
      start = block_now() + NCO_LEAD;
      if (round == 0) nco_first_block = start;
      for (int step = 0; step < 8; step++) begin
        block = start + step;
        theta = planned_phase(block);
        case (step)
          1: freq = freq_steer(theta, 32'h0) | ($urandom() << 17);
          2: freq = freq_onto(theta, HALF_STEP, 1) | ($urandom() << 22);
          3: freq = freq_steer(theta, HALF_STEP) | ($urandom() << 17);
          4: freq = freq_onto(theta, HALF_STEP - 1, 1) | ($urandom() << 22);
          6: freq = freq_onto(theta, HALF_STEP, (10 * round + 7) % 32) | ($urandom() << 22);
          default: begin
            freq = freq_onto(theta, HALF_STEP - 1, (22 * lower_segments + 1) % 32);
            if (block != nco_first_block) freq |= $urandom() << 22;
            lower_segments++;
          end
        endcase
        segment = '{start: block, freq: freq, rate: 32'h0};
        nco_plan.push_back(segment);
        dq_push(segment);
      end
      tick(cycle_of_block(start + 8) + 4 - cycle);
      check(dq_applied_blocks.size() == nco_plan.size(),
            $sformatf("%0d of %0d segments applied after round %0d", dq_applied_blocks.size(),
                      nco_plan.size(), round));
    end
    nco_last_block = nco_plan[$].start + 8;
    tick(cycle_of_block(nco_last_block) + 12 - cycle);
    nco_watch = 1'b0;

    // Results
    read(R_STATUS, state);
    boundary = nco_lower + nco_upper;
    sensitive = nco_lower_sensitive + nco_upper_sensitive;
    $display("NCO boundary lanes on valid slots: %0d at 2^21 - 1 (%0d would show a one-LSB error), %0d at 2^21 (%0d would show one)",
             nco_lower, nco_lower_sensitive, nco_upper, nco_upper_sensitive);
    check(!nomodel, "the model compare is off, so the boundary lanes go unchecked");
    check(compare.fail_cycle < 0, "the DUT differs from the model");
    check(nco_blocks_seen == nco_last_block - nco_first_block + 1,
          $sformatf("%0d valid slots seen for blocks %0d to %0d", nco_blocks_seen,
                    nco_first_block, nco_last_block));
    check(nco_phase_errors == 0, $sformatf("%0d blocks with theta or f off the formulas",
                                           nco_phase_errors));
    check(nco_rotation_errors == 0, $sformatf("%0d lanes off the table rotation",
                                              nco_rotation_errors));
    check(nco_state_errors == 0 && field_get(state, F_STATUS_STATE) == ST_AGC,
          $sformatf("sequencer left AGC or the AGC settled (%0d blocks, state %s)",
                    nco_state_errors, state_name(field_get(state, F_STATUS_STATE))));
    check(dq_mismatches == 0 && dq_late_blocks.size() == 0,
          $sformatf("f_eph off the queue reference in %0d cycles, %0d late segments",
                    dq_mismatches, dq_late_blocks.size()));
    check(boundary >= 8 && nco_lower > 0 && nco_upper > 0,
          $sformatf("%0d boundary lane phases (%0d and %0d), at least 8 with both kinds needed",
                    boundary, nco_lower, nco_upper));
    check(sensitive >= 8 && nco_lower_sensitive > 0 && nco_upper_sensitive > 0,
          $sformatf("a one-LSB phase error would show on only %0d boundary lanes (%0d and %0d)",
                    sensitive, nco_lower_sensitive, nco_upper_sensitive));

    figures = $sformatf(
        "%0d segments over blocks %0d to %0d, %0d boundary lane phases on valid slots (%0d at 2^21 - 1, %0d at 2^21), %0d of them where an index off by one changes the rotated sample, theta and f equal to the formulas and %0d lanes equal to the table rotation",
        nco_plan.size(), nco_first_block, nco_last_block, boundary, nco_lower, nco_upper,
        sensitive, nco_lanes_seen);
  endtask
