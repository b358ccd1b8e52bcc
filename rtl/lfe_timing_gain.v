// Normalized loop terms Kp u and Ki u. The level mantissa and each gain mantissa are
// multiplied into one gain word at edge 5, so the block sum meets a single product at
// edge 6, where the result is shifted to 2^-28 steps, rounded and saturated.

module lfe_timing_gain (
    clk,
    rst_n,
    tim_commit_s3,
    tim_sum_s5,
    lvl_norm_mant,
    lvl_norm_exp,
    tim_gear_trk,
    csr_tkp_acq,
    csr_tki_acq,
    csr_tkp_trk,
    csr_tki_trk,
    tim_term_p_s6,
    tim_term_i_s6
);

  parameter LANES = 32;

  // Only the level and gain formats apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_LOG2 = $clog2(LANES);
  localparam integer SUM_W = 18 + LANE_LOG2;
  localparam integer K_W = LFE_KEXP_W + LFE_KMANT_W;

  input clk;
  input rst_n;
  input tim_commit_s3;
  input signed [SUM_W-1:0] tim_sum_s5;
  input [LFE_NORM_MANT_W-1:0] lvl_norm_mant;
  input [LFE_NORM_EXP_W-1:0] lvl_norm_exp;
  input tim_gear_trk;
  // A gain register holds its mantissa and exponent and nothing else.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] csr_tkp_acq;
  input [31:0] csr_tki_acq;
  input [31:0] csr_tkp_trk;
  input [31:0] csr_tki_trk;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg signed [LFE_NU_W-1:0] tim_term_p_s6;
  output reg signed [LFE_NU_W-1:0] tim_term_i_s6;

  // The product is taken 2^17 up, so that a left shift of up to 17 becomes a right shift
  // s = sh + 17. We split s into 8 q + f and move the fine part f into the gain word at
  // edge 5, as 2^(7 - f), so the shifter after the product only moves whole bytes.
  // One bit above the product holds the rounding constant.
  localparam integer LEFT_MAX = 17;
  localparam integer FINE_W = 3;
  localparam integer FINE_MAX = 7;
  localparam integer WORD_W = LFE_KMANT_W + FINE_MAX;
  localparam integer SCALED_W = LFE_NORM_MANT_W + WORD_W;
  localparam integer ROUND_W = SUM_W + SCALED_W + 1;
  localparam integer LOW_PAD = LEFT_MAX - FINE_MAX;
  localparam integer WIDE_W = ROUND_W + LOW_PAD;
  localparam integer SHIFT_W = 6;
  localparam integer COARSE_W = SHIFT_W - FINE_W;
  localparam integer SHIFT_OFFSET_INT = LANE_LOG2 + LEFT_MAX - 19;
  localparam [SHIFT_W-1:0] SHIFT_OFFSET = SHIFT_OFFSET_INT[SHIFT_W-1:0];

  localparam signed [LFE_NU_W-1:0] TERM_MAX = {1'b0, {(LFE_NU_W - 1) {1'b1}}};
  localparam signed [LFE_NU_W-1:0] TERM_MIN = {1'b1, {(LFE_NU_W - 1) {1'b0}}};

  // active gains
  // The copy loads one edge early, at edge 4, so the gain words at edge 5 read a register
  // rather than the commit multiplexer. The shadow is held while a commit is in flight.
  // Nothing reads the used copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*K_W-1:0] gains_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4*K_W-1:0] gains;

  lcr_commit_reg #(
      .WIDTH(4 * K_W),
      .RESET_VALUE({
        LFE_RST_TKI_TRK[LFE_K_EXP_LSB+:LFE_KEXP_W],
        LFE_RST_TKI_TRK[LFE_K_MANT_LSB+:LFE_KMANT_W],
        LFE_RST_TKP_TRK[LFE_K_EXP_LSB+:LFE_KEXP_W],
        LFE_RST_TKP_TRK[LFE_K_MANT_LSB+:LFE_KMANT_W],
        LFE_RST_TKI_ACQ[LFE_K_EXP_LSB+:LFE_KEXP_W],
        LFE_RST_TKI_ACQ[LFE_K_MANT_LSB+:LFE_KMANT_W],
        LFE_RST_TKP_ACQ[LFE_K_EXP_LSB+:LFE_KEXP_W],
        LFE_RST_TKP_ACQ[LFE_K_MANT_LSB+:LFE_KMANT_W]
      })
  ) u_gain_commit (
      .clk(clk),
      .rst_n(rst_n),
      .commit(tim_commit_s3),
      .shadow({
        csr_tki_trk[LFE_K_EXP_LSB+:LFE_KEXP_W],
        csr_tki_trk[LFE_K_MANT_LSB+:LFE_KMANT_W],
        csr_tkp_trk[LFE_K_EXP_LSB+:LFE_KEXP_W],
        csr_tkp_trk[LFE_K_MANT_LSB+:LFE_KMANT_W],
        csr_tki_acq[LFE_K_EXP_LSB+:LFE_KEXP_W],
        csr_tki_acq[LFE_K_MANT_LSB+:LFE_KMANT_W],
        csr_tkp_acq[LFE_K_EXP_LSB+:LFE_KEXP_W],
        csr_tkp_acq[LFE_K_MANT_LSB+:LFE_KMANT_W]
      }),
      .active(gains),
      .used(gains_used)
  );

  wire [K_W-1:0] kp = tim_gear_trk ? gains[2*K_W+:K_W] : gains[0+:K_W];
  wire [K_W-1:0] ki = tim_gear_trk ? gains[3*K_W+:K_W] : gains[K_W+:K_W];

  // Right shift of the raised product, exp + kexp + L - 19 + 17. It stays below 50.
  function [SHIFT_W-1:0] right_shift;
    input [LFE_NORM_EXP_W-1:0] norm_exp;
    input [LFE_KEXP_W-1:0] gain_exp;
    begin
      right_shift = {{(SHIFT_W - LFE_KEXP_W) {1'b0}}, gain_exp} +
          {{(SHIFT_W - LFE_NORM_EXP_W) {1'b0}}, norm_exp} + SHIFT_OFFSET;
    end
  endfunction

  // The rounding constant 2^(sh - 1) when sh is above 0, in the scaled product where it
  // lands on bit 8 q - 11.
  function [ROUND_W-1:0] round_bit;
    input [SHIFT_W-1:0] shift;
    integer amount;
    integer coarse;
    integer b;
    begin
      amount = {{(32 - SHIFT_W) {1'b0}}, shift};
      coarse = {{(32 - COARSE_W) {1'b0}}, shift[SHIFT_W-1:FINE_W]};
      for (b = 0; b < ROUND_W; b = b + 1) begin
        round_bit[b] = (amount > LEFT_MAX) && (b + 11 == 8 * coarse);
      end
    end
  endfunction

  // The result leaves 32 bits exactly when a bit of the unscaled product at 31 + sh or
  // above differs from the sign, which is bit 8 q + 21 or above of the scaled one. The bits
  // to look at are marked here, so the check runs beside the shifter.
  function [ROUND_W-1:0] top_bits;
    input [COARSE_W-1:0] coarse;
    integer start;
    integer b;
    begin
      start = 8 * {{(32 - COARSE_W) {1'b0}}, coarse} + 21;
      for (b = 0; b < ROUND_W; b = b + 1) begin
        top_bits[b] = (b >= start);
      end
    end
  endfunction

  // gain mantissa raised by 7 - f
  function [WORD_W-1:0] fine_word;
    input [LFE_KMANT_W-1:0] mant;
    input [FINE_W-1:0] fine;
    begin
      fine_word = {{FINE_MAX{1'b0}}, mant} << (FINE_MAX[FINE_W-1:0] - fine);
    end
  endfunction

  // gain words, edge 5
  reg  [SCALED_W-1:0] gain_p_s5;
  reg  [SCALED_W-1:0] gain_i_s5;
  reg  [COARSE_W-1:0] coarse_p_s5;
  reg  [COARSE_W-1:0] coarse_i_s5;
  reg  [ ROUND_W-1:0] round_p_s5;
  reg  [ ROUND_W-1:0] round_i_s5;
  reg  [ ROUND_W-1:0] top_p_s5;
  reg  [ ROUND_W-1:0] top_i_s5;

  wire [ SHIFT_W-1:0] shift_p = right_shift(lvl_norm_exp, kp[LFE_KMANT_W+:LFE_KEXP_W]);
  wire [ SHIFT_W-1:0] shift_i = right_shift(lvl_norm_exp, ki[LFE_KMANT_W+:LFE_KEXP_W]);

  always @(posedge clk) begin
    gain_p_s5   <= lvl_norm_mant * fine_word(kp[LFE_KMANT_W-1:0], shift_p[FINE_W-1:0]);
    gain_i_s5   <= lvl_norm_mant * fine_word(ki[LFE_KMANT_W-1:0], shift_i[FINE_W-1:0]);
    coarse_p_s5 <= shift_p[SHIFT_W-1:FINE_W];
    coarse_i_s5 <= shift_i[SHIFT_W-1:FINE_W];
    round_p_s5  <= round_bit(shift_p);
    round_i_s5  <= round_bit(shift_i);
    top_p_s5    <= top_bits(shift_p[SHIFT_W-1:FINE_W]);
    top_i_s5    <= top_bits(shift_i[SHIFT_W-1:FINE_W]);
  end

  // T = sat(floor((P + 2^(sh-1)) 2^17 / 2^s)), which is the rounded P 2^-sh for sh > 0
  // and the exact left shift otherwise. With the gain word raised by 7 - f, it is the
  // scaled product taken 2^10 up and shifted right by 8 q.
  function signed [LFE_NU_W-1:0] scale_term;
    input signed [SUM_W-1:0] sum;
    input [SCALED_W-1:0] gain;
    input [COARSE_W-1:0] coarse;
    input [ROUND_W-1:0] round;
    input [ROUND_W-1:0] top;
    reg signed [ROUND_W-1:0] product;
    // Only the low 32 bits are kept, and the check on the product covers the others.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [WIDE_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg outside;
    begin
      product = sum * $signed({1'b0, gain}) + $signed(round);
      shifted = $signed({product, {LOW_PAD{1'b0}}}) >>> {coarse, {FINE_W{1'b0}}};
      outside = |((product ^{ROUND_W{product[ROUND_W-1]}}) & top);
      if (outside) begin
        scale_term = product[ROUND_W-1] ? TERM_MIN : TERM_MAX;
      end else begin
        scale_term = shifted[LFE_NU_W-1:0];
      end
    end
  endfunction

  // terms, edge 6
  always @(posedge clk) begin
    tim_term_p_s6 <= scale_term(tim_sum_s5, gain_p_s5, coarse_p_s5, round_p_s5, top_p_s5);
    tim_term_i_s6 <= scale_term(tim_sum_s5, gain_i_s5, coarse_i_s5, round_i_s5, top_i_s5);
  end

endmodule
