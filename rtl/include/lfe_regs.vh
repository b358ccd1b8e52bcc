// looper-FE register map (byte addresses, 32-bit registers)
// sw/lfe_regs.h carries the same map for software.

localparam integer LFE_APB_ADDR_W = 12;
localparam [31:0] LFE_ID_VALUE = 32'h4C46_4501;

// control and status
localparam [11:0] LFE_REG_ID = 12'h000;
localparam [11:0] LFE_REG_CTRL = 12'h004;
localparam [11:0] LFE_REG_CMD = 12'h008;
localparam [11:0] LFE_REG_STATUS = 12'h00C;
localparam [11:0] LFE_REG_INT_STATUS = 12'h010;
localparam [11:0] LFE_REG_INT_ENABLE = 12'h014;

// shadow registers, applied by COMMIT
localparam [11:0] LFE_REG_MODE_CFG = 12'h020;
localparam [11:0] LFE_REG_TKP_ACQ = 12'h024;
localparam [11:0] LFE_REG_TKI_ACQ = 12'h028;
localparam [11:0] LFE_REG_TKP_TRK = 12'h02C;
localparam [11:0] LFE_REG_TKI_TRK = 12'h030;
localparam [11:0] LFE_REG_TLOCK_CFG = 12'h034;
localparam [11:0] LFE_REG_TDWELL = 12'h038;
localparam [11:0] LFE_REG_LEVEL_CFG = 12'h03C;
localparam [11:0] LFE_REG_FADE_CFG = 12'h040;
localparam [11:0] LFE_REG_HOLD_CFG = 12'h044;
localparam [11:0] LFE_REG_DESKEW = 12'h048;
localparam [11:0] LFE_REG_DC_CFG = 12'h04C;
localparam [11:0] LFE_REG_CMA_CFG = 12'h050;
localparam [11:0] LFE_REG_CONV_CFG = 12'h054;
localparam [11:0] LFE_REG_SING_CFG = 12'h058;

// tap shadows: written only while the shadow MODE is FROZEN (or the reserved 3, which
// acts as FROZEN), otherwise they follow the live taps
localparam [11:0] LFE_REG_TAP_A = 12'h060;
localparam [11:0] LFE_REG_TAP_B = 12'h064;
localparam [11:0] LFE_REG_TAP_C = 12'h068;
localparam [11:0] LFE_REG_TAP_D = 12'h06C;

// saturating event counters
localparam [11:0] LFE_REG_CNT_MISSING = 12'h0C0;
localparam [11:0] LFE_REG_CNT_LOCK_LOSS = 12'h0C4;
localparam [11:0] LFE_REG_CNT_FADE = 12'h0C8;
localparam [11:0] LFE_REG_CNT_SINGULAR = 12'h0CC;
localparam [11:0] LFE_REG_CNT_CLIP_XI = 12'h0D0;
localparam [11:0] LFE_REG_CNT_CLIP_XQ = 12'h0D4;
localparam [11:0] LFE_REG_CNT_CLIP_YI = 12'h0D8;
localparam [11:0] LFE_REG_CNT_CLIP_YQ = 12'h0DC;
localparam [11:0] LFE_REG_CNT_SAT_X = 12'h0E0;
localparam [11:0] LFE_REG_CNT_SAT_Y = 12'h0E4;

// snapshots, all captured in one clock by CMD.SNAPSHOT
localparam [11:0] LFE_REG_SNAP_TAP_A = 12'h100;
localparam [11:0] LFE_REG_SNAP_TAP_B = 12'h104;
localparam [11:0] LFE_REG_SNAP_TAP_C = 12'h108;
localparam [11:0] LFE_REG_SNAP_TAP_D = 12'h10C;
localparam [11:0] LFE_REG_SNAP_CODE = 12'h110;
localparam [11:0] LFE_REG_SNAP_NU = 12'h114;

// live observation
localparam [11:0] LFE_REG_OBS_LEVEL = 12'h120;
localparam [11:0] LFE_REG_OBS_DC = 12'h124;
localparam [11:0] LFE_REG_OBS_CODE = 12'h128;

