// Top-level testbench of looper-FE
module lfe_tb;
  import lfe_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic s_axis_tvalid;
  logic [IN_W-1:0] s_axis_tdata;
  logic m_axis_x_tvalid;
  logic [OUT_W-1:0] m_axis_x_tdata;
  logic m_axis_y_tvalid;
  logic [OUT_W-1:0] m_axis_y_tdata;
  logic [6:0] phase_code;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  lfe_top #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .m_axis_x_tvalid(m_axis_x_tvalid),
      .m_axis_x_tdata (m_axis_x_tdata),
      .m_axis_y_tvalid(m_axis_y_tvalid),
      .m_axis_y_tdata (m_axis_y_tdata),
      .phase_code     (phase_code),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  // Drivers, checkers and the model

  lfe_tb_apb apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lfe_tb_source source (
      .clk          (clk),
      .phase_code   (phase_code),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata)
  );

  lfe_tb_scoreboard scoreboard (
      .clk            (clk),
      .m_axis_x_tvalid(m_axis_x_tvalid),
      .m_axis_x_tdata (m_axis_x_tdata),
      .m_axis_y_tvalid(m_axis_y_tvalid),
      .m_axis_y_tdata (m_axis_y_tdata)
  );

  lfe_tb_compare compare (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .m_axis_x_tvalid(m_axis_x_tvalid),
      .m_axis_x_tdata (m_axis_x_tdata),
      .m_axis_y_tvalid(m_axis_y_tvalid),
      .m_axis_y_tdata (m_axis_y_tdata),
      .phase_code     (phase_code),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  // Cycle count and reset as the block sees it

  int release_edges;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge rst_n) begin
    in_reset = 1'b1;
    release_edges = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      release_edges = 0;
    end else if (in_reset) begin
      release_edges++;
      if (release_edges == 2) in_reset = 1'b0;
    end
  end

  // Plusargs

  string test_name = "smoke";
  string mode_name = "single";
  int seed = 1;
  real esn0_db = 10.0;
  real ppm = 0.0;
  real df_mhz = 0.0;
  int max_step = 2;
  int synth_latency = 8;
  longint blocks = 4096;
  bit nomodel;
  bit ppm_given, mode_given, esn0_given;

  // CMA_CFG and CONV_CFG as every test programs them, the reset values unless overridden
  bit [31:0] cma_cfg = LFE_RST_CMA_CFG;
  bit [31:0] conv_cfg = LFE_RST_CONV_CFG;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    esn0_given = $value$plusargs("ESN0_DB=%f", esn0_db);
    ppm_given = $value$plusargs("PPM=%f", ppm);
    void'($value$plusargs("DF_MHZ=%f", df_mhz));
    void'($value$plusargs("MAX_STEP=%d", max_step));
    void'($value$plusargs("SYNTH_LAT=%d", synth_latency));
    mode_given = $value$plusargs("MODE=%s", mode_name);
    void'($value$plusargs("NBLK=%d", blocks));
    nomodel = $test$plusargs("NOMODEL");
    void'($value$plusargs("CMA_CFG=%h", cma_cfg));
    void'($value$plusargs("CONV_CFG=%h", conv_cfg));
    scoreboard.check_beats = esn0_db >= 8.0;
  end

  // no output beat and no pready while rst_n is low
  int reset_outputs;

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (rst_n === 1'b0 && (m_axis_x_tvalid !== 1'b0 || m_axis_y_tvalid !== 1'b0 || pready !== 1'b0))
      reset_outputs++;
  end

  // Watchdog and results

  longint watchdog = 200000;
  int failures;
  string figures;

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
      $fatal(1, "test %s hung", test_name);
    end
  end

  // Failed checks are printed and counted, so a run reports them all before it stops.
  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test();
    string model_note = nomodel ? ", model compare off (+NOMODEL)" :
        $sformatf(", %0d cycles equal to the model", compare.compared);
    tick(16);
    failures += apb.unexpected_errors;
    check(scoreboard.orphans == 0,
          $sformatf("%0d output beats without an input beat %0d cycles earlier",
                    scoreboard.orphans, LFE_LATENCY));
    check(scoreboard.unknown_data == 0,
          $sformatf("%0d valid output beats with unknown data", scoreboard.unknown_data));
    check(source.unknown_codes == 0,
          $sformatf("phase_code unknown in %0d cycles out of reset", source.unknown_codes));
    check(scoreboard.bad_beats == 0,
          $sformatf("%0d output beats decode against neither tributary", scoreboard.bad_beats));
    check(reset_outputs == 0,
          $sformatf("an output beat valid or pready high in %0d reset cycles", reset_outputs));
    if (failures == 0) begin
      $display("PASS %s: %s%s", test_name, figures, model_note);
      $finish;
    end else begin
      $display("FAIL %s: %0d failed checks; %s%s", test_name, failures, figures, model_note);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Common steps

  task automatic tick(input longint n = 1);
    if (n <= 0) return;
    repeat (n) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // rst_n is asserted and released away from the clock edges, as a board reset would be
  task automatic power_on_reset();
    #(CLK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(CLK_PERIOD * 0.43);
    rst_n = 1'b1;
    wait (!in_reset);
    tick();
  endtask

  task automatic read(input bit [11:0] address, output bit [31:0] data);
    apb.read(address, data);
  endtask

  task automatic write(input bit [11:0] address, input bit [31:0] data);
    apb.write(address, data);
  endtask

  task automatic command(input int bit_index);
    write(LFE_REG_CMD, 32'h1 << bit_index);
  endtask

  task automatic commit();
    bit [31:0] status;
    command(LFE_CMD_COMMIT);
    do read(LFE_REG_STATUS, status); while (status[LFE_STATUS_COMMIT_BUSY]);
  endtask

  function automatic bit [31:0] mode_cfg(int mode, int step = -1, bit gate_pol = 1'b1);
    bit [31:0] value = LFE_RST_MODE_CFG;
    value = put(value, LFE_MODE_LSB, 2, mode);
    value = put(value, LFE_MODE_GATE_POL, 1, gate_pol);
    value = put(value, LFE_MODE_MAX_STEP_LSB, 2, step < 0 ? max_step : step);
    return value;
  endfunction

  function automatic int mode_code(string name);
    return name == "dual" ? int'(LFE_MODE_DUAL) : int'(LFE_MODE_SINGLE);
  endfunction

  chandle stream_pending;

  // The channel is configured before the source takes its first beat from it.
  task automatic open_stream(input bit dual, input bit start = 1'b1);
    chandle s = lfe_tb_stream_new(LANES, int'(dual), esn0_db, ppm, seed);
    if (s == null) $fatal(1, "channel model cannot be built");
    channel = lfe_tb_stream_channel(s);
    lfe_ch_set_latency(channel, synth_latency);
    lfe_ch_set_random_jones(channel, 1);
    if (df_mhz != 0.0) begin
      lfe_ch_set_carrier(channel, df_mhz * 1.0e6 * LANES / 32.0, 0.0);
      lfe_tb_decode_turn(s, df_mhz * 1.0e6 / 32.0 / BLOCK_RATE);
    end
    // initial sampling phase from the seed
    lfe_ch_set_start(channel, 0.37 * (seed % 7));
    stream_pending = s;
    if (start) start_stream();
  endtask

  task automatic start_stream();
    stream = stream_pending;
    source.running = 1'b1;
  endtask

  task automatic set_jones(input real a_re, input real a_im, input real b_re, input real b_im,
                           input real c_re, input real c_im, input real d_re, input real d_im);
    lfe_ch_set_jones(channel, 0, 0, a_re, a_im);
    lfe_ch_set_jones(channel, 0, 1, b_re, b_im);
    lfe_ch_set_jones(channel, 1, 0, c_re, c_im);
    lfe_ch_set_jones(channel, 1, 1, d_re, d_im);
  endtask

  task automatic configure(input int mode, input bit gate_pol = 1'b1);
    write(LFE_REG_MODE_CFG, mode_cfg(mode, -1, gate_pol));
    if (cma_cfg != LFE_RST_CMA_CFG) write(LFE_REG_CMA_CFG, cma_cfg);
    if (conv_cfg != LFE_RST_CONV_CFG) write(LFE_REG_CONV_CFG, conv_cfg);
    commit();
    scoreboard.single_mode = mode == int'(LFE_MODE_SINGLE);
  endtask

  task automatic enable_block();
    write(LFE_REG_INT_ENABLE, 32'h1FF);
    write(LFE_REG_CTRL, 32'h1 << LFE_CTRL_ENABLE);
  endtask

  function automatic int dut_state();
    return int'(dut.u_timing.seq_state);
  endfunction

  task automatic wait_state(input int state, input longint limit, input string why);
    longint waited = 0;
    while (dut_state() != state) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: no %s within %0d cycles (state %s)", why, state_name(state),
                           limit, state_name(dut_state())));
        finish_test();
      end
    end
  endtask

  task automatic wait_gate(input longint limit, input string why);
    longint waited = 0;
    while (dut.u_cma.cma_gate_open !== 1'b1) begin
      tick();
      if (++waited > limit) begin
        check(0, $sformatf("%s: output gate not open within %0d cycles (state %s)", why, limit,
                           state_name(dut_state())));
        finish_test();
      end
    end
  endtask

  // Acquisition bound: lock and convergence within 2^14 blocks of level settling, for
  // the reset settings
  localparam longint ACQUIRE_LIMIT = 16384;

  // Sampling-phase error of the beats on the input, code steps, from the channel's truth

  bit phase_accumulate;
  longint phase_count;
  real phase_sum;
  real phase_sum_sq;
  real phase_max;

  function automatic void clear_phase();
    phase_count = 0;
    phase_sum = 0.0;
    phase_sum_sq = 0.0;
    phase_max = 0.0;
  endfunction

  always @(posedge clk) begin
    real e;
    #(SAMPLE_DELAY);
    if (phase_accumulate && stream != null && input_clock[cycle%HISTORY] >= 0) begin
      e = lfe_tb_stream_error_steps(stream, input_clock[cycle%HISTORY]);
      phase_count++;
      phase_sum += e;
      phase_sum_sq += e * e;
      if (magnitude(e) > phase_max) phase_max = magnitude(e);
    end
  end

  function automatic real phase_rms();
    return phase_count > 0 ? $sqrt(phase_sum_sq / phase_count) : 0.0;
  endfunction

  function automatic real phase_mean();
    return phase_count > 0 ? phase_sum / phase_count : 0.0;
  endfunction

  // Phase code slew: every clock out of reset the code moves by at most MAX_STEP steps,
  // taken modulo 128; wraps are counted

  int slew_limit = 3;
  longint slew_violations;
  longint code_wraps;
  logic [6:0] last_code;
  bit last_code_known;

  always @(posedge clk) begin
    int step;
    #(SAMPLE_DELAY);
    if (in_reset || $isunknown(phase_code)) begin
      last_code_known = 1'b0;
    end else begin
      if (last_code_known) begin
        step = (int'(phase_code) - int'(last_code)) & 127;
        if (step >= 64) step -= 128;
        if (step > slew_limit || step < -slew_limit) begin
          slew_violations++;
          if (slew_violations <= 4)
            $display("ERROR cycle %0d: phase_code moved %0d steps, limit %0d", cycle, step,
                     slew_limit);
        end
        if (step > 0 && phase_code < last_code || step < 0 && phase_code > last_code)
          code_wraps++;
      end
      last_code = phase_code;
      last_code_known = 1'b1;
    end
  end

  // cycles at which the lock flag last fell and each state was last entered, as seen at
  // the sample point
  longint lock_fell_cycle = -1;
  longint state_entered[8];
  logic last_locked;
  int last_state = -1;

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (last_locked === 1'b1 && dut.u_timing.tim_locked === 1'b0) lock_fell_cycle = cycle;
    last_locked = dut.u_timing.tim_locked;
    if (int'(dut.u_timing.seq_state) != last_state) begin
      last_state = int'(dut.u_timing.seq_state);
      if (last_state >= 0 && last_state < 8) state_entered[last_state] = cycle;
    end
  end

  // Decoded bits of both outputs against the best tributary of each

  task automatic check_bits(input longint min_bits, input string what, output int tributary_x,
                            output int tributary_y);
    longint bits, errors, bound;
    int best[2];
    string report = "";
    for (int o = 0; o < 2; o++) begin
      if (o == 1 && scoreboard.single_mode) continue;
      bits = lfe_tb_decode_bits(stream, o);
      best[o] = lfe_tb_decode_errors(stream, o, 0) <= lfe_tb_decode_errors(stream, o, 1) ? 0 : 1;
      errors = lfe_tb_decode_errors(stream, o, best[o]);
      bound = bit_error_bound(bits, esn0_db);
      check(bits >= min_bits, $sformatf("%s: only %0d bits decoded on %s", what, bits,
                                        o == 0 ? "X" : "Y"));
      check(errors <= bound, $sformatf("%s: %s has %0d errors in %0d bits against tributary %0d, bound %0d",
                                       what, o == 0 ? "X" : "Y", errors, bits, best[o], bound));
      report = {report, $sformatf(" %s: %0d errors in %0d bits (tributary %0d);",
                                  o == 0 ? "X" : "Y", errors, bits, best[o])};
    end
    tributary_x = best[0];
    tributary_y = scoreboard.single_mode ? -1 : best[1];
    if (!scoreboard.single_mode)
      check(best[0] != best[1], $sformatf("%s: X and Y carry the same tributary", what));
    $display("%s decoded bits:%s", what, report);
  endtask

  task automatic read_status(output bit [31:0] status);
    read(LFE_REG_STATUS, status);
  endtask

  function automatic int status_state(bit [31:0] status);
    return int'(field(status, LFE_STATUS_STATE_LSB, LFE_STATE_W));
  endfunction

  // Tests

  initial begin
    #0;
    $display("looper-FE top-level test %s, seed %0d, %0d lanes", test_name, seed, LANES);
    case (test_name)
      "smoke": test_smoke();
      "latency": test_latency();
      "missing": test_missing();
      "skew": test_skew();
      "clip": test_clip();
      "fade": test_fade();
      "lockloss": test_lockloss();
      "enable": test_enable();
      "collide": test_collide();
      "holdgap": test_holdgap();
      "sop": test_sop();
      "maxstep": test_maxstep();
      "frozen": test_frozen();
      "modes": test_modes();
      "commits": test_commits();
      "settings": test_settings();
      "reset": test_reset();
      "regs": test_regs();
      "target_acquire": target_acquire();
      "target_jitter": target_jitter();
      "target_sop": target_sop();
      "target_mer": target_mer();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    finish_test();
  end

  `include "lfe_tb_tests.svh"
  `include "lfe_tb_tests_events.svh"
  `include "lfe_tb_tests_modes.svh"
  `include "lfe_tb_tests_targets.svh"

endmodule
