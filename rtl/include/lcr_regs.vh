// looper-CR register map (byte addresses, 32-bit registers)
// sw/lcr_regs.h carries the same map for software.

localparam integer LCR_APB_ADDR_W = 12;
localparam [31:0] LCR_ID_VALUE = 32'h4C43_5201;

// control and status
localparam [11:0] LCR_REG_ID = 12'h000;
localparam [11:0] LCR_REG_CTRL = 12'h004;
localparam [11:0] LCR_REG_CMD = 12'h008;
localparam [11:0] LCR_REG_STATUS = 12'h00C;
localparam [11:0] LCR_REG_INT_STATUS = 12'h010;
localparam [11:0] LCR_REG_INT_ENABLE = 12'h014;

// shadow registers, applied by COMMIT
localparam [11:0] LCR_REG_LOOP_CFG = 12'h020;
localparam [11:0] LCR_REG_KP_ACQ = 12'h024;
localparam [11:0] LCR_REG_KI_ACQ = 12'h028;
localparam [11:0] LCR_REG_KP_TRK = 12'h02C;
localparam [11:0] LCR_REG_KI_TRK = 12'h030;
localparam [11:0] LCR_REG_COMP = 12'h034;
localparam [11:0] LCR_REG_GEAR_DWELL = 12'h038;
localparam [11:0] LCR_REG_ACQ_TIMEOUT = 12'h03C;
localparam [11:0] LCR_REG_UNLOCK_N = 12'h040;
localparam [11:0] LCR_REG_AGC_TARGET = 12'h044;
localparam [11:0] LCR_REG_AGC_LOOP = 12'h048;
localparam [11:0] LCR_REG_LOCK_CFG = 12'h04C;
localparam [11:0] LCR_REG_DECIDE_CFG = 12'h050;
localparam [11:0] LCR_REG_FADE_CFG = 12'h054;
localparam [11:0] LCR_REG_FADE_EXIT = 12'h058;
localparam [11:0] LCR_REG_HOLD_CFG = 12'h05C;
localparam [11:0] LCR_REG_FLL_CFG = 12'h060;
localparam [11:0] LCR_REG_FLL_THRESH = 12'h064;
localparam [11:0] LCR_REG_FREQ_CLAMP = 12'h068;

// Doppler segment staging, direct
localparam [11:0] LCR_REG_DQ_START_LO = 12'h080;
localparam [11:0] LCR_REG_DQ_START_HI = 12'h084;
localparam [11:0] LCR_REG_DQ_FREQ = 12'h088;
localparam [11:0] LCR_REG_DQ_RATE = 12'h08C;

// saturating event counters
localparam [11:0] LCR_REG_CNT_MISSING = 12'h0C0;
localparam [11:0] LCR_REG_CNT_DROPPED = 12'h0C4;
localparam [11:0] LCR_REG_CNT_SLIP_POS = 12'h0C8;
localparam [11:0] LCR_REG_CNT_SLIP_NEG = 12'h0CC;
localparam [11:0] LCR_REG_CNT_LOCK_LOSS = 12'h0D0;
localparam [11:0] LCR_REG_CNT_FADE = 12'h0D4;
localparam [11:0] LCR_REG_CNT_LATE = 12'h0D8;

// 48-bit values, low half read first
localparam [11:0] LCR_REG_BLK_LO = 12'h0E0;
localparam [11:0] LCR_REG_BLK_HI = 12'h0E4;
localparam [11:0] LCR_REG_PPS_LO = 12'h0E8;
localparam [11:0] LCR_REG_PPS_HI = 12'h0EC;

// loop observation
localparam [11:0] LCR_REG_OBS_FREQ = 12'h100;
localparam [11:0] LCR_REG_OBS_NU = 12'h104;
localparam [11:0] LCR_REG_OBS_FFLL = 12'h108;
localparam [11:0] LCR_REG_OBS_FEPH = 12'h10C;
localparam [11:0] LCR_REG_OBS_GAIN = 12'h110;
localparam [11:0] LCR_REG_OBS_PHASE = 12'h114;

