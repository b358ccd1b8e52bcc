/* Loop coefficients, detector slope and register codes */
#ifndef LCR_COEFFS_H
#define LCR_COEFFS_H

enum {
    LCR_DET_TANH = 0,
    LCR_DET_LINEAR = 1
};

/* register formats */
#define LCR_KMANT_BITS 12
#define LCR_KEXP_MAX 31
#define LCR_COMPM_MAX 1023
#define LCR_EPS_FRAC 8      /* E LSB 2^-8 */
#define LCR_PHASE_FRAC 32   /* theta LSB 2^-32 cycles */
#define LCR_NU_FRAC 48      /* nu LSB 2^-48 cycles per symbol */

typedef struct {
    double blt;
    double xi;
    double kd;
    double wnt;
    double k1;              /* radians per unit error, 1/Kd included */
    double k2;
    double kp;              /* cycles per unit error */
    double ki;              /* cycles per symbol per unit error */
    double kp_value;        /* phase LSB per E LSB */
    double ki_value;        /* nu LSB per E LSB */
    int kp_m, kp_e;
    int ki_m, ki_e;
    double comp_factor;     /* c, sensitivity factor of the detector */
    int comp_m;
    int status;             /* 0, or -1 when a code is out of range */
} lcr_coeffs;

/* signal amplitude and per-component noise sigma at unit total power */
double lcr_signal_amplitude(double esn0_db);
double lcr_noise_sigma(double esn0_db);

/* mean detector output at a phase error (radians), in error units */
double lcr_detector_mean(int detector, double esn0_db, double phi);

/* slope of the mean at zero, error units per radian */
double lcr_detector_kd(int detector, double esn0_db);

/* Kd over the signal power after the AGC (1 for the linear detector) */
double lcr_comp_factor(int detector, double esn0_db);

/* value = m * 2^(e - 12) with m normalized to 2048..4095; -1 if out of range */
int lcr_float_code(double value, int *mantissa, int *exponent);
double lcr_float_value(int mantissa, int exponent);

int lcr_comp_code(double comp_factor);

int lcr_coeffs_compute(lcr_coeffs *c, double blt, double xi, double kd,
                       double comp_factor);

#endif
