// Fixed-point reference model over DPI-C, vectors sized for 32 lanes
`ifndef LCR_FX_DPI_SVH
`define LCR_FX_DPI_SVH

// scalar ids for lcr_fx_dpi_obs, as in lcr_fx.h
typedef enum int {
  LCR_FX_ING_VALID_S1 = 0,
  LCR_FX_ING_FIRST_S1 = 1,
  LCR_FX_ING_GAP_S1 = 2,
  LCR_FX_ING_COMMIT_S1 = 3,
  LCR_FX_ING_BLK_S1_LO = 4,
  LCR_FX_ING_BLK_S1_HI = 5,
  LCR_FX_ING_RUNNING = 6,
  LCR_FX_ING_MISSING = 7,
  LCR_FX_ING_BLKCNT_LO = 8,
  LCR_FX_ING_BLKCNT_HI = 9,
  LCR_FX_ING_PPS_CAPTURE_LO = 10,
  LCR_FX_ING_PPS_CAPTURE_HI = 11,
  LCR_FX_ING_PPS_EVENT = 12,
  LCR_FX_AGC_VALID_S3 = 13,
  LCR_FX_AGC_FIRST_S3 = 14,
  LCR_FX_AGC_GAP_S3 = 15,
  LCR_FX_AGC_COMMIT_S3 = 16,
  LCR_FX_AGC_BLK_S3_LO = 17,
  LCR_FX_AGC_BLK_S3_HI = 18,
  LCR_FX_AGC_SETTLED = 19,
  LCR_FX_AGC_GAIN = 20,
  LCR_FX_NCO_PHASE = 21,
  LCR_FX_NCO_FREQ = 22,
  LCR_FX_ROT_VALID_S5 = 23,
  LCR_FX_ROT_FIRST_S5 = 24,
  LCR_FX_ROT_GAP_S5 = 25,
  LCR_FX_ROT_COMMIT_S5 = 26,
  LCR_FX_ROT_BLK_S5_LO = 27,
  LCR_FX_ROT_BLK_S5_HI = 28,
  LCR_FX_PLL_DELTA = 29,
  LCR_FX_PLL_NU_LO = 30,
  LCR_FX_PLL_NU_HI = 31,
  LCR_FX_PLL_STATE = 32,
  LCR_FX_PLL_GEAR_TRK = 33,
  LCR_FX_PLL_LOCK_CLEAR = 34,
  LCR_FX_DEC_LOCKED = 35,
  LCR_FX_DEC_LOCK_GAINED = 36,
  LCR_FX_DEC_LOCK_LOST = 37,
  LCR_FX_DEC_SLIP = 38,
  LCR_FX_DEC_SLIP_NEG = 39,
  LCR_FX_DEC_DROP = 40,
  LCR_FX_DEC_OVERFLOW = 41,
  LCR_FX_OBUF_COUNT = 42,
  LCR_FX_IN_RESET = 43,
  LCR_FX_CSR_COMMIT_REQ = 44,
  LCR_FX_CSR_REACQUIRE = 45,
  LCR_FX_CSR_OVF_CLEAR = 46,
  LCR_FX_OBUF_SHOWN = 47,
  LCR_FX_DOP_F_EPH = 48,
  LCR_FX_DOP_APPLIED = 49,
  LCR_FX_DOP_LATE = 50,
  LCR_FX_DOP_COUNT = 51,
  LCR_FX_DOP_FULL = 52,
  LCR_FX_DOP_EMPTY = 53,
  LCR_FX_FLL_F_FLL = 54,
  LCR_FX_FLL_HANDOFF_REQ = 55,
  LCR_FX_FLL_HANDOFF_STEP = 56,
  LCR_FX_FLL_ESTIMATE = 57,
  LCR_FX_FLL_UPDATE = 58,
  LCR_FX_PLL_HANDOFF_ACK = 59,
  LCR_FX_PLL_HOLD = 60,
  LCR_FX_PLL_STALE = 61,
  LCR_FX_PLL_AGC_RESTART = 62,
  LCR_FX_PLL_FLL_RESTART = 63,
  LCR_FX_AGC_FADE = 64,
  LCR_FX_AGC_FADE_START = 65,
  LCR_FX_AGC_FADE_END = 66,
  LCR_FX_PLL_SENS_SUM_S7 = 67
} lcr_fx_obs_id_e;

import "DPI-C" function chandle lcr_fx_dpi_new(input int lanes);
import "DPI-C" function void lcr_fx_dpi_free(input chandle model);

import "DPI-C" function void lcr_fx_dpi_set_inputs(
  input chandle model,
  input int rst_n,
  input int s_axis_tvalid,
  input bit [511:0] s_axis_tdata,
  input int m_axis_tready,
  input int psel,
  input int penable,
  input int pwrite,
  input int paddr,
  input int pwdata,
  input int pstrb,
  input int pprot,
  input int pps
);

import "DPI-C" function void lcr_fx_dpi_eval(
  input chandle model,
  output int m_axis_tvalid,
  output bit [319:0] m_axis_tdata,
  output bit [39:0] m_axis_tkeep,
  output bit [79:0] m_axis_tuser,
  output int prdata,
  output int pready,
  output int pslverr,
  output int irq
);

import "DPI-C" function void lcr_fx_dpi_clock(input chandle model);

import "DPI-C" function int lcr_fx_dpi_obs(input chandle model, input int id);
import "DPI-C" function void lcr_fx_dpi_obs_ing_data(input chandle model, output bit [511:0] data);
import "DPI-C" function void lcr_fx_dpi_obs_agc_data(input chandle model, output bit [639:0] data);
import "DPI-C" function void lcr_fx_dpi_obs_rot_data(input chandle model, output bit [639:0] data);
// which: 0 pll_sens_s6 and 1 pll_power_s6 in the low 448 bits, 2 pll_cross_s6
import "DPI-C" function void lcr_fx_dpi_obs_pll_lanes(input chandle model, input int which,
                                                      output bit [479:0] data);

`endif
