// Symbol decisions, differential decoding and the output stream. Edge 6 takes the hard
// decision, reliability and erasure of every lane from the rotated slot, and edge 7
// decodes each bit against the symbol before it, packs the beat with its status byte and
// sums the lane power and cross terms that lcr_pll formed. At edge 8 the beat goes into
// the output buffer and the block sums, with lcr_pll's S, update the lock and slip
// detectors.

module lcr_decide #(
    parameter integer LANES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                rot_valid_s5,
    input wire                rot_first_s5,
    input wire                rot_gap_s5,
    input wire                rot_commit_s5,
    // Only I enters the decisions.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [20*LANES-1:0] rot_data_s5,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [14*LANES-1:0] pll_power_s6,
    input wire [15*LANES-1:0] pll_cross_s6,
    input wire [14+$clog2(LANES)-1:0] pll_sens_sum_s7,

    input wire [7:0] csr_soft_scale,
    input wire [3:0] csr_erase_thr,
    input wire [3:0] csr_lock_sh,
    input wire [3:0] csr_slip_sh,
    input wire [7:0] csr_lock_on,
    input wire [7:0] csr_lock_off,
    input wire       csr_ovf_clear,
    input wire       pll_lock_clear,
    input wire       pll_hold,

    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire [   10*LANES-1:0] m_axis_tdata,
    output wire [ 10*LANES/8-1:0] m_axis_tkeep,
    output wire [2*(LANES+8)-1:0] m_axis_tuser,

    output wire dec_locked,
    output wire dec_lock_gained,
    output wire dec_lock_lost,
    output wire dec_slip,
    output wire dec_slip_neg,
    output wire dec_drop,
    output wire dec_overflow
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = (1 + LCR_SOFT_W) * LANES;
  localparam integer USER_W = LANES + LCR_TU_STATUS_W;
  localparam integer MAG_W = LCR_SMP_W;
  localparam integer SCALED_W = MAG_W + 8;
  localparam integer SENS_SUM_W = LCR_SENS_W + $clog2(LANES);
  // Block sums are 20 bits whatever the lane count, which is exact up to 32 lanes.
  localparam integer SUM_W = LCR_LOCK_ACC_W - 8;
  localparam [LCR_SOFT_W-1:0] SOFT_MAX = {LCR_SOFT_W{1'b1}};

  // active copies of DECIDE_CFG
  // The active copies are read by the bound checker only.
  wire [7:0] soft_scale;
  wire [3:0] erase_thr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] dec_soft_scale;
  wire [3:0] dec_erase_thr;
  /* verilator lint_on UNUSEDSIGNAL */

  lcr_commit_reg #(
      .WIDTH(12),
      .RESET_VALUE({
        LCR_RST_DECIDE_CFG[LCR_SOFT_SCALE_LSB+:8], LCR_RST_DECIDE_CFG[LCR_ERASE_THR_LSB+:4]
      })
  ) u_decide_cfg (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(rot_commit_s5),
      .shadow({csr_soft_scale, csr_erase_thr}),
      .active({dec_soft_scale, dec_erase_thr}),
      .used  ({soft_scale, erase_thr})
  );

  // per-lane symbol terms
  wire [           LANES-1:0] sym_hard;
  wire [LCR_SOFT_W*LANES-1:0] sym_rel;
  wire [           LANES-1:0] sym_erased;

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_sym
      wire signed [LCR_SMP_W-1:0] lane_i = rot_data_s5[k*LCR_LANE_SMP_W+:LCR_SMP_W];
      wire [MAG_W-1:0] magnitude = lane_i[LCR_SMP_W-1] ? -lane_i : lane_i;
      // the low 10 bits of the product are shifted out
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SCALED_W-1:0] scaled = magnitude * soft_scale;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LCR_SOFT_W-1:0] rel = |scaled[SCALED_W-1:10+LCR_SOFT_W] ? SOFT_MAX
                                                                     : scaled[10+:LCR_SOFT_W];

      assign sym_hard[k] = lane_i[LCR_SMP_W-1];
      assign sym_rel[k*LCR_SOFT_W+:LCR_SOFT_W] = rel;
      assign sym_erased[k] = rel < erase_thr;
    end
  endgenerate

  // edge 6
  reg                        dec_valid_s6;
  reg                        dec_first_s6;
  reg                        dec_gap_s6;
  reg                        dec_commit_s6;
  reg [           LANES-1:0] dec_hard_s6;
  reg [LCR_SOFT_W*LANES-1:0] dec_rel_s6;
  reg [           LANES-1:0] dec_erased_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s6  <= 1'b0;
      dec_first_s6  <= 1'b0;
      dec_gap_s6    <= 1'b0;
      dec_commit_s6 <= 1'b0;
    end else begin
      dec_valid_s6  <= rot_valid_s5;
      dec_first_s6  <= rot_first_s5;
      dec_gap_s6    <= rot_gap_s5;
      dec_commit_s6 <= rot_commit_s5;
    end
  end

  // Only valid slots read the data registers, so they have no reset.
  always @(posedge clk) begin
    dec_hard_s6   <= sym_hard;
    dec_rel_s6    <= sym_rel;
    dec_erased_s6 <= sym_erased;
  end

  // lane-0 predecessor, lane N-1 of the last valid slot
  reg                  dec_prev_hard;
  reg [LCR_SOFT_W-1:0] dec_prev_rel;
  reg                  dec_prev_erased;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_prev_hard   <= 1'b0;
      dec_prev_rel    <= {LCR_SOFT_W{1'b0}};
      dec_prev_erased <= 1'b0;
    end else if (dec_valid_s6) begin
      dec_prev_hard   <= dec_hard_s6[LANES-1];
      dec_prev_rel    <= dec_rel_s6[(LANES-1)*LCR_SOFT_W+:LCR_SOFT_W];
      dec_prev_erased <= dec_erased_s6[LANES-1];
    end
  end

  // predecessor symbols, lane k from lane k-1
  wire [           LANES-1:0] pred_hard = {dec_hard_s6[LANES-2:0], dec_prev_hard};
  wire [LCR_SOFT_W*LANES-1:0] pred_rel = {dec_rel_s6[LCR_SOFT_W*(LANES-1)-1:0], dec_prev_rel};
  wire [           LANES-1:0] pred_erased = {dec_erased_s6[LANES-2:0], dec_prev_erased};
  wire                        pred_lost = dec_first_s6 | dec_gap_s6;

  // differential decoding
  wire [           LANES-1:0] bit_value = dec_hard_s6 ^ pred_hard;
  wire [           LANES-1:0] bit_erased;
  wire [LCR_SOFT_W*LANES-1:0] bit_soft;

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_bit
      wire [LCR_SOFT_W-1:0] rel = dec_rel_s6[k*LCR_SOFT_W+:LCR_SOFT_W];
      wire [LCR_SOFT_W-1:0] rel_pred = pred_rel[k*LCR_SOFT_W+:LCR_SOFT_W];
      wire lost = (k == 0) ? pred_lost : 1'b0;

      assign bit_erased[k] = dec_erased_s6[k] | pred_erased[k] | lost | ~dec_locked | pll_hold;
      assign bit_soft[k*LCR_SOFT_W+:LCR_SOFT_W] = bit_erased[k] ? {LCR_SOFT_W{1'b0}}
                                                              : (rel < rel_pred) ? rel : rel_pred;
    end
  endgenerate

  // status byte; gap_out is filled in by the buffer at the write
  wire dec_slip_pending;
  wire dec_slip_pending_neg;
  wire [LCR_TU_STATUS_W-1:0] status;

  assign status[LCR_TU_LOCKED]     = dec_locked;
  assign status[LCR_TU_HOLDOVER]   = pll_hold;
  assign status[LCR_TU_SLIP]       = dec_slip_pending;
  assign status[LCR_TU_SLIP_DIR]   = dec_slip_pending_neg;
  assign status[LCR_TU_GAP_IN]     = dec_gap_s6;
  assign status[LCR_TU_GAP_OUT]    = 1'b0;
  assign status[LCR_TU_FIRST]      = dec_first_s6;
  assign status[LCR_TU_STATUS_W-1] = 1'b0;

  // block sums of the lane power and cross terms
  reg [SUM_W-1:0] sum_power;
  reg [SUM_W-1:0] sum_cross;
  integer j;

  always @* begin
    sum_power = {SUM_W{1'b0}};
    sum_cross = {SUM_W{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      sum_power = sum_power + {{(SUM_W - LCR_POWER_W) {1'b0}}, pll_power_s6[j*LCR_POWER_W+:LCR_POWER_W]};
      sum_cross = sum_cross + {
        {(SUM_W - LCR_CROSS_W) {pll_cross_s6[j*LCR_CROSS_W+LCR_CROSS_W-1]}},
        pll_cross_s6[j*LCR_CROSS_W+:LCR_CROSS_W]
      };
    end
  end

  // edge 7
  reg              dec_valid_s7;
  reg              dec_commit_s7;
  reg [BEAT_W-1:0] dec_data_s7;
  reg [USER_W-1:0] dec_user_s7;
  reg [ SUM_W-1:0] dec_b_s7;
  reg [ SUM_W-1:0] dec_c_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s7  <= 1'b0;
      dec_commit_s7 <= 1'b0;
    end else begin
      dec_valid_s7  <= dec_valid_s6;
      dec_commit_s7 <= dec_commit_s6;
    end
  end

  always @(posedge clk) begin
    dec_data_s7 <= {bit_soft, bit_value};
    dec_user_s7 <= {status, bit_erased};
    dec_b_s7    <= sum_power;
    dec_c_s7    <= sum_cross;
  end

  // A is lcr_pll's own edge-7 register
  wire [SUM_W-1:0] dec_a_s7 = {
    {(SUM_W - SENS_SUM_W) {pll_sens_sum_s7[SENS_SUM_W-1]}}, pll_sens_sum_s7
  };

  // edge 8
  lcr_lockdet #(
      .LANES(LANES)
  ) u_lockdet (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_valid_s7        (dec_valid_s7),
      .dec_commit_s7       (dec_commit_s7),
      .dec_a_s7            (dec_a_s7),
      .dec_b_s7            (dec_b_s7),
      .dec_c_s7            (dec_c_s7),
      .dec_slip_take       (dec_valid_s6),
      .csr_lock_sh         (csr_lock_sh),
      .csr_slip_sh         (csr_slip_sh),
      .csr_lock_on         (csr_lock_on),
      .csr_lock_off        (csr_lock_off),
      .pll_lock_clear      (pll_lock_clear),
      .pll_hold            (pll_hold),
      .dec_locked          (dec_locked),
      .dec_lock_gained     (dec_lock_gained),
      .dec_lock_lost       (dec_lock_lost),
      .dec_slip            (dec_slip),
      .dec_slip_neg        (dec_slip_neg),
      .dec_slip_pending    (dec_slip_pending),
      .dec_slip_pending_neg(dec_slip_pending_neg)
  );

  lcr_obuf #(
      .LANES(LANES)
  ) u_obuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_valid_s7 (dec_valid_s7),
      .dec_data_s7  (dec_data_s7),
      .dec_user_s7  (dec_user_s7),
      .csr_ovf_clear(csr_ovf_clear),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .dec_drop     (dec_drop),
      .dec_overflow (dec_overflow)
  );

endmodule
