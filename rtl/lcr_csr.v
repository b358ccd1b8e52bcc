// APB4 register block. Shadow registers feed the units directly, and a COMMIT write
// sends a one-clock request to ingress, which puts the marker into the next slot. The
// commit stays busy for as many clocks as the marker needs to reach the last stage, and
// shadow or CMD writes are held with wait states meanwhile. Reads complete at once from
// a mux on the address registered in the setup phase, writes take effect on the edge that
// completes the access, and a Doppler push that would overflow the queue is refused at
// that edge with PSLVERR.

module lcr_csr #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input         psel,
    input         penable,
    input         pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are word aligned, so paddr[1:0] is ignored, and pprot has no use here.
    input  [11:0] paddr,
    input  [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [31:0] pwdata,
    input  [ 3:0] pstrb,
    output [31:0] prdata,
    output        pready,
    output        pslverr,
    output        irq,

    output reg csr_enable,
    output reg csr_commit_req,
    output reg csr_reacquire,
    output reg csr_ovf_clear,
    output reg csr_dq_push,
    output reg csr_dq_flush,

    output reg [47:0] csr_dq_start,
    output reg [31:0] csr_dq_freq,
    output reg [31:0] csr_dq_rate,

    output        csr_det_linear,
    output        csr_fll_disable,
    output [ 1:0] csr_gear,
    output [11:0] csr_kp_acq_mant,
    output [ 4:0] csr_kp_acq_exp,
    output [11:0] csr_ki_acq_mant,
    output [ 4:0] csr_ki_acq_exp,
    output [11:0] csr_kp_trk_mant,
    output [ 4:0] csr_kp_trk_exp,
    output [11:0] csr_ki_trk_mant,
    output [ 4:0] csr_ki_trk_exp,
    output [ 9:0] csr_comp_m,
    output [15:0] csr_gear_dwell,
    output [23:0] csr_acq_timeout,
    output [15:0] csr_unlock_n,
    output [11:0] csr_agc_target,
    output [ 3:0] csr_agc_mu_acq,
    output [ 3:0] csr_agc_mu_trk,
    output [ 7:0] csr_agc_tol,
    output [15:0] csr_agc_settle_n,
    output [ 3:0] csr_lock_sh,
    output [ 3:0] csr_slip_sh,
    output [ 7:0] csr_lock_on,
    output [ 7:0] csr_lock_off,
    output [ 7:0] csr_soft_scale,
    output [ 3:0] csr_erase_thr,
    output [ 7:0] csr_fade_depth,
    output [ 7:0] csr_fade_hyst,
    output [ 3:0] csr_fade_avg_sh,
    output [ 3:0] csr_fade_ref_sh,
    output [15:0] csr_fade_exit_n,
    output [15:0] csr_grace,
    output [23:0] csr_hold_limit,
    output [ 3:0] csr_fll_win_first,
    output [ 3:0] csr_fll_win,
    output [ 3:0] csr_fll_gain_sh,
    output [ 3:0] csr_fll_handoff_n,
    output [ 7:0] csr_fll_gate,
    output [31:0] csr_fll_thresh,
    output [31:0] csr_freq_clamp,

    input [ 2:0] pll_state,
    input        dec_locked,
    input        pll_gear_trk,
    input        agc_settled,
    input        ing_running,
    input        dec_overflow,
    input        pll_hold,
    input        agc_fade,
    input        pll_stale,
    input        dop_full,
    input        dop_empty,
    input [ 3:0] dop_count,
    input        ing_missing,
    input        dec_drop,
    input        dec_slip,
    input        dec_slip_neg,
    input        dec_lock_gained,
    input        dec_lock_lost,
    input        agc_fade_start,
    input        agc_fade_end,
    input        dop_late,
    /* verilator lint_off UNUSEDSIGNAL */
    // A segment applied on time raises no event, so dop_applied has no use here.
    input        dop_applied,
    /* verilator lint_on UNUSEDSIGNAL */
    input [47:0] ing_blkcnt,
    input [47:0] ing_pps_capture,
    input        ing_pps_event,
    input [31:0] nco_freq,
    /* verilator lint_off UNUSEDSIGNAL */
    // OBS_NU shows the integrator bits [47:16] only
    input [47:0] pll_nu,
    /* verilator lint_on UNUSEDSIGNAL */
    input [31:0] fll_f_fll,
    input [31:0] dop_f_eph,
    input [15:0] agc_gain,
    input [31:0] nco_phase
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CSR_WORD_W = LCR_APB_ADDR_W - 2;
  localparam integer CSR_HI_W = LCR_BLK_W - 32;

  // The marker reaches the last stage at edge 8, so the commit is busy for 8 clocks.
  localparam integer CSR_COMMIT_CLOCKS = LCR_LATENCY;
  localparam integer CSR_COMMIT_CNT_W = 3;
  localparam integer CSR_COMMIT_LAST_INT = CSR_COMMIT_CLOCKS - 1;
  localparam [CSR_COMMIT_CNT_W-1:0] CSR_COMMIT_LAST = CSR_COMMIT_LAST_INT[CSR_COMMIT_CNT_W-1:0];

  // counter slots, in address order
  localparam integer CSR_CNT_W = 32;
  localparam integer CSR_CNT_NUM = 7;
  localparam integer CSR_CNT_MISSING = 0;
  localparam integer CSR_CNT_DROPPED = 1;
  localparam integer CSR_CNT_SLIP_POS = 2;
  localparam integer CSR_CNT_SLIP_NEG = 3;
  localparam integer CSR_CNT_LOCK_LOSS = 4;
  localparam integer CSR_CNT_FADE = 5;
  localparam integer CSR_CNT_LATE = 6;

  reg csr_commit_busy;
  reg [CSR_COMMIT_CNT_W-1:0] csr_commit_count;
  reg [LCR_INT_W-1:0] csr_int_status;
  reg [LCR_INT_W-1:0] csr_int_enable;
  reg [CSR_CNT_NUM*CSR_CNT_W-1:0] csr_cnt;
  reg [CSR_HI_W-1:0] csr_blk_hi;
  reg [CSR_HI_W-1:0] csr_pps_hi;
  reg csr_dq_error;

  reg [31:0] csr_read_word;
  reg csr_mapped;
  reg csr_read_only;
  wire [31:0] csr_shadow_word;

  // address decode
  wire [CSR_WORD_W-1:0] csr_word = paddr[LCR_APB_ADDR_W-1:2];

  // Every access phase decodes an address register loaded at every edge, which takes the
  // input delay of paddr off the paths to prdata, pready and the registers. APB holds
  // paddr from the setup phase on, so the register holds the address of every access
  // phase. It has no reset so that it also loads in the last reset cycle, where a setup
  // phase may fall.
  reg [CSR_WORD_W-1:0] csr_read_addr;

  always @(posedge clk) begin
    csr_read_addr <= csr_word;
  end

  wire csr_sel_ctrl = csr_read_addr == LCR_REG_CTRL[LCR_APB_ADDR_W-1:2];
  wire csr_sel_cmd = csr_read_addr == LCR_REG_CMD[LCR_APB_ADDR_W-1:2];
  wire csr_sel_int_status = csr_read_addr == LCR_REG_INT_STATUS[LCR_APB_ADDR_W-1:2];
  wire csr_sel_int_enable = csr_read_addr == LCR_REG_INT_ENABLE[LCR_APB_ADDR_W-1:2];
  wire csr_sel_dq_start_lo = csr_read_addr == LCR_REG_DQ_START_LO[LCR_APB_ADDR_W-1:2];
  wire csr_sel_dq_start_hi = csr_read_addr == LCR_REG_DQ_START_HI[LCR_APB_ADDR_W-1:2];
  wire csr_sel_dq_freq = csr_read_addr == LCR_REG_DQ_FREQ[LCR_APB_ADDR_W-1:2];
  wire csr_sel_dq_rate = csr_read_addr == LCR_REG_DQ_RATE[LCR_APB_ADDR_W-1:2];
  wire csr_sel_blk_lo = csr_read_addr == LCR_REG_BLK_LO[LCR_APB_ADDR_W-1:2];
  wire csr_sel_pps_lo = csr_read_addr == LCR_REG_PPS_LO[LCR_APB_ADDR_W-1:2];

  wire csr_sel_shadow = (csr_read_addr >= LCR_REG_LOOP_CFG[LCR_APB_ADDR_W-1:2]) &&
      (csr_read_addr <= LCR_REG_FREQ_CLAMP[LCR_APB_ADDR_W-1:2]);

  // APB handshake
  wire csr_access = psel && penable;
  wire csr_hold = psel && pwrite && csr_commit_busy && (csr_sel_shadow || csr_sel_cmd);

  // pready starts from a register, low through reset and the first cycle after it, so an
  // access whose setup phase is in that cycle still completes without a wait state.
  reg csr_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_live <= 1'b0;
    end else begin
      csr_live <= 1'b1;
    end
  end

  assign pready = csr_live && !csr_hold;

  wire csr_write_done = csr_access && pwrite && pready;
  wire csr_read_done = csr_access && !pwrite && pready;

  // write data
  wire [31:0] csr_byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] csr_write_value = (csr_read_word & ~csr_byte_mask) | (pwdata & csr_byte_mask);
  wire [31:0] csr_write_bits = pwdata & csr_byte_mask;

  // commands
  // A CMD write completes when its access phase finds csr_cmd_open set, which holds the
  // address and idle-commit terms taken one clock ahead and is clear in the first clock
  // after reset, as pready is. Only the APB strobes are then left in front of the command
  // pulses and the fan-out of the counter clear.
  reg csr_cmd_open;
  wire csr_cmd_write = csr_access && pwrite && csr_cmd_open;

  // A push to a full queue cancels the whole CMD write, unless a flush in the same write
  // empties the queue first. An APB access takes two clocks, so dop_full already counts
  // the push of the previous write.
  wire csr_push_refused = csr_cmd_write && csr_write_bits[LCR_CMD_DQ_PUSH] &&
      !csr_write_bits[LCR_CMD_DQ_FLUSH] && dop_full;
  wire csr_cmd_accept = csr_cmd_write && !csr_push_refused;
  wire csr_commit_start = csr_cmd_accept && csr_write_bits[LCR_CMD_COMMIT];
  wire csr_cnt_clear = csr_cmd_accept && csr_write_bits[LCR_CMD_CNT_CLEAR];
  wire csr_err_clear = csr_cmd_accept && csr_write_bits[LCR_CMD_ERR_CLEAR];
  wire csr_commit_done = csr_commit_busy && (csr_commit_count == CSR_COMMIT_LAST);

  assign pslverr = csr_access && pready &&
      (!csr_mapped || (pwrite && csr_read_only) || csr_push_refused);
  assign prdata = (csr_access && !pwrite) ? csr_read_word : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_commit_req <= 1'b0;
      csr_reacquire  <= 1'b0;
      csr_ovf_clear  <= 1'b0;
      csr_dq_push    <= 1'b0;
      csr_dq_flush   <= 1'b0;
    end else begin
      csr_commit_req <= csr_commit_start;
      csr_reacquire  <= csr_cmd_accept && csr_write_bits[LCR_CMD_REACQUIRE];
      csr_ovf_clear  <= csr_cmd_accept && csr_write_bits[LCR_CMD_OVF_CLEAR];
      csr_dq_push    <= csr_cmd_accept && csr_write_bits[LCR_CMD_DQ_PUSH];
      csr_dq_flush   <= csr_cmd_accept && csr_write_bits[LCR_CMD_DQ_FLUSH];
    end
  end

  // refused-push flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dq_error <= 1'b0;
    end else if (csr_push_refused) begin
      csr_dq_error <= 1'b1;
    end else if (csr_err_clear) begin
      csr_dq_error <= 1'b0;
    end
  end

  // commit in flight
  wire csr_commit_busy_next = csr_commit_start || (csr_commit_busy && !csr_commit_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cmd_open <= 1'b0;
    end else begin
      csr_cmd_open <= (csr_word == LCR_REG_CMD[LCR_APB_ADDR_W-1:2]) && !csr_commit_busy_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_commit_busy  <= 1'b0;
      csr_commit_count <= {CSR_COMMIT_CNT_W{1'b0}};
    end else if (csr_commit_start) begin
      csr_commit_busy  <= 1'b1;
      csr_commit_count <= {CSR_COMMIT_CNT_W{1'b0}};
    end else if (csr_commit_busy) begin
      csr_commit_busy  <= !csr_commit_done;
      csr_commit_count <= csr_commit_count + 1'b1;
    end
  end

  // control and interrupt enables
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable     <= 1'b0;
      csr_int_enable <= {LCR_INT_W{1'b0}};
    end else if (csr_write_done) begin
      if (csr_sel_ctrl) csr_enable <= csr_write_value[LCR_CTRL_ENABLE];
      if (csr_sel_int_enable) csr_int_enable <= csr_write_value[LCR_INT_W-1:0];
    end
  end

  // Doppler staging, direct
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dq_start <= {LCR_BLK_W{1'b0}};
      csr_dq_freq  <= {LCR_FREQ_W{1'b0}};
      csr_dq_rate  <= {LCR_FREQ_W{1'b0}};
    end else if (csr_write_done) begin
      if (csr_sel_dq_start_lo) csr_dq_start[31:0] <= csr_write_value;
      if (csr_sel_dq_start_hi) csr_dq_start[LCR_BLK_W-1:32] <= csr_write_value[CSR_HI_W-1:0];
      if (csr_sel_dq_freq) csr_dq_freq <= csr_write_value;
      if (csr_sel_dq_rate) csr_dq_rate <= csr_write_value;
    end
  end

  // interrupt status
  wire [LCR_INT_W-1:0] csr_int_event;
  wire [LCR_INT_W-1:0] csr_int_clear;

  assign csr_int_event[LCR_INT_LOCK_GAINED] = dec_lock_gained;
  assign csr_int_event[LCR_INT_LOCK_LOST] = dec_lock_lost;
  assign csr_int_event[LCR_INT_FADE_START] = agc_fade_start;
  assign csr_int_event[LCR_INT_FADE_END] = agc_fade_end;
  assign csr_int_event[LCR_INT_MISSING] = ing_missing;
  assign csr_int_event[LCR_INT_OVERFLOW] = dec_drop;
  assign csr_int_event[LCR_INT_DQ_EVENT] = dop_late || csr_push_refused;
  assign csr_int_event[LCR_INT_PPS] = ing_pps_event;
  assign csr_int_event[LCR_INT_COMMIT_DONE] = csr_commit_done;
  assign csr_int_event[LCR_INT_SLIP] = dec_slip;

  assign csr_int_clear = (csr_write_done && csr_sel_int_status) ?
      csr_write_bits[LCR_INT_W-1:0] : {LCR_INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_int_status <= {LCR_INT_W{1'b0}};
    end else begin
      csr_int_status <= (csr_int_status & ~csr_int_clear) | csr_int_event;
    end
  end

  assign irq = |(csr_int_status & csr_int_enable);

  // shadow registers
  lcr_csr_shadow #(
      .LANES(LANES)
  ) u_shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_write_done   (csr_write_done),
      .csr_word         (csr_read_addr),
      .csr_write_value  (csr_write_value),
      .csr_read_addr    (csr_read_addr),
      .csr_shadow_word  (csr_shadow_word),
      .csr_det_linear   (csr_det_linear),
      .csr_fll_disable  (csr_fll_disable),
      .csr_gear         (csr_gear),
      .csr_kp_acq_mant  (csr_kp_acq_mant),
      .csr_kp_acq_exp   (csr_kp_acq_exp),
      .csr_ki_acq_mant  (csr_ki_acq_mant),
      .csr_ki_acq_exp   (csr_ki_acq_exp),
      .csr_kp_trk_mant  (csr_kp_trk_mant),
      .csr_kp_trk_exp   (csr_kp_trk_exp),
      .csr_ki_trk_mant  (csr_ki_trk_mant),
      .csr_ki_trk_exp   (csr_ki_trk_exp),
      .csr_comp_m       (csr_comp_m),
      .csr_gear_dwell   (csr_gear_dwell),
      .csr_acq_timeout  (csr_acq_timeout),
      .csr_unlock_n     (csr_unlock_n),
      .csr_agc_target   (csr_agc_target),
      .csr_agc_mu_acq   (csr_agc_mu_acq),
      .csr_agc_mu_trk   (csr_agc_mu_trk),
      .csr_agc_tol      (csr_agc_tol),
      .csr_agc_settle_n (csr_agc_settle_n),
      .csr_lock_sh      (csr_lock_sh),
      .csr_slip_sh      (csr_slip_sh),
      .csr_lock_on      (csr_lock_on),
      .csr_lock_off     (csr_lock_off),
      .csr_soft_scale   (csr_soft_scale),
      .csr_erase_thr    (csr_erase_thr),
      .csr_fade_depth   (csr_fade_depth),
      .csr_fade_hyst    (csr_fade_hyst),
      .csr_fade_avg_sh  (csr_fade_avg_sh),
      .csr_fade_ref_sh  (csr_fade_ref_sh),
      .csr_fade_exit_n  (csr_fade_exit_n),
      .csr_grace        (csr_grace),
      .csr_hold_limit   (csr_hold_limit),
      .csr_fll_win_first(csr_fll_win_first),
      .csr_fll_win      (csr_fll_win),
      .csr_fll_gain_sh  (csr_fll_gain_sh),
      .csr_fll_handoff_n(csr_fll_handoff_n),
      .csr_fll_gate     (csr_fll_gate),
      .csr_fll_thresh   (csr_fll_thresh),
      .csr_freq_clamp   (csr_freq_clamp)
  );

  // event counters
  wire [CSR_CNT_NUM-1:0] csr_cnt_event;

  assign csr_cnt_event[CSR_CNT_MISSING]   = ing_missing;
  assign csr_cnt_event[CSR_CNT_DROPPED]   = dec_drop;
  assign csr_cnt_event[CSR_CNT_SLIP_POS]  = dec_slip && !dec_slip_neg;
  assign csr_cnt_event[CSR_CNT_SLIP_NEG]  = dec_slip && dec_slip_neg;
  assign csr_cnt_event[CSR_CNT_LOCK_LOSS] = dec_lock_lost;
  assign csr_cnt_event[CSR_CNT_FADE]      = agc_fade_start;
  assign csr_cnt_event[CSR_CNT_LATE]      = dop_late;

  // Each counter adds in two halves. The upper half takes its carry from a register
  // that marks the lower half all ones, so no carry runs through all 32 bits, and the
  // clear has no carry chain to wait for.
  localparam integer CSR_CNT_LOW_W = CSR_CNT_W / 2;
  localparam integer CSR_CNT_HIGH_W = CSR_CNT_W - CSR_CNT_LOW_W;
  localparam [CSR_CNT_LOW_W-1:0] CSR_CNT_LOW_FULL = {CSR_CNT_LOW_W{1'b1}};

  reg [CSR_CNT_NUM-1:0] csr_cnt_low_full;

  genvar cnt_index;
  generate
    for (cnt_index = 0; cnt_index < CSR_CNT_NUM; cnt_index = cnt_index + 1) begin : g_cnt
      wire [CSR_CNT_LOW_W-1:0] count_low = csr_cnt[cnt_index*CSR_CNT_W+:CSR_CNT_LOW_W];
      wire [CSR_CNT_HIGH_W-1:0] count_high =
          csr_cnt[cnt_index*CSR_CNT_W+CSR_CNT_LOW_W+:CSR_CNT_HIGH_W];
      wire low_full = csr_cnt_low_full[cnt_index];
      wire at_max = low_full && (&count_high);
      wire step = csr_cnt_event[cnt_index] && !at_max;
      wire low_full_next = step ? (count_low == CSR_CNT_LOW_FULL - 1'b1) :
          (count_low == CSR_CNT_LOW_FULL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_cnt[cnt_index*CSR_CNT_W+:CSR_CNT_W] <= {CSR_CNT_W{1'b0}};
          csr_cnt_low_full[cnt_index] <= 1'b0;
        end else if (csr_cnt_clear) begin
          csr_cnt[cnt_index*CSR_CNT_W+:CSR_CNT_W] <= {CSR_CNT_W{1'b0}};
          csr_cnt_low_full[cnt_index] <= 1'b0;
        end else begin
          csr_cnt[cnt_index*CSR_CNT_W+:CSR_CNT_W] <= {
            count_high + {{(CSR_CNT_HIGH_W - 1) {1'b0}}, step && low_full},
            count_low + {{(CSR_CNT_LOW_W - 1) {1'b0}}, step}
          };
          csr_cnt_low_full[cnt_index] <= low_full_next;
        end
      end
    end
  endgenerate

  // upper-half snapshots, loaded by the low-half read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_blk_hi <= {CSR_HI_W{1'b0}};
      csr_pps_hi <= {CSR_HI_W{1'b0}};
    end else if (csr_read_done) begin
      if (csr_sel_blk_lo) csr_blk_hi <= ing_blkcnt[LCR_BLK_W-1:32];
      if (csr_sel_pps_lo) csr_pps_hi <= ing_pps_capture[LCR_BLK_W-1:32];
    end
  end

  // status word
  reg [31:0] csr_status_word;

  always @(*) begin
    csr_status_word = 32'd0;
    csr_status_word[LCR_STATUS_STATE_LSB+:LCR_STATE_W] = pll_state;
    csr_status_word[LCR_STATUS_LOCKED] = dec_locked;
    csr_status_word[LCR_STATUS_GEAR_TRK] = pll_gear_trk;
    csr_status_word[LCR_STATUS_AGC_SETTLED] = agc_settled;
    csr_status_word[LCR_STATUS_COMMIT_BUSY] = csr_commit_busy;
    csr_status_word[LCR_STATUS_RUNNING] = ing_running;
    csr_status_word[LCR_STATUS_OVERFLOW] = dec_overflow;
    csr_status_word[LCR_STATUS_HOLDOVER] = pll_hold;
    csr_status_word[LCR_STATUS_FADE] = agc_fade;
    csr_status_word[LCR_STATUS_STALE] = pll_stale;
    csr_status_word[LCR_STATUS_DQ_FULL] = dop_full;
    csr_status_word[LCR_STATUS_DQ_EMPTY] = dop_empty;
    csr_status_word[LCR_STATUS_DQ_COUNT_LSB+:LCR_DQ_CNT_W] = dop_count;
    csr_status_word[LCR_STATUS_DQ_ERROR] = csr_dq_error;
  end

  // Read select and access type, decoded from paddr and loaded with csr_read_addr, so the
  // read mux is a single AND-OR level behind registers.
  localparam integer RD_ID = 0;
  localparam integer RD_CTRL = 1;
  localparam integer RD_STATUS = 2;
  localparam integer RD_INT_STATUS = 3;
  localparam integer RD_INT_ENABLE = 4;
  localparam integer RD_DQ_START_LO = 5;
  localparam integer RD_DQ_START_HI = 6;
  localparam integer RD_DQ_FREQ = 7;
  localparam integer RD_DQ_RATE = 8;
  localparam integer RD_CNT = 9;
  localparam integer RD_BLK_LO = RD_CNT + CSR_CNT_NUM;
  localparam integer RD_BLK_HI = RD_BLK_LO + 1;
  localparam integer RD_PPS_LO = RD_BLK_LO + 2;
  localparam integer RD_PPS_HI = RD_BLK_LO + 3;
  localparam integer RD_OBS_FREQ = RD_BLK_LO + 4;
  localparam integer RD_OBS_NU = RD_BLK_LO + 5;
  localparam integer RD_OBS_FFLL = RD_BLK_LO + 6;
  localparam integer RD_OBS_FEPH = RD_BLK_LO + 7;
  localparam integer RD_OBS_GAIN = RD_BLK_LO + 8;
  localparam integer RD_OBS_PHASE = RD_BLK_LO + 9;
  localparam integer RD_SHADOW = RD_BLK_LO + 10;
  localparam integer RD_W = RD_SHADOW + 1;

  reg [RD_W-1:0] read_sel_next;
  reg mapped_next;
  reg read_only_next;
  wire word_shadow = (csr_word >= LCR_REG_LOOP_CFG[LCR_APB_ADDR_W-1:2]) &&
      (csr_word <= LCR_REG_FREQ_CLAMP[LCR_APB_ADDR_W-1:2]);

  always @(*) begin
    read_sel_next  = {RD_W{1'b0}};
    mapped_next    = 1'b1;
    read_only_next = 1'b1;
    case (csr_word)
      LCR_REG_ID[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_ID] = 1'b1;
      LCR_REG_CTRL[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_CTRL] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_CMD[LCR_APB_ADDR_W-1:2]: read_only_next = 1'b0;
      LCR_REG_STATUS[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_STATUS] = 1'b1;
      LCR_REG_INT_STATUS[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_INT_STATUS] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_INT_ENABLE[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_INT_ENABLE] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_DQ_START_LO[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_DQ_START_LO] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_DQ_START_HI[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_DQ_START_HI] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_DQ_FREQ[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_DQ_FREQ] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_DQ_RATE[LCR_APB_ADDR_W-1:2]: begin
        read_sel_next[RD_DQ_RATE] = 1'b1;
        read_only_next = 1'b0;
      end
      LCR_REG_CNT_MISSING[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_MISSING] = 1'b1;
      LCR_REG_CNT_DROPPED[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_DROPPED] = 1'b1;
      LCR_REG_CNT_SLIP_POS[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_SLIP_POS] = 1'b1;
      LCR_REG_CNT_SLIP_NEG[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_SLIP_NEG] = 1'b1;
      LCR_REG_CNT_LOCK_LOSS[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_LOCK_LOSS] = 1'b1;
      LCR_REG_CNT_FADE[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_FADE] = 1'b1;
      LCR_REG_CNT_LATE[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_CNT+CSR_CNT_LATE] = 1'b1;
      LCR_REG_BLK_LO[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_BLK_LO] = 1'b1;
      LCR_REG_BLK_HI[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_BLK_HI] = 1'b1;
      LCR_REG_PPS_LO[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_PPS_LO] = 1'b1;
      LCR_REG_PPS_HI[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_PPS_HI] = 1'b1;
      LCR_REG_OBS_FREQ[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_FREQ] = 1'b1;
      LCR_REG_OBS_NU[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_NU] = 1'b1;
      LCR_REG_OBS_FFLL[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_FFLL] = 1'b1;
      LCR_REG_OBS_FEPH[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_FEPH] = 1'b1;
      LCR_REG_OBS_GAIN[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_GAIN] = 1'b1;
      LCR_REG_OBS_PHASE[LCR_APB_ADDR_W-1:2]: read_sel_next[RD_OBS_PHASE] = 1'b1;
      default: begin
        read_only_next = 1'b0;
        if (word_shadow) read_sel_next[RD_SHADOW] = 1'b1;
        else mapped_next = 1'b0;
      end
    endcase
  end

  // no reset, as csr_read_addr
  reg [RD_W-1:0] csr_read_sel;

  always @(posedge clk) begin
    csr_read_sel  <= read_sel_next;
    csr_mapped    <= mapped_next;
    csr_read_only <= read_only_next;
  end

  // read mux
  wire [32*RD_W-1:0] read_source;

  assign read_source[32*RD_ID+:32] = LCR_ID_VALUE;
  assign read_source[32*RD_CTRL+:32] = {31'd0, csr_enable};
  assign read_source[32*RD_STATUS+:32] = csr_status_word;
  assign read_source[32*RD_INT_STATUS+:32] = {{(32 - LCR_INT_W) {1'b0}}, csr_int_status};
  assign read_source[32*RD_INT_ENABLE+:32] = {{(32 - LCR_INT_W) {1'b0}}, csr_int_enable};
  assign read_source[32*RD_DQ_START_LO+:32] = csr_dq_start[31:0];
  assign read_source[32*RD_DQ_START_HI+:32] = {
    {(32 - CSR_HI_W) {1'b0}}, csr_dq_start[LCR_BLK_W-1:32]
  };
  assign read_source[32*RD_DQ_FREQ+:32] = csr_dq_freq;
  assign read_source[32*RD_DQ_RATE+:32] = csr_dq_rate;
  assign read_source[32*RD_CNT+:32*CSR_CNT_NUM] = csr_cnt;
  assign read_source[32*RD_BLK_LO+:32] = ing_blkcnt[31:0];
  assign read_source[32*RD_BLK_HI+:32] = {{(32 - CSR_HI_W) {1'b0}}, csr_blk_hi};
  assign read_source[32*RD_PPS_LO+:32] = ing_pps_capture[31:0];
  assign read_source[32*RD_PPS_HI+:32] = {{(32 - CSR_HI_W) {1'b0}}, csr_pps_hi};
  assign read_source[32*RD_OBS_FREQ+:32] = nco_freq;
  assign read_source[32*RD_OBS_NU+:32] = pll_nu[LCR_NU_W-1:LCR_NU_W-32];
  assign read_source[32*RD_OBS_FFLL+:32] = fll_f_fll;
  assign read_source[32*RD_OBS_FEPH+:32] = dop_f_eph;
  assign read_source[32*RD_OBS_GAIN+:32] = {{(32 - LCR_GAIN_W) {1'b0}}, agc_gain};
  assign read_source[32*RD_OBS_PHASE+:32] = nco_phase;
  assign read_source[32*RD_SHADOW+:32] = csr_shadow_word;

  integer read_index;

  always @(*) begin
    csr_read_word = 32'd0;
    for (read_index = 0; read_index < RD_W; read_index = read_index + 1) begin
      csr_read_word = csr_read_word | ({32{csr_read_sel[read_index]}} & read_source[32*read_index+:32]);
    end
  end

endmodule
