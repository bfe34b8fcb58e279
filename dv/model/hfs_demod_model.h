/* ----------------------------------------------------------------------------
 * hfs_demod_model.h : PDCCH demodulator reference model
 * ---------------------------------------------------------------------------- */

#ifndef HFS_DEMOD_MODEL_H
#define HFS_DEMOD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Limits
 * ---------------------------------------------------------------------------- */

#define HFS_DM_GROUPS        45
#define HFS_DM_RB_PER_GROUP  6
#define HFS_DM_MAX_CCE       32
#define HFS_DM_MAX_REG       192
#define HFS_DM_MAX_RB        192
#define HFS_DM_MAX_SYMBOLS   3
#define HFS_DM_MAX_ANTENNAS  4
#define HFS_DM_MAX_BUNDLES   96
#define HFS_DM_MAX_BEATS     4608
#define HFS_DM_MAX_SHIFT     1007
#define HFS_DM_SUBCARRIERS   12
#define HFS_DM_PILOTS        3
#define HFS_DM_DATA_RES      9
#define HFS_DM_CCE_LLRS      108
#define HFS_DM_MAX_LLRS      (HFS_DM_CCE_LLRS * HFS_DM_MAX_CCE)
#define HFS_DM_BEAT_LLRS     8
#define HFS_DM_MAX_OUT_BEATS (HFS_DM_MAX_LLRS / HFS_DM_BEAT_LLRS)
#define HFS_DM_LLR_MAX       31
#define HFS_DM_MANT_MAX      63
#define HFS_DM_Z_SHIFT       12
#define HFS_DM_EXP_MAX       15
#define HFS_DM_FALLBACK_Q    2048
#define HFS_DM_GOLD_OFFSET   1600
#define HFS_DM_MAX_RES       (HFS_DM_MAX_BEATS * 2)

/* Register order of hfs_dm_setup and hfs_dm_decode */
enum hfs_dm_reg {
    HFS_DM_REG_MAP_LO   = 0,
    HFS_DM_REG_MAP_HI   = 1,
    HFS_DM_REG_CORESET  = 2,
    HFS_DM_REG_POSITION = 3,
    HFS_DM_REG_SCRAMBLE = 4,
    HFS_DM_REG_DEMOD    = 5,
    HFS_DM_REG_FALLBACK = 6,
    HFS_DM_REGS         = 7
};

/* Flags returned by a load, as hfs_demod_finish reports them */
#define HFS_DM_FLAG_ZERO     1
#define HFS_DM_FLAG_FALLBACK 2

/* Reasons of a refused configuration, one bit each */
enum hfs_dm_illegal {
    HFS_DM_BAD_GROUPS     = 1 << 0,
    HFS_DM_BAD_DURATION   = 1 << 1,
    HFS_DM_BAD_SYMBOL     = 1 << 2,
    HFS_DM_BAD_ANTENNAS   = 1 << 3,
    HFS_DM_BAD_WINDOW     = 1 << 4,
    HFS_DM_BAD_BUNDLE     = 1 << 5,
    HFS_DM_BAD_INTERLEAVE = 1 << 6,
    HFS_DM_BAD_DIVISION   = 1 << 7,
    HFS_DM_BAD_SHIFT      = 1 << 8
};

/* ----------------------------------------------------------------------------
 * Configuration
 * ---------------------------------------------------------------------------- */

typedef struct {
    uint64_t groups;
    int      duration;
    int      first_symbol;
    int      extended_cp;
    int      interleaved;
    int      bundle_size;                    /* L_b, set to 6 when non-interleaved */
    int      interleaver_size;
    int      precoder_all;
    int      antennas;
    int      crb_offset;
    int      slot;
    int      dmrs_id;
    int      shift;
    int      window;
    int      llr_scale;
    uint32_t fallback;

    /* Derived */
    int      n_groups;
    int      n_rb;
    int      n_reg;
    int      n_cce;
    int      n_bundles;
    int      beats;
    int      bundle_rbs;                     /* L_b / D */
    int      group_of_rb[HFS_DM_MAX_RB];     /* map group g of RB n */
    int      crb[HFS_DM_MAX_RB];             /* c(n) */
    int      region_of_rb[HFS_DM_MAX_RB];
    int      region_first[HFS_DM_MAX_RB];    /* first RB of each region */
    int      region_count;
} hfs_dm_cfg_t;

/* Returns 0 for a legal configuration, else the set of hfs_dm_illegal bits.
 * Derived sizes are filled only when legal. */
int hfs_dm_decode(hfs_dm_cfg_t *cfg, const uint32_t *regs);

/* ----------------------------------------------------------------------------
 * Sequences
 * ---------------------------------------------------------------------------- */

/* c(start) to c(start + count - 1) of the TS 38.211 section 5.2.1 sequence */
void     hfs_dm_gold(uint32_t c_init, int start, int count, uint8_t *bits);
uint32_t hfs_dm_dmrs_init(const hfs_dm_cfg_t *cfg, int symbol);
uint32_t hfs_dm_scramble_init(int rnti, int n_id);

/* Signs a and b (+1 or -1) of every pilot by RB, symbol and pilot k' */
void     hfs_dm_pilot_signs(const hfs_dm_cfg_t *cfg, int8_t sign_a[][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS],
                            int8_t sign_b[][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS]);

/* ----------------------------------------------------------------------------
 * Load and stages
 * ---------------------------------------------------------------------------- */

