/* Timing loop gains and their register codes */
#ifndef LFE_COEFFS_H
#define LFE_COEFFS_H

#include <stdint.h>

#define LFE_BLOCK_RATE 96.0e6

/* gain register: value = MANT * 2^-EXP, MANT in [11:0], EXP in [20:16] */
#define LFE_GAIN_MANT_BITS 12
#define LFE_GAIN_EXP_SHIFT 16
#define LFE_GAIN_EXP_MAX 31

typedef struct {
    double bl_hz;
    double xi;
    double ku;              /* detector slope, per code step */
    double blt;             /* BL times the block period */
    double wnt;
    double kp;              /* code steps per unit detector output */
    double ki;              /* code steps per block per unit detector output */
    int kp_mant, kp_exp;
    int ki_mant, ki_exp;
    uint32_t kp_reg, ki_reg;
    int status;             /* 0, or -1 when a gain has no code */
} lfe_coeffs;

/* MANT normalized to 2048..4095; -1 when the value is out of range */
int lfe_gain_code(double value, int *mantissa, int *exponent);
double lfe_gain_value(int mantissa, int exponent);
uint32_t lfe_gain_register(int mantissa, int exponent);

int lfe_coeffs_compute(lfe_coeffs *c, double bl_hz, double xi, double ku);

#endif
