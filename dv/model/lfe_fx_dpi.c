/* DPI-C wrappers of the looper-FE fixed-point model, vectors sized for 32 lanes */
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "lfe_fx.h"

#define BEAT_WORDS (64 * LFE_FX_MAX_LANES / 32)
#define LANE_WORDS (16 * LFE_FX_MAX_LANES / 32)

typedef struct {
    lfe_fx_t *fx;
    lfe_fx_obs_t obs;
    int obs_ready;
} dpi_model_t;

/* the simulator may build this file as C++, and DPI needs C linkage */
#ifdef __cplusplus
extern "C" {
#endif

static const lfe_fx_obs_t *observed(dpi_model_t *model)
{
    if (!model->obs_ready) {
        lfe_fx_observe(model->fx, &model->obs);
        model->obs_ready = 1;
    }
    return &model->obs;
}

void *lfe_fx_dpi_new(int lanes)
{
    dpi_model_t *model = (dpi_model_t *)calloc(1, sizeof(*model));

    if (!model)
        return NULL;
    model->fx = lfe_fx_new(lanes);
    if (!model->fx) {
        free(model);
        return NULL;
    }
    return model;
}

void lfe_fx_dpi_free(void *handle)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    if (model) {
        lfe_fx_free(model->fx);
        free(model);
    }
}

void lfe_fx_dpi_set_inputs(void *handle, int rst_n, int s_axis_tvalid,
                           const svBitVecVal *s_axis_tdata, int psel, int penable, int pwrite,
                           int paddr, int pwdata, int pstrb, int pprot)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    uint32_t words[BEAT_WORDS];
    lfe_fx_in_t in;

    memset(&in, 0, sizeof(in));
    for (int w = 0; w < BEAT_WORDS; w++)
        words[w] = s_axis_tdata[w];
    in.rst_n = rst_n & 1;
    in.s_axis_tvalid = s_axis_tvalid & 1;
    lfe_fx_unpack_beat(lfe_fx_lanes(model->fx), words, in.smp);
    in.psel = psel & 1;
    in.penable = penable & 1;
    in.pwrite = pwrite & 1;
    in.paddr = (uint32_t)paddr & 0xFFFu;
    in.pwdata = (uint32_t)pwdata;
    in.pstrb = (uint32_t)pstrb & 0xFu;
    in.pprot = (uint32_t)pprot & 0x7u;
    lfe_fx_set_inputs(model->fx, &in);
    model->obs_ready = 0;
}

void lfe_fx_dpi_eval(void *handle, int *m_axis_x_tvalid, svBitVecVal *m_axis_x_tdata,
                     int *m_axis_y_tvalid, svBitVecVal *m_axis_y_tdata, int *phase_code,
                     int *prdata, int *pready, int *pslverr, int *irq)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    int lanes = lfe_fx_lanes(model->fx);
    uint32_t x_words[LANE_WORDS] = {0};
    uint32_t y_words[LANE_WORDS] = {0};
    lfe_fx_out_t out;

    lfe_fx_eval(model->fx, &out);
    lfe_fx_pack_lanes(lanes, &out.x, x_words);
    lfe_fx_pack_lanes(lanes, &out.y, y_words);
    for (int w = 0; w < LANE_WORDS; w++) {
        m_axis_x_tdata[w] = x_words[w];
        m_axis_y_tdata[w] = y_words[w];
    }
    *m_axis_x_tvalid = out.m_axis_x_tvalid;
    *m_axis_y_tvalid = out.m_axis_y_tvalid;
    *phase_code = out.phase_code;
    *prdata = (int)out.prdata;
    *pready = out.pready;
    *pslverr = out.pslverr;
    *irq = out.irq;
}

void lfe_fx_dpi_clock(void *handle)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    lfe_fx_clock(model->fx);
    model->obs_ready = 0;
}

int lfe_fx_dpi_obs_count(void)
{
    return LFE_FX_OBS_COUNT;
}

int lfe_fx_dpi_obs(void *handle, int id)
{
    dpi_model_t *model = (dpi_model_t *)handle;

    return (int)lfe_fx_obs_scalar(observed(model), lfe_fx_lanes(model->fx), id);
}

const char *lfe_fx_dpi_obs_name(int id)
{
    const char *name = lfe_fx_obs_name(id);

    return name ? name : "";
}

int lfe_fx_dpi_obs_width(void *handle, int id)
{
    return lfe_fx_obs_width(lfe_fx_lanes(((dpi_model_t *)handle)->fx), id);
}

int lfe_fx_dpi_obs_vector(void *handle, int id, svBitVecVal *data)
{
    dpi_model_t *model = (dpi_model_t *)handle;
    uint32_t words[BEAT_WORDS] = {0};
    int width = lfe_fx_obs_vector(observed(model), lfe_fx_lanes(model->fx), id, words);

    for (int w = 0; w < BEAT_WORDS; w++)
        data[w] = words[w];
    return width;
}

#ifdef __cplusplus
}
#endif
