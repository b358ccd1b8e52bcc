// Shared types, state and C imports of the chain testbench

`ifndef LFE_CHAIN_LANES
`define LFE_CHAIN_LANES 32
`endif

package lfe_chain_pkg;

  localparam int LANES = `LFE_CHAIN_LANES;
  localparam int ADC_W = 64 * LANES;
  localparam int BEAT_W = 16 * LANES;
  localparam int OUT_W = 10 * LANES;
  localparam int USER_W = 2 * (LANES + 8);
  localparam int KEEP_W = 10 * LANES / 8;

  // 96 MHz; inputs change 1 ns after the edge and are sampled 9 ns after it
  localparam realtime CLK_PERIOD = 10.416ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SAMPLE_DELAY = 9ns;

  localparam real BLOCK_RATE = 96.0e6;
  localparam real SYMBOL_RATE = BLOCK_RATE * LANES;
  localparam real PI = 3.141592653589793;
  localparam real XI = 0.7071067811865476;

  // looper-FE output beat of the ADC beat of cycle c is on m_axis_x and m_axis_y in c + 6
  localparam int FE_LATENCY = 6;

  // looper-CR's NCO state in cycle t belongs to the input beat of cycle t - 3
  localparam int CR_PHASE_DELAY = 3;

  localparam int RING = 64;

  // looper-CR sequencer states
  localparam int CR_ST_PLL_ACQ = 3;
  localparam int CR_ST_TRACK = 4;

  // looper-FE sequencer states
  localparam int FE_ST_T_TRACK = 3;

  // block selector of the register tables
  localparam int CR = 0;
  localparam int FE = 1;

  // state shared by the source, the looper-CR monitors and the tests
  longint cycle;
  bit in_reset = 1'b1;
  chandle stream;
  longint adc_clock[RING];

  import "DPI-C" function chandle lfe_chain_open(
      input int lanes, input int dual, input real esn0_db, input real ppm, input real freq_hz,
      input int latency, input int seed);
  import "DPI-C" function longint lfe_chain_clock(
      input chandle handle, input int code, output bit [ADC_W-1:0] tdata);
  import "DPI-C" function int lfe_chain_valid(input chandle handle);
  import "DPI-C" function int lfe_chain_bits(
      input chandle handle, input longint clock, input int tributary, output bit [63:0] bits);
  import "DPI-C" function real lfe_chain_error_steps(input chandle handle);

  import "DPI-C" function chandle lfe_chain_tracker_new(input chandle stream);
  import "DPI-C" function int lfe_chain_tracker_step(
      input chandle handle, input longint clock, input bit [BEAT_W-1:0] tdata, input int theta,
      input int freq);
  import "DPI-C" function int lfe_chain_tracker_start(input chandle handle);
  import "DPI-C" function void lfe_chain_tracker_pause(input chandle handle, input int pause);
  import "DPI-C" function real lfe_chain_tracker_purity(input chandle handle);
  import "DPI-C" function int lfe_chain_tracker_slips(input chandle handle, input int negative);
  import "DPI-C" function real lfe_chain_tracker_offset(input chandle handle);
  import "DPI-C" function real lfe_chain_tracker_max(input chandle handle);
  import "DPI-C" function real lfe_chain_tracker_rms(input chandle handle);

  import "DPI-C" function int lfe_chain_lcr_gains(
      input real blt, input real esn0_db, output int kp, output int ki, output int comp);
  import "DPI-C" function int lfe_chain_name(input int block, input string name);

  // register address or field mask by its name in the software header
  function automatic bit [31:0] reg_of(int block, string name);
    int value = lfe_chain_name(block, name);
    if (value == -1) $fatal(1, "no register or field %s in the %s map", name,
                           block == CR ? "looper-CR" : "looper-FE");
    return value;
  endfunction

  function automatic int field_shift(bit [31:0] mask);
    for (int b = 0; b < 32; b++)
      if (mask[b]) return b;
    return 0;
  endfunction

  function automatic bit [31:0] field_get(int block, bit [31:0] value, string name);
    bit [31:0] mask = reg_of(block, name);
    return (value & mask) >> field_shift(mask);
  endfunction

  function automatic bit [31:0] field_put(int block, bit [31:0] value, string name,
                                          bit [31:0] field);
    bit [31:0] mask = reg_of(block, name);
    return (value & ~mask) | ((field << field_shift(mask)) & mask);
  endfunction

  function automatic real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic real qfunc(real x);
    real t = 1.0 / (1.0 + 0.2316419 * x);
    real poly = t * (0.319381530 + t * (-0.356563782 + t * (1.781477937
                + t * (-1.821255978 + t * 1.330274429))));
    return poly * $exp(-0.5 * x * x) / $sqrt(2.0 * PI);
  endfunction

  // Decoded bit errors allowed: coherent DBPSK 1.5 dB below the operating point (looper-CR's
  // own 1 dB and the front end's 0.5 dB of implementation loss), plus five standard
  // deviations, three errors and two for each slip of the carrier.
  function automatic longint bit_error_bound(longint bits, real es_n0, int slips);
    real p = qfunc($sqrt(2.0 * 10.0 ** ((es_n0 - 1.5) / 10.0)));
    real mean = real'(bits) * 2.0 * p * (1.0 - p);
    return longint'($floor(mean + 5.0 * $sqrt(mean) + 3.0)) + 2 * slips;
  endfunction

endpackage
