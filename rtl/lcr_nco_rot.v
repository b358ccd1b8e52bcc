// Carrier NCO and derotator. The NCO steps its phase by N times the frequency plus the
// PLL's delta on every clock, valid slot or not, so the carrier stays continuous across
// gaps. At edge 3 each lane's phase is reduced to a 10-bit table index, and the lane
// rotators turn the AGC samples by that angle, with the slot sideband following to edge 5.

module lcr_nco_rot #(
    parameter LANES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                agc_valid_s3,
    input wire                agc_first_s3,
    input wire                agc_gap_s3,
    input wire                agc_commit_s3,
    input wire [        47:0] agc_blk_s3,
    input wire [20*LANES-1:0] agc_data_s3,

    input wire [31:0] pll_delta,
    /* verilator lint_off UNUSEDSIGNAL */
    // The integrator fraction below the frequency LSB does not reach the NCO.
    input wire [47:0] pll_nu,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] f_eph,
    input wire [31:0] f_fll,

    output reg                 rot_valid_s5,
    output reg                 rot_first_s5,
    output reg                 rot_gap_s5,
    output reg                 rot_commit_s5,
    output reg  [        47:0] rot_blk_s5,
    output wire [20*LANES-1:0] rot_data_s5,

    output reg [31:0] nco_phase,
    output reg [31:0] nco_freq
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [LCR_PHASE_W-1:0] LANE_COUNT = LANES;

  localparam integer IDX_LSB = LCR_PHASE_W - LCR_TRIG_IDX_W;
  localparam [LCR_PHASE_W-1:0] IDX_HALF = 1 << (IDX_LSB - 1);

  // next frequency and block phase
  wire [LCR_FREQ_W-1:0] nu_freq = pll_nu[LCR_NU_W-1-:LCR_FREQ_W];
  wire [LCR_FREQ_W-1:0] freq_next = f_eph + f_fll + nu_freq;
  wire [LCR_PHASE_W-1:0] block_phase = nco_freq * LANE_COUNT;
  wire [LCR_PHASE_W-1:0] phase_next = nco_phase + block_phase + pll_delta;

  // frequency in carry-save form for the lane trees
  wire [LCR_FREQ_W-1:0] freq_save = f_eph ^ f_fll ^ nu_freq;
  wire [LCR_FREQ_W-1:0] freq_carry = {
    (f_eph[LCR_FREQ_W-2:0] & f_fll[LCR_FREQ_W-2:0])
        | (f_eph[LCR_FREQ_W-2:0] & nu_freq[LCR_FREQ_W-2:0])
        | (f_fll[LCR_FREQ_W-2:0] & nu_freq[LCR_FREQ_W-2:0]),
    1'b0
  };

  // The lanes need theta_reg + N f_reg before delta arrives, so that sum (with the index
  // rounding half) is kept in a register of its own beside theta_reg and f_reg. Its next
  // value is built from carry-save terms, not from phase_next and freq_next, to avoid two
  // carry chains in a row.
  wire [LCR_PHASE_W-1:0] phase_save = nco_phase ^ block_phase ^ pll_delta;
  wire [LCR_PHASE_W-1:0] phase_carry = {
    (nco_phase[LCR_PHASE_W-2:0] & block_phase[LCR_PHASE_W-2:0])
        | (nco_phase[LCR_PHASE_W-2:0] & pll_delta[LCR_PHASE_W-2:0])
        | (block_phase[LCR_PHASE_W-2:0] & pll_delta[LCR_PHASE_W-2:0]),
    1'b0
  };
  wire [LCR_PHASE_W-1:0] base_next = phase_save + phase_carry + freq_save * LANE_COUNT
      + freq_carry * LANE_COUNT + IDX_HALF;
  reg [LCR_PHASE_W-1:0] nco_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= {LCR_PHASE_W{1'b0}};
      nco_freq  <= {LCR_FREQ_W{1'b0}};
      nco_base  <= IDX_HALF;
    end else begin
      nco_phase <= phase_next;
      nco_freq  <= freq_next;
      nco_base  <= base_next;
    end
  end

  // lane phases, edge 3
  // The table address leaves the lane-phase stage as a binary column and a one-hot row, so
  // the table read after edge 3 is one AND-OR level over small tables.
  localparam integer ROW_W = LCR_TRIG_ADDR_W - LCR_TRIG_COL_W;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LCR_TRIG_IDX_W-1:0] lane_index;
      wire [ROW_W-1:0] lane_row = lane_index[LCR_TRIG_ADDR_W-1:LCR_TRIG_COL_W];

      reg [1:0] nco_quad_s3;
      reg [LCR_TRIG_COL_W-1:0] nco_col_s3;
      reg [LCR_TRIG_ROWS-1:0] nco_row_s3;

      lcr_lane_phase #(
          .LANE(lane)
      ) lane_phase (
          .base      (nco_base),
          .delta     (pll_delta),
          .freq_save (freq_save),
          .freq_carry(freq_carry),
          .index     (lane_index)
      );

      // Reset, because a valid slot can meet the first index after reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nco_quad_s3 <= 2'd0;
          nco_col_s3  <= {LCR_TRIG_COL_W{1'b0}};
          nco_row_s3  <= {{(LCR_TRIG_ROWS - 1) {1'b0}}, 1'b1};
        end else begin
          nco_quad_s3 <= lane_index[LCR_TRIG_IDX_W-1-:2];
          nco_col_s3  <= lane_index[LCR_TRIG_COL_W-1:0];
          nco_row_s3  <= {{(LCR_TRIG_ROWS - 1) {1'b0}}, 1'b1} << lane_row;
        end
      end

      lcr_rotator rotator (
          .clk        (clk),
          .nco_quad_s3(nco_quad_s3),
          .nco_col_s3 (nco_col_s3),
          .nco_row_s3 (nco_row_s3),
          .agc_data_s3(agc_data_s3[lane*LCR_LANE_SMP_W+:LCR_LANE_SMP_W]),
          .rot_data_s5(rot_data_s5[lane*LCR_LANE_SMP_W+:LCR_LANE_SMP_W])
      );
    end
  endgenerate

  // slot sideband, edges 4 and 5
  reg                 nco_valid_s4;
  reg                 nco_first_s4;
  reg                 nco_gap_s4;
  reg                 nco_commit_s4;
  reg [LCR_BLK_W-1:0] nco_blk_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s4  <= 1'b0;
      nco_first_s4  <= 1'b0;
      nco_gap_s4    <= 1'b0;
      nco_commit_s4 <= 1'b0;
      nco_blk_s4    <= {LCR_BLK_W{1'b0}};
      rot_valid_s5  <= 1'b0;
      rot_first_s5  <= 1'b0;
      rot_gap_s5    <= 1'b0;
      rot_commit_s5 <= 1'b0;
      rot_blk_s5    <= {LCR_BLK_W{1'b0}};
    end else begin
      nco_valid_s4  <= agc_valid_s3;
      nco_first_s4  <= agc_first_s3;
      nco_gap_s4    <= agc_gap_s3;
      nco_commit_s4 <= agc_commit_s3;
      nco_blk_s4    <= agc_blk_s3;
      rot_valid_s5  <= nco_valid_s4;
      rot_first_s5  <= nco_first_s4;
      rot_gap_s5    <= nco_gap_s4;
      rot_commit_s5 <= nco_commit_s4;
      rot_blk_s5    <= nco_blk_s4;
    end
  end

endmodule
