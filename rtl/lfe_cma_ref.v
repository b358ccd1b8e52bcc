// Separation reference of one row from its averaged numerator m. At every edge we load
// the leading-one exponent s and q = rnd(conj(m), 12 - s), and one edge later the k
// exponent s - round(log2 |q|^2) from those registers. s goes negative when m is past R^2,
// so q stays normalized and k grows instead.

module lfe_cma_ref #(
    parameter integer M_W = 31,
    parameter integer Q_W = 10,
    parameter integer KEXP_W = 5
) (
    input clk,
    input rst_n,

    input [2*M_W-1:0] average,

    output reg [ 2*Q_W-1:0] q,
    output reg [KEXP_W-1:0] kexp,
    output reg              kvalid
);

  localparam integer S_W = 5;
  localparam integer S_MAX = 12;
  localparam integer TOP = 19;
  localparam integer SHIFT_W = 5;
  localparam integer QM_W = 2 * Q_W;
  localparam signed [M_W+1:0] Q_MAX = (1 <<< (Q_W - 1)) - 1;
  localparam signed [M_W+1:0] Q_MIN = -((1 <<< (Q_W - 1)) - 1);
  localparam signed [S_W-1:0] S_TOP = S_MAX[S_W-1:0];

  wire signed [M_W-1:0] m_i = average[0+:M_W];
  wire signed [M_W-1:0] m_q = average[M_W+:M_W];

  // leading one of max(|Re m|, |Im m|)
  wire [M_W-1:0] abs_i = m_i[M_W-1] ? -m_i : m_i;
  wire [M_W-1:0] abs_q = m_q[M_W-1] ? -m_q : m_q;
  wire [M_W-1:0] either = abs_i | abs_q;

  reg signed [S_W-1:0] exponent;
  // The exponent spans -10 to 12.
  /* verilator lint_off UNUSEDSIGNAL */
  integer exponent_full;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @* begin
    exponent_full = S_MAX;
    for (bit_index = TOP - S_MAX + 1; bit_index < M_W; bit_index = bit_index + 1) begin
      if (either[bit_index]) begin
        exponent_full = TOP - bit_index;
      end
    end
    exponent = exponent_full[S_W-1:0];
  end

  // q = rnd(conj(m), 12 - s), saturated to the symmetric range
  function signed [Q_W-1:0] scale_ref;
    input signed [M_W:0] value;
    input [SHIFT_W-1:0] shift;
    reg signed [M_W+1:0] rounded;
    begin
      if (shift == 0) begin
        rounded = {value[M_W], value};
      end else begin
        rounded = $signed({value[M_W], value} + ({{(M_W + 1) {1'b0}}, 1'b1} << (shift - 1'b1)));
        rounded = rounded >>> shift;
      end
      if (rounded > Q_MAX) begin
        scale_ref = Q_MAX[Q_W-1:0];
      end else if (rounded < Q_MIN) begin
        scale_ref = Q_MIN[Q_W-1:0];
      end else begin
        scale_ref = rounded[Q_W-1:0];
      end
    end
  endfunction

  wire [SHIFT_W-1:0] ref_shift = S_TOP - exponent;
  reg [S_W-1:0] exponent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= {2 * Q_W{1'b0}};
      exponent_q <= S_TOP;
    end else begin
      q <= {scale_ref(-{m_q[M_W-1], m_q}, ref_shift), scale_ref({m_i[M_W-1], m_i}, ref_shift)};
      exponent_q <= exponent;
    end
  end

  // k = 2^-s |q|^2 as a power of two: s - round(log2 |q|^2), with |q|^2 = Qm 2^-16
  wire signed [Q_W-1:0] q_i = q[0+:Q_W];
  wire signed [Q_W-1:0] q_q = q[Q_W+:Q_W];
  wire [QM_W-1:0] magnitude = q_i * q_i + q_q * q_q;

  // thresholds 2^(e + 16.5) rounded up, for e = -2 to 2
  localparam [QM_W-1:0] HALF_M2 = 23171;
  localparam [QM_W-1:0] HALF_M1 = 46341;
  localparam [QM_W-1:0] HALF_0 = 92682;
  localparam [QM_W-1:0] HALF_1 = 185364;
  localparam [QM_W-1:0] HALF_2 = 370728;

  reg signed [KEXP_W-1:0] log_magnitude;

  always @* begin
    if (magnitude >= HALF_2) begin
      log_magnitude = 3;
    end else if (magnitude >= HALF_1) begin
      log_magnitude = 2;
    end else if (magnitude >= HALF_0) begin
      log_magnitude = 1;
    end else if (magnitude >= HALF_M1) begin
      log_magnitude = 0;
    end else if (magnitude >= HALF_M2) begin
      log_magnitude = -1;
    end else begin
      log_magnitude = -2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kexp   <= {KEXP_W{1'b0}};
      kvalid <= 1'b0;
    end else begin
      kexp   <= exponent_q - log_magnitude;
      kvalid <= magnitude != 0;
    end
  end

endmodule
