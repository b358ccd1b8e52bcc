/* DPI-C wrappers of the fixed-point model, vectors sized for 32 lanes */
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "lcr_fx.h"

#define TDATA_IN_WORDS 16
#define TDATA_OUT_WORDS 10
#define TKEEP_WORDS 2
#define TUSER_WORDS 3
#define SAMPLE_WORDS 20
#define LANE_VALUE_WORDS 15

typedef struct {
    lcr_fx_t *fx;
    lcr_fx_obs_t obs;
    int obs_ready;
} dpi_model_t;

/* the simulator may build this file as C++, and DPI needs C linkage */
#ifdef __cplusplus
extern "C" {
#endif

static const lcr_fx_obs_t *observed(dpi_model_t *model)
{
    if (!model->obs_ready) {
        lcr_fx_observe(model->fx, &model->obs);
        model->obs_ready = 1;
    }
    return &model->obs;
}

void *lcr_fx_dpi_new(int lanes)
{
    dpi_model_t *model = (dpi_model_t *)calloc(1, sizeof(*model));

    if (!model)
        return NULL;
    model->fx = lcr_fx_new(lanes);
    if (!model->fx) {
        free(model);
        return NULL;
    }
    return model;
}

void lcr_fx_dpi_free(void *handle)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    if (model) {
        lcr_fx_free(model->fx);
        free(model);
    }
}

void lcr_fx_dpi_set_inputs(void *handle, int rst_n, int s_axis_tvalid,
                           const svBitVecVal *s_axis_tdata, int m_axis_tready, int psel,
                           int penable, int pwrite, int paddr, int pwdata, int pstrb, int pprot,
                           int pps)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    lcr_fx_in_t in;

    memset(&in, 0, sizeof(in));
    in.rst_n = rst_n & 1;
    in.s_axis_tvalid = s_axis_tvalid & 1;
    lcr_fx_unpack_tdata(lcr_fx_lanes(model->fx), s_axis_tdata, &in);
    in.m_axis_tready = m_axis_tready & 1;
    in.psel = psel & 1;
    in.penable = penable & 1;
    in.pwrite = pwrite & 1;
    in.paddr = (uint32_t)paddr & 0xFFFu;
    in.pwdata = (uint32_t)pwdata;
    in.pstrb = (uint32_t)pstrb & 0xFu;
    in.pprot = (uint32_t)pprot & 0x7u;
    in.pps = pps & 1;
    lcr_fx_set_inputs(model->fx, &in);
    model->obs_ready = 0;
}

void lcr_fx_dpi_eval(void *handle, int *m_axis_tvalid, svBitVecVal *m_axis_tdata,
                     svBitVecVal *m_axis_tkeep, svBitVecVal *m_axis_tuser, int *prdata,
                     int *pready, int *pslverr, int *irq)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    int lanes = lcr_fx_lanes(model->fx);
    lcr_fx_out_t out;
    uint32_t tdata[TDATA_OUT_WORDS] = {0};
    uint32_t tuser[TUSER_WORDS] = {0};

    lcr_fx_eval(model->fx, &out);
    lcr_fx_pack_tdata(lanes, &out, tdata);
    lcr_fx_pack_tuser(lanes, &out, tuser);
    for (int w = 0; w < TDATA_OUT_WORDS; w++)
        m_axis_tdata[w] = tdata[w];
    for (int w = 0; w < TUSER_WORDS; w++)
        m_axis_tuser[w] = tuser[w];
    m_axis_tkeep[0] = (uint32_t)out.tkeep;
    m_axis_tkeep[1] = (uint32_t)(out.tkeep >> 32);
    *m_axis_tvalid = out.m_axis_tvalid;
    *prdata = (int)out.prdata;
    *pready = out.pready;
    *pslverr = out.pslverr;
    *irq = out.irq;
}

void lcr_fx_dpi_clock(void *handle)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    lcr_fx_clock(model->fx);
    model->obs_ready = 0;
}

int lcr_fx_dpi_obs(void *handle, int id)
{
    return (int)lcr_fx_obs_scalar(observed((dpi_model_t *)handle), id);
}

static void slot_words(dpi_model_t *model, const lcr_fx_slot_obs_t *slot, int sample_bits,
                       int words, svBitVecVal *data)
{
    uint32_t packed[SAMPLE_WORDS] = {0};

    lcr_fx_pack_slot(lcr_fx_lanes(model->fx), sample_bits, slot, packed);
    for (int w = 0; w < words; w++)
        data[w] = packed[w];
}

void lcr_fx_dpi_obs_ing_data(void *handle, svBitVecVal *data)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    slot_words(model, &observed(model)->ing_s1, 8, TDATA_IN_WORDS, data);
}

void lcr_fx_dpi_obs_agc_data(void *handle, svBitVecVal *data)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    slot_words(model, &observed(model)->agc_s3, 10, SAMPLE_WORDS, data);
}

void lcr_fx_dpi_obs_rot_data(void *handle, svBitVecVal *data)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    slot_words(model, &observed(model)->rot_s5, 10, SAMPLE_WORDS, data);
}

/* pll_sens_s6, pll_power_s6 (14 bits a lane) and pll_cross_s6 (15 bits) for which 0, 1
   and 2 */
void lcr_fx_dpi_obs_pll_lanes(void *handle, int which, svBitVecVal *data)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    const lcr_fx_obs_t *obs = observed(model);
    const int *values = which == 0 ? obs->pll_sens_s6
                      : which == 1 ? obs->pll_power_s6 : obs->pll_cross_s6;
    uint32_t packed[LANE_VALUE_WORDS] = {0};

    lcr_fx_pack_lanes(lcr_fx_lanes(model->fx), which == 2 ? 15 : 14, values, packed);
    for (int w = 0; w < LANE_VALUE_WORDS; w++)
        data[w] = packed[w];
}

#ifdef __cplusplus
}
#endif