// CTRL
localparam integer LFE_CTRL_ENABLE = 0;

// CMD, write 1 to act
localparam integer LFE_CMD_COMMIT = 0;
localparam integer LFE_CMD_REACQUIRE = 1;
localparam integer LFE_CMD_CNT_CLEAR = 2;
localparam integer LFE_CMD_SNAPSHOT = 3;

// STATUS
localparam integer LFE_STATUS_STATE_LSB = 0;     // 3 bits
localparam integer LFE_STATUS_T_LOCKED = 3;
localparam integer LFE_STATUS_CONVERGED = 4;
localparam integer LFE_STATUS_GATE_OPEN = 5;
localparam integer LFE_STATUS_LEVEL_SETTLED = 6;
localparam integer LFE_STATUS_FADE = 7;
localparam integer LFE_STATUS_COMMIT_BUSY = 8;
localparam integer LFE_STATUS_MODE_LSB = 9;      // 2 bits, the active mode
localparam integer LFE_STATUS_GEAR_TRK = 11;
localparam integer LFE_STATUS_RUNNING = 12;
localparam integer LFE_STATUS_STALE = 13;

// INT_STATUS and INT_ENABLE
localparam integer LFE_INT_LOCK_GAINED = 0;
localparam integer LFE_INT_LOCK_LOST = 1;
localparam integer LFE_INT_FADE_START = 2;
localparam integer LFE_INT_FADE_END = 3;
localparam integer LFE_INT_MISSING = 4;
localparam integer LFE_INT_SINGULAR = 5;
localparam integer LFE_INT_CONVERGED = 6;
localparam integer LFE_INT_COMMIT_DONE = 7;
localparam integer LFE_INT_HOLD_LIMIT = 8;
localparam integer LFE_INT_W = 9;

// MODE_CFG
localparam integer LFE_MODE_LSB = 0;             // 2 bits
localparam integer LFE_MODE_GATE_POL = 2;        // gate waits for polarization convergence
localparam integer LFE_MODE_MAX_STEP_LSB = 4;    // 2 bits, 0 reads as 1
localparam integer LFE_MODE_GEAR_LSB = 8;        // 2 bits

// TKP_* and TKI_*: mantissa [11:0], exponent [20:16]
localparam integer LFE_K_MANT_LSB = 0;
localparam integer LFE_K_EXP_LSB = 16;

// TLOCK_CFG: averaging shift, on and off fractions of the total power in 1/256
localparam integer LFE_TLOCK_SH_LSB = 0;         // 4 bits
localparam integer LFE_TLOCK_ON_LSB = 8;         // 8 bits
localparam integer LFE_TLOCK_OFF_LSB = 16;       // 8 bits

// TDWELL: blocks of lock before T_TRACK, blocks unlocked before T_ACQ
localparam integer LFE_TDWELL_DWELL_LSB = 0;     // 16 bits
localparam integer LFE_TDWELL_UNLOCK_LSB = 16;   // 16 bits

// LEVEL_CFG
localparam integer LFE_LEVEL_SH_FAST_LSB = 0;    // 4 bits
localparam integer LFE_LEVEL_SH_SLOW_LSB = 4;    // 4 bits
localparam integer LFE_LEVEL_TOL_LSB = 8;        // 8 bits, log2 LSB 2^-6
localparam integer LFE_LEVEL_SETTLE_LSB = 16;    // 16 bits, blocks

// FADE_CFG: depth and hysteresis in log2 LSB 2^-6, reference shift, grace in blocks
localparam integer LFE_FADE_DEPTH_LSB = 0;       // 8 bits
localparam integer LFE_FADE_HYST_LSB = 8;        // 8 bits
localparam integer LFE_FADE_REF_SH_LSB = 16;     // 4 bits
localparam integer LFE_FADE_GRACE_LSB = 20;      // 12 bits, blocks

// HOLD_CFG
localparam integer LFE_HOLD_LIMIT_W = 24;        // blocks

