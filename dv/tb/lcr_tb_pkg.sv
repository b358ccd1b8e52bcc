// Shared types, state and C imports of the top-level testbench

// lane count of the build under test, set by make
`ifndef LCR_TB_LANES
`define LCR_TB_LANES 32
`endif

package lcr_tb_pkg;

  localparam int LANES = `LCR_TB_LANES;
  localparam int IN_W = 16 * LANES;
  localparam int OUT_W = 10 * LANES;
  localparam int USER_W = 2 * (LANES + 8);
  localparam int KEEP_W = 10 * LANES / 8;
  localparam int SMP_W = 20 * LANES;

  // 96 MHz; inputs change 1 ns after the edge and are sampled 9 ns after it
  localparam realtime CLK_PERIOD = 10.416ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SAMPLE_DELAY = 9ns;

  localparam real BLOCK_RATE = 96.0e6;
  localparam real SYMBOL_RATE = BLOCK_RATE * LANES;

  // Offsets in Hz scale with the symbol rate, and Doppler rates with its square, so a test
  // written for 32 lanes keeps its figures per symbol in a reduced build.
  localparam real RATE_SCALE = LANES / 32.0;
  localparam real FREQ_LSB_HZ = SYMBOL_RATE / 4294967296.0;
  localparam real PI = 3.141592653589793;
  localparam real XI = 0.7071067811865476;

  // sequencer states
  localparam int ST_IDLE = 0;
  localparam int ST_AGC = 1;
  localparam int ST_FLL = 2;
  localparam int ST_PLL_ACQ = 3;
  localparam int ST_TRACK = 4;
  localparam int ST_HOLDOVER = 5;

  // tuser status bits of a beat
  localparam int TU_LOCKED = 0;
  localparam int TU_HOLDOVER = 1;
  localparam int TU_SLIP = 2;
  localparam int TU_SLIP_NEG = 3;
  localparam int TU_GAP_IN = 4;
  localparam int TU_GAP_OUT = 5;
  localparam int TU_FIRST = 6;

  // register ids, in the order of the table in lcr_tb_dpi.c
  typedef enum int {
    R_ID, R_CTRL, R_CMD, R_STATUS, R_INT_STATUS, R_INT_ENABLE,
    R_LOOP_CFG, R_KP_ACQ, R_KI_ACQ, R_KP_TRK, R_KI_TRK, R_COMP,
    R_GEAR_DWELL, R_ACQ_TIMEOUT, R_UNLOCK_N, R_AGC_TARGET, R_AGC_LOOP,
    R_LOCK_CFG, R_DECIDE_CFG,
    R_CNT_MISSING, R_CNT_DROPPED, R_CNT_SLIP_POS, R_CNT_SLIP_NEG, R_CNT_LOCK_LOSS,
    R_BLK_LO, R_BLK_HI, R_PPS_LO, R_PPS_HI,
    R_OBS_FREQ, R_OBS_NU, R_OBS_GAIN, R_OBS_PHASE,
    R_FADE_CFG, R_FADE_EXIT, R_HOLD_CFG, R_FLL_CFG, R_FLL_THRESH, R_FREQ_CLAMP,
    R_DQ_START_LO, R_DQ_START_HI, R_DQ_FREQ, R_DQ_RATE, R_CNT_FADE, R_CNT_LATE,
    R_OBS_FFLL, R_OBS_FEPH,
    R_COUNT
  } reg_e;

  typedef enum int {
    F_CTRL_ENABLE, F_CMD_COMMIT, F_CMD_REACQUIRE, F_CMD_OVF_CLEAR,
    F_CMD_CNT_CLEAR, F_STATUS_STATE, F_STATUS_LOCKED, F_STATUS_GEAR_TRK,
    F_STATUS_AGC_SETTLED, F_STATUS_COMMIT_BUSY, F_STATUS_RUNNING,
    F_STATUS_OVERFLOW, F_INT_LOCK_GAINED, F_INT_LOCK_LOST, F_INT_MISSING,
    F_INT_OVERFLOW, F_INT_PPS, F_INT_COMMIT_DONE, F_INT_SLIP, F_INT_ALL,
    F_LOOP_GEAR, F_LOOP_FLL_DISABLE, F_DECIDE_SOFT_SCALE, F_LOCK_ON, F_LOCK_OFF,
    F_LOCK_SLIP_SH, F_AGC_MU_TRK, F_AGC_TOL,
    F_CMD_DQ_PUSH, F_CMD_DQ_FLUSH, F_CMD_ERR_CLEAR,
    F_STATUS_HOLDOVER, F_STATUS_FADE, F_STATUS_STALE, F_STATUS_DQ_FULL,
    F_STATUS_DQ_EMPTY, F_STATUS_DQ_COUNT, F_STATUS_DQ_ERROR,
    F_INT_FADE_START, F_INT_FADE_END, F_INT_DQ_EVENT,
    F_FADE_DEPTH, F_FADE_HYST, F_FADE_AVG_SH, F_FADE_REF_SH,
    F_FADE_EXIT_N, F_GRACE, F_HOLD_LIMIT,
    F_FLL_WIN_FIRST, F_FLL_WIN, F_FLL_GAIN_SH, F_FLL_HANDOFF_N, F_FLL_GATE,
    F_LOOP_DET_LINEAR
  } field_e;

  // first register that came with the FLL, Doppler and fade units
  localparam reg_e R_UNITS_FIRST = R_FADE_CFG;

  // one input beat taken by the block
  typedef struct {
    longint cycle;
    int seq;
    bit [31:0] bits;
  } beat_t;

  // testbench state shared by the drivers, the scoreboard and the tests
  longint cycle;
  bit in_reset = 1'b1;
  bit enable_reg;
  chandle stream;
  beat_t taken[$];
  int seq_ring[8];

  // fixed-point model
  import "DPI-C" function chandle lcr_tb_model_new(input int lanes);
  import "DPI-C" function int lcr_tb_model_obs_count();
  import "DPI-C" function void lcr_tb_model_sample(
      input chandle handle, input int rst_n, input int tvalid, input bit [IN_W-1:0] tdata,
      input int tready, input int psel, input int penable, input int pwrite, input int paddr,
      input int pwdata, input int pstrb, input int pprot, input int pps);
  import "DPI-C" function void lcr_tb_model_outputs(
      input chandle handle, output int tvalid, output bit [OUT_W-1:0] tdata,
      output bit [USER_W-1:0] tuser, output bit [KEEP_W-1:0] tkeep, output int prdata,
      output int pready, output int pslverr, output int irq);
  import "DPI-C" function int lcr_tb_model_scalar(input chandle handle, input int id);
  import "DPI-C" function void lcr_tb_model_slot(
      input chandle handle, input int stage, output bit [SMP_W-1:0] data);
  import "DPI-C" function void lcr_tb_model_pll_lanes(
      input chandle handle, input int which, output bit [SMP_W-1:0] data);
  import "DPI-C" function int lcr_tb_model_pll_sens_sum(input chandle handle);
  import "DPI-C" function void lcr_tb_model_clock(input chandle handle);

  // channel
  import "DPI-C" function chandle lcr_tb_stream_new(
      input int lanes, input real esn0_db, input real freq_hz, input int seed, input int noise);
  import "DPI-C" function int lcr_tb_stream_beat(input chandle handle, output bit [IN_W-1:0] tdata);
  import "DPI-C" function int lcr_tb_stream_bits(input chandle handle, input int seq);
  import "DPI-C" function void lcr_tb_stream_set_linewidth(input chandle handle,
                                                          input real linewidth_hz);
  import "DPI-C" function int lcr_tb_stream_add_phase_jump(
      input chandle handle, input longint symbol, input real cycles);
  import "DPI-C" function int lcr_tb_stream_add_rate(
      input chandle handle, input longint symbol, input real rate_hz_s);
  import "DPI-C" function int lcr_tb_stream_add_fade(
      input chandle handle, input longint start, input real depth_db, input longint onset,
      input longint duration, input longint recovery);
  import "DPI-C" function real lcr_tb_stream_frequency(input chandle handle);
  import "DPI-C" function real lcr_tb_stream_phase(
      input chandle handle, input int seq, input int theta, input int freq, input int accumulate);
  import "DPI-C" function int lcr_tb_stream_equilibrium(input chandle handle);
  import "DPI-C" function void lcr_tb_stream_clear_stats(input chandle handle);
  import "DPI-C" function void lcr_tb_stream_stats(
      input chandle handle, output real variance, output real mean, output real max_abs,
      output longint count, output int slips);

  // loop coefficients and register map
  import "DPI-C" function int lcr_tb_coeffs(
      input real blt, input real esn0_db, input int linear, output int kp, output int ki,
      output int comp);
  import "DPI-C" function int lcr_tb_reg_count();
  import "DPI-C" function int lcr_tb_reg(input int id);
  import "DPI-C" lcr_tb_reg_reset = function int reg_table_reset(input int id);
  import "DPI-C" function int lcr_tb_field(input int id);
  import "DPI-C" function int lcr_tb_reg_writable(input int id);

  // AGC_TARGET resets to unit power per symbol, 64 (12 + log2 N), and the SLIP_SH of
  // LOCK_CFG (bits 7:4) to 3 + log2(32 / N)
  function automatic int lcr_tb_reg_reset(input int id);
    if (id == int'(R_AGC_TARGET)) return 64 * (12 + $clog2(LANES));
    if (id == int'(R_LOCK_CFG))
      return (reg_table_reset(id) & ~32'hF0) | ((3 + $clog2(32) - $clog2(LANES)) << 4);
    return reg_table_reset(id);
  endfunction

  function automatic int addr(reg_e id);
    return lcr_tb_reg(int'(id));
  endfunction

  function automatic bit [31:0] mask(field_e id);
    return lcr_tb_field(int'(id));
  endfunction

  function automatic int field_shift(bit [31:0] m);
    for (int b = 0; b < 32; b++)
      if (m[b]) return b;
    return 0;
  endfunction

  function automatic bit [31:0] field_get(bit [31:0] value, field_e id);
    bit [31:0] m = mask(id);
    return (value & m) >> field_shift(m);
  endfunction

  function automatic bit [31:0] field_put(bit [31:0] value, field_e id, bit [31:0] field);
    bit [31:0] m = mask(id);
    return (value & ~m) | ((field << field_shift(m)) & m);
  endfunction

  function automatic string state_name(int state);
    case (state)
      ST_IDLE: return "IDLE";
      ST_AGC: return "AGC";
      ST_FLL: return "FLL";
      ST_PLL_ACQ: return "PLL_ACQ";
      ST_TRACK: return "TRACK";
      ST_HOLDOVER: return "HOLDOVER";
      default: return "?";
    endcase
  endfunction

  // frequency in cycles per symbol, LSB 2^-32
  function automatic int freq_code(real hz);
    return int'($rtoi(hz / FREQ_LSB_HZ + (hz < 0.0 ? -0.5 : 0.5)));
  endfunction

  // ramp rate in cycles per symbol per block, LSB 2^-52
  function automatic int rate_code(real hz_per_s);
    real per_block = hz_per_s / BLOCK_RATE / SYMBOL_RATE * 4503599627370496.0;
    return int'($rtoi(per_block + (per_block < 0.0 ? -0.5 : 0.5)));
  endfunction

  function automatic real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Q function, for bit-error bounds
  function automatic real qfunc(real x);
    real t = 1.0 / (1.0 + 0.2316419 * x);
    real poly = t * (0.319381530 + t * (-0.356563782 + t * (1.781477937
                + t * (-1.821255978 + t * 1.330274429))));
    return poly * $exp(-0.5 * x * x) / $sqrt(2.0 * PI);
  endfunction

endpackage