// CTRL
localparam integer LCR_CTRL_ENABLE = 0;

// CMD, write 1 to act
localparam integer LCR_CMD_COMMIT = 0;
localparam integer LCR_CMD_REACQUIRE = 1;
localparam integer LCR_CMD_DQ_PUSH = 2;
localparam integer LCR_CMD_DQ_FLUSH = 3;
localparam integer LCR_CMD_OVF_CLEAR = 4;
localparam integer LCR_CMD_ERR_CLEAR = 5;
localparam integer LCR_CMD_CNT_CLEAR = 6;

// STATUS
localparam integer LCR_STATUS_STATE_LSB = 0;     // 3 bits
localparam integer LCR_STATUS_LOCKED = 3;
localparam integer LCR_STATUS_GEAR_TRK = 4;
localparam integer LCR_STATUS_AGC_SETTLED = 5;
localparam integer LCR_STATUS_COMMIT_BUSY = 6;
localparam integer LCR_STATUS_RUNNING = 7;
localparam integer LCR_STATUS_OVERFLOW = 8;
localparam integer LCR_STATUS_HOLDOVER = 9;
localparam integer LCR_STATUS_FADE = 10;
localparam integer LCR_STATUS_STALE = 11;
localparam integer LCR_STATUS_DQ_FULL = 12;
localparam integer LCR_STATUS_DQ_EMPTY = 13;
localparam integer LCR_STATUS_DQ_COUNT_LSB = 14; // 4 bits
localparam integer LCR_STATUS_DQ_ERROR = 18;

// INT_STATUS and INT_ENABLE
localparam integer LCR_INT_LOCK_GAINED = 0;
localparam integer LCR_INT_LOCK_LOST = 1;
localparam integer LCR_INT_FADE_START = 2;
localparam integer LCR_INT_FADE_END = 3;
localparam integer LCR_INT_MISSING = 4;
localparam integer LCR_INT_OVERFLOW = 5;
localparam integer LCR_INT_DQ_EVENT = 6;
localparam integer LCR_INT_PPS = 7;
localparam integer LCR_INT_COMMIT_DONE = 8;
localparam integer LCR_INT_SLIP = 9;
localparam integer LCR_INT_W = 10;

// LOOP_CFG
localparam integer LCR_LOOP_DET_LINEAR = 0;
localparam integer LCR_LOOP_FLL_DISABLE = 1;
localparam integer LCR_LOOP_GEAR_LSB = 2;        // 2 bits

// KP_* and KI_*: mantissa [11:0], exponent [20:16]
localparam integer LCR_K_MANT_LSB = 0;
localparam integer LCR_K_EXP_LSB = 16;

// AGC_LOOP
localparam integer LCR_AGC_MU_ACQ_LSB = 0;       // 4 bits
localparam integer LCR_AGC_MU_TRK_LSB = 4;       // 4 bits
localparam integer LCR_AGC_TOL_LSB = 8;          // 8 bits
localparam integer LCR_AGC_SETTLE_LSB = 16;      // 16 bits

// LOCK_CFG
localparam integer LCR_LOCK_SH_LSB = 0;          // 4 bits
localparam integer LCR_SLIP_SH_LSB = 4;          // 4 bits
localparam integer LCR_LOCK_ON_LSB = 8;          // 8 bits
localparam integer LCR_LOCK_OFF_LSB = 16;        // 8 bits

// DECIDE_CFG
localparam integer LCR_SOFT_SCALE_LSB = 0;       // 8 bits
localparam integer LCR_ERASE_THR_LSB = 8;        // 4 bits

