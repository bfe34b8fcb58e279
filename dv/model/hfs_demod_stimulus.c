/* ----------------------------------------------------------------------------
 * hfs_demod_stimulus.c : random PDCCH loads for the demodulator
 * ---------------------------------------------------------------------------- */

#include <math.h>
#include <string.h>

#include "hfs_demod_model.h"

/* ----------------------------------------------------------------------------
 * Generator
 * ---------------------------------------------------------------------------- */

#define TWO_PI 6.283185307179586

/* Three taps at 0, 0.25 and 0.5 us with 30 kHz subcarriers */
#define TAPS            3
#define TAP_PHASE_STEP  (TWO_PI * 30.0e3 * 0.25e-6)

typedef struct {
    uint64_t state;
} splitmix_t;

static uint64_t next_word(splitmix_t *rng)
{
    uint64_t z = (rng->state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

/* Uniform in (0, 1], never zero, so the logarithm below is finite */
static double uniform(splitmix_t *rng)
{
    return ((double)(next_word(rng) >> 11) + 1.0) * (1.0 / 9007199254740992.0);
}

/* One complex Gaussian draw of variance one per part */
static hfs_dm_cplx_t gaussian(splitmix_t *rng)
{
    double        radius = sqrt(-2.0 * log(uniform(rng)));
    double        angle  = TWO_PI * uniform(rng);
    hfs_dm_cplx_t value;

    value.i = radius * cos(angle);
    value.q = radius * sin(angle);
    return value;
}

static int16_t to_sample(double value)
{
    double rounded = value < 0.0 ? -floor(-value + 0.5) : floor(value + 0.5);

    if (rounded > 32767.0)
        return 32767;
    if (rounded < -32768.0)
        return -32768;
    return (int16_t)rounded;
}

/* ----------------------------------------------------------------------------
 * Load
 * ---------------------------------------------------------------------------- */

int hfs_dm_make_load(const hfs_dm_cfg_t *cfg, uint64_t seed, int snr_centi_db, int channel,
                     int amplitude, uint64_t *beats, hfs_dm_truth_t *truth)
{
    static int8_t        sign_a[HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS];
    static int8_t        sign_b[HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS];
    static hfs_dm_cplx_t symbol_of[HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_SUBCARRIERS];
    splitmix_t           rng;
    double               noise, scale, part_deviation, frequency, phase;
    hfs_dm_cplx_t        taps[HFS_DM_MAX_ANTENNAS][TAPS], h, x, n;
    int                  a, rb, l, k, t, index;
    uint32_t             word;

    rng.state = seed;
    noise     = snr_centi_db >= HFS_DM_NO_NOISE_CENTI_DB ? 0.0 : pow(10.0, -snr_centi_db / 1000.0);
    scale     = amplitude * sqrt(2.0 / (1.0 + noise));
    hfs_dm_pilot_signs(cfg, sign_a, sign_b);

    /* Pilots and QPSK data, shared by every antenna */
    for (rb = 0; rb < cfg->n_rb; rb++) {
        for (l = 0; l < cfg->duration; l++) {
            for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                if (k % 4 == 1) {
                    symbol_of[rb][l][k].i = sign_a[rb][l][k / 4] / sqrt(2.0);
                    symbol_of[rb][l][k].q = sign_b[rb][l][k / 4] / sqrt(2.0);
                } else {
                    uint64_t bits = next_word(&rng);

                    symbol_of[rb][l][k].i = (bits & 1u) ? -1.0 / sqrt(2.0) : 1.0 / sqrt(2.0);
                    symbol_of[rb][l][k].q = (bits & 2u) ? -1.0 / sqrt(2.0) : 1.0 / sqrt(2.0);
                }
            }
        }
    }

    /* Channel of every antenna, with unit mean power */
    for (a = 0; a < cfg->antennas; a++) {
        for (t = 0; t < TAPS; t++) {
            h = gaussian(&rng);
            if (channel == HFS_DM_CHANNEL_PHASE) {
                phase = TWO_PI * uniform(&rng);
                h.i   = t == 0 ? cos(phase) : 0.0;
                h.q   = t == 0 ? sin(phase) : 0.0;
            } else if (channel == HFS_DM_CHANNEL_FLAT) {
                h.i = t == 0 ? h.i * sqrt(0.5) : 0.0;
                h.q = t == 0 ? h.q * sqrt(0.5) : 0.0;
            } else {
                h.i *= sqrt(0.5 / TAPS);
                h.q *= sqrt(0.5 / TAPS);
            }
            taps[a][t] = h;
        }
        for (rb = 0; rb < cfg->n_rb; rb++) {
            for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                frequency = HFS_DM_SUBCARRIERS * cfg->crb[rb] + k;
                h.i       = 0.0;
                h.q       = 0.0;
                for (t = 0; t < TAPS; t++) {
                    phase = -TAP_PHASE_STEP * t * frequency;
                    h.i += taps[a][t].i * cos(phase) - taps[a][t].q * sin(phase);
                    h.q += taps[a][t].i * sin(phase) + taps[a][t].q * cos(phase);
                }
                truth->h[a][rb][k].i = scale * h.i;
                truth->h[a][rb][k].q = scale * h.q;
            }
        }
    }

    /* Rounding to integers adds 1/12 per part */
    truth->sigma2  = scale * scale * noise + 1.0 / 6.0;
    part_deviation = sqrt(noise / 2.0);

    /* Received REs in load order */
    memset(beats, 0, sizeof(uint64_t) * (size_t)cfg->beats);
    for (rb = 0; rb < cfg->n_rb; rb++) {
        for (l = 0; l < cfg->duration; l++) {
            for (a = 0; a < cfg->antennas; a++) {
                for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                    x     = symbol_of[rb][l][k];
                    h     = truth->h[a][rb][k];
                    n     = gaussian(&rng);
                    index = hfs_dm_re_index(cfg, rb, l, a, k);
                    word  = (uint16_t)to_sample(h.i * x.i - h.q * x.q + scale * part_deviation * n.i);
                    word |= (uint32_t)(uint16_t)to_sample(h.i * x.q + h.q * x.i +
                                                         scale * part_deviation * n.q) << 16;
                    beats[index / 2] |= (uint64_t)word << (32 * (index % 2));
                }
            }
        }
    }
    return cfg->beats;
}
