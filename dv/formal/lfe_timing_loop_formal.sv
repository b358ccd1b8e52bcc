// Formal harness for lfe_timing_loop: slew limit, anti-windup and rounding of the code

module lfe_timing_loop_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic        commit,
    input logic [31:0] term_p,
    input logic [31:0] term_i,
    input logic [ 2:0] state,
    input logic [31:0] mode_cfg
);

  localparam int FRAC = 28;
  localparam int PHI_W = 35;

  logic [ 6:0] code;
  logic [31:0] nu;

  lfe_timing_loop dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tim_valid_s6 (valid),
      .tim_commit_s5(commit),
      .tim_term_p_s6(term_p),
      .tim_term_i_s6(term_i),
      .seq_state    (state),
      .csr_mode_cfg (mode_cfg),
      .tim_code     (code),
      .tim_nu       (nu)
  );

  // The step limit, code and demand of the clock before, and whether it was out of reset.
  logic [      1:0] step_last;
  logic [      6:0] code_last;
  logic             running_last;
  logic             clear_last;
  logic             run_last;
  logic [PHI_W-1:0] phi_last;
  logic [     31:0] nu_last;
  logic [     31:0] term_p_last;
  logic [     31:0] term_i_last;

  always @(posedge clk) begin
    step_last    <= dut.max_step;
    code_last    <= code;
    running_last <= rst_n;
    clear_last   <= state == 3'd0 || state == 3'd1;
    run_last     <= (state == 3'd2 || state == 3'd3) && valid;
    phi_last     <= dut.tim_phi;
    nu_last      <= nu;
    term_p_last  <= term_p;
    term_i_last  <= term_i;
  end

  // The update as the unit's description states it, from the registers of the clock before:
  // d = r + p + nu, clamped to M steps, phi' = code + d, code' = round(phi'), and
  // nu' = clamp(nu + Ki u), with p and Ki u zero in a coast.
  localparam int D_W = PHI_W + 1;

  wire signed [D_W-1:0] limit_d = {{(D_W - FRAC - 2) {1'b0}}, step_last, {FRAC{1'b0}}};
  wire [PHI_W-1:0] r_last = phi_last - {code_last, {FRAC{1'b0}}};
  wire signed [D_W-1:0] d_last = $signed(
      {r_last[PHI_W-1], r_last}
  ) + (run_last ? $signed(
      {{(D_W - 32) {term_p_last[31]}}, term_p_last}
  ) : '0) + $signed(
      {{(D_W - 32) {nu_last[31]}}, nu_last}
  );
  wire signed [D_W-1:0] ds_last = d_last > limit_d ? limit_d : d_last < -limit_d ? -limit_d : d_last;
  wire [PHI_W-1:0] phi_expect = {code_last, {FRAC{1'b0}}} + ds_last[PHI_W-1:0];
  wire [PHI_W-1:0] phi_expect_half = phi_expect + {{(PHI_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};
  wire [6:0] code_expect = phi_expect_half[PHI_W-1:FRAC];
  wire signed [D_W-1:0] nu_sum_last = $signed(
      {{(D_W - 32) {nu_last[31]}}, nu_last}
  ) + (run_last ? $signed(
      {{(D_W - 32) {term_i_last[31]}}, term_i_last}
  ) : '0);
  wire signed [D_W-1:0] nu_expect =
      nu_sum_last > limit_d ? limit_d : nu_sum_last < -limit_d ? -limit_d : nu_sum_last;

  // offsets in 2^-28 steps
  wire signed [PHI_W-1:0] round_offset = dut.tim_phi - {code, {FRAC{1'b0}}};
  wire signed [PHI_W-1:0] demand_offset = dut.tim_phi - {code_last, {FRAC{1'b0}}};
  wire signed [PHI_W-1:0] half = 1 <<< (FRAC - 1);
  wire signed [PHI_W-1:0] limit_last = {{(PHI_W - FRAC - 2) {1'b0}}, step_last, {FRAC{1'b0}}};
  wire signed [6:0] code_step = code - code_last;
  wire signed [6:0] step_limit = {5'd0, step_last};
  wire signed [PHI_W-1:0] nu_wide = {{(PHI_W - 32) {nu[31]}}, nu};

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!started) assume (!rst_n);

    if (rst_n) begin
      // no step lost: the code is the demand rounded half up
      assert (round_offset >= -half && round_offset < half);
      assert (dut.max_step != 2'd0);
    end

    if (rst_n && running_last && started) begin
      // slew limit
      assert (code_step <= step_limit && code_step >= -step_limit);

      // anti-windup
      assert (demand_offset <= limit_last && demand_offset >= -limit_last);
      assert (nu_wide <= limit_last && nu_wide >= -limit_last);

      // IDLE and LEVEL hold the code and restart the loop from it
      if (clear_last) begin
        assert (code == code_last);
        assert (nu == 32'd0);
        assert (round_offset == '0);
      end else begin
        assert (dut.tim_phi == phi_expect);
        assert (code == code_expect);
        assert (nu_wide == nu_expect[PHI_W-1:0]);
      end
    end
  end
`endif

endmodule
