// APB4 register block of looper-FE. The shadow registers feed the units whole, and a
// COMMIT sends a one-clock request that ingress turns into the block marker; while the
// marker travels, writes to shadows and CMD wait with pready low. Reads complete at once
// from an address decode registered in the setup phase. Besides the registers the block
// keeps saturating event counters, sticky interrupts and a one-clock snapshot of the taps,
// phase code and frequency integrator.

module lfe_csr #(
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

    output reg        csr_enable,
    output reg        csr_commit_req,
    output reg        csr_reacquire,
    output     [31:0] csr_mode_cfg,
    output     [31:0] csr_tkp_acq,
    output     [31:0] csr_tki_acq,
    output     [31:0] csr_tkp_trk,
    output     [31:0] csr_tki_trk,
    output     [31:0] csr_tlock_cfg,
    output     [31:0] csr_tdwell,
    output     [31:0] csr_level_cfg,
    output     [31:0] csr_fade_cfg,
    output     [31:0] csr_hold_cfg,
    output     [31:0] csr_deskew,
    output     [31:0] csr_dc_cfg,
    output     [31:0] csr_cma_cfg,
    output     [31:0] csr_conv_cfg,
    output     [31:0] csr_sing_cfg,
    output     [95:0] csr_taps,

    input                             ing_running,
    input                             ing_missing,
    input [4*($clog2(2*LANES)+1)-1:0] ing_clip_count,
    input [                     31:0] ing_dc,
    input                             lvl_settled,
    input                             lvl_fade,
    input [                     11:0] lvl_log,
    input [                      6:0] tim_code,
    input [                     31:0] tim_nu,
    input                             tim_locked,
    input                             tim_gear_trk,
    input                             tim_lock_gained,
    input                             tim_lock_lost,
    input [                      2:0] seq_state,
    input                             seq_stale,
    input                             seq_fade_start,
    input                             seq_fade_end,
    input                             seq_hold_limit,
    input                             pol_valid_s5,
    input [        $clog2(2*LANES):0] pol_sat_x,
    input [        $clog2(2*LANES):0] pol_sat_y,
    input [                     95:0] cma_taps,
    input [                      1:0] cma_mode,
    input                             cma_converged,
    input                             cma_converged_rise,
    input                             cma_gate_open,
    input                             cma_singular
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLIP_W = $clog2(2 * LANES) + 1;
  localparam integer WORD_W = LFE_APB_ADDR_W - 2;

  localparam integer CONFIG_NUM = 15;
  localparam integer TAP_NUM = 4;
  localparam integer CNT_NUM = 10;
  localparam integer CNT_W = 32;
  localparam integer SNAP_NUM = 6;
  localparam integer OBS_NUM = 3;

  // read slots, one per readable register
  localparam integer RD_ID = 0;
  localparam integer RD_CTRL = 1;
  localparam integer RD_STATUS = 2;
  localparam integer RD_INT_STATUS = 3;
  localparam integer RD_INT_ENABLE = 4;
  localparam integer RD_CONFIG = 5;
  localparam integer RD_TAP = RD_CONFIG + CONFIG_NUM;
  localparam integer RD_CNT = RD_TAP + TAP_NUM;
  localparam integer RD_SNAP = RD_CNT + CNT_NUM;
  localparam integer RD_OBS = RD_SNAP + SNAP_NUM;
  localparam integer RD_W = RD_OBS + OBS_NUM;

  // slot addresses, slot 0 lowest
  localparam [12*RD_W-1:0] SLOT_ADDR = {
    LFE_REG_OBS_CODE,
    LFE_REG_OBS_DC,
    LFE_REG_OBS_LEVEL,
    LFE_REG_SNAP_NU,
    LFE_REG_SNAP_CODE,
    LFE_REG_SNAP_TAP_D,
    LFE_REG_SNAP_TAP_C,
    LFE_REG_SNAP_TAP_B,
    LFE_REG_SNAP_TAP_A,
    LFE_REG_CNT_SAT_Y,
    LFE_REG_CNT_SAT_X,
    LFE_REG_CNT_CLIP_YQ,
    LFE_REG_CNT_CLIP_YI,
    LFE_REG_CNT_CLIP_XQ,
    LFE_REG_CNT_CLIP_XI,
    LFE_REG_CNT_SINGULAR,
    LFE_REG_CNT_FADE,
    LFE_REG_CNT_LOCK_LOSS,
    LFE_REG_CNT_MISSING,
    LFE_REG_TAP_D,
    LFE_REG_TAP_C,
    LFE_REG_TAP_B,
    LFE_REG_TAP_A,
    LFE_REG_SING_CFG,
    LFE_REG_CONV_CFG,
    LFE_REG_CMA_CFG,
    LFE_REG_DC_CFG,
    LFE_REG_DESKEW,
    LFE_REG_HOLD_CFG,
    LFE_REG_FADE_CFG,
    LFE_REG_LEVEL_CFG,
    LFE_REG_TDWELL,
    LFE_REG_TLOCK_CFG,
    LFE_REG_TKI_TRK,
    LFE_REG_TKP_TRK,
    LFE_REG_TKI_ACQ,
    LFE_REG_TKP_ACQ,
    LFE_REG_MODE_CFG,
    LFE_REG_INT_ENABLE,
    LFE_REG_INT_STATUS,
    LFE_REG_STATUS,
    LFE_REG_CTRL,
    LFE_REG_ID
  };

  // address decode
  // The decode is registered at every edge, so the access phase sees the address of its
  // setup phase through a register and paddr's input delay stays off the read and write
  // paths. It has no reset, so it also loads in the last reset cycle.
  wire    [WORD_W-1:0] word = paddr[LFE_APB_ADDR_W-1:2];

  reg     [  RD_W-1:0] read_sel_next;
  reg                  read_only_next;

  integer              slot;

  always @(*) begin
    read_sel_next = {RD_W{1'b0}};
    for (slot = 0; slot < RD_W; slot = slot + 1) begin
      read_sel_next[slot] = word == SLOT_ADDR[12*slot+2+:WORD_W];
    end
    read_only_next = read_sel_next[RD_ID] || read_sel_next[RD_STATUS] ||
        (|read_sel_next[RD_W-1:RD_CNT]);
  end

  reg [RD_W-1:0] read_sel;
  reg sel_cmd;
  reg sel_read_only;

  always @(posedge clk) begin
    read_sel      <= read_sel_next;
    sel_cmd       <= word == LFE_REG_CMD[LFE_APB_ADDR_W-1:2];
    sel_read_only <= read_only_next;
  end

  wire [CONFIG_NUM-1:0] sel_config = read_sel[RD_CONFIG+:CONFIG_NUM];
  wire [TAP_NUM-1:0] sel_tap = read_sel[RD_TAP+:TAP_NUM];
  wire sel_mapped = sel_cmd || (|read_sel);
  wire sel_shadow = sel_cmd || (|sel_config) || (|sel_tap);

  // APB handshake
  reg commit_busy;
  reg apb_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_live <= 1'b0;
    end else begin
      apb_live <= 1'b1;
    end
  end

  wire access = psel && penable;
  wire held = access && pwrite && commit_busy && sel_shadow;

  assign pready = apb_live && !held;

  wire write_done = access && pwrite && pready;
  wire mode_frozen;
  wire write_error = !sel_mapped || (pwrite && (sel_read_only || ((|sel_tap) && !mode_frozen)));

  assign pslverr = access && pready && write_error;

  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] write_bits = pwdata & byte_mask;

  // commands
  wire cmd_write = write_done && sel_cmd;
  wire commit_start = cmd_write && write_bits[LFE_CMD_COMMIT];
  wire count_clear = cmd_write && write_bits[LFE_CMD_CNT_CLEAR];
  wire snapshot = cmd_write && write_bits[LFE_CMD_SNAPSHOT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_commit_req <= 1'b0;
      csr_reacquire  <= 1'b0;
    end else begin
      csr_commit_req <= commit_start;
      csr_reacquire  <= cmd_write && write_bits[LFE_CMD_REACQUIRE];
    end
  end

  // commit in flight
  localparam integer COMMIT_CNT_W = $clog2(LFE_COMMIT_CLOCKS);
  localparam integer COMMIT_LAST_INT = LFE_COMMIT_CLOCKS - 1;
  localparam [COMMIT_CNT_W-1:0] COMMIT_LAST = COMMIT_LAST_INT[COMMIT_CNT_W-1:0];

  reg [COMMIT_CNT_W-1:0] commit_count;
  wire commit_done = commit_busy && commit_count == COMMIT_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_busy  <= 1'b0;
      commit_count <= {COMMIT_CNT_W{1'b0}};
    end else if (commit_start) begin
      commit_busy  <= 1'b1;
      commit_count <= {COMMIT_CNT_W{1'b0}};
    end else if (commit_busy) begin
      commit_busy  <= !commit_done;
      commit_count <= commit_count + 1'b1;
    end
  end

  // control and interrupt enables
  reg [LFE_INT_W-1:0] int_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable <= 1'b0;
      int_enable <= {LFE_INT_W{1'b0}};
    end else if (write_done) begin
      if (read_sel[RD_CTRL] && pstrb[0]) csr_enable <= pwdata[LFE_CTRL_ENABLE];
      if (read_sel[RD_INT_ENABLE]) begin
        int_enable <= (int_enable & ~byte_mask[LFE_INT_W-1:0]) | write_bits[LFE_INT_W-1:0];
      end
    end
  end

  // interrupt status
  reg  [LFE_INT_W-1:0] int_status;
  wire [LFE_INT_W-1:0] int_event;

  assign int_event[LFE_INT_LOCK_GAINED] = tim_lock_gained;
  assign int_event[LFE_INT_LOCK_LOST] = tim_lock_lost;
  assign int_event[LFE_INT_FADE_START] = seq_fade_start;
  assign int_event[LFE_INT_FADE_END] = seq_fade_end;
  assign int_event[LFE_INT_MISSING] = ing_missing;
  assign int_event[LFE_INT_SINGULAR] = cma_singular;
  assign int_event[LFE_INT_CONVERGED] = cma_converged_rise;
  assign int_event[LFE_INT_COMMIT_DONE] = commit_done;
  assign int_event[LFE_INT_HOLD_LIMIT] = seq_hold_limit;

  wire [LFE_INT_W-1:0] int_clear = (write_done && read_sel[RD_INT_STATUS]) ?
      write_bits[LFE_INT_W-1:0] : {LFE_INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= {LFE_INT_W{1'b0}};
    end else begin
      int_status <= (int_status & ~int_clear) | int_event;
    end
  end

  assign irq = |(int_status & int_enable);

  // shadow registers
  wire [31:0] shadow_word;

  lfe_csr_shadow u_shadow (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwdata         (pwdata),
      .csr_byte_mask  (byte_mask),
      .csr_write_done (write_done),
      .csr_sel_config (sel_config),
      .csr_sel_tap    (sel_tap),
      .cma_taps       (cma_taps),
      .csr_mode_frozen(mode_frozen),
      .csr_shadow_word(shadow_word),
      .csr_mode_cfg   (csr_mode_cfg),
      .csr_tkp_acq    (csr_tkp_acq),
      .csr_tki_acq    (csr_tki_acq),
      .csr_tkp_trk    (csr_tkp_trk),
      .csr_tki_trk    (csr_tki_trk),
      .csr_tlock_cfg  (csr_tlock_cfg),
      .csr_tdwell     (csr_tdwell),
      .csr_level_cfg  (csr_level_cfg),
      .csr_fade_cfg   (csr_fade_cfg),
      .csr_hold_cfg   (csr_hold_cfg),
      .csr_deskew     (csr_deskew),
      .csr_dc_cfg     (csr_dc_cfg),
      .csr_cma_cfg    (csr_cma_cfg),
      .csr_conv_cfg   (csr_conv_cfg),
      .csr_sing_cfg   (csr_sing_cfg),
      .csr_taps       (csr_taps)
  );

  // event counters, in address order
  localparam integer CNT_MISSING = 0;
  localparam integer CNT_LOCK_LOSS = 1;
  localparam integer CNT_FADE = 2;
  localparam integer CNT_SINGULAR = 3;
  localparam integer CNT_CLIP = 4;
  localparam integer CNT_SAT_X = 8;
  localparam integer CNT_SAT_Y = 9;

  localparam [CLIP_W-1:0] ONE = {{(CLIP_W - 1) {1'b0}}, 1'b1};
  localparam [CLIP_W-1:0] NONE = {CLIP_W{1'b0}};

  wire [CNT_NUM*CLIP_W-1:0] count_step;

  assign count_step[CLIP_W*CNT_MISSING+:CLIP_W] = ing_missing ? ONE : NONE;
  assign count_step[CLIP_W*CNT_LOCK_LOSS+:CLIP_W] = tim_lock_lost ? ONE : NONE;
  assign count_step[CLIP_W*CNT_FADE+:CLIP_W] = seq_fade_start ? ONE : NONE;
  assign count_step[CLIP_W*CNT_SINGULAR+:CLIP_W] = cma_singular ? ONE : NONE;
  assign count_step[CLIP_W*CNT_CLIP+:4*CLIP_W] = ing_clip_count;
  assign count_step[CLIP_W*CNT_SAT_X+:CLIP_W] = pol_valid_s5 ? pol_sat_x : NONE;
  assign count_step[CLIP_W*CNT_SAT_Y+:CLIP_W] = pol_valid_s5 ? pol_sat_y : NONE;

  reg [CNT_NUM*CNT_W-1:0] count;

  // Each counter adds the increment to a short low part, and its carry selects the high
  // part or the high part plus one. A plain 32-bit adder came out of synthesis as one
  // ripple chain and missed the clock.
  localparam integer LOW_W = CLIP_W + 1;
  localparam integer HIGH_W = CNT_W - LOW_W;

  genvar cnt_index;
  generate
    for (cnt_index = 0; cnt_index < CNT_NUM; cnt_index = cnt_index + 1) begin : g_count
      wire [LOW_W-1:0] count_low = count[CNT_W*cnt_index+:LOW_W];
      wire [HIGH_W-1:0] count_high = count[CNT_W*cnt_index+LOW_W+:HIGH_W];
      wire [LOW_W:0] low_sum = {1'b0, count_low} +
          {{(LOW_W + 1 - CLIP_W) {1'b0}}, count_step[CLIP_W*cnt_index+:CLIP_W]};
      wire [HIGH_W-1:0] high_next = count_high + 1'b1;
      wire carry = low_sum[LOW_W];
      wire saturate = carry && (&count_high);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count[CNT_W*cnt_index+:CNT_W] <= {CNT_W{1'b0}};
        end else if (count_clear) begin
          count[CNT_W*cnt_index+:CNT_W] <= {CNT_W{1'b0}};
        end else if (saturate) begin
          count[CNT_W*cnt_index+:CNT_W] <= {CNT_W{1'b1}};
        end else begin
          count[CNT_W*cnt_index+:CNT_W] <= {carry ? high_next : count_high, low_sum[LOW_W-1:0]};
        end
      end
    end
  endgenerate

  // snapshots
  reg [4*LFE_CTAP_W-1:0] snap_taps;
  reg [LFE_CODE_W-1:0] snap_code;
  reg [LFE_NU_W-1:0] snap_nu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taps <= {4 * LFE_CTAP_W{1'b0}};
      snap_code <= {LFE_CODE_W{1'b0}};
      snap_nu   <= {LFE_NU_W{1'b0}};
    end else if (snapshot) begin
      snap_taps <= cma_taps;
      snap_code <= tim_code;
      snap_nu   <= tim_nu;
    end
  end

  // status word
  reg [31:0] status_word;

  always @(*) begin
    status_word = 32'd0;
    status_word[LFE_STATUS_STATE_LSB+:LFE_STATE_W] = seq_state;
    status_word[LFE_STATUS_T_LOCKED] = tim_locked;
    status_word[LFE_STATUS_CONVERGED] = cma_converged;
    status_word[LFE_STATUS_GATE_OPEN] = cma_gate_open;
    status_word[LFE_STATUS_LEVEL_SETTLED] = lvl_settled;
    status_word[LFE_STATUS_FADE] = lvl_fade;
    status_word[LFE_STATUS_COMMIT_BUSY] = commit_busy;
    status_word[LFE_STATUS_MODE_LSB+:LFE_MODE_W] = cma_mode;
    status_word[LFE_STATUS_GEAR_TRK] = tim_gear_trk;
    status_word[LFE_STATUS_RUNNING] = ing_running;
    status_word[LFE_STATUS_STALE] = seq_stale;
  end

  // read mux
  wire [32*RD_W-1:0] read_source;

  assign read_source[32*RD_ID+:32] = LFE_ID_VALUE;
  assign read_source[32*RD_CTRL+:32] = {31'd0, csr_enable};
  assign read_source[32*RD_STATUS+:32] = status_word;
  assign read_source[32*RD_INT_STATUS+:32] = {{(32 - LFE_INT_W) {1'b0}}, int_status};
  assign read_source[32*RD_INT_ENABLE+:32] = {{(32 - LFE_INT_W) {1'b0}}, int_enable};
  assign read_source[32*RD_CNT+:32*CNT_NUM] = count;
  assign read_source[32*(RD_SNAP+4)+:32] = {{(32 - LFE_CODE_W) {1'b0}}, snap_code};
  assign read_source[32*(RD_SNAP+5)+:32] = snap_nu;
  assign read_source[32*RD_OBS+:32] = {{(32 - LFE_LOG_W) {1'b0}}, lvl_log};
  assign read_source[32*(RD_OBS+1)+:32] = ing_dc;
  assign read_source[32*(RD_OBS+2)+:32] = {{(32 - LFE_CODE_W) {1'b0}}, tim_code};

  // The shadow bank returns its own word, so its slots carry zeros here.
  assign read_source[32*RD_CONFIG+:32*(CONFIG_NUM+TAP_NUM)] = {32 * (CONFIG_NUM + TAP_NUM) {1'b0}};

  genvar snap_index;
  generate
    for (snap_index = 0; snap_index < 4; snap_index = snap_index + 1) begin : g_snap_word
      wire [LFE_TAP_W-1:0] tap_i = snap_taps[LFE_CTAP_W*snap_index+:LFE_TAP_W];
      wire [LFE_TAP_W-1:0] tap_q = snap_taps[LFE_CTAP_W*snap_index+LFE_TAP_W+:LFE_TAP_W];

      assign read_source[32*(RD_SNAP+snap_index)+:32] =
          ({{(32 - LFE_TAP_W) {1'b0}}, tap_i} << LFE_TAP_I_LSB) |
          ({{(32 - LFE_TAP_W) {1'b0}}, tap_q} << LFE_TAP_Q_LSB);
    end
  endgenerate

  reg [31:0] read_word;
  integer read_index;

  always @(*) begin
    read_word = shadow_word;
    for (read_index = 0; read_index < RD_W; read_index = read_index + 1) begin
      read_word = read_word | ({32{read_sel[read_index]}} & read_source[32*read_index+:32]);
    end
  end

  assign prdata = (access && !pwrite) ? read_word : 32'd0;

endmodule
