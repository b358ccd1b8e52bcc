// Unit testbench of lcr_pll, checked every clock against the fixed-point loop arithmetic

module lcr_pll_tb;

  `include "lcr_defs.vh"
  `include "lcr_regs.vh"

  parameter integer LANES = 32;

  import "DPI-C" function void lcr_pll_tb_start(input int lanes, input int seed, input int cycles);
  import "DPI-C" function void lcr_pll_tb_next();
  import "DPI-C" function void lcr_pll_tb_controls(
    output int rst_n, output int valid, output int first, output int gap, output int commit,
    output int enable, output int reacquire, output int running, output int settled,
    output int locked);
  import "DPI-C" function int lcr_pll_tb_lane(input int lane);
  import "DPI-C" function int lcr_pll_tb_shadow(input int index);
  import "DPI-C" function void lcr_pll_tb_expected(
    output longint delta, output longint nu, output int state, output int gear_trk,
    output int lock_clear);
  import "DPI-C" function void lcr_pll_tb_fll_inputs(
    output int fade, output int handoff_req, output int f_fll, output int handoff_step);
  import "DPI-C" function void lcr_pll_tb_expected_seq(
    output int handoff_ack, output int hold, output int stale, output int agc_restart,
    output int fll_restart);
  import "DPI-C" function int lcr_pll_tb_model_differs(input int cycle);
  import "DPI-C" function void lcr_pll_tb_explain();
  import "DPI-C" function int lcr_pll_tb_corners();
  import "DPI-C" function void lcr_pll_tb_expected_lane(
    input int lane, output int valid, output int sens, output int power, output int product);
  import "DPI-C" function void lcr_pll_tb_expected_sens_sum(output int valid, output int sens_sum);

  // shadow register order of the C side, from LOOP_CFG
  localparam integer CFG_LOOP = 0;
  localparam integer CFG_KP_ACQ = 1;
  localparam integer CFG_KI_ACQ = 2;
  localparam integer CFG_KP_TRK = 3;
  localparam integer CFG_KI_TRK = 4;
  localparam integer CFG_COMP = 5;
  localparam integer CFG_GEAR_DWELL = 6;
  localparam integer CFG_ACQ_TIMEOUT = 7;
  localparam integer CFG_UNLOCK_N = 8;
  localparam integer CFG_FADE_EXIT = 14;
  localparam integer CFG_HOLD = 15;
  localparam integer CFG_FREQ_CLAMP = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rot_valid_s5 = 1'b0;
  logic rot_first_s5 = 1'b0;
  logic rot_gap_s5 = 1'b0;
  logic rot_commit_s5 = 1'b0;
  logic [LANES*LCR_LANE_SMP_W-1:0] rot_data_s5 = '0;

  logic csr_det_linear = 1'b0;
  logic csr_fll_disable = 1'b0;
  logic [1:0] csr_gear = 2'd0;
  logic [LCR_KMANT_W-1:0] csr_kp_acq_mant = '0;
  logic [LCR_KEXP_W-1:0] csr_kp_acq_exp = '0;
  logic [LCR_KMANT_W-1:0] csr_ki_acq_mant = '0;
  logic [LCR_KEXP_W-1:0] csr_ki_acq_exp = '0;
  logic [LCR_KMANT_W-1:0] csr_kp_trk_mant = '0;
  logic [LCR_KEXP_W-1:0] csr_kp_trk_exp = '0;
  logic [LCR_KMANT_W-1:0] csr_ki_trk_mant = '0;
  logic [LCR_KEXP_W-1:0] csr_ki_trk_exp = '0;
  logic [LCR_COMPM_W-1:0] csr_comp_m = '0;
  logic [15:0] csr_gear_dwell = '0;
  logic [23:0] csr_acq_timeout = '0;
  logic [15:0] csr_unlock_n = '0;
  logic csr_enable = 1'b0;
  logic csr_reacquire = 1'b0;
  logic ing_running = 1'b0;
  logic agc_settled = 1'b0;
  logic dec_locked = 1'b0;
  logic agc_fade = 1'b0;
  logic [LCR_FREQ_W-1:0] fll_f_fll = '0;
  logic fll_handoff_req = 1'b0;
  logic [LCR_FREQ_W-1:0] fll_handoff_step = '0;
  logic [LCR_FREQ_W-1:0] csr_freq_clamp = '0;
  logic [LCR_HOLD_LIMIT_W-1:0] csr_hold_limit = '0;
  logic [15:0] csr_grace = '0;

  wire [LCR_PHASE_W-1:0] pll_delta;
  wire [LCR_NU_W-1:0] pll_nu;
  wire [LCR_STATE_W-1:0] pll_state;
  wire pll_gear_trk;
  wire pll_lock_clear;
  wire pll_handoff_ack;
  wire pll_hold;
  wire pll_stale;
  wire pll_agc_restart;
  wire pll_fll_restart;
  wire [LANES*LCR_SENS_W-1:0] pll_sens_s6;
  wire [LANES*LCR_POWER_W-1:0] pll_power_s6;
  wire [LANES*LCR_CROSS_W-1:0] pll_cross_s6;
  wire [LCR_SENS_W+$clog2(LANES)-1:0] pll_sens_sum_s7;

  lcr_pll #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_valid_s5   (rot_valid_s5),
      .rot_first_s5   (rot_first_s5),
      .rot_gap_s5     (rot_gap_s5),
      .rot_commit_s5  (rot_commit_s5),
      .rot_data_s5    (rot_data_s5),
      .csr_det_linear (csr_det_linear),
      .csr_fll_disable(csr_fll_disable),
      .csr_gear       (csr_gear),
      .csr_kp_acq_mant(csr_kp_acq_mant),
      .csr_kp_acq_exp (csr_kp_acq_exp),
      .csr_ki_acq_mant(csr_ki_acq_mant),
      .csr_ki_acq_exp (csr_ki_acq_exp),
      .csr_kp_trk_mant(csr_kp_trk_mant),
      .csr_kp_trk_exp (csr_kp_trk_exp),
      .csr_ki_trk_mant(csr_ki_trk_mant),
      .csr_ki_trk_exp (csr_ki_trk_exp),
      .csr_comp_m     (csr_comp_m),
      .csr_gear_dwell (csr_gear_dwell),
      .csr_acq_timeout(csr_acq_timeout),
      .csr_unlock_n   (csr_unlock_n),
      .csr_enable     (csr_enable),
      .csr_reacquire  (csr_reacquire),
      .ing_running    (ing_running),
      .agc_settled    (agc_settled),
      .dec_locked     (dec_locked),
      .agc_fade       (agc_fade),
      .fll_f_fll      (fll_f_fll),
      .fll_handoff_req(fll_handoff_req),
      .fll_handoff_step(fll_handoff_step),
      .csr_freq_clamp (csr_freq_clamp),
      .csr_hold_limit (csr_hold_limit),
      .csr_grace      (csr_grace),
      .pll_delta      (pll_delta),
      .pll_nu         (pll_nu),
      .pll_state      (pll_state),
      .pll_gear_trk   (pll_gear_trk),
      .pll_lock_clear (pll_lock_clear),
      .pll_handoff_ack(pll_handoff_ack),
      .pll_hold       (pll_hold),
      .pll_stale      (pll_stale),
      .pll_agc_restart(pll_agc_restart),
      .pll_fll_restart(pll_fll_restart),
      .pll_sens_s6    (pll_sens_s6),
      .pll_power_s6   (pll_power_s6),
      .pll_cross_s6   (pll_cross_s6),
      .pll_sens_sum_s7(pll_sens_sum_s7)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  int cycles = 500000;
  int seed = 1;

  // watchdog
  int edges = 0;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > cycles + 100) begin
      $display("FAIL watchdog: %0d clocks without the run finishing", edges);
      $fatal(1, "watchdog");
    end
  end

  // inputs of the next cycle, from the C side
  task automatic apply_inputs();
    int reset_value, valid, first, gap, commit, enable, reacquire, running, settled, locked;
    int loop_cfg, kp_acq, ki_acq, kp_trk, ki_trk, comp, dwell, timeout, unlock_n, lane;
    int fade, handoff_req, f_fll, handoff_step, fade_exit, hold;

    lcr_pll_tb_controls(reset_value, valid, first, gap, commit, enable, reacquire, running,
                        settled, locked);
    rst_n = reset_value[0];
    rot_valid_s5 = valid[0];
    rot_first_s5 = first[0];
    rot_gap_s5 = gap[0];
    rot_commit_s5 = commit[0];
    csr_enable = enable[0];
    csr_reacquire = reacquire[0];
    ing_running = running[0];
    agc_settled = settled[0];
    dec_locked = locked[0];
    for (int k = 0; k < LANES; k++) begin
      lane = lcr_pll_tb_lane(k);
      rot_data_s5[k*LCR_LANE_SMP_W+:LCR_LANE_SMP_W] = lane[LCR_LANE_SMP_W-1:0];
    end

    loop_cfg = lcr_pll_tb_shadow(CFG_LOOP);
    kp_acq = lcr_pll_tb_shadow(CFG_KP_ACQ);
    ki_acq = lcr_pll_tb_shadow(CFG_KI_ACQ);
    kp_trk = lcr_pll_tb_shadow(CFG_KP_TRK);
    ki_trk = lcr_pll_tb_shadow(CFG_KI_TRK);
    csr_det_linear = loop_cfg[LCR_LOOP_DET_LINEAR];
    csr_fll_disable = loop_cfg[LCR_LOOP_FLL_DISABLE];
    csr_gear = loop_cfg[LCR_LOOP_GEAR_LSB+:2];
    csr_kp_acq_mant = kp_acq[LCR_K_MANT_LSB+:LCR_KMANT_W];
    csr_kp_acq_exp = kp_acq[LCR_K_EXP_LSB+:LCR_KEXP_W];
    csr_ki_acq_mant = ki_acq[LCR_K_MANT_LSB+:LCR_KMANT_W];
    csr_ki_acq_exp = ki_acq[LCR_K_EXP_LSB+:LCR_KEXP_W];
    csr_kp_trk_mant = kp_trk[LCR_K_MANT_LSB+:LCR_KMANT_W];
    csr_kp_trk_exp = kp_trk[LCR_K_EXP_LSB+:LCR_KEXP_W];
    csr_ki_trk_mant = ki_trk[LCR_K_MANT_LSB+:LCR_KMANT_W];
    csr_ki_trk_exp = ki_trk[LCR_K_EXP_LSB+:LCR_KEXP_W];
    comp = lcr_pll_tb_shadow(CFG_COMP);
    dwell = lcr_pll_tb_shadow(CFG_GEAR_DWELL);
    timeout = lcr_pll_tb_shadow(CFG_ACQ_TIMEOUT);
    unlock_n = lcr_pll_tb_shadow(CFG_UNLOCK_N);
    csr_comp_m = comp[LCR_COMPM_W-1:0];
    csr_gear_dwell = dwell[15:0];
    csr_acq_timeout = timeout[23:0];
    csr_unlock_n = unlock_n[15:0];

    lcr_pll_tb_fll_inputs(fade, handoff_req, f_fll, handoff_step);
    agc_fade = fade[0];
    fll_handoff_req = handoff_req[0];
    fll_f_fll = f_fll;
    fll_handoff_step = handoff_step;
    fade_exit = lcr_pll_tb_shadow(CFG_FADE_EXIT);
    hold = lcr_pll_tb_shadow(CFG_HOLD);
    csr_grace = fade_exit[LCR_GRACE_LSB+:16];
    csr_hold_limit = hold[LCR_HOLD_LIMIT_W-1:0];
    csr_freq_clamp = lcr_pll_tb_shadow(CFG_FREQ_CLAMP);
  endtask

  // The acknowledge is combinational, so it is compared before the edge that takes it.
  task automatic check_ack();
    int handoff_ack, hold, stale, agc_restart, fll_restart;

    lcr_pll_tb_expected_seq(handoff_ack, hold, stale, agc_restart, fll_restart);
    if (pll_handoff_ack !== handoff_ack[0]) begin
      $display("MISMATCH cycle %0d pll_handoff_ack expected %0d observed %0d", cycle,
               handoff_ack, pll_handoff_ack);
      lcr_pll_tb_explain();
      $display("FAIL seed %0d at cycle %0d", seed, cycle);
      $fatal(1, "lcr_pll differs from the reference");
    end
  endtask

  // one line per differing output, then stop
  task automatic check_outputs();
    longint delta, nu;
    int state, gear_trk, lock_clear, handoff_ack, hold, stale, agc_restart, fll_restart;
    bit bad = 1'b0;

    lcr_pll_tb_expected(delta, nu, state, gear_trk, lock_clear);
    if (pll_delta !== delta[31:0]) begin
      $display("MISMATCH cycle %0d pll_delta expected 0x%08h observed 0x%08h", cycle, delta[31:0],
               pll_delta);
      bad = 1'b1;
    end
    if (pll_nu !== nu[47:0]) begin
      $display("MISMATCH cycle %0d pll_nu expected 0x%012h observed 0x%012h", cycle, nu[47:0],
               pll_nu);
      bad = 1'b1;
    end
    if (pll_state !== state[2:0]) begin
      $display("MISMATCH cycle %0d pll_state expected %0d observed %0d", cycle, state, pll_state);
      bad = 1'b1;
    end
    if (pll_gear_trk !== gear_trk[0]) begin
      $display("MISMATCH cycle %0d pll_gear_trk expected %0d observed %0d", cycle, gear_trk,
               pll_gear_trk);
      bad = 1'b1;
    end
    if (pll_lock_clear !== lock_clear[0]) begin
      $display("MISMATCH cycle %0d pll_lock_clear expected %0d observed %0d", cycle, lock_clear,
               pll_lock_clear);
      bad = 1'b1;
    end
    lcr_pll_tb_expected_seq(handoff_ack, hold, stale, agc_restart, fll_restart);
    if (pll_hold !== hold[0]) begin
      $display("MISMATCH cycle %0d pll_hold expected %0d observed %0d", cycle, hold, pll_hold);
      bad = 1'b1;
    end
    if (pll_stale !== stale[0]) begin
      $display("MISMATCH cycle %0d pll_stale expected %0d observed %0d", cycle, stale, pll_stale);
      bad = 1'b1;
    end
    if (pll_agc_restart !== agc_restart[0]) begin
      $display("MISMATCH cycle %0d pll_agc_restart expected %0d observed %0d", cycle,
               agc_restart, pll_agc_restart);
      bad = 1'b1;
    end
    if (pll_fll_restart !== fll_restart[0]) begin
      $display("MISMATCH cycle %0d pll_fll_restart expected %0d observed %0d", cycle,
               fll_restart, pll_fll_restart);
      bad = 1'b1;
    end
    for (int k = 0; k < LANES; k++) begin
      int valid, sens, power, product;
      lcr_pll_tb_expected_lane(k, valid, sens, power, product);
      if (valid != 0
          && (pll_sens_s6[k*LCR_SENS_W+:LCR_SENS_W] !== sens[LCR_SENS_W-1:0]
              || pll_power_s6[k*LCR_POWER_W+:LCR_POWER_W] !== power[LCR_POWER_W-1:0]
              || pll_cross_s6[k*LCR_CROSS_W+:LCR_CROSS_W] !== product[LCR_CROSS_W-1:0])) begin
        $display("MISMATCH cycle %0d lane %0d s/b/c expected %0d/%0d/%0d observed 0x%0h/0x%0h/0x%0h",
                 cycle, k, sens, power, product, pll_sens_s6[k*LCR_SENS_W+:LCR_SENS_W],
                 pll_power_s6[k*LCR_POWER_W+:LCR_POWER_W],
                 pll_cross_s6[k*LCR_CROSS_W+:LCR_CROSS_W]);
        bad = 1'b1;
        break;
      end
    end
    begin
      int valid, sens_sum;
      lcr_pll_tb_expected_sens_sum(valid, sens_sum);
      if (valid != 0 && pll_sens_sum_s7 !== sens_sum[LCR_SENS_W+$clog2(LANES)-1:0]) begin
        $display("MISMATCH cycle %0d pll_sens_sum_s7 expected %0d observed %0d", cycle, sens_sum,
                 $signed(pll_sens_sum_s7));
        bad = 1'b1;
      end
    end
    if (!bad && lcr_pll_tb_model_differs(cycle) != 0) begin
      $display("FAIL: the model's lcr_pll step differs from the reference in cycle %0d", cycle);
      bad = 1'b1;
    end
    if (bad) begin
      lcr_pll_tb_explain();
      $display("FAIL seed %0d at cycle %0d", seed, cycle);
      $fatal(1, "lcr_pll differs from the reference");
    end
  endtask

  initial begin
    int missed;

    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    $display("lcr_pll unit test, seed %0d, %0d cycles, %0d lanes", seed, cycles, LANES);
    lcr_pll_tb_start(LANES, seed, cycles);

    lcr_pll_tb_next();
    apply_inputs();
    #1 check_ack();
    for (cycle = 1; cycle < cycles; cycle++) begin
      @(negedge clk);
      check_outputs();
      lcr_pll_tb_next();
      apply_inputs();
      #1 check_ack();
    end
    @(negedge clk);
    check_outputs();

    missed = lcr_pll_tb_corners();
    if (missed != 0) begin
      $display("FAIL seed %0d: %0d corners never reached", seed, missed);
      $fatal(1, "corners not reached");
    end
    $display("PASS seed %0d, %0d cycles compared", seed, cycles);
    $finish;
  end

endmodule