typedef struct {
    int32_t i;
    int32_t q;
} hfs_dm_pair_t;

typedef struct {
    int64_t i;
    int64_t q;
} hfs_dm_wide_t;

typedef struct {
    double i;
    double q;
} hfs_dm_cplx_t;

/* True channel and noise of a load, in input units, the same for every symbol */
typedef struct {
    hfs_dm_cplx_t h[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_SUBCARRIERS];
    double        sigma2;
} hfs_dm_truth_t;

typedef struct {
    hfs_dm_cfg_t  cfg;
    int           configured;
    int           finished;

    /* Pilot signs a and b (+1 or -1) by RB, symbol and pilot */
    int8_t        sign_a[HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS];
    int8_t        sign_b[HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS];

    /* Bit-true stages, by antenna */
    hfs_dm_pair_t ls[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS];
    hfs_dm_pair_t tsum[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_PILOTS];
    hfs_dm_pair_t hest[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_PILOTS];
    int           pilot_n[HFS_DM_MAX_RB][HFS_DM_PILOTS];
    hfs_dm_pair_t chan[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_SUBCARRIERS];
    hfs_dm_wide_t z[HFS_DM_MAX_REG][HFS_DM_DATA_RES];
    int8_t        mant[HFS_DM_MAX_REG][HFS_DM_DATA_RES][2];
    uint8_t       exponent[HFS_DM_MAX_REG];

    /* Measurements and gain */
    uint64_t      energy;
    uint32_t      weight;
    uint64_t      power;
    int           pilot_count;
    int           gain;
    int           gain_shift;
    int           flags;

    /* Double-precision results: LLR of every data RE part by REG */
    int           float_done;
    double        llr_float[HFS_DM_MAX_REG][HFS_DM_DATA_RES][2];
    double        sigma2_float;

    /* Bundle owners */
    int           owner[HFS_DM_MAX_BUNDLES];
} hfs_dm_model_t;

/* Subcarrier of data RE i of an RB, and pilot k' of an RB */
int  hfs_dm_data_subcarrier(int index);
int  hfs_dm_pilot_subcarrier(int pilot);

/* Interleaver f(x) of TS 38.211 section 7.3.2.2 for the configuration */
int  hfs_dm_interleave(const hfs_dm_cfg_t *cfg, int x);

/* Returns 0, or the hfs_dm_illegal bits when refused (the model then keeps
 * its previous configuration and load). */
int  hfs_dm_setup(hfs_dm_model_t *model, const uint32_t *regs);

/* RE of load order index (antenna, RB, symbol, subcarrier) */
int  hfs_dm_re_index(const hfs_dm_cfg_t *cfg, int rb, int symbol, int antenna, int subcarrier);

/* g and k from E' and N = LLR_SCALE Q'. Returns HFS_DM_FLAG_ZERO when E' is zero. */
int  hfs_dm_gain(uint64_t energy, uint64_t numerator, int *gain, int *shift);

/* Bit-true load over exactly cfg.beats beats. Returns the flags. */
int  hfs_dm_run(hfs_dm_model_t *model, const uint64_t *beats);

/* Double-precision load of the same algorithm, or with the true channel and
 * noise variance when truth is given. Fills llr_float. */
void hfs_dm_run_float(hfs_dm_model_t *model, const uint64_t *beats, const hfs_dm_truth_t *truth);

/* ----------------------------------------------------------------------------
 * Images
 * ---------------------------------------------------------------------------- */

/* Data RE i of candidate c at level L, as REG and data RE of that REG */
void hfs_dm_candidate_re(const hfs_dm_model_t *model, int level, int candidate, int index,
                         int *reg, int *data_re);

/* LLR of one part before descrambling */
int  hfs_dm_llr(const hfs_dm_model_t *model, int reg, int data_re, int part);

/* Image LLRs in slot order, 108 N_CCE of them. Returns the count, or -1 when
 * the level is illegal or has no whole candidate. */
int  hfs_dm_image(const hfs_dm_model_t *model, int level, int rnti, int n_id, int8_t *llr);

/* The same from the double-precision results. With quantise set the LLRs are
 * rounded half away from zero and saturated to 31 before descrambling. */
int  hfs_dm_image_float(const hfs_dm_model_t *model, int level, int rnti, int n_id,
                        int quantise, double *llr);

/* Eight LLRs a 48-bit beat, zero padded. Returns the beat count. */
int  hfs_dm_pack(const int8_t *llr, int count, uint64_t *beats);

/* ----------------------------------------------------------------------------
 * Stimulus
 * ---------------------------------------------------------------------------- */

enum hfs_dm_channel { HFS_DM_CHANNEL_PHASE = 0, HFS_DM_CHANNEL_FLAT = 1, HFS_DM_CHANNEL_TAPS = 2 };

#define HFS_DM_NO_NOISE_CENTI_DB 10000

/* Random QPSK load for the configuration: beats and the true channel. Es/N0
 * is taken against the mean channel power of one antenna, which is one for
 * every channel kind. Noise is off when snr_centi_db is
 * HFS_DM_NO_NOISE_CENTI_DB or more. */
int  hfs_dm_make_load(const hfs_dm_cfg_t *cfg, uint64_t seed, int snr_centi_db, int channel,
                      int amplitude, uint64_t *beats, hfs_dm_truth_t *truth);

#ifdef __cplusplus
}
#endif

#endif
