// looper-CR formats, stage map and state codes
// Included inside module bodies; every name carries the LCR_ prefix.

// sample formats
localparam integer LCR_IN_W = 8;            // input I and Q, two's complement
localparam integer LCR_LANE_IN_W = 2 * LCR_IN_W;
localparam integer LCR_SMP_W = 10;          // AGC and rotator output, LSB 2^-6
localparam integer LCR_SMP_FRAC = 6;
localparam integer LCR_LANE_SMP_W = 2 * LCR_SMP_W;

// AGC
localparam integer LCR_POW_W = 21;          // raw block power, 32 lanes
localparam integer LCR_LOG_W = 12;          // log2 values, LSB 2^-6
localparam integer LCR_GAIN_W = 16;         // log2 amplitude gain, LSB 2^-12
localparam integer LCR_GAIN_FRAC = 12;
localparam integer LCR_GAIN_MANT_W = 9;     // 2^frac mantissa, 256..506
localparam integer LCR_AGC_ERR_W = 13;

// NCO
localparam integer LCR_PHASE_W = 32;        // cycles, LSB 2^-32
localparam integer LCR_FREQ_W = 32;         // cycles per symbol, LSB 2^-32
localparam integer LCR_NU_W = 48;           // integrator, LSB 2^-48
localparam integer LCR_TRIG_IDX_W = 10;     // table phase bits per cycle
localparam integer LCR_TRIG_ADDR_W = 8;     // quarter-wave address
localparam integer LCR_TRIG_W = 9;          // table magnitude 0..256
localparam integer LCR_TRIG_COL_W = 4;      // table column, the low address bits
localparam integer LCR_TRIG_ROWS = 16;      // table rows, one-hot on the high address bits

// detector and loop
localparam integer LCR_TANH_ADDR_W = 6;
localparam integer LCR_TANH_W = 7;
localparam integer LCR_EPS_W = 14;          // per-lane error, LSB 2^-8
localparam integer LCR_SENS_W = 14;         // per-lane I^2-Q^2, LSB 2^-6
localparam integer LCR_DQ_SHIFT = 10;       // delta LSBs dropped for compensation
localparam integer LCR_DQ_W = 22;
localparam integer LCR_DSUM_W = 26;
localparam integer LCR_DNU_W = 24;         // integrator term of the compensation
localparam integer LCR_COMP_SHIFT = 17;
localparam integer LCR_KMANT_W = 12;
localparam integer LCR_KEXP_W = 5;
localparam integer LCR_KEXP_MAX = (1 << LCR_KEXP_W) - 1;
localparam integer LCR_COMPM_W = 10;
localparam integer LCR_KCOMP_W = LCR_COMPM_W + LCR_KMANT_W;  // COMP_M times a gain mantissa
localparam integer LCR_HS_W = 34;           // HP and HI, a spare sign bit at 32 lanes
localparam integer LCR_FILT_RND = 29;       // filter sums, rounded at 2^29
localparam integer LCR_TP_W = 61;           // TP and TI
localparam integer LCR_DV_W = 48;           // integrator step, saturated
localparam integer LCR_LOOP_DELAY = 6;      // blocks from a rotation to the first one using its error

// decide
localparam integer LCR_SOFT_W = 4;
localparam integer LCR_POWER_W = 14;        // lock detector term I^2+Q^2, unsigned, LSB 2^-6
localparam integer LCR_CROSS_W = 15;        // lock detector term I Q, LSB 2^-5
localparam integer LCR_LOCK_ACC_W = 28;
localparam integer LCR_LOCK_FILL_W = 16;    // updates since the clear, saturating

// output beat: 32 decoded bits, 32 soft values; tuser: erasures and status
localparam integer LCR_TU_LOCKED = 0;
localparam integer LCR_TU_HOLDOVER = 1;
localparam integer LCR_TU_SLIP = 2;
localparam integer LCR_TU_SLIP_DIR = 3;
localparam integer LCR_TU_GAP_IN = 4;
localparam integer LCR_TU_GAP_OUT = 5;
localparam integer LCR_TU_FIRST = 6;
localparam integer LCR_TU_STATUS_W = 8;

// output buffer
localparam integer LCR_OBUF_DEPTH = 8;
localparam integer LCR_OBUF_CNT_W = 4;

// stage map: clock edges after the beat is on s_axis
localparam integer LCR_EDGE_INGRESS = 1;
localparam integer LCR_EDGE_AGC_MUL = 2;
localparam integer LCR_EDGE_AGC_OUT = 3;
localparam integer LCR_EDGE_LANE_PHASE = 3;
localparam integer LCR_EDGE_ROT_MUL = 4;
localparam integer LCR_EDGE_ROT_OUT = 5;
localparam integer LCR_EDGE_PLL_DET = 6;
localparam integer LCR_EDGE_PLL_SUM = 7;
localparam integer LCR_EDGE_PLL_OUT = 8;
localparam integer LCR_EDGE_DEC_SYM = 6;
localparam integer LCR_EDGE_DEC_OUT = 7;
localparam integer LCR_EDGE_OBUF = 8;
localparam integer LCR_LATENCY = 8;

// acquisition sequencer
localparam integer LCR_STATE_W = 3;
localparam [LCR_STATE_W-1:0] LCR_ST_IDLE = 3'd0;
localparam [LCR_STATE_W-1:0] LCR_ST_AGC = 3'd1;
localparam [LCR_STATE_W-1:0] LCR_ST_FLL = 3'd2;
localparam [LCR_STATE_W-1:0] LCR_ST_PLL_ACQ = 3'd3;
localparam [LCR_STATE_W-1:0] LCR_ST_TRACK = 3'd4;
localparam [LCR_STATE_W-1:0] LCR_ST_HOLDOVER = 3'd5;

localparam [1:0] LCR_GEAR_AUTO = 2'd0;
localparam [1:0] LCR_GEAR_FORCE_ACQ = 2'd1;
localparam [1:0] LCR_GEAR_FORCE_TRK = 2'd2;

// block counter
localparam integer LCR_BLK_W = 48;

// FLL
localparam integer LCR_FLL_SMP_W = 6;       // reduced samples, LSB 2^-2
localparam integer LCR_FLL_PAIR_W = 13;     // pair product, kept whole
localparam integer LCR_FLL_ACC_W = 40;      // window sums
localparam integer LCR_FLL_CORDIC_W = 24;
localparam integer LCR_FLL_CORDIC_STEPS = 16;
localparam integer LCR_FLL_ANGLE_W = 25;    // angle, LSB 2^-24 cycles
localparam integer LCR_FLL_SOLVE_CLOCKS = 20;
localparam integer LCR_FLL_GUARD_CLOCKS = 6;

// Doppler queue
localparam integer LCR_DQ_DEPTH = 8;
localparam integer LCR_DQ_CNT_W = 4;
localparam integer LCR_EPH_ACC_W = 52;      // ramp accumulator, LSB 2^-52
localparam integer LCR_EPH_FRAC = 20;

// fade detector
localparam integer LCR_FADE_W = 18;         // log2 power, LSB 2^-10
