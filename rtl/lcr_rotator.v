// Carrier derotation of one lane by a 10-bit phase index, given as the quadrant, the
// table column and the one-hot table row.
//
// The quadrant is applied to the sample as an exact turn by a multiple of 90 degrees,
// which leaves a first-quadrant rotation by the unsigned table values. The integer
// results are those of the signed quadrant table, and no negation sits between the table
// and the products, which are formed after edge 4.

module lcr_rotator (
    input  wire        clk,
    input  wire [ 1:0] nco_quad_s3,
    input  wire [ 3:0] nco_col_s3,
    input  wire [15:0] nco_row_s3,
    input  wire [19:0] agc_data_s3,
    output reg  [19:0] rot_data_s5
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TURN_W = LCR_SMP_W + 1;
  localparam integer TRIG_SHIFT = LCR_TRIG_W - 1;
  // COS_Q + SIN_Q stays below 363, so the biased sum fits in 19 bits.
  localparam integer DOT_W = LCR_SMP_W + LCR_TRIG_W;
  localparam integer ROUND_W = DOT_W - TRIG_SHIFT;

  localparam signed [DOT_W-1:0] ROUND_HALF = 1 <<< (TRIG_SHIFT - 1);
  localparam signed [ROUND_W-1:0] SMP_MAX = (1 <<< (LCR_SMP_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] SMP_MIN = -(1 <<< (LCR_SMP_W - 1));

  // quarter-wave table
  // Each row of the table is a small table on the column bits, and the one-hot row picks
  // one of them.
  localparam integer ROW_W = LCR_TRIG_ADDR_W - LCR_TRIG_COL_W;

  wire [1:0] quadrant = nco_quad_s3;
  wire [LCR_TRIG_ROWS*LCR_TRIG_W-1:0] row_sin;
  wire [LCR_TRIG_ROWS*LCR_TRIG_W-1:0] row_cos;

  genvar row;
  generate
    for (row = 0; row < LCR_TRIG_ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ADDR = row;

      lcr_sincos_rom sincos_rom (
          .addr   ({ROW_ADDR, nco_col_s3}),
          .sin_mag(row_sin[row*LCR_TRIG_W+:LCR_TRIG_W]),
          .cos_mag(row_cos[row*LCR_TRIG_W+:LCR_TRIG_W])
      );
    end
  endgenerate

  reg [LCR_TRIG_W-1:0] sin_mag;
  reg [LCR_TRIG_W-1:0] cos_mag;
  integer row_index;

  always @(*) begin
    sin_mag = {LCR_TRIG_W{1'b0}};
    cos_mag = {LCR_TRIG_W{1'b0}};
    for (row_index = 0; row_index < LCR_TRIG_ROWS; row_index = row_index + 1) begin
      sin_mag = sin_mag | ({LCR_TRIG_W{nco_row_s3[row_index]}} & row_sin[row_index*LCR_TRIG_W+:LCR_TRIG_W]);
      cos_mag = cos_mag | ({LCR_TRIG_W{nco_row_s3[row_index]}} & row_cos[row_index*LCR_TRIG_W+:LCR_TRIG_W]);
    end
  end

  // quadrant turn of the sample
  wire signed [LCR_SMP_W-1:0] in_i = agc_data_s3[LCR_SMP_W-1:0];
  wire signed [LCR_SMP_W-1:0] in_q = agc_data_s3[LCR_LANE_SMP_W-1:LCR_SMP_W];
  wire signed [   TURN_W-1:0] wide_i = {in_i[LCR_SMP_W-1], in_i};
  wire signed [   TURN_W-1:0] wide_q = {in_q[LCR_SMP_W-1], in_q};
  reg signed  [   TURN_W-1:0] turn_i;
  reg signed  [   TURN_W-1:0] turn_q;

  always @(*) begin
    case (quadrant)
      2'd0: begin
        turn_i = wide_i;
        turn_q = wide_q;
      end
      2'd1: begin
        turn_i = wide_q;
        turn_q = -wide_i;
      end
      2'd2: begin
        turn_i = -wide_i;
        turn_q = -wide_q;
      end
      default: begin
        turn_i = -wide_q;
        turn_q = wide_i;
      end
    endcase
  end

  // table values and turned sample, edge 4
  reg signed [    TURN_W-1:0] nco_turn_i_s4;
  reg signed [    TURN_W-1:0] nco_turn_q_s4;
  reg        [LCR_TRIG_W-1:0] nco_cos_s4;
  reg        [LCR_TRIG_W-1:0] nco_sin_s4;

  always @(posedge clk) begin
    nco_turn_i_s4 <= turn_i;
    nco_turn_q_s4 <= turn_q;
    nco_cos_s4    <= cos_mag;
    nco_sin_s4    <= sin_mag;
  end

  // products and rounding
  wire signed [LCR_TRIG_W:0] cos_val = {1'b0, nco_cos_s4};
  wire signed [LCR_TRIG_W:0] sin_val = {1'b0, nco_sin_s4};

  /* verilator lint_off UNUSEDSIGNAL */
  // Product bits below the rounding position are dropped once the bias is in.
  wire signed [DOT_W-1:0] dot_i = nco_turn_i_s4 * cos_val + nco_turn_q_s4 * sin_val + ROUND_HALF;
  wire signed [DOT_W-1:0] dot_q = nco_turn_q_s4 * cos_val - nco_turn_i_s4 * sin_val + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [ROUND_W-1:0] round_i = dot_i[DOT_W-1:TRIG_SHIFT];
  wire signed [ROUND_W-1:0] round_q = dot_q[DOT_W-1:TRIG_SHIFT];

  // saturation, edge 5
  function automatic [LCR_SMP_W-1:0] saturate;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > SMP_MAX) saturate = SMP_MAX[LCR_SMP_W-1:0];
      else if (value < SMP_MIN) saturate = SMP_MIN[LCR_SMP_W-1:0];
      else saturate = value[LCR_SMP_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    rot_data_s5 <= {saturate(round_q), saturate(round_i)};
  end

endmodule
