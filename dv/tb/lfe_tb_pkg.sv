// Shared types, register table and C imports of the looper-FE testbench

`ifndef LFE_TB_LANES
`define LFE_TB_LANES 32
`endif

package lfe_tb_pkg;

`include "lfe_defs.vh"
`include "lfe_regs.vh"

  localparam int LANES = `LFE_TB_LANES;
  localparam int IN_W = 64 * LANES;
  localparam int OUT_W = 16 * LANES;

  // 96 MHz; inputs change 1 ns after the edge and are sampled 9 ns after it
  localparam realtime CLK_PERIOD = 10.416ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SAMPLE_DELAY = 9ns;

  localparam real BLOCK_RATE = 96.0e6;

  // the register map as the tests see it
  typedef enum int {
    REG_RW,       // shadow or control, reads what was written
    REG_RO,
    REG_W1C,
    REG_CMD,      // write 1 to act, reads 0
    REG_TAP       // shadow tap, writable only while the shadow MODE is FROZEN
  } reg_kind_e;

  typedef struct {
    string name;
    bit [11:0] address;
    bit [31:0] reset;
    bit [31:0] writable;
    reg_kind_e kind;
  } reg_t;

  // only the bits of a field, shifted down
  function automatic bit [31:0] field(bit [31:0] value, int lsb, int bits);
    return (value >> lsb) & ((64'h1 << bits) - 1);
  endfunction

  function automatic bit [31:0] put(bit [31:0] value, int lsb, int bits, bit [31:0] data);
    bit [31:0] m = 32'(((64'h1 << bits) - 1) << lsb);
    return (value & ~m) | ((data << lsb) & m);
  endfunction

  function automatic void reg_table(ref reg_t regs[$]);
    regs = {};
    regs.push_back('{"ID", LFE_REG_ID, LFE_ID_VALUE, 0, REG_RO});
    regs.push_back('{"CTRL", LFE_REG_CTRL, 0, 32'h1, REG_RW});
    regs.push_back('{"CMD", LFE_REG_CMD, 0, 0, REG_CMD});
    regs.push_back('{"STATUS", LFE_REG_STATUS, 0, 0, REG_RO});
    regs.push_back('{"INT_STATUS", LFE_REG_INT_STATUS, 0, 32'h1FF, REG_W1C});
    regs.push_back('{"INT_ENABLE", LFE_REG_INT_ENABLE, 0, 32'h1FF, REG_RW});
    regs.push_back('{"MODE_CFG", LFE_REG_MODE_CFG, LFE_RST_MODE_CFG, 32'h0000_0337, REG_RW});
    regs.push_back('{"TKP_ACQ", LFE_REG_TKP_ACQ, LFE_RST_TKP_ACQ, 32'h001F_0FFF, REG_RW});
    regs.push_back('{"TKI_ACQ", LFE_REG_TKI_ACQ, LFE_RST_TKI_ACQ, 32'h001F_0FFF, REG_RW});
    regs.push_back('{"TKP_TRK", LFE_REG_TKP_TRK, LFE_RST_TKP_TRK, 32'h001F_0FFF, REG_RW});
    regs.push_back('{"TKI_TRK", LFE_REG_TKI_TRK, LFE_RST_TKI_TRK, 32'h001F_0FFF, REG_RW});
    regs.push_back('{"TLOCK_CFG", LFE_REG_TLOCK_CFG, LFE_RST_TLOCK_CFG, 32'h00FF_FF0F, REG_RW});
    regs.push_back('{"TDWELL", LFE_REG_TDWELL, LFE_RST_TDWELL, 32'hFFFF_FFFF, REG_RW});
    regs.push_back('{"LEVEL_CFG", LFE_REG_LEVEL_CFG, LFE_RST_LEVEL_CFG, 32'hFFFF_FFFF, REG_RW});
    regs.push_back('{"FADE_CFG", LFE_REG_FADE_CFG, LFE_RST_FADE_CFG, 32'hFFFF_FFFF, REG_RW});
    regs.push_back('{"HOLD_CFG", LFE_REG_HOLD_CFG, LFE_RST_HOLD_CFG, 32'h00FF_FFFF, REG_RW});
    regs.push_back('{"DESKEW", LFE_REG_DESKEW, LFE_RST_DESKEW, 32'h0000_7777, REG_RW});
    regs.push_back('{"DC_CFG", LFE_REG_DC_CFG, LFE_RST_DC_CFG, 32'h0000_010F, REG_RW});
    regs.push_back('{"CMA_CFG", LFE_REG_CMA_CFG, LFE_RST_CMA_CFG, 32'h000F_FFFF, REG_RW});
    regs.push_back('{"CONV_CFG", LFE_REG_CONV_CFG, LFE_RST_CONV_CFG, 32'hFFFF_FFFF, REG_RW});
    regs.push_back('{"SING_CFG", LFE_REG_SING_CFG, LFE_RST_SING_CFG, 32'hFFFF_00FF, REG_RW});
    regs.push_back('{"TAP_A", LFE_REG_TAP_A, 0, 32'h0FFF_0FFF, REG_TAP});
    regs.push_back('{"TAP_B", LFE_REG_TAP_B, 0, 32'h0FFF_0FFF, REG_TAP});
    regs.push_back('{"TAP_C", LFE_REG_TAP_C, 0, 32'h0FFF_0FFF, REG_TAP});
    regs.push_back('{"TAP_D", LFE_REG_TAP_D, 0, 32'h0FFF_0FFF, REG_TAP});
    regs.push_back('{"CNT_MISSING", LFE_REG_CNT_MISSING, 0, 0, REG_RO});
    regs.push_back('{"CNT_LOCK_LOSS", LFE_REG_CNT_LOCK_LOSS, 0, 0, REG_RO});
    regs.push_back('{"CNT_FADE", LFE_REG_CNT_FADE, 0, 0, REG_RO});
    regs.push_back('{"CNT_SINGULAR", LFE_REG_CNT_SINGULAR, 0, 0, REG_RO});
    regs.push_back('{"CNT_CLIP_XI", LFE_REG_CNT_CLIP_XI, 0, 0, REG_RO});
    regs.push_back('{"CNT_CLIP_XQ", LFE_REG_CNT_CLIP_XQ, 0, 0, REG_RO});
    regs.push_back('{"CNT_CLIP_YI", LFE_REG_CNT_CLIP_YI, 0, 0, REG_RO});
    regs.push_back('{"CNT_CLIP_YQ", LFE_REG_CNT_CLIP_YQ, 0, 0, REG_RO});
    regs.push_back('{"CNT_SAT_X", LFE_REG_CNT_SAT_X, 0, 0, REG_RO});
    regs.push_back('{"CNT_SAT_Y", LFE_REG_CNT_SAT_Y, 0, 0, REG_RO});
    regs.push_back('{"SNAP_TAP_A", LFE_REG_SNAP_TAP_A, 0, 0, REG_RO});
    regs.push_back('{"SNAP_TAP_B", LFE_REG_SNAP_TAP_B, 0, 0, REG_RO});
    regs.push_back('{"SNAP_TAP_C", LFE_REG_SNAP_TAP_C, 0, 0, REG_RO});
    regs.push_back('{"SNAP_TAP_D", LFE_REG_SNAP_TAP_D, 0, 0, REG_RO});
    regs.push_back('{"SNAP_CODE", LFE_REG_SNAP_CODE, 0, 0, REG_RO});
    regs.push_back('{"SNAP_NU", LFE_REG_SNAP_NU, 0, 0, REG_RO});
    regs.push_back('{"OBS_LEVEL", LFE_REG_OBS_LEVEL, 0, 0, REG_RO});
    regs.push_back('{"OBS_DC", LFE_REG_OBS_DC, 0, 0, REG_RO});
    regs.push_back('{"OBS_CODE", LFE_REG_OBS_CODE, 0, 0, REG_RO});
  endfunction

  function automatic string state_name(int state);
    case (state)
      LFE_ST_IDLE: return "IDLE";
      LFE_ST_LEVEL: return "LEVEL";
      LFE_ST_T_ACQ: return "T_ACQ";
      LFE_ST_T_TRACK: return "T_TRACK";
      LFE_ST_HOLDOVER: return "HOLDOVER";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  // a complex tap as a register value, I [11:0] and Q [27:16]
  function automatic bit [31:0] tap_word(real re, real im);
    int i = $rtoi(re * 512.0 + (re < 0.0 ? -0.5 : 0.5));
    int q = $rtoi(im * 512.0 + (im < 0.0 ? -0.5 : 0.5));
    return {4'h0, 12'(q), 4'h0, 12'(i)};
  endfunction

  function automatic real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // differential BPSK errors allowed: the rate 3 dB below the operating point, plus five
  // standard deviations and three errors
  function automatic longint bit_error_bound(longint bits, real es_n0);
    real snr = 10.0 ** ((es_n0 - 3.0) / 10.0);
    real mean = real'(bits) * 0.5 * $exp(-snr);
    return longint'($floor(mean + 5.0 * $sqrt(mean) + 3.0));
  endfunction

  // channel, closed through the synthesizer model
  import "DPI-C" function chandle lfe_tb_stream_new(
      input int lanes, input int dual, input real esn0_db, input real ppm, input int seed);
  import "DPI-C" function chandle lfe_tb_stream_channel(input chandle handle);
  import "DPI-C" function longint lfe_tb_stream_clocks(input chandle handle);
  import "DPI-C" function int lfe_tb_stream_clock(
      input chandle handle, input int code, output bit [IN_W-1:0] tdata);
  import "DPI-C" function real lfe_tb_stream_error_steps(input chandle handle, input longint clock);
  import "DPI-C" function int lfe_tb_decode(
      input chandle handle, input int output_index, input longint clock,
      input bit [OUT_W-1:0] tdata);
  import "DPI-C" function void lfe_tb_decode_turn(input chandle handle, input real cycles_per_symbol);
  import "DPI-C" function void lfe_tb_decode_delay(input chandle handle, input int samples);
  import "DPI-C" function void lfe_tb_decode_gap(input chandle handle, input int output_index);
  import "DPI-C" function void lfe_tb_decode_clear(input chandle handle);
  import "DPI-C" function longint lfe_tb_decode_bits(input chandle handle, input int output_index);
  import "DPI-C" function longint lfe_tb_decode_errors(
      input chandle handle, input int output_index, input int tributary);

  // channel settings, made before the first clock
  import "DPI-C" function void lfe_ch_set_latency(input chandle channel, input int latency);
  import "DPI-C" function void lfe_ch_set_start(input chandle channel, input real start_symbols);
  import "DPI-C" function void lfe_ch_set_carrier(
      input chandle channel, input real freq_hz, input real linewidth_hz);
  import "DPI-C" function void lfe_ch_set_jones(
      input chandle channel, input int row, input int column, input real re, input real im);
  import "DPI-C" function void lfe_ch_set_random_jones(input chandle channel, input int on);
  import "DPI-C" function void lfe_ch_set_rms(input chandle channel, input real rms_lsb);
  import "DPI-C" function void lfe_ch_set_converter(
      input chandle channel, input int converter, input int skew, input real dc_lsb);
  import "DPI-C" function int lfe_ch_add_fade(
      input chandle channel, input longint start, input real depth_db, input longint ramp,
      input longint length);

  // target figures
  import "DPI-C" function chandle lfe_targets_new(input chandle channel, input int lanes);
  import "DPI-C" function void lfe_targets_attach(input chandle handle, input chandle channel);
  import "DPI-C" function void lfe_targets_clear(input chandle handle);
  import "DPI-C" function real lfe_targets_uniform(input int seed, input int index);
  import "DPI-C" function real lfe_targets_sigma(input chandle channel);
  import "DPI-C" function void lfe_targets_sop_turn(
      input chandle channel, input real rate_rad_s, input real s1, input real s2, input real s3);
  import "DPI-C" function void lfe_targets_ideal(input chandle handle, input int on);
  import "DPI-C" function void lfe_targets_input(
      input chandle handle, input longint clock, input int measure);
  import "DPI-C" function void lfe_targets_phi(
      input chandle handle, input longint clock, input real phi_steps);
  import "DPI-C" function void lfe_targets_output(
      input chandle handle, input int output_index, input longint clock,
      input bit [OUT_W-1:0] tdata);
  import "DPI-C" function void lfe_targets_taps(
      input chandle handle, input bit [4*LFE_CTAP_W-1:0] taps);
  import "DPI-C" function real lfe_targets_figure(input chandle handle, input string name);

  // testbench state shared by the drivers, the checkers and the tests
  longint cycle;
  bit in_reset = 1'b1;
  chandle stream;
  chandle channel;

  // channel clock of the beat on the input in a recent cycle, -1 for none
  localparam int HISTORY = 64;
  longint input_clock[HISTORY];
  bit input_valid[HISTORY];

endpackage
