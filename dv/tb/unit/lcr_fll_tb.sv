// Unit testbench of lcr_fll, checked every clock against the model's FLL

module lcr_fll_tb;

  `include "lcr_defs.vh"
  `include "lcr_regs.vh"

  parameter integer LANES = 32;

  import "DPI-C" function int lcr_fll_tb_start(input int lanes, input int seed,
                                               input int stats_windows,
                                               input int control_segments,
                                               input int control_clocks);
  import "DPI-C" function int lcr_fll_tb_next();
  import "DPI-C" function void lcr_fll_tb_controls(
    output int rst_n, output int valid, output int gap, output int commit, output int state,
    output int ack, output int restart);
  import "DPI-C" function longint lcr_fll_tb_nu();
  import "DPI-C" function int lcr_fll_tb_lane(input int lane);
  import "DPI-C" function void lcr_fll_tb_config(output int fll_cfg, output int thresh,
                                                 output int clamp);
  import "DPI-C" function void lcr_fll_tb_expected(
    output int f_fll, output int req, output int step, output int estimate, output int update);
  import "DPI-C" function void lcr_fll_tb_observe(input int differs, input int update,
                                                  input int estimate);
  import "DPI-C" function int lcr_fll_tb_mismatch_budget();
  import "DPI-C" function void lcr_fll_tb_explain();
  import "DPI-C" function int lcr_fll_tb_finish(input int cycles);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rot_valid_s5 = 1'b0;
  logic rot_gap_s5 = 1'b0;
  logic rot_commit_s5 = 1'b0;
  logic [LANES*LCR_LANE_SMP_W-1:0] rot_data_s5 = '0;

  logic [3:0] csr_fll_win_first = '0;
  logic [3:0] csr_fll_win = '0;
  logic [3:0] csr_fll_gain_sh = '0;
  logic [3:0] csr_fll_handoff_n = '0;
  logic [7:0] csr_fll_gate = '0;
  logic [LCR_FREQ_W-1:0] csr_fll_thresh = '0;
  logic [LCR_FREQ_W-1:0] csr_freq_clamp = '0;

  logic [LCR_STATE_W-1:0] pll_state = LCR_ST_IDLE;
  logic [LCR_NU_W-1:0] pll_nu = '0;
  logic pll_handoff_ack = 1'b0;
  logic pll_fll_restart = 1'b0;

  wire [LCR_FREQ_W-1:0] fll_f_fll;
  wire fll_handoff_req;
  wire [LCR_FREQ_W-1:0] fll_handoff_step;
  wire [LCR_FREQ_W-1:0] fll_estimate;
  wire fll_update;

  lcr_fll #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rot_valid_s5     (rot_valid_s5),
      .rot_gap_s5       (rot_gap_s5),
      .rot_commit_s5    (rot_commit_s5),
      .rot_data_s5      (rot_data_s5),
      .csr_fll_win_first(csr_fll_win_first),
      .csr_fll_win      (csr_fll_win),
      .csr_fll_gain_sh  (csr_fll_gain_sh),
      .csr_fll_handoff_n(csr_fll_handoff_n),
      .csr_fll_gate     (csr_fll_gate),
      .csr_fll_thresh   (csr_fll_thresh),
      .csr_freq_clamp   (csr_freq_clamp),
      .pll_state        (pll_state),
      .pll_nu           (pll_nu),
      .pll_handoff_ack  (pll_handoff_ack),
      .pll_fll_restart  (pll_fll_restart),
      .fll_f_fll        (fll_f_fll),
      .fll_handoff_req  (fll_handoff_req),
      .fll_handoff_step (fll_handoff_step),
      .fll_estimate     (fll_estimate),
      .fll_update       (fll_update)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  int seed = 1;
  int stats_windows = 0;
  int control_segments = 4;
  int control_clocks = 20000;

  task automatic apply_inputs();
    int reset_value, valid, gap, commit, state, ack, restart, lane, fll_cfg, thresh, clamp;

    lcr_fll_tb_controls(reset_value, valid, gap, commit, state, ack, restart);
    rst_n = reset_value[0];
    rot_valid_s5 = valid[0];
    rot_gap_s5 = gap[0];
    rot_commit_s5 = commit[0];
    pll_state = state[LCR_STATE_W-1:0];
    pll_handoff_ack = ack[0];
    pll_fll_restart = restart[0];
    pll_nu = lcr_fll_tb_nu();
    for (int k = 0; k < LANES; k++) begin
      lane = lcr_fll_tb_lane(k);
      rot_data_s5[k*LCR_LANE_SMP_W+:LCR_LANE_SMP_W] = lane[LCR_LANE_SMP_W-1:0];
    end

    lcr_fll_tb_config(fll_cfg, thresh, clamp);
    csr_fll_win_first = fll_cfg[LCR_FLL_WIN_FIRST_LSB+:4];
    csr_fll_win = fll_cfg[LCR_FLL_WIN_LSB+:4];
    csr_fll_gain_sh = fll_cfg[LCR_FLL_GAIN_SH_LSB+:4];
    csr_fll_handoff_n = fll_cfg[LCR_FLL_HANDOFF_N_LSB+:4];
    csr_fll_gate = fll_cfg[LCR_FLL_GATE_LSB+:8];
    csr_fll_thresh = thresh;
    csr_freq_clamp = clamp;
  endtask

  task automatic compare(string name, logic [31:0] expected, logic [31:0] observed,
                         inout bit bad);
    if (observed !== expected) begin
      if (lcr_fll_tb_mismatch_budget() != 0)
        $display("MISMATCH cycle %0d %s expected 0x%08h observed 0x%08h", cycle, name, expected,
                 observed);
      bad = 1'b1;
    end
  endtask

  task automatic check_outputs();
    int f_fll, req, step, estimate, update;
    bit bad = 1'b0;

    lcr_fll_tb_expected(f_fll, req, step, estimate, update);
    compare("fll_f_fll", f_fll, fll_f_fll, bad);
    compare("fll_handoff_req", req, {31'd0, fll_handoff_req}, bad);
    // the step has a value only while a request carries it
    if (req != 0) compare("fll_handoff_step", step, fll_handoff_step, bad);
    compare("fll_estimate", estimate, fll_estimate, bad);
    compare("fll_update", update, {31'd0, fll_update}, bad);
    if (bad && lcr_fll_tb_mismatch_budget() != 0) lcr_fll_tb_explain();
    lcr_fll_tb_observe(int'(bad), int'(fll_update === 1'b1), fll_estimate);
  endtask

  initial begin
    int failed;

    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("STATS_WINDOWS=%d", stats_windows));
    void'($value$plusargs("CONTROL_SEGMENTS=%d", control_segments));
    void'($value$plusargs("CONTROL_CLOCKS=%d", control_clocks));
    $display("lcr_fll unit test, seed %0d, %0d lanes", seed, LANES);
    if (lcr_fll_tb_start(LANES, seed, stats_windows, control_segments, control_clocks) == 0) begin
      $display("FAIL fll_setup: the model or the run plan could not be made");
      $fatal(1, "setup");
    end

    void'(lcr_fll_tb_next());
    apply_inputs();
    forever begin
      @(negedge clk);
      check_outputs();
      cycle++;
      if (lcr_fll_tb_next() == 0) break;
      apply_inputs();
    end

    failed = lcr_fll_tb_finish(cycle);
    $display("DONE seed %0d, %0d clocks, %0d checks failed", seed, cycle, failed);
    if (failed != 0) $fatal(1, "lcr_fll checks failed");
    $finish;
  end

endmodule
