// Fixed-point reference model of looper-FE over DPI-C, vectors sized for 32 lanes
`ifndef LFE_FX_DPI_SVH
`define LFE_FX_DPI_SVH

// scalar ids for lfe_fx_dpi_obs, as in lfe_fx.h
typedef enum int {
  LFE_FX_IN_RESET = 0,
  LFE_FX_ING_VALID_S2 = 1,
  LFE_FX_ING_PREV_VALID_S2 = 2,
  LFE_FX_ING_TOUCH_S2 = 3,
  LFE_FX_ING_COMMIT_S2 = 4,
  LFE_FX_ING_RUNNING = 5,
  LFE_FX_ING_MISSING = 6,
  LFE_FX_ING_CLIP_COUNT = 7,
  LFE_FX_ING_DC = 8,
  LFE_FX_LVL_SETTLED = 9,
  LFE_FX_LVL_FADE = 10,
  LFE_FX_LVL_LOG = 11,
  LFE_FX_LVL_NORM_MANT = 12,
  LFE_FX_LVL_NORM_EXP = 13,
  LFE_FX_LVL_TAP0 = 14,
  LFE_FX_LVL_Y_GT_X = 15,
  LFE_FX_LVL_POW_VALID_S5 = 16,
  LFE_FX_LVL_POW_ON_S5 = 17,
  LFE_FX_LVL_POW_MID_S5 = 18,
  LFE_FX_TIM_CODE = 19,
  LFE_FX_TIM_NU = 20,
  LFE_FX_TIM_LOCKED = 21,
  LFE_FX_TIM_GEAR_TRK = 22,
  LFE_FX_TIM_LOCK_GAINED = 23,
  LFE_FX_TIM_LOCK_LOST = 24,
  LFE_FX_SEQ_STATE = 25,
  LFE_FX_SEQ_HOLD = 26,
  LFE_FX_SEQ_STALE = 27,
  LFE_FX_SEQ_TAP_INIT = 28,
  LFE_FX_SEQ_CMA_RUN = 29,
  LFE_FX_SEQ_GATE_CLEAR = 30,
  LFE_FX_SEQ_FADE_START = 31,
  LFE_FX_SEQ_FADE_END = 32,
  LFE_FX_SEQ_HOLD_LIMIT = 33,
  LFE_FX_POL_VALID_S5 = 34,
  LFE_FX_POL_PREV_VALID_S5 = 35,
  LFE_FX_POL_TOUCH_S5 = 36,
  LFE_FX_POL_SAT_X = 37,
  LFE_FX_POL_SAT_Y = 38,
  LFE_FX_CMA_TAP_A = 39,
  LFE_FX_CMA_TAP_B = 40,
  LFE_FX_CMA_TAP_C = 41,
  LFE_FX_CMA_TAP_D = 42,
  LFE_FX_CMA_MODE = 43,
  LFE_FX_CMA_CONVERGED = 44,
  LFE_FX_CMA_CONVERGED_RISE = 45,
  LFE_FX_CMA_GATE_OPEN = 46,
  LFE_FX_CMA_SINGULAR = 47,
  LFE_FX_CSR_ENABLE = 48,
  LFE_FX_CSR_COMMIT_REQ = 49,
  LFE_FX_CSR_REACQUIRE = 50,
  LFE_FX_CSR_MODE_CFG = 51,
  LFE_FX_CSR_TKP_ACQ = 52,
  LFE_FX_CSR_TKI_ACQ = 53,
  LFE_FX_CSR_TKP_TRK = 54,
  LFE_FX_CSR_TKI_TRK = 55,
  LFE_FX_CSR_TLOCK_CFG = 56,
  LFE_FX_CSR_TDWELL = 57,
  LFE_FX_CSR_LEVEL_CFG = 58,
  LFE_FX_CSR_FADE_CFG = 59,
  LFE_FX_CSR_HOLD_CFG = 60,
  LFE_FX_CSR_DESKEW = 61,
  LFE_FX_CSR_DC_CFG = 62,
  LFE_FX_CSR_CMA_CFG = 63,
  LFE_FX_CSR_CONV_CFG = 64,
  LFE_FX_CSR_SING_CFG = 65,
  LFE_FX_CSR_TAP_A = 66,
  LFE_FX_CSR_TAP_B = 67,
  LFE_FX_CSR_TAP_C = 68,
  LFE_FX_CSR_TAP_D = 69,
  LFE_FX_OBS_COUNT = 70
} lfe_fx_obs_id_e;

// vector ids for lfe_fx_dpi_obs_vector
typedef enum int {
  LFE_FX_VEC_ING_SMP_S2 = 0,
  LFE_FX_VEC_POL_ZX_S5 = 1,
  LFE_FX_VEC_POL_ZY_S5 = 2
} lfe_fx_vec_id_e;

// lanes 4, 8, 16 or 32; null for any other count
import "DPI-C" function chandle lfe_fx_dpi_new(input int lanes);
import "DPI-C" function void lfe_fx_dpi_free(input chandle model);

// inputs as the DUT samples them at the coming edge; rst_n low resets the model at once
import "DPI-C" function void lfe_fx_dpi_set_inputs(
  input chandle model,
  input int rst_n,
  input int s_axis_tvalid,
  input bit [2047:0] s_axis_tdata,
  input int psel,
  input int penable,
  input int pwrite,
  input int paddr,
  input int pwdata,
  input int pstrb,
  input int pprot
);

// port outputs of the current cycle; the upper bits of each vector are 0 below 32 lanes
import "DPI-C" function void lfe_fx_dpi_eval(
  input chandle model,
  output int m_axis_x_tvalid,
  output bit [511:0] m_axis_x_tdata,
  output int m_axis_y_tvalid,
  output bit [511:0] m_axis_y_tdata,
  output int phase_code,
  output int prdata,
  output int pready,
  output int pslverr,
  output int irq
);

// one rising edge with the inputs last set
import "DPI-C" function void lfe_fx_dpi_clock(input chandle model);

// unit boundary signals, zero-extended to 32 bits
import "DPI-C" function int lfe_fx_dpi_obs_count();
import "DPI-C" function int lfe_fx_dpi_obs(input chandle model, input int id);
import "DPI-C" function string lfe_fx_dpi_obs_name(input int id);
import "DPI-C" function int lfe_fx_dpi_obs_width(input chandle model, input int id);

// ing_smp_s2 (64N bits) or pol_zx_s5, pol_zy_s5 (16N bits); returns the width
import "DPI-C" function int lfe_fx_dpi_obs_vector(input chandle model, input int id,
                                                  output bit [2047:0] data);

`endif
