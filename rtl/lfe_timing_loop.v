// PI loop filter and phase code. At edge 7 the new phase demand is saturated to within
// MAX_STEP of the code in use, and the code takes its rounded value, so the code never
// moves by more than MAX_STEP and never lags the demand. nu is held within MAX_STEP too.
// IDLE and LEVEL restart the demand at the code, HOLDOVER and missing beats coast on nu.

module lfe_timing_loop (
    clk,
    rst_n,
    tim_valid_s6,
    tim_commit_s5,
    tim_term_p_s6,
    tim_term_i_s6,
    seq_state,
    csr_mode_cfg,
    tim_code,
    tim_nu
);

  // Only the code and integrator formats apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FRAC = LFE_NU_FRAC;
  localparam integer PHI_W = LFE_CODE_W + FRAC;
  localparam integer DIFF_W = LFE_NU_W + 2;

  input clk;
  input rst_n;
  input tim_valid_s6;
  input tim_commit_s5;
  input signed [LFE_NU_W-1:0] tim_term_p_s6;
  input signed [LFE_NU_W-1:0] tim_term_i_s6;
  input [LFE_STATE_W-1:0] seq_state;
  // Each unit takes its own fields from the whole registers.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] csr_mode_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  output [LFE_CODE_W-1:0] tim_code;
  output reg signed [LFE_NU_W-1:0] tim_nu;

  // active MAX_STEP, read at edge 7
  // The copy loads one edge early, at edge 6, so the step reads a register. The shadow is
  // held while a commit is in flight.
  // Nothing reads the used copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LFE_STEP_W-1:0] max_step_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LFE_STEP_W-1:0] max_step_field;

  lcr_commit_reg #(
      .WIDTH      (LFE_STEP_W),
      .RESET_VALUE(LFE_RST_MODE_CFG[LFE_MODE_MAX_STEP_LSB+:LFE_STEP_W])
  ) u_step_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(tim_commit_s5),
      .shadow(csr_mode_cfg[LFE_MODE_MAX_STEP_LSB+:LFE_STEP_W]),
      .active(max_step_field),
      .used  (max_step_used)
  );

  wire [LFE_STEP_W-1:0] max_step = (max_step_field == {LFE_STEP_W{1'b0}}) ?
      {{(LFE_STEP_W - 1) {1'b0}}, 1'b1} : max_step_field;

  // actions
  wire in_loop = (seq_state == LFE_ST_T_ACQ) || (seq_state == LFE_ST_T_TRACK);
  wire loop_clear = (seq_state == LFE_ST_IDLE) || (seq_state == LFE_ST_LEVEL);
  wire loop_run = in_loop && tim_valid_s6;

  // We keep phi + 2^27 rather than phi, so the code is its integer part and needs no
  // rounding adder, and the offset of phi from the code is the fraction less 2^27.
  localparam integer INT_W = DIFF_W - FRAC;
  localparam [FRAC-1:0] HALF = {1'b1, {(FRAC - 1) {1'b0}}};

  reg  [PHI_W-1:0] phi_biased;

  // phi itself, for the checker and the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHI_W-1:0] tim_phi = phi_biased - {{LFE_CODE_W{1'b0}}, HALF};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ FRAC-1:0] fraction = phi_biased[FRAC-1:0];

  assign tim_code = phi_biased[FRAC+:LFE_CODE_W];

  // d = r + p + nu with r = fraction - 2^27, for a run and for a coast side by side, so
  // loop_run only picks between them at the end.
  wire signed [DIFF_W-1:0] offset = {{(DIFF_W - FRAC + 1) {~fraction[FRAC-1]}}, fraction[FRAC-2:0]};
  wire signed [DIFF_W-1:0] p_wide = {
    {(DIFF_W - LFE_NU_W) {tim_term_p_s6[LFE_NU_W-1]}}, tim_term_p_s6
  };
  wire signed [DIFF_W-1:0] nu_wide = {{(DIFF_W - LFE_NU_W) {tim_nu[LFE_NU_W-1]}}, tim_nu};
  wire signed [DIFF_W-1:0] demand_run = offset + p_wide + nu_wide;
  wire signed [DIFF_W-1:0] demand_coast = offset + nu_wide;
  wire signed [DIFF_W-1:0] demand = loop_run ? demand_run : demand_coast;

  // Clamp to plus or minus M steps. With the integer part taken as the floor, d > M is the
  // integer part above M, or equal to it with a fraction, and d < -M is the integer part
  // below -M.
  wire signed [INT_W-1:0] whole = demand[DIFF_W-1:FRAC];
  wire signed [INT_W-1:0] step_limit = {{(INT_W - LFE_STEP_W) {1'b0}}, max_step};
  wire has_fraction = (demand[FRAC-1:0] != {FRAC{1'b0}});
  wire over = (whole > step_limit) || ((whole == step_limit) && has_fraction);
  wire under = (whole < -step_limit);

  // New code and fraction. Unclamped, phi + 2^27 moves by d, so the integer part gains the
  // floor of d plus bit 27 of d, and the fraction is d with bit 27 flipped. Clamped, phi
  // lands on a whole step, which is the fraction 2^27.
  wire [LFE_CODE_W-1:0] code_up = tim_code + {{(LFE_CODE_W - LFE_STEP_W) {1'b0}}, max_step};
  wire [LFE_CODE_W-1:0] code_down = tim_code - {{(LFE_CODE_W - LFE_STEP_W) {1'b0}}, max_step};
  wire [LFE_CODE_W-1:0] code_free = tim_code + {{(LFE_CODE_W - INT_W) {whole[INT_W-1]}}, whole} +
      {{(LFE_CODE_W - 1) {1'b0}}, demand[FRAC-1]};
  wire [FRAC-1:0] fraction_free = {~demand[FRAC-1], demand[FRAC-2:0]};

  reg [PHI_W-1:0] phi_next;

  always @(*) begin
    if (over) begin
      phi_next = {code_up, HALF};
    end else if (under) begin
      phi_next = {code_down, HALF};
    end else begin
      phi_next = {code_free, fraction_free};
    end
  end

  // integrator step
  wire signed [LFE_NU_W-1:0] term_i = loop_run ? tim_term_i_s6 : {LFE_NU_W{1'b0}};
  wire signed [LFE_NU_W:0] nu_sum = {tim_nu[LFE_NU_W-1], tim_nu} + {term_i[LFE_NU_W-1], term_i};
  wire signed [LFE_NU_W:0] nu_limit = {
    {(LFE_NU_W + 1 - FRAC - LFE_STEP_W) {1'b0}}, max_step, {FRAC{1'b0}}
  };

  // The clamp keeps nu within 3 steps, so the sign bit of the clamped value is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LFE_NU_W:0] nu_sat = (nu_sum > nu_limit) ? nu_limit :
      (nu_sum < -nu_limit) ? -nu_limit : nu_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phi_biased <= {{LFE_CODE_W{1'b0}}, HALF};
      tim_nu     <= {LFE_NU_W{1'b0}};
    end else if (loop_clear) begin
      phi_biased[FRAC-1:0] <= HALF;
      tim_nu <= {LFE_NU_W{1'b0}};
    end else begin
      phi_biased <= phi_next;
      tim_nu     <= nu_sat[LFE_NU_W-1:0];
    end
  end

endmodule
