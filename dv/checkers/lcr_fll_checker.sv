// Assertions on the FLL's window timing, f_fll updates and hand-off request

module lcr_fll_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] pll_state,
    input logic        fll_commit_s6,
    input logic [23:0] fll_cfg_s7,
    input logic [31:0] fll_thresh_s7,
    input logic [31:0] fll_clamp_s7,
    input logic [ 3:0] csr_fll_win_first,
    input logic [ 3:0] csr_fll_win,
    input logic [ 3:0] csr_fll_gain_sh,
    input logic [ 3:0] csr_fll_handoff_n,
    input logic [ 7:0] csr_fll_gate,
    input logic [31:0] csr_fll_thresh,
    input logic [31:0] csr_freq_clamp,
    input logic        pll_handoff_ack,
    input logic        pll_fll_restart,
    input logic        fll_valid_s7,
    input logic        fll_accumulate,
    input logic        fll_close,
    input logic        fll_prep,
    input logic        fll_due,
    input logic [31:0] fll_f_fll,
    input logic        fll_handoff_req,
    input logic [31:0] fll_estimate,
    input logic        fll_update
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateFll = 3'd2;

  // A window closed at edge w is written at w + 20 and slots are added again from w + 26,
  // so the count after a close starts at 25 and reads 6 in the cycle before the update.
  localparam int unsigned GuardStart = 25;
  localparam int unsigned GuardAtDue = 6;

  logic armed;
  logic [4:0] guard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      guard <= '0;
    end else begin
      armed <= 1'b1;
      if (pll_state == StateIdle) begin
        guard <= '0;
      end else if (fll_close) begin
        guard <= 5'(GuardStart);
      end else if (pll_fll_restart) begin
        guard <= '0;
      end else if (guard != '0) begin
        guard <= guard - 1'b1;
      end
    end
  end

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // f_fll
  a_ffll_source: assert property (@(posedge clk) disable iff (!rst_n)
    armed && !$stable(fll_f_fll) |->
      fll_update || (fll_f_fll == 32'd0 && ($past(pll_handoff_ack) || $past(pll_state) == StateIdle)));

  a_ffll_ack: assert property (@(posedge clk) disable iff (!rst_n)
    pll_handoff_ack ##1 armed |-> fll_f_fll == 32'd0 && !fll_handoff_req);

  a_idle_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (pll_state == StateIdle) ##1 armed |->
      fll_f_fll == 32'd0 && !fll_handoff_req && !fll_update && fll_estimate == 32'd0);

  // hand-off request
  a_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    (fll_handoff_req && !pll_handoff_ack && !pll_fll_restart && pll_state != StateIdle) ##1 armed |->
      
      fll_handoff_req);

  a_req_rise: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $rose(fll_handoff_req) |-> fll_update);

  a_req_restart: assert property (@(posedge clk) disable iff (!rst_n)
    pll_fll_restart ##1 armed |-> !fll_handoff_req);

  a_req_no_accumulate: assert property (@(posedge clk) disable iff (!rst_n)
    fll_handoff_req && !pll_fll_restart |-> !fll_accumulate);

  // windows
  a_accumulate_state: assert property (@(posedge clk) disable iff (!rst_n)
    fll_accumulate |-> pll_state == StateFll && fll_valid_s7);

  a_restart_accumulates: assert property (@(posedge clk) disable iff (!rst_n)
    pll_fll_restart && pll_state == StateFll && fll_valid_s7 |-> fll_accumulate);

  a_accumulate_guard: assert property (@(posedge clk) disable iff (!rst_n)
    fll_accumulate && !pll_fll_restart |-> guard == '0);

  a_close_accumulates: assert property (@(posedge clk) disable iff (!rst_n)
    fll_close |-> fll_accumulate);

  // The settings load a clock ahead of the marker's s7 clock, so they must still equal
  // the shadow values there. This holds only while the CSR keeps the shadow registers
  // still during a commit.
  a_settings_at_s7: assert property (@(posedge clk) disable iff (!rst_n)
    armed && $past(fll_commit_s6) |->
      fll_cfg_s7 == {csr_fll_gate, csr_fll_handoff_n, csr_fll_gain_sh, csr_fll_win,
                     csr_fll_win_first} &&
      fll_thresh_s7 == csr_fll_thresh && fll_clamp_s7 == csr_freq_clamp);

  // solver result 20 edges after the close
  a_prep_before_due: assert property (@(posedge clk) disable iff (!rst_n)
    armed && fll_due |-> $past(fll_prep));

  a_due_timing: assert property (@(posedge clk) disable iff (!rst_n)
    fll_due |-> guard == 5'(GuardAtDue));

  a_due_lands: assert property (@(posedge clk) disable iff (!rst_n)
    guard == 5'(GuardAtDue) |-> fll_due);

  a_update_at_due: assert property (@(posedge clk) disable iff (!rst_n)
    armed && fll_update |-> $past(fll_due) && $past(pll_state) == StateFll);

  // a gated-out window leaves the estimate as it was
  a_estimate_at_update: assert property (@(posedge clk) disable iff (!rst_n)
    armed && !$stable(fll_estimate) |-> fll_update || $past(pll_state) == StateIdle);

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
