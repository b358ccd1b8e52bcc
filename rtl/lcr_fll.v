// Frequency-locked loop. Every lane multiplies its reduced sample by the conjugate of its
// predecessor at edge 6, edge 7 sums the squared pair products in groups of lanes, and in
// the FLL state edge 8 adds the groups of the slot into a window. A full window is solved
// by a CORDIC and its estimate, written 20 clocks later, either steps f_fll or becomes the
// hand-off request that lcr_pll takes over into its integrator.

module lcr_fll (
    clk,
    rst_n,
    rot_valid_s5,
    rot_gap_s5,
    rot_commit_s5,
    rot_data_s5,
    csr_fll_win_first,
    csr_fll_win,
    csr_fll_gain_sh,
    csr_fll_handoff_n,
    csr_fll_gate,
    csr_fll_thresh,
    csr_freq_clamp,
    pll_state,
    pll_nu,
    pll_handoff_ack,
    pll_fll_restart,
    fll_f_fll,
    fll_handoff_req,
    fll_handoff_step,
    fll_estimate,
    fll_update
);

  parameter LANES = 32;

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FIELD_W = 4;
  localparam integer GATE_W = 8;
  localparam integer CFG_W = 4 * FIELD_W + GATE_W;
  localparam integer RED_W = 2 * LCR_FLL_SMP_W;
  localparam integer SQUARE_W = 2 * LCR_FLL_PAIR_W - 3;
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer GROUP_BITS = (LANE_BITS < 3) ? LANE_BITS : 3;
  localparam integer GROUPS = 1 << (LANE_BITS - GROUP_BITS);
  localparam integer GROUP_LANES = 1 << GROUP_BITS;
  localparam integer GROUP_W = SQUARE_W + GROUP_BITS;
  localparam integer COUNT_W = (1 << FIELD_W) - LANE_BITS;
  localparam integer TIMER_W = 5;
  localparam integer EST_SHIFT = LCR_FREQ_W - LCR_FLL_ANGLE_W;
  localparam integer STEP_PRE_W = LCR_FREQ_W + 1;
  localparam integer SUM_W = LCR_FREQ_W + 2;
  localparam integer NU_HI_LSB = LCR_NU_W - LCR_FREQ_W;

  localparam integer DUE_INDEX = LCR_FLL_SOLVE_CLOCKS - 1;
  localparam integer PREP_INDEX = DUE_INDEX - 1;
  localparam integer LAST_INDEX = LCR_FLL_SOLVE_CLOCKS + LCR_FLL_GUARD_CLOCKS - 2;

  localparam [TIMER_W-1:0] PREP_CLOCK = PREP_INDEX[TIMER_W-1:0];
  localparam [TIMER_W-1:0] DUE_CLOCK = DUE_INDEX[TIMER_W-1:0];
  localparam [TIMER_W-1:0] LAST_CLOCK = LAST_INDEX[TIMER_W-1:0];
  localparam [FIELD_W:0] LANE_BITS_FIELD = LANE_BITS[FIELD_W:0];
  localparam [COUNT_W-1:0] ONE_SLOT = 1;
  localparam [FIELD_W-1:0] HANDOFF_COUNT_MAX = {FIELD_W{1'b1}};

  localparam [CFG_W-1:0] RST_CFG = LCR_RST_FLL_CFG[CFG_W-1:0];

  input clk;
  input rst_n;
  input rot_valid_s5;
  input rot_gap_s5;
  input rot_commit_s5;
  input [LANES*LCR_LANE_SMP_W-1:0] rot_data_s5;
  input [FIELD_W-1:0] csr_fll_win_first;
  input [FIELD_W-1:0] csr_fll_win;
  input [FIELD_W-1:0] csr_fll_gain_sh;
  input [FIELD_W-1:0] csr_fll_handoff_n;
  input [GATE_W-1:0] csr_fll_gate;
  input [LCR_FREQ_W-1:0] csr_fll_thresh;
  input [LCR_FREQ_W-1:0] csr_freq_clamp;
  input [LCR_STATE_W-1:0] pll_state;
  // Only the integrator bits at and above the frequency LSB enter the clamp.
  /* verilator lint_off UNUSEDSIGNAL */
  input [LCR_NU_W-1:0] pll_nu;
  /* verilator lint_on UNUSEDSIGNAL */
  input pll_handoff_ack;
  input pll_fll_restart;
  output reg [LCR_FREQ_W-1:0] fll_f_fll;
  output reg fll_handoff_req;
  output reg [LCR_FREQ_W-1:0] fll_handoff_step;
  output reg [LCR_FREQ_W-1:0] fll_estimate;
  output reg fll_update;

  // slot sideband
  reg fll_valid_s6;
  reg fll_gap_s6;
  reg fll_commit_s6;
  reg fll_valid_s7;
  reg fll_gap_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s6  <= 1'b0;
      fll_gap_s6    <= 1'b0;
      fll_commit_s6 <= 1'b0;
      fll_valid_s7  <= 1'b0;
      fll_gap_s7    <= 1'b0;
    end else begin
      fll_valid_s6  <= rot_valid_s5;
      fll_gap_s6    <= rot_gap_s5;
      fll_commit_s6 <= rot_commit_s5;
      fll_valid_s7  <= fll_valid_s6;
      fll_gap_s7    <= fll_gap_s6;
    end
  end

  // lane pairs
  wire [LANES*RED_W-1:0] fll_reduced;
  wire [LANES*SQUARE_W-1:0] fll_re_sq;
  wire [LANES*SQUARE_W-1:0] fll_im_sq;
  wire [LANES*SQUARE_W-1:0] fll_sum_sq;
  reg [RED_W-1:0] fll_tail_s6;

  genvar pair;
  generate
    for (pair = 0; pair < LANES; pair = pair + 1) begin : g_pair
      if (pair == 0) begin : g_head
        lcr_fll_pair u_pair (
            .clk             (clk),
            .rst_n           (rst_n),
            .rot_lane_s5     (rot_data_s5[0+:LCR_LANE_SMP_W]),
            .fll_pred        (fll_tail_s6),
            .fll_pred_counted(fll_valid_s6),
            .fll_reduced     (fll_reduced[0+:RED_W]),
            .fll_re_sq       (fll_re_sq[0+:SQUARE_W]),
            .fll_im_sq       (fll_im_sq[0+:SQUARE_W]),
            .fll_sum_sq      (fll_sum_sq[0+:SQUARE_W])
        );
      end else begin : g_rest
        lcr_fll_pair u_pair (
            .clk             (clk),
            .rst_n           (rst_n),
            .rot_lane_s5     (rot_data_s5[pair*LCR_LANE_SMP_W+:LCR_LANE_SMP_W]),
            .fll_pred        (fll_reduced[(pair-1)*RED_W+:RED_W]),
            .fll_pred_counted(1'b1),
            .fll_reduced     (fll_reduced[pair*RED_W+:RED_W]),
            .fll_re_sq       (fll_re_sq[pair*SQUARE_W+:SQUARE_W]),
            .fll_im_sq       (fll_im_sq[pair*SQUARE_W+:SQUARE_W]),
            .fll_sum_sq      (fll_sum_sq[pair*SQUARE_W+:SQUARE_W])
        );
      end
    end
  endgenerate

  // Lane N - 1 of every slot is kept, valid or not, as the predecessor of the next
  // slot's lane 0. fll_valid_s6 says whether that pair counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_tail_s6 <= {RED_W{1'b0}};
    end else begin
      fll_tail_s6 <= fll_reduced[(LANES-1)*RED_W+:RED_W];
    end
  end

  // group sums
  // Edge 7 holds A, B and C, the sums of Re u^2, Im u^2 and (Re u + Im u)^2 over groups
  // of eight lanes, three trees of unsigned squares in place of a product per lane for
  // 2 Re u Im u. Edge 8 forms ZRb = A - B, ZMb = A + B and ZIb = C - A - B inside the
  // window add, so neither clock carries a whole 32-lane tree.
  wire [GROUPS*GROUP_W-1:0] fll_re_s7;
  wire [GROUPS*GROUP_W-1:0] fll_im_s7;
  wire [GROUPS*GROUP_W-1:0] fll_sum_s7;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      lcr_fll_group #(
          .GROUP_LANES(GROUP_LANES)
      ) u_group (
          .clk       (clk),
          .rst_n     (rst_n),
          .fll_re_sq (fll_re_sq[group*GROUP_LANES*SQUARE_W+:GROUP_LANES*SQUARE_W]),
          .fll_im_sq (fll_im_sq[group*GROUP_LANES*SQUARE_W+:GROUP_LANES*SQUARE_W]),
          .fll_sum_sq(fll_sum_sq[group*GROUP_LANES*SQUARE_W+:GROUP_LANES*SQUARE_W]),
          .fll_re_s7 (fll_re_s7[group*GROUP_W+:GROUP_W]),
          .fll_im_s7 (fll_im_s7[group*GROUP_W+:GROUP_W]),
          .fll_sum_s7(fll_sum_s7[group*GROUP_W+:GROUP_W])
      );
    end
  endgenerate

  // active copies
  // The copies load as the marker leaves edge 6, a clock early, so that the s7 values sit
  // in registers and the update can read the next clock's values ahead. The CSR holds
  // every shadow register while a commit is in flight, so the early load sees the same
  // values as the marker's own s7 clock.
  wire [LCR_FREQ_W-1:0] fll_thresh_next_s7;
  wire [LCR_FREQ_W-1:0] fll_clamp_s7;

  // Each group is read through one of its two views, or the settings through the view
  // that their clock needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] fll_cfg_s7;
  wire [CFG_W-1:0] fll_cfg_next_s7;
  wire [LCR_FREQ_W-1:0] fll_thresh_s7;
  wire [LCR_FREQ_W-1:0] fll_clamp_next_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  lcr_commit_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RST_CFG)
  ) u_cfg_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(fll_commit_s6),
      .shadow({csr_fll_gate, csr_fll_handoff_n, csr_fll_gain_sh, csr_fll_win, csr_fll_win_first}),
      .active(fll_cfg_s7),
      .used  (fll_cfg_next_s7)
  );

  lcr_commit_reg #(
      .WIDTH      (LCR_FREQ_W),
      .RESET_VALUE(LCR_RST_FLL_THRESH)
  ) u_thresh_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(fll_commit_s6),
      .shadow(csr_fll_thresh),
      .active(fll_thresh_s7),
      .used  (fll_thresh_next_s7)
  );

  lcr_commit_reg #(
      .WIDTH      (LCR_FREQ_W),
      .RESET_VALUE(LCR_RST_FREQ_CLAMP)
  ) u_clamp_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(fll_commit_s6),
      .shadow(csr_freq_clamp),
      .active(fll_clamp_s7),
      .used  (fll_clamp_next_s7)
  );

  wire [FIELD_W-1:0] fll_win_first_s7 = fll_cfg_s7[LCR_FLL_WIN_FIRST_LSB+:FIELD_W];
  wire [FIELD_W-1:0] fll_win_s7 = fll_cfg_s7[LCR_FLL_WIN_LSB+:FIELD_W];
  wire [FIELD_W-1:0] fll_handoff_n_s7 = fll_cfg_s7[LCR_FLL_HANDOFF_N_LSB+:FIELD_W];
  wire [FIELD_W-1:0] fll_gain_sh_next_s7 = fll_cfg_next_s7[LCR_FLL_GAIN_SH_LSB+:FIELD_W];
  wire [GATE_W-1:0] fll_gate_next_s7 = fll_cfg_next_s7[LCR_FLL_GATE_LSB+:GATE_W];

  // loop state
  wire fll_idle = (pll_state == LCR_ST_IDLE);
  wire fll_running = (pll_state == LCR_ST_FLL);

  reg fll_first;
  reg fll_solve_first;
  reg fll_solving;
  reg [TIMER_W-1:0] fll_solve_clock;
  reg [COUNT_W-1:0] fll_count;

  // window
  // The restart edge already adds its own slot, as the first of a fresh first window,
  // whatever solve or request it cancels.
  wire fll_first_window = fll_first || pll_fll_restart;

  // A window is 2^W / N slots, at least one.
  wire [FIELD_W:0] fll_win_bits = {1'b0, fll_first_window ? fll_win_first_s7 : fll_win_s7};
  wire [FIELD_W:0] fll_win_excess = fll_win_bits - LANE_BITS_FIELD;
  wire [COUNT_W-1:0] fll_window_slots =
      (fll_win_bits > LANE_BITS_FIELD) ? (ONE_SLOT << fll_win_excess) : ONE_SLOT;

  wire fll_accumulate = fll_valid_s7 && fll_running &&
      (pll_fll_restart || (!fll_handoff_req && !fll_solving));
  wire fll_fresh = (fll_count == {COUNT_W{1'b0}}) || fll_gap_s7 || pll_fll_restart;
  wire [COUNT_W-1:0] fll_count_next = fll_fresh ? ONE_SLOT : fll_count + 1'b1;
  wire fll_close = fll_accumulate && (fll_count_next >= fll_window_slots);

  // window sums
  // The window sums stay in place while the window is solved, because no slot is added
  // until the solve and the guard after it are over.
  wire [LCR_FLL_ACC_W-1:0] fll_zr;
  wire [LCR_FLL_ACC_W-1:0] fll_zi;
  wire [LCR_FLL_ACC_W-1:0] fll_zm;

  lcr_fll_window #(
      .LANES(LANES)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .fll_idle       (fll_idle),
      .fll_accumulate (fll_accumulate),
      .fll_fresh      (fll_fresh),
      .pll_fll_restart(pll_fll_restart),
      .fll_re_s7      (fll_re_s7),
      .fll_im_s7      (fll_im_s7),
      .fll_sum_s7     (fll_sum_s7),
      .fll_zr         (fll_zr),
      .fll_zi         (fll_zi),
      .fll_zm         (fll_zm)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_count <= {COUNT_W{1'b0}};
    end else if (fll_idle) begin
      fll_count <= {COUNT_W{1'b0}};
    end else if (fll_accumulate) begin
      fll_count <= fll_close ? {COUNT_W{1'b0}} : fll_count_next;
    end else if (pll_fll_restart) begin
      fll_count <= {COUNT_W{1'b0}};
    end
  end

  // The first window is the first one to close after an entry, whether or not its
  // estimate is used later, so the flag drops at the close.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_first       <= 1'b1;
      fll_solve_first <= 1'b1;
    end else if (fll_idle) begin
      fll_first       <= 1'b1;
      fll_solve_first <= 1'b1;
    end else if (fll_close) begin
      fll_first       <= 1'b0;
      fll_solve_first <= fll_first_window;
    end else if (pll_fll_restart) begin
      fll_first <= 1'b1;
    end
  end

  // solve and guard
  // The solve clock counts from the edge that closed the window. The estimate is written
  // at the edge after DUE_CLOCK, and slots are added again from the edge after LAST_CLOCK.
  wire fll_due = fll_solving && (fll_solve_clock == DUE_CLOCK);
  wire fll_prep = fll_solving && (fll_solve_clock == PREP_CLOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_solving     <= 1'b0;
      fll_solve_clock <= {TIMER_W{1'b0}};
    end else if (fll_idle) begin
      fll_solving     <= 1'b0;
      fll_solve_clock <= {TIMER_W{1'b0}};
    end else if (fll_close) begin
      fll_solving     <= 1'b1;
      fll_solve_clock <= {TIMER_W{1'b0}};
    end else if (pll_fll_restart) begin
      fll_solving     <= 1'b0;
      fll_solve_clock <= {TIMER_W{1'b0}};
    end else if (fll_solving) begin
      fll_solving     <= (fll_solve_clock != LAST_CLOCK);
      fll_solve_clock <= fll_solve_clock + 1'b1;
    end
  end

  // coherence gate
  // The CORDIC takes its shift from the same |ZR| and |ZI| that the gate sums.
  wire [LCR_FLL_ACC_W-1:0] fll_mag_any;
  wire fll_coherent;

  lcr_fll_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .fll_solving    (fll_solving),
      .fll_solve_clock(fll_solve_clock),
      .fll_prep       (fll_prep),
      .fll_zr         (fll_zr),
      .fll_zi         (fll_zi),
      .fll_zm         (fll_zm),
      .fll_gate       (fll_gate_next_s7),
      .fll_mag_any    (fll_mag_any),
      .fll_coherent   (fll_coherent)
  );

  wire [LCR_FLL_ANGLE_W-1:0] fll_angle;

  lcr_fll_cordic u_cordic (
      .clk            (clk),
      .rst_n          (rst_n),
      .fll_solving    (fll_solving),
      .fll_solve_clock(fll_solve_clock),
      .fll_zr         (fll_zr),
      .fll_zi         (fll_zi),
      .fll_mag_any    (fll_mag_any),
      .fll_angle      (fll_angle)
  );

  // estimate and step
  // The clock before the update prepares the gate, the threshold compare and the step
  // with the settings that the update clock will see.
  wire signed [LCR_FREQ_W-1:0] fll_est = {fll_angle, {EST_SHIFT{1'b0}}};
  wire [LCR_FREQ_W-1:0] fll_est_mag = fll_est[LCR_FREQ_W-1] ? -fll_est : fll_est;
  wire fll_near_next = fll_est_mag < fll_thresh_next_s7;
  wire [FIELD_W-1:0] fll_gain = fll_solve_first ? {FIELD_W{1'b0}} : fll_gain_sh_next_s7;

  // rnd(est, g) is floor(est / 2^g) plus bit g - 1 of est. One spare bit below est
  // gives both from a single shift, and the bit enters the f_fll sum as a carry.
  wire signed [STEP_PRE_W-1:0] fll_step_pre = $signed({fll_est, 1'b0}) >>> fll_gain;

  reg fll_near;
  reg signed [LCR_FREQ_W-1:0] fll_step_floor;
  reg fll_step_up;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_near       <= 1'b0;
      fll_step_floor <= {LCR_FREQ_W{1'b0}};
      fll_step_up    <= 1'b0;
    end else if (fll_prep) begin
      fll_near       <= fll_near_next;
      fll_step_floor <= fll_step_pre[STEP_PRE_W-1:1];
      fll_step_up    <= fll_step_pre[0];
    end
  end

  wire [LCR_FREQ_W-1:0] fll_step = fll_step_floor + {{(LCR_FREQ_W - 1) {1'b0}}, fll_step_up};

  // clamp
  wire signed [SUM_W-1:0] fll_f_old = {{(SUM_W - LCR_FREQ_W) {fll_f_fll[LCR_FREQ_W-1]}}, fll_f_fll};
  wire signed [SUM_W-1:0] fll_f_step = {
    {(SUM_W - LCR_FREQ_W) {fll_step_floor[LCR_FREQ_W-1]}}, fll_step_floor
  };
  wire signed [SUM_W-1:0] fll_f_sum = fll_f_old + fll_f_step + {{(SUM_W - 1) {1'b0}}, fll_step_up};
  wire signed [SUM_W-1:0] fll_nu_hi = {
    {(SUM_W - LCR_FREQ_W) {pll_nu[LCR_NU_W-1]}}, pll_nu[LCR_NU_W-1:NU_HI_LSB]
  };
  wire signed [SUM_W-1:0] fll_limit = $signed({2'b00, fll_clamp_s7});
  wire signed [SUM_W-1:0] fll_f_high = fll_limit - fll_nu_hi;
  wire signed [SUM_W-1:0] fll_f_low = -fll_limit - fll_nu_hi;

  // The clamped value wraps to the register width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] fll_f_clamped =
      (fll_f_sum > fll_f_high) ? fll_f_high : (fll_f_sum < fll_f_low) ? fll_f_low : fll_f_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // update
  wire fll_apply = fll_due && fll_running && !pll_fll_restart;
  wire fll_counted = fll_apply && fll_coherent;
  reg [FIELD_W-1:0] fll_handoff_count;
  wire [FIELD_W-1:0] fll_handoff_count_next =
      !fll_near ? {FIELD_W{1'b0}} :
      (fll_handoff_count == HANDOFF_COUNT_MAX) ? HANDOFF_COUNT_MAX : fll_handoff_count + 1'b1;
  wire fll_handoff = fll_counted && (fll_handoff_count_next >= fll_handoff_n_s7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_handoff_count <= {FIELD_W{1'b0}};
      fll_estimate      <= {LCR_FREQ_W{1'b0}};
      fll_update        <= 1'b0;
    end else if (fll_idle) begin
      fll_handoff_count <= {FIELD_W{1'b0}};
      fll_estimate      <= {LCR_FREQ_W{1'b0}};
      fll_update        <= 1'b0;
    end else begin
      if (pll_fll_restart) begin
        fll_handoff_count <= {FIELD_W{1'b0}};
      end else if (fll_apply) begin
        fll_handoff_count <= fll_coherent ? fll_handoff_count_next : {FIELD_W{1'b0}};
      end
      if (fll_counted) begin
        fll_estimate <= fll_est;
      end
      fll_update <= fll_counted;
    end
  end

  // hand-off request
  // lcr_pll never acknowledges at an edge that sees the restart, so the restart can
  // drop the request and its step outright.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_handoff_req  <= 1'b0;
      fll_handoff_step <= {LCR_FREQ_W{1'b0}};
    end else if (fll_idle || pll_fll_restart) begin
      fll_handoff_req  <= 1'b0;
      fll_handoff_step <= {LCR_FREQ_W{1'b0}};
    end else if (pll_handoff_ack) begin
      fll_handoff_req <= 1'b0;
    end else if (fll_handoff) begin
      fll_handoff_req  <= 1'b1;
      fll_handoff_step <= fll_step;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_f_fll <= {LCR_FREQ_W{1'b0}};
    end else if (fll_idle || pll_handoff_ack) begin
      fll_f_fll <= {LCR_FREQ_W{1'b0}};
    end else if (fll_counted && !fll_handoff) begin
      fll_f_fll <= fll_f_clamped[LCR_FREQ_W-1:0];
    end
  end

endmodule
