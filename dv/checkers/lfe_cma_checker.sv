// Assertions on the live taps, the mode rules, the singularity pulse, the flag and the gate

module lfe_cma_checker (
    input         clk,
    input         rst_n,
    input         ing_commit_s2,
    input [  1:0] mode_next,
    input         gate_pol,
    input [  2:0] seq_state,
    input         seq_hold,
    input         seq_tap_init,
    input         seq_gate_clear,
    input         tim_locked,
    input [ 11:0] lvl_tap0,
    input         lvl_y_gt_x,
    input [ 95:0] csr_taps,
    input [ 95:0] cma_taps,
    input [  1:0] cma_mode,
    input         cma_converged,
    input         cma_converged_rise,
    input         cma_gate_open,
    input         cma_singular,
    input         stats_clear,
    input         stats_update,
    input [  3:0] conv_sh_active,
    input [ 19:0] q_x,
    input [ 19:0] q_y,
    input [383:0] ref_row_x_s5,
    input [383:0] ref_row_y_s5
);

  localparam logic [1:0] SINGLE = 2'd0;
  localparam logic [1:0] DUAL = 2'd1;
  localparam logic [1:0] FROZEN = 2'd2;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_T_TRACK = 3'd3;

  // Set from the first clock after reset release, so that no check looks back past a reset.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
    end
  end

  logic signed [11:0] a_i, a_q, b_i, b_q, c_i, c_q, d_i, d_q;
  assign {d_q, d_i, c_q, c_i, b_q, b_i, a_q, a_i} = cma_taps;

  // taps loaded from the CSR, with -2048 taken as -2047
  function automatic logic [95:0] clamp_taps(input logic [95:0] taps);
    for (int part = 0; part < 8; part++) begin
      clamp_taps[12*part+:12] = taps[12*part+:12] == 12'h800 ? 12'h801 : taps[12*part+:12];
    end
  endfunction

  // starting X row, a and b, with -2048 taken as -2047
  wire [11:0] tap0 = lvl_tap0 == 12'h800 ? 12'h801 : lvl_tap0;
  wire [47:0] identity = {12'd0, 12'd0, 12'd0, tap0};
  wire [47:0] swapped = {12'd0, tap0, 12'd0, 12'd0};

  // average updates since the last clear, for the flag hold-off
  int unsigned updates;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updates <= 0;
    end else if (stats_clear) begin
      updates <= 0;
    end else if (stats_update) begin
      updates <= updates + 1;
    end
  end

  // The cross products of the gradient are 14 bits wide, which holds only while the
  // reference stays within +-511 and the weighted inputs within +-2044.
  function automatic logic parts_within(input logic [383:0] parts, input int width, input int count,
                                        input int limit);
    int value;
    parts_within = 1'b1;
    for (int part = 0; part < count; part++) begin
      value = int'((parts >> (width * part)) & ((384'd1 << width) - 1));
      if (value >= (1 << (width - 1))) value -= 1 << width;
      if (value > limit || value < -limit) parts_within = 1'b0;
    end
  endfunction

  // a clock whose edge may move the taps for a reason other than adaptation
  wire tap_event = ing_commit_s2 || seq_state == ST_IDLE || seq_tap_init;

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // tap range and the SINGLE complement
  a_tap_range: assert property (@(posedge clk) disable iff (!rst_n)
    a_i != -12'sd2048 && a_q != -12'sd2048 && b_i != -12'sd2048 && b_q != -12'sd2048 &&
    c_i != -12'sd2048 && c_q != -12'sd2048 && d_i != -12'sd2048 && d_q != -12'sd2048);

  a_single_complement: assert property (@(posedge clk) disable iff (!rst_n)
    cma_mode == SINGLE |-> c_i == -b_i && c_q == b_q && d_i == a_i && d_q == -a_q);

  // taps held in FROZEN and in HOLDOVER
  a_frozen_hold: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(cma_mode) == FROZEN && !$past(tap_event) |-> $stable(cma_taps));

  a_holdover_hold: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(seq_hold) && !$past(tap_event) |-> $stable(cma_taps));

  // loads
  a_idle_clear: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(seq_state) == ST_IDLE |-> cma_taps == 96'd0);

  a_start_taps: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(seq_tap_init) && $past(seq_state) != ST_IDLE |->
      cma_taps[47:0] == ($past(lvl_y_gt_x) ? $past(swapped) : $past(identity)));

  a_frozen_load: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(ing_commit_s2) && $past(mode_next) == FROZEN &&
      $past(seq_state) != ST_IDLE && !$past(seq_tap_init) |->
      cma_taps == clamp_taps($past(csr_taps)));

  a_mode_at_commit: assert property (@(posedge clk) disable iff (!rst_n)
    armed && cma_mode != $past(cma_mode) |-> $past(ing_commit_s2));

  // singularity pulse
  a_singular_dual: assert property (@(posedge clk) disable iff (!rst_n)
    cma_singular |-> cma_mode == DUAL);

  a_singular_complement: assert property (@(posedge clk) disable iff (!rst_n)
    cma_singular |-> c_i == -b_i && c_q == b_q && d_i == a_i && d_q == -a_q);

  a_singular_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    cma_singular |=> !cma_singular);

  // convergence flag
  a_converged_rise: assert property (@(posedge clk) disable iff (!rst_n)
    armed |-> cma_converged_rise == (cma_converged && !$past(cma_converged)));

  // The rise of block n follows its edge 10, and its update count and CONV_SH are those of
  // the cycle after its edge 8, two clocks back.
  a_converged_hold_off: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(armed, 2) && cma_converged_rise |->
      $past(updates, 2) >= (32'd1 << $past(conv_sh_active, 2)));

  // separation reference and weighted inputs
  a_reference_range: assert property (@(posedge clk) disable iff (!rst_n)
    parts_within({364'd0, q_y}, 10, 2, 511) && parts_within({364'd0, q_x}, 10, 2, 511));

  a_weighted_range: assert property (@(posedge clk) disable iff (!rst_n)
    parts_within(ref_row_x_s5, 12, 32, 2044) && parts_within(ref_row_y_s5, 12, 32, 2044));

  // output gate
  a_gate_open_cause: assert property (@(posedge clk) disable iff (!rst_n)
    armed && cma_gate_open && !$past(cma_gate_open) |->
      $past(tim_locked) && $past(seq_state) == ST_T_TRACK && !$past(seq_gate_clear) &&
      ($past(cma_converged) || !$past(gate_pol)));

  a_gate_latched: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(cma_gate_open) && !cma_gate_open |-> $past(seq_gate_clear));

  a_gate_clear: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(seq_gate_clear) |-> !cma_gate_open);

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
