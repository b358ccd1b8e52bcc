// Separation averages of both rows. Every block with all four pairs usable updates the
// reference numerator m (SEP_SH) and the flag numerator and denominator (CONV_SH) at
// edge 8. The reference q = 2^s conj(m) / R^2 and its k shift are registered from m at
// every edge, and the rho compare for the flag runs over the two clocks after an update.

module lfe_cma_sep #(
    parameter integer STAT_W = 26,
    parameter integer DEN_W = 25,
    parameter integer Q_W = 10,
    parameter integer KEXP_W = 5
) (
    input clk,
    input rst_n,

    input                clear,
    input                update,
    input [2*STAT_W-1:0] num_x_s7,
    input [2*STAT_W-1:0] num_y_s7,
    input [   DEN_W-1:0] den_x_s7,
    input [   DEN_W-1:0] den_y_s7,
    input [         3:0] sep_sh,
    input [         3:0] conv_sh,
    input [         7:0] rho_on_field,
    input [         7:0] rho_off_field,

    output [ 2*Q_W-1:0] q_x,
    output [ 2*Q_W-1:0] q_y,
    output [KEXP_W-1:0] kexp_x,
    output [KEXP_W-1:0] kexp_y,
    output [       1:0] kvalid,
    output [       1:0] rho_on,
    output [       1:0] rho_off
);

  localparam integer AVG_SCALE = 4;
  localparam integer M_W = STAT_W + AVG_SCALE + 1;
  localparam integer D_W = DEN_W + AVG_SCALE;
  localparam [D_W-1:0] DEN_START = 1 << 20;

  function signed [M_W-1:0] average_step;
    input signed [M_W-1:0] average;
    input signed [STAT_W-1:0] sample;
    input [3:0] shift;
    reg signed [M_W:0] delta;
    begin
      delta = {{(M_W + 1 - STAT_W - AVG_SCALE) {sample[STAT_W-1]}}, sample, {AVG_SCALE{1'b0}}} -
          {average[M_W-1], average};
      delta = delta >>> shift;
      average_step = average + delta[M_W-1:0];
    end
  endfunction

  // averages: m and the flag numerator per component, the flag denominator per row
  reg [4*M_W-1:0] ref_avg;
  reg [4*M_W-1:0] flag_avg;
  reg [2*D_W-1:0] den_avg;
  reg [4*M_W-1:0] ref_next;
  reg [4*M_W-1:0] flag_next;
  reg [2*D_W-1:0] den_next;

  wire [4*STAT_W-1:0] num_all = {num_y_s7, num_x_s7};
  wire [2*DEN_W-1:0] den_all = {den_y_s7, den_x_s7};
  reg signed [D_W:0] den_delta;
  integer c;

  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
      ref_next[M_W*c+:M_W] = average_step(ref_avg[M_W*c+:M_W], num_all[STAT_W*c+:STAT_W], sep_sh);
      flag_next[M_W*c+:M_W] =
          average_step(flag_avg[M_W*c+:M_W], num_all[STAT_W*c+:STAT_W], conv_sh);
    end
    for (c = 0; c < 2; c = c + 1) begin
      den_delta = $signed({1'b0, den_all[DEN_W*c+:DEN_W], {AVG_SCALE{1'b0}}}) -
          $signed({1'b0, den_avg[D_W*c+:D_W]});
      den_delta = den_delta >>> conv_sh;
      den_next[D_W*c+:D_W] = den_avg[D_W*c+:D_W] + den_delta[D_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_avg  <= {4 * M_W{1'b0}};
      flag_avg <= {4 * M_W{1'b0}};
      den_avg  <= {2{DEN_START}};
    end else if (clear) begin
      ref_avg  <= {4 * M_W{1'b0}};
      flag_avg <= {4 * M_W{1'b0}};
      den_avg  <= {2{DEN_START}};
    end else if (update) begin
      ref_avg  <= ref_next;
      flag_avg <= flag_next;
      den_avg  <= den_next;
    end
  end

  // reference of each row, loaded at every edge
  lfe_cma_ref #(
      .M_W   (M_W),
      .Q_W   (Q_W),
      .KEXP_W(KEXP_W)
  ) u_ref_x (
      .clk    (clk),
      .rst_n  (rst_n),
      .average(ref_avg[0+:2*M_W]),
      .q      (q_x),
      .kexp   (kexp_x),
      .kvalid (kvalid[0])
  );

  lfe_cma_ref #(
      .M_W   (M_W),
      .Q_W   (Q_W),
      .KEXP_W(KEXP_W)
  ) u_ref_y (
      .clk    (clk),
      .rst_n  (rst_n),
      .average(ref_avg[2*M_W+:2*M_W]),
      .q      (q_y),
      .kexp   (kexp_y),
      .kvalid (kvalid[1])
  );

  // rho compare: |Fm|^2 2^16 against (RHO Fd)^2, on truncated averages
  localparam integer T_SHIFT = 8;
  localparam integer T_W = 16;
  localparam integer MAG_W = 2 * T_W;
  localparam integer REF_PROD_W = T_W + 8;

  function signed [T_W-1:0] trunc_signed;
    input signed [M_W-1:0] value;
    reg signed [M_W-1:0] shifted;
    begin
      shifted = value >>> T_SHIFT;
      if (shifted > (1 <<< (T_W - 1)) - 1) begin
        trunc_signed = (1 <<< (T_W - 1)) - 1;
      end else if (shifted < -(1 <<< (T_W - 1))) begin
        trunc_signed = -(1 <<< (T_W - 1));
      end else begin
        trunc_signed = shifted[T_W-1:0];
      end
    end
  endfunction

  function [T_W-1:0] trunc_unsigned;
    input [D_W-1:0] value;
    reg [D_W-1:0] shifted;
    begin
      shifted = value >> T_SHIFT;
      trunc_unsigned = shifted[D_W-1:T_W] != 0 ? {T_W{1'b1}} : shifted[T_W-1:0];
    end
  endfunction

  reg [2*MAG_W-1:0] magnitude_s9;
  reg [2*REF_PROD_W-1:0] on_ref_s9;
  reg [2*REF_PROD_W-1:0] off_ref_s9;
  reg [2*MAG_W-1:0] magnitude_next;
  reg [2*REF_PROD_W-1:0] on_ref_next;
  reg [2*REF_PROD_W-1:0] off_ref_next;
  reg signed [T_W-1:0] part_i;
  reg signed [T_W-1:0] part_q;
  reg [T_W-1:0] den_part;
  integer row;

  always @* begin
    for (row = 0; row < 2; row = row + 1) begin
      part_i = trunc_signed(flag_avg[M_W*2*row+:M_W]);
      part_q = trunc_signed(flag_avg[M_W*(2*row+1)+:M_W]);
      den_part = trunc_unsigned(den_avg[D_W*row+:D_W]);
      magnitude_next[MAG_W*row+:MAG_W] = part_i * part_i + part_q * part_q;
      on_ref_next[REF_PROD_W*row+:REF_PROD_W] = rho_on_field * den_part;
      off_ref_next[REF_PROD_W*row+:REF_PROD_W] = rho_off_field * den_part;
    end
  end

  always @(posedge clk) begin
    magnitude_s9 <= magnitude_next;
    on_ref_s9    <= on_ref_next;
    off_ref_s9   <= off_ref_next;
  end

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rho
      wire [MAG_W+15:0] scaled = {magnitude_s9[MAG_W*r+:MAG_W], 16'h0000};
      wire [2*REF_PROD_W-1:0] on_square = on_ref_s9[REF_PROD_W*r+:REF_PROD_W] *
          on_ref_s9[REF_PROD_W*r+:REF_PROD_W];
      wire [2*REF_PROD_W-1:0] off_square = off_ref_s9[REF_PROD_W*r+:REF_PROD_W] *
          off_ref_s9[REF_PROD_W*r+:REF_PROD_W];
      assign rho_on[r]  = scaled > on_square;
      assign rho_off[r] = scaled < off_square;
    end
  endgenerate

endmodule
