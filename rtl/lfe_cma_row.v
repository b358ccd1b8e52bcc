// Gradient of one butterfly row over the eight samples of a block. Sample 2j is the
// current and sample 2j + 1 the previous sample of pair j. At edge 6 we form the modulus
// error (with the separation's k term), the products of z with the conjugate scaled
// inputs, the pair product p and the cross products of each sample with its partner's
// output. At edge 7 the error and separation terms are summed per pair, together with the
// pair statistics, and the block gradient leaves as the sum of the four pair registers.

module lfe_cma_row #(
    parameter integer MODULUS_LOG2 = 11,
    parameter integer SMP_W = 8,
    parameter integer SCALED_W = 10,
    parameter integer REF_W = 12,
    parameter integer KSHIFT_W = 4,
    parameter integer GRAD_W = 31,
    parameter integer DISP_W = 27,
    parameter integer STAT_W = 26,
    parameter integer DEN_W = 25
) (
    input clk,

    input [   16*SMP_W-1:0] z_s5,
    input [16*SCALED_W-1:0] x_s5,
    input [16*SCALED_W-1:0] y_s5,
    input [   16*REF_W-1:0] ref_x_s5,
    input [   16*REF_W-1:0] ref_y_s5,
    input [            3:0] use_s5,
    input                   sep_s5,
    input                   kleft_s5,
    input [   KSHIFT_W-1:0] kshift_s5,

    output reg [2*GRAD_W-1:0] grad_x_s7,
    output reg [2*GRAD_W-1:0] grad_y_s7,
    output reg [  DISP_W-1:0] disp_s7,
    output reg [2*STAT_W-1:0] num_s7,
    output reg [   DEN_W-1:0] den_s7
);

  localparam integer POW_W = 2 * SMP_W + 1;
  localparam integer TRUNC = 4;
  localparam integer K_W = POW_W + 1;
  localparam integer ERR_FULL_W = POW_W + 2;
  localparam integer ERR_W = ERR_FULL_W - TRUNC;
  localparam integer DISP_ERR_W = POW_W - 1 - TRUNC;
  localparam integer PROD_TRUNC = 6;
  localparam integer PROD_FULL_W = SMP_W + SCALED_W + 1;
  localparam integer PROD_W = PROD_FULL_W - PROD_TRUNC;
  localparam integer PAIR_P_W = POW_W - TRUNC;
  localparam integer PART_W = POW_W - 1 - TRUNC;
  // The weighted inputs u stay within +-2044, because |q| <= 511, |v'| <= 512 and the
  // shift is at least 8. So |z conj(u)| <= 2 * 128 * 2044 = 523,264 < 2^19, the cross
  // product fits 20 bits and C 14 bits, one less than its operand widths give.
  localparam integer CROSS_FULL_W = SMP_W + REF_W;
  localparam integer CROSS_W = CROSS_FULL_W - PROD_TRUNC;
  localparam integer SEP_W = PAIR_P_W + CROSS_W;
  // A pair sum is at most 2 * 10,112 * 2048 + 4 * 2048 * 8176 = 108,396,544 < 2^27.
  localparam integer PAIR_W = SEP_W + 1;
  localparam integer SQ_W = 2 * DISP_ERR_W;
  localparam integer PAIR_SQ_W = 2 * PAIR_P_W;

  localparam signed [ERR_FULL_W-1:0] MODULUS = 1 <<< MODULUS_LOG2;
  localparam [K_W-1:0] K_MAX = {1'b0, {(K_W - 1) {1'b1}}};
  localparam integer WIDE_K_W = K_W + 15;

  // edge 6
  reg [8*ERR_W-1:0] err_s6;
  reg [8*PROD_W-1:0] prod_x_i_s6;
  reg [8*PROD_W-1:0] prod_x_q_s6;
  reg [8*PROD_W-1:0] prod_y_i_s6;
  reg [8*PROD_W-1:0] prod_y_q_s6;
  reg [8*CROSS_W-1:0] cross_x_i_s6;
  reg [8*CROSS_W-1:0] cross_x_q_s6;
  reg [8*CROSS_W-1:0] cross_y_i_s6;
  reg [8*CROSS_W-1:0] cross_y_q_s6;
  reg [4*PAIR_P_W-1:0] pair_i_s6;
  reg [4*PAIR_P_W-1:0] pair_q_s6;
  reg [8*PART_W-1:0] power_s6;
  reg [3:0] use_s6;

  reg signed [SMP_W-1:0] z_i;
  reg signed [SMP_W-1:0] z_q;
  reg signed [SMP_W-1:0] partner_i;
  reg signed [SMP_W-1:0] partner_q;
  reg signed [SCALED_W-1:0] x_i;
  reg signed [SCALED_W-1:0] x_q;
  reg signed [SCALED_W-1:0] y_i;
  reg signed [SCALED_W-1:0] y_q;
  reg signed [REF_W-1:0] ref_x_i;
  reg signed [REF_W-1:0] ref_x_q;
  reg signed [REF_W-1:0] ref_y_i;
  reg signed [REF_W-1:0] ref_y_q;
  reg signed [ERR_FULL_W-1:0] power;
  reg [8*POW_W-1:0] powers;
  reg [K_W-1:0] k_term;
  reg [WIDE_K_W-1:0] k_wide;
  // The low bits of the error, p and the products fall to the truncation.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ERR_FULL_W-1:0] error;
  reg signed [ERR_FULL_W-1:0] plain_error;
  reg [8*DISP_ERR_W-1:0] disp_err_next;
  reg [8*DISP_ERR_W-1:0] disp_err_s6;
  reg signed [POW_W-1:0] pair_i;
  reg signed [POW_W-1:0] pair_q;
  reg signed [PROD_FULL_W-1:0] full_x_i;
  reg signed [PROD_FULL_W-1:0] full_x_q;
  reg signed [PROD_FULL_W-1:0] full_y_i;
  reg signed [PROD_FULL_W-1:0] full_y_q;
  reg signed [CROSS_FULL_W-1:0] wide_x_i;
  reg signed [CROSS_FULL_W-1:0] wide_x_q;
  reg signed [CROSS_FULL_W-1:0] wide_y_i;
  reg signed [CROSS_FULL_W-1:0] wide_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [8*ERR_W-1:0] err_next;
  reg [8*PROD_W-1:0] prod_x_i_next;
  reg [8*PROD_W-1:0] prod_x_q_next;
  reg [8*PROD_W-1:0] prod_y_i_next;
  reg [8*PROD_W-1:0] prod_y_q_next;
  reg [8*CROSS_W-1:0] cross_x_i_next;
  reg [8*CROSS_W-1:0] cross_x_q_next;
  reg [8*CROSS_W-1:0] cross_y_i_next;
  reg [8*CROSS_W-1:0] cross_y_q_next;
  reg [4*PAIR_P_W-1:0] pair_i_next;
  reg [4*PAIR_P_W-1:0] pair_q_next;
  reg [8*PART_W-1:0] power_next;
  integer t;

  always @* begin
    err_next = {8 * ERR_W{1'b0}};
    disp_err_next = {8 * DISP_ERR_W{1'b0}};
    prod_x_i_next = {8 * PROD_W{1'b0}};
    prod_x_q_next = {8 * PROD_W{1'b0}};
    prod_y_i_next = {8 * PROD_W{1'b0}};
    prod_y_q_next = {8 * PROD_W{1'b0}};
    cross_x_i_next = {8 * CROSS_W{1'b0}};
    cross_x_q_next = {8 * CROSS_W{1'b0}};
    cross_y_i_next = {8 * CROSS_W{1'b0}};
    cross_y_q_next = {8 * CROSS_W{1'b0}};
    pair_i_next = {4 * PAIR_P_W{1'b0}};
    pair_q_next = {4 * PAIR_P_W{1'b0}};
    power_next = {8 * PART_W{1'b0}};

    // output powers, shared with the partner's k term
    for (t = 0; t < 8; t = t + 1) begin
      z_i = z_s5[2*SMP_W*t+:SMP_W];
      z_q = z_s5[2*SMP_W*t+SMP_W+:SMP_W];
      power = z_i * z_i + z_q * z_q;
      powers[POW_W*t+:POW_W] = power[POW_W-1:0];
    end

    for (t = 0; t < 8; t = t + 1) begin
      z_i = z_s5[2*SMP_W*t+:SMP_W];
      z_q = z_s5[2*SMP_W*t+SMP_W+:SMP_W];
      partner_i = z_s5[2*SMP_W*(t^1)+:SMP_W];
      partner_q = z_s5[2*SMP_W*(t^1)+SMP_W+:SMP_W];
      x_i = x_s5[2*SCALED_W*t+:SCALED_W];
      x_q = x_s5[2*SCALED_W*t+SCALED_W+:SCALED_W];
      y_i = y_s5[2*SCALED_W*t+:SCALED_W];
      y_q = y_s5[2*SCALED_W*t+SCALED_W+:SCALED_W];
      ref_x_i = ref_x_s5[2*REF_W*t+:REF_W];
      ref_x_q = ref_x_s5[2*REF_W*t+REF_W+:REF_W];
      ref_y_i = ref_y_s5[2*REF_W*t+:REF_W];
      ref_y_q = ref_y_s5[2*REF_W*t+REF_W+:REF_W];

      // modulus error with the k term of the partner's power
      power = {2'b00, powers[POW_W*t+:POW_W]};
      k_wide = {{(WIDE_K_W - POW_W) {1'b0}}, powers[POW_W*(t^1)+:POW_W]};
      k_wide = kleft_s5 ? k_wide << kshift_s5 : k_wide >> kshift_s5;
      k_term = k_wide > {{(WIDE_K_W - K_W) {1'b0}}, K_MAX} ? K_MAX : k_wide[K_W-1:0];
      if (!sep_s5) begin
        k_term = {K_W{1'b0}};
      end
      error = MODULUS - power - $signed({1'b0, k_term});
      err_next[ERR_W*t+:ERR_W] = error[ERR_FULL_W-1:TRUNC];
      plain_error = MODULUS - power;
      disp_err_next[DISP_ERR_W*t+:DISP_ERR_W] = plain_error[POW_W-2:TRUNC];
      power_next[PART_W*t+:PART_W] = power[POW_W-2:TRUNC];

      // z times the conjugate scaled inputs
      full_x_i = z_i * x_i + z_q * x_q;
      full_x_q = z_q * x_i - z_i * x_q;
      full_y_i = z_i * y_i + z_q * y_q;
      full_y_q = z_q * y_i - z_i * y_q;
      prod_x_i_next[PROD_W*t+:PROD_W] = full_x_i[PROD_FULL_W-1:PROD_TRUNC];
      prod_x_q_next[PROD_W*t+:PROD_W] = full_x_q[PROD_FULL_W-1:PROD_TRUNC];
      prod_y_i_next[PROD_W*t+:PROD_W] = full_y_i[PROD_FULL_W-1:PROD_TRUNC];
      prod_y_q_next[PROD_W*t+:PROD_W] = full_y_q[PROD_FULL_W-1:PROD_TRUNC];

      // partner output times the conjugate reference-weighted inputs
      wide_x_i = partner_i * ref_x_i + partner_q * ref_x_q;
      wide_x_q = partner_q * ref_x_i - partner_i * ref_x_q;
      wide_y_i = partner_i * ref_y_i + partner_q * ref_y_q;
      wide_y_q = partner_q * ref_y_i - partner_i * ref_y_q;
      cross_x_i_next[CROSS_W*t+:CROSS_W] = wide_x_i[CROSS_FULL_W-1:PROD_TRUNC];
      cross_x_q_next[CROSS_W*t+:CROSS_W] = wide_x_q[CROSS_FULL_W-1:PROD_TRUNC];
      cross_y_i_next[CROSS_W*t+:CROSS_W] = wide_y_i[CROSS_FULL_W-1:PROD_TRUNC];
      cross_y_q_next[CROSS_W*t+:CROSS_W] = wide_y_q[CROSS_FULL_W-1:PROD_TRUNC];
    end

    // p = z_k conj(z_k-1), truncated
    for (t = 0; t < 4; t = t + 1) begin
      z_i = z_s5[2*SMP_W*(2*t)+:SMP_W];
      z_q = z_s5[2*SMP_W*(2*t)+SMP_W+:SMP_W];
      partner_i = z_s5[2*SMP_W*(2*t+1)+:SMP_W];
      partner_q = z_s5[2*SMP_W*(2*t+1)+SMP_W+:SMP_W];
      pair_i = z_i * partner_i + z_q * partner_q;
      pair_q = z_q * partner_i - z_i * partner_q;
      pair_i_next[PAIR_P_W*t+:PAIR_P_W] = pair_i[POW_W-1:TRUNC];
      pair_q_next[PAIR_P_W*t+:PAIR_P_W] = pair_q[POW_W-1:TRUNC];
    end
  end

  always @(posedge clk) begin
    err_s6       <= err_next;
    disp_err_s6  <= disp_err_next;
    prod_x_i_s6  <= prod_x_i_next;
    prod_x_q_s6  <= prod_x_q_next;
    prod_y_i_s6  <= prod_y_i_next;
    prod_y_q_s6  <= prod_y_q_next;
    cross_x_i_s6 <= cross_x_i_next;
    cross_x_q_s6 <= cross_x_q_next;
    cross_y_i_s6 <= cross_y_i_next;
    cross_y_q_s6 <= cross_y_q_next;
    pair_i_s6    <= pair_i_next;
    pair_q_s6    <= pair_q_next;
    power_s6     <= power_next;
    use_s6       <= use_s5;
  end

  // edge 7: pair sums of the error and separation terms
  reg signed [ERR_W-1:0] err_one;
  reg signed [PROD_W-1:0] prod_i;
  reg signed [PROD_W-1:0] prod_q;
  reg signed [CROSS_W-1:0] cross_i;
  reg signed [CROSS_W-1:0] cross_q;
  reg signed [PAIR_P_W-1:0] p_i;
  reg signed [PAIR_P_W-1:0] p_q;
  reg signed [PAIR_W-1:0] sum_x_i;
  reg signed [PAIR_W-1:0] sum_x_q;
  reg signed [PAIR_W-1:0] sum_y_i;
  reg signed [PAIR_W-1:0] sum_y_q;
  reg signed [DISP_ERR_W-1:0] disp_err;
  integer side;
  reg signed [PAIR_W-1:0] cma_i;
  reg signed [PAIR_W-1:0] cma_q;
  reg signed [PAIR_W-1:0] sep_i;
  reg signed [PAIR_W-1:0] sep_q;

  reg [4*PAIR_W-1:0] pair_x_i_s7;
  reg [4*PAIR_W-1:0] pair_x_q_s7;
  reg [4*PAIR_W-1:0] pair_y_i_s7;
  reg [4*PAIR_W-1:0] pair_y_q_s7;

  reg [4*PAIR_W-1:0] pair_x_i_next;
  reg [4*PAIR_W-1:0] pair_x_q_next;
  reg [4*PAIR_W-1:0] pair_y_i_next;
  reg [4*PAIR_W-1:0] pair_y_q_next;
  reg [DISP_W-1:0] disp_next;
  reg signed [STAT_W-1:0] num_i_next;
  reg signed [STAT_W-1:0] num_q_next;
  reg [DEN_W-1:0] den_next;
  reg signed [SQ_W-1:0] err_square;
  reg signed [PAIR_SQ_W-1:0] p_square_i;
  reg signed [PAIR_SQ_W-1:0] p_square_q;
  reg [2*PART_W-1:0] power_product;
  integer j;

  always @* begin
    pair_x_i_next = {4 * PAIR_W{1'b0}};
    pair_x_q_next = {4 * PAIR_W{1'b0}};
    pair_y_i_next = {4 * PAIR_W{1'b0}};
    pair_y_q_next = {4 * PAIR_W{1'b0}};
    // Each pair adds both samples' error terms and both separation terms. The current
    // sample takes conj(p) times its cross product, the previous sample p.
    for (j = 0; j < 4; j = j + 1) begin
      p_i = pair_i_s6[PAIR_P_W*j+:PAIR_P_W];
      p_q = pair_q_s6[PAIR_P_W*j+:PAIR_P_W];
      sum_x_i = {PAIR_W{1'b0}};
      sum_x_q = {PAIR_W{1'b0}};
      sum_y_i = {PAIR_W{1'b0}};
      sum_y_q = {PAIR_W{1'b0}};
      for (side = 0; side < 2; side = side + 1) begin
        err_one = err_s6[ERR_W*(2*j+side)+:ERR_W];
        prod_i  = prod_x_i_s6[PROD_W*(2*j+side)+:PROD_W];
        prod_q  = prod_x_q_s6[PROD_W*(2*j+side)+:PROD_W];
        cross_i = cross_x_i_s6[CROSS_W*(2*j+side)+:CROSS_W];
        cross_q = cross_x_q_s6[CROSS_W*(2*j+side)+:CROSS_W];
        cma_i   = err_one * prod_i;
        cma_q   = err_one * prod_q;
        sep_i   = side == 0 ? p_i * cross_i + p_q * cross_q : p_i * cross_i - p_q * cross_q;
        sep_q   = side == 0 ? p_i * cross_q - p_q * cross_i : p_i * cross_q + p_q * cross_i;
        sum_x_i = sum_x_i + cma_i + sep_i;
        sum_x_q = sum_x_q + cma_q + sep_q;

        prod_i  = prod_y_i_s6[PROD_W*(2*j+side)+:PROD_W];
        prod_q  = prod_y_q_s6[PROD_W*(2*j+side)+:PROD_W];
        cross_i = cross_y_i_s6[CROSS_W*(2*j+side)+:CROSS_W];
        cross_q = cross_y_q_s6[CROSS_W*(2*j+side)+:CROSS_W];
        cma_i   = err_one * prod_i;
        cma_q   = err_one * prod_q;
        sep_i   = side == 0 ? p_i * cross_i + p_q * cross_q : p_i * cross_i - p_q * cross_q;
        sep_q   = side == 0 ? p_i * cross_q - p_q * cross_i : p_i * cross_q + p_q * cross_i;
        sum_y_i = sum_y_i + cma_i + sep_i;
        sum_y_q = sum_y_q + cma_q + sep_q;
      end
      if (use_s6[j]) begin
        pair_x_i_next[PAIR_W*j+:PAIR_W] = sum_x_i;
        pair_x_q_next[PAIR_W*j+:PAIR_W] = sum_x_q;
        pair_y_i_next[PAIR_W*j+:PAIR_W] = sum_y_i;
        pair_y_q_next[PAIR_W*j+:PAIR_W] = sum_y_q;
      end
    end

    // dispersion of the eight samples
    disp_next = {DISP_W{1'b0}};
    for (j = 0; j < 8; j = j + 1) begin
      disp_err   = disp_err_s6[DISP_ERR_W*j+:DISP_ERR_W];
      err_square = disp_err * disp_err;
      disp_next  = disp_next + {{(DISP_W - SQ_W) {1'b0}}, err_square};
    end

    // separation statistics: sum of p^2 and of the power products
    num_i_next = {STAT_W{1'b0}};
    num_q_next = {STAT_W{1'b0}};
    den_next   = {DEN_W{1'b0}};
    for (j = 0; j < 4; j = j + 1) begin
      p_i = pair_i_s6[PAIR_P_W*j+:PAIR_P_W];
      p_q = pair_q_s6[PAIR_P_W*j+:PAIR_P_W];
      p_square_i = p_i * p_i - p_q * p_q;
      p_square_q = p_i * p_q;
      p_square_q = p_square_q <<< 1;
      power_product = power_s6[PART_W*2*j+:PART_W] * power_s6[PART_W*(2*j+1)+:PART_W];
      num_i_next = num_i_next + p_square_i;
      num_q_next = num_q_next + p_square_q;
      den_next = den_next + {{(DEN_W - 2 * PART_W) {1'b0}}, power_product};
    end
  end

  always @(posedge clk) begin
    pair_x_i_s7 <= pair_x_i_next;
    pair_x_q_s7 <= pair_x_q_next;
    pair_y_i_s7 <= pair_y_i_next;
    pair_y_q_s7 <= pair_y_q_next;
    disp_s7     <= disp_next;
    num_s7      <= {num_q_next, num_i_next};
    den_s7      <= den_next;
  end

  // block gradient, the sum of the four pairs
  function signed [GRAD_W-1:0] pair_total;
    input [4*PAIR_W-1:0] pairs;
    reg signed [GRAD_W-1:0] total;
    integer p;
    begin
      total = {GRAD_W{1'b0}};
      for (p = 0; p < 4; p = p + 1) begin
        total = total + {{(GRAD_W - PAIR_W) {pairs[PAIR_W*p+PAIR_W-1]}}, pairs[PAIR_W*p+:PAIR_W]};
      end
      pair_total = total;
    end
  endfunction

  always @* begin
    grad_x_s7 = {pair_total(pair_x_q_s7), pair_total(pair_x_i_s7)};
    grad_y_s7 = {pair_total(pair_y_q_s7), pair_total(pair_y_i_s7)};
  end

endmodule