// reset values of the shadow and active copies
localparam [31:0] LCR_RST_LOOP_CFG = 32'h0000_0000;
localparam [31:0] LCR_RST_KP_ACQ = 32'h000E_0A0A;  // 2570 * 2^(14-12): BLT 0.001, tanh at 10 dB
localparam [31:0] LCR_RST_KI_ACQ = 32'h0014_0DB5;  // 3509 * 2^(20-12)
localparam [31:0] LCR_RST_KP_TRK = 32'h000D_0A0A;  // 2570 * 2^(13-12): BLT 0.0005, tanh at 10 dB
localparam [31:0] LCR_RST_KI_TRK = 32'h0012_0DB5;  // 3509 * 2^(18-12)
localparam [31:0] LCR_RST_COMP = 32'h0000_0099;    // 153: tanh at 10 dB, 64 pi c with c = 0.762
localparam [31:0] LCR_RST_GEAR_DWELL = 32'h0000_0400;
localparam [31:0] LCR_RST_ACQ_TIMEOUT = 32'h0000_0000;
localparam [31:0] LCR_RST_UNLOCK_N = 32'h0000_0100;
localparam [31:0] LCR_RST_AGC_LOOP = 32'h0040_3062;    // settle 64, tol 48, mu 6 and 2
localparam [31:0] LCR_RST_DECIDE_CFG = 32'h0000_0080;  // scale 128, threshold 0

// AGC_TARGET resets to unit power per symbol, 64 (12 + log2 N), which is 0x440 for 32 lanes
function integer lcr_rst_agc_target;
  input integer lanes;
  lcr_rst_agc_target = 64 * (12 + $clog2(lanes));
endfunction

// LOCK_CFG resets to off 0.25, on 0.5 and lock 8, with SLIP_SH 3 + log2 (32 / N) so that
// the slip average spans about 256 symbols (0x00408038 for 32 lanes, 0x00408058 for 8)
function [31:0] lcr_rst_lock_cfg;
  input integer lanes;
  lcr_rst_lock_cfg = 32'h0040_8008 | ((8 - $clog2(lanes)) << LCR_SLIP_SH_LSB);
endfunction

// FADE_CFG, FADE_EXIT, HOLD_CFG
localparam integer LCR_FADE_DEPTH_LSB = 0;       // 8 bits
localparam integer LCR_FADE_HYST_LSB = 8;        // 8 bits
localparam integer LCR_FADE_AVG_SH_LSB = 16;     // 4 bits
localparam integer LCR_FADE_REF_SH_LSB = 20;     // 4 bits
localparam integer LCR_FADE_EXIT_N_LSB = 0;      // 16 bits
localparam integer LCR_GRACE_LSB = 16;           // 16 bits
localparam integer LCR_HOLD_LIMIT_W = 24;

// FLL_CFG
localparam integer LCR_FLL_WIN_FIRST_LSB = 0;    // 4 bits
localparam integer LCR_FLL_WIN_LSB = 4;          // 4 bits
localparam integer LCR_FLL_GAIN_SH_LSB = 8;      // 4 bits
localparam integer LCR_FLL_HANDOFF_N_LSB = 12;   // 4 bits
localparam integer LCR_FLL_GATE_LSB = 16;        // 8 bits

localparam [31:0] LCR_RST_FADE_CFG = 32'h00F3_1555;   // depth 4 dB, hysteresis 1 dB, reference 2^15
localparam [31:0] LCR_RST_FADE_EXIT = 32'h0100_0010;  // grace 256, exit after 16
localparam [31:0] LCR_RST_HOLD_CFG = 32'h0010_0000;   // 2^20 slots
localparam [31:0] LCR_RST_FLL_CFG = 32'h0040_21EC;    // gate 0.25, 2 windows, g 1, 2^14, first 2^12
localparam [31:0] LCR_RST_FLL_THRESH = 32'h0015_5555; // 1 MHz
localparam [31:0] LCR_RST_FREQ_CLAMP = 32'h2155_5555; // 400 MHz
