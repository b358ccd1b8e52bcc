// looper-FE formats, stage map and state codes
// Included inside module bodies; every name carries the LFE_ prefix.

// converters, in the order of s_axis_tdata
localparam integer LFE_CONV = 4;
localparam integer LFE_CONV_XI = 0;
localparam integer LFE_CONV_XQ = 1;
localparam integer LFE_CONV_YI = 2;
localparam integer LFE_CONV_YQ = 3;

// samples
localparam integer LFE_SMP_W = 8;           // ADC code and every sample up to the butterfly
localparam integer LFE_SMP_MAX = 127;
localparam integer LFE_SMP_MIN = -128;
localparam integer LFE_SKEW_W = 3;          // integer deskew, 0 to 7 samples
localparam integer LFE_SKEW_MAX = 7;
localparam integer LFE_DC_W = 16;           // DC estimate, LSB 2^-8 of a code
localparam integer LFE_DC_FRAC = 8;

// level
localparam integer LFE_LOG_W = 12;          // log2 of the mean square per sample, LSB 2^-6
localparam integer LFE_LOG_FRAC = 6;
localparam integer LFE_NORM_MANT_W = 10;    // round(2^(9 - frac(log2 P))), 256..512
localparam integer LFE_NORM_MANT_FRAC = 9;
localparam integer LFE_NORM_EXP_W = 4;      // floor(log2 P), 0..14

// phase code and timing integrator
localparam integer LFE_CODE_W = 7;          // one step is 1/256 symbol, 128 steps per sample
localparam integer LFE_STEP_W = 2;          // MAX_STEP, 1 to 3
localparam integer LFE_NU_W = 32;           // steps per block, LSB 2^-28
localparam integer LFE_NU_FRAC = 28;

// loop gains: value = MANT * 2^-EXP
localparam integer LFE_KMANT_W = 12;
localparam integer LFE_KEXP_W = 5;

// taps: 12-bit I and Q, LSB 2^-9, packed {Q, I}
localparam integer LFE_TAP_W = 12;
localparam integer LFE_TAP_FRAC = 9;
localparam integer LFE_CTAP_W = 2 * LFE_TAP_W;

// CMA modulus: the butterfly aims at |z|^2 = R in output codes
localparam integer LFE_CMA_R_LOG2 = 11;

// polarization modes
localparam integer LFE_MODE_W = 2;
localparam [LFE_MODE_W-1:0] LFE_MODE_SINGLE = 2'd0;
localparam [LFE_MODE_W-1:0] LFE_MODE_DUAL = 2'd1;
localparam [LFE_MODE_W-1:0] LFE_MODE_FROZEN = 2'd2;

// timing gear selection
localparam [1:0] LFE_GEAR_AUTO = 2'd0;
localparam [1:0] LFE_GEAR_FORCE_ACQ = 2'd1;
localparam [1:0] LFE_GEAR_FORCE_TRK = 2'd2;

// sequencer
localparam integer LFE_STATE_W = 3;
localparam [LFE_STATE_W-1:0] LFE_ST_IDLE = 3'd0;
localparam [LFE_STATE_W-1:0] LFE_ST_LEVEL = 3'd1;
localparam [LFE_STATE_W-1:0] LFE_ST_T_ACQ = 3'd2;
localparam [LFE_STATE_W-1:0] LFE_ST_T_TRACK = 3'd3;
localparam [LFE_STATE_W-1:0] LFE_ST_HOLDOVER = 3'd4;

// stage map: clock edges after the beat is on s_axis
localparam integer LFE_EDGE_INGRESS = 1;    // input register, missing beat, clip counts
localparam integer LFE_EDGE_ING_OUT = 2;    // deskew and DC removal
localparam integer LFE_EDGE_POL_MUL = 3;
localparam integer LFE_EDGE_POL_SUM = 4;
localparam integer LFE_EDGE_POL_OUT = 5;    // rounded and saturated
localparam integer LFE_EDGE_OUT = 6;        // egress register, the output ports
localparam integer LFE_LATENCY = 6;
localparam integer LFE_EDGE_LVL_SUM = 5;    // block power sums, on-time and mid-sample
localparam integer LFE_EDGE_CODE = 7;       // latest edge at which a beat moves the code
localparam integer LFE_COMMIT_CLOCKS = 8;   // a commit is in flight this long