// DESKEW: 3 bits per converter
localparam integer LFE_DESKEW_XI_LSB = 0;
localparam integer LFE_DESKEW_XQ_LSB = 4;
localparam integer LFE_DESKEW_YI_LSB = 8;
localparam integer LFE_DESKEW_YQ_LSB = 12;

// DC_CFG
localparam integer LFE_DC_SH_LSB = 0;            // 4 bits
localparam integer LFE_DC_ENABLE = 8;

// CMA_CFG: step exponents, separation average, convergence average
localparam integer LFE_CMA_MU_ACQ_LSB = 0;       // 4 bits
localparam integer LFE_CMA_MU_TRK_LSB = 4;       // 4 bits
localparam integer LFE_CMA_MU_SEP_LSB = 8;       // 4 bits
localparam integer LFE_CMA_SEP_SH_LSB = 12;      // 4 bits
localparam integer LFE_CMA_CONV_SH_LSB = 16;     // 4 bits

// CONV_CFG: dispersion on and off in 1/256 of R^2, rho on and off in 1/256
localparam integer LFE_CONV_DISP_ON_LSB = 0;     // 8 bits
localparam integer LFE_CONV_DISP_OFF_LSB = 8;    // 8 bits
localparam integer LFE_CONV_RHO_ON_LSB = 16;     // 8 bits
localparam integer LFE_CONV_RHO_OFF_LSB = 24;    // 8 bits

// SING_CFG: fraction of the row power product in 1/256, blocks below it
localparam integer LFE_SING_FRAC_LSB = 0;        // 8 bits
localparam integer LFE_SING_COUNT_LSB = 16;      // 16 bits

// TAP_*, SNAP_TAP_*: I [11:0], Q [27:16]
localparam integer LFE_TAP_I_LSB = 0;
localparam integer LFE_TAP_Q_LSB = 16;

// OBS_DC: rounded DC estimate of each converter, 8 bits each, XI lowest
localparam integer LFE_OBS_DC_W = 8;

// reset values of the shadow and active copies
localparam [31:0] LFE_RST_MODE_CFG = 32'h0000_0024;   // SINGLE, gate on convergence, MAX_STEP 2
localparam [31:0] LFE_RST_TKP_ACQ = 32'h000D_0EB5;    // 3765 * 2^-13: BL 400 kHz, K_u at 10 dB
localparam [31:0] LFE_RST_TKI_ACQ = 32'h0014_0A75;    // 2677 * 2^-20
localparam [31:0] LFE_RST_TKP_TRK = 32'h0010_0EB5;    // 3765 * 2^-16: BL 50 kHz, K_u at 10 dB
localparam [31:0] LFE_RST_TKI_TRK = 32'h001A_0A75;    // 2677 * 2^-26
localparam [31:0] LFE_RST_TLOCK_CFG = 32'h0003_040D;  // average 2^13, on 4/256, off 3/256: SINGLE at -5 dB
localparam [31:0] LFE_RST_TDWELL = 32'h0400_0200;     // dwell 512, unlocked 1024
localparam [31:0] LFE_RST_LEVEL_CFG = 32'h0040_1084;  // fast 2^4, slow 2^8, tol 16, settle 64
localparam [31:0] LFE_RST_FADE_CFG = 32'h1008_1555;   // depth 4 dB, hysteresis 1 dB, ref 2^8, grace 256
localparam [31:0] LFE_RST_HOLD_CFG = 32'h0001_0000;   // 2^16 blocks
localparam [31:0] LFE_RST_DESKEW = 32'h0000_0000;
localparam [31:0] LFE_RST_DC_CFG = 32'h0000_010A;     // on, 2^10 blocks
localparam [31:0] LFE_RST_CMA_CFG = 32'h0008_50A7;    // mu 2^-7 and 2^-10, separation as mu, 2^5, 2^8
localparam [31:0] LFE_RST_CONV_CFG = 32'h1020_C090;   // dispersion 144 and 192, rho 32 and 16
localparam [31:0] LFE_RST_SING_CFG = 32'h0010_0040;   // 1/4 of the row power product, 16 blocks
