/* ----------------------------------------------------------------------------
 * hfs_demod_dpi.c : DPI-C wrappers of the demodulator model
 * ---------------------------------------------------------------------------- */

#include <stdio.h>
#include <string.h>

#include "hfs_demod_model.h"

/* ----------------------------------------------------------------------------
 * Prototypes
 * ---------------------------------------------------------------------------- */

/* Verilator compiles this file as C++, so the wrappers need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

int       hfs_demod_configure(int map_lo, int map_hi, int coreset, int position, int scramble,
                              int demod, int fallback);
int       hfs_demod_beats(void);
int       hfs_demod_cce_count(void);
void      hfs_demod_put_beat(long long data);
int       hfs_demod_finish(void);
void      hfs_demod_measurements(long long *energy, int *weight, long long *power, int *pilots,
                                 int *gain, int *gain_shift);
int       hfs_demod_image(int level, int rnti, int n_id);
long long hfs_demod_image_beat(int index);
int       hfs_demod_image_llr(int index);
void      hfs_demod_make_load(int seed, int snr_centi_db, int channel, int amplitude);
int       hfs_demod_stim_count(void);
long long hfs_demod_stim_beat(int index);

int       hfs_demod_illegal(void);
int       hfs_demod_owner(int bundle);
int       hfs_demod_exponent(int reg);
int       hfs_demod_mantissa(int reg, int data_re, int part);
int       hfs_demod_pilot_sign(int rb, int symbol, int pilot, int which);
void      hfs_demod_ls(int antenna, int rb, int symbol, int pilot, int *value_i, int *value_q);
void      hfs_demod_hest(int antenna, int rb, int pilot, int *value_i, int *value_q);
void      hfs_demod_chan(int antenna, int rb, int subcarrier, int *value_i, int *value_q);
void      hfs_demod_z(int reg, int data_re, long long *value_i, long long *value_q);
void      hfs_demod_candidate_re(int level, int candidate, int index, int *reg, int *data_re);
int       hfs_demod_scramble_bit(int rnti, int n_id, int index);
int       hfs_demod_gain_of(long long energy, long long numerator, int *gain, int *shift);
int       hfs_demod_run_stimulus(void);
int       hfs_demod_float(int perfect);
double    hfs_demod_float_sigma2(void);
int       hfs_demod_image_float(int level, int rnti, int n_id, int quantise);
double    hfs_demod_image_float_llr(int index);

#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

static hfs_dm_model_t model;
static uint64_t       beats[HFS_DM_MAX_BEATS];
static int            beat_count;
static uint64_t       stim_beats[HFS_DM_MAX_BEATS];
static int            stim_count;
static hfs_dm_truth_t stim_truth;
static int8_t         image_llr[HFS_DM_MAX_LLRS];
static uint64_t       image_beats[HFS_DM_MAX_OUT_BEATS];
static int            image_llr_count;
static int            image_beat_count;
static double         image_float[HFS_DM_MAX_LLRS];
static int            image_float_count;
static int            last_illegal;

/* ----------------------------------------------------------------------------
 * Configuration and load
 * ---------------------------------------------------------------------------- */

int hfs_demod_configure(int map_lo, int map_hi, int coreset, int position, int scramble, int demod,
                        int fallback)
{
    uint32_t regs[HFS_DM_REGS];

    regs[HFS_DM_REG_MAP_LO]   = (uint32_t)map_lo;
    regs[HFS_DM_REG_MAP_HI]   = (uint32_t)map_hi;
    regs[HFS_DM_REG_CORESET]  = (uint32_t)coreset;
    regs[HFS_DM_REG_POSITION] = (uint32_t)position;
    regs[HFS_DM_REG_SCRAMBLE] = (uint32_t)scramble;
    regs[HFS_DM_REG_DEMOD]    = (uint32_t)demod;
    regs[HFS_DM_REG_FALLBACK] = (uint32_t)fallback;

    last_illegal = hfs_dm_setup(&model, regs);
    if (last_illegal)
        return 1;
    beat_count        = 0;
    stim_count        = 0;
    image_llr_count   = 0;
    image_beat_count  = 0;
    image_float_count = 0;
    return 0;
}

int hfs_demod_beats(void)
{
    return model.configured ? model.cfg.beats : 0;
}

int hfs_demod_cce_count(void)
{
    return model.configured ? model.cfg.n_cce : 0;
}

void hfs_demod_put_beat(long long data)
{
    if (beat_count < HFS_DM_MAX_BEATS)
        beats[beat_count] = (uint64_t)data;
    beat_count++;
}

/* The beat list starts again after every finish, good or not */
int hfs_demod_finish(void)
{
    int count = beat_count;

    beat_count        = 0;
    image_llr_count   = 0;
    image_beat_count  = 0;
    image_float_count = 0;
    model.float_done  = 0;
    if (!model.configured || count != model.cfg.beats) {
        model.finished = 0;
        return -1;
    }
    return hfs_dm_run(&model, beats);
}

void hfs_demod_measurements(long long *energy, int *weight, long long *power, int *pilots,
                            int *gain, int *gain_shift)
{
    *energy     = (long long)(model.energy & 0xFFFFFFFFFFFFull);
    *weight     = (int)(model.weight & 0xFFFFFFu);
    *power      = (long long)(model.power & 0xFFFFFFFFFFFFull);
    *pilots     = model.pilot_count;
    *gain       = model.gain;
    *gain_shift = model.gain_shift;
}

/* ----------------------------------------------------------------------------
 * Images
 * ---------------------------------------------------------------------------- */

int hfs_demod_image(int level, int rnti, int n_id)
{
    image_llr_count  = hfs_dm_image(&model, level, rnti, n_id, image_llr);
    image_beat_count = 0;
    if (image_llr_count < 0)
        return -1;
    image_beat_count = hfs_dm_pack(image_llr, image_llr_count, image_beats);
    return image_beat_count;
}

long long hfs_demod_image_beat(int index)
{
    if (index < 0 || index >= image_beat_count) {
        fprintf(stderr, "hfs_demod: image beat %d out of range\n", index);
        return 0;
    }
    return (long long)image_beats[index];
}

int hfs_demod_image_llr(int index)
{
    if (index < 0 || index >= image_llr_count)
        return 0;
    return image_llr[index];
}

/* ----------------------------------------------------------------------------
 * Stimulus
 * ---------------------------------------------------------------------------- */

void hfs_demod_make_load(int seed, int snr_centi_db, int channel, int amplitude)
{
    stim_count = 0;
    if (!model.configured) {
        fprintf(stderr, "hfs_demod: make_load without a configuration\n");
        return;
    }
    stim_count = hfs_dm_make_load(&model.cfg, (uint64_t)(uint32_t)seed, snr_centi_db, channel,
                                  amplitude, stim_beats, &stim_truth);
}

int hfs_demod_stim_count(void)
{
    return stim_count;
}

long long hfs_demod_stim_beat(int index)
{
    if (index < 0 || index >= stim_count)
        return 0;
    return (long long)stim_beats[index];
}

/* Runs the stimulus as the load, as if every beat had been put */
int hfs_demod_run_stimulus(void)
{
    int index;

    beat_count = 0;
    for (index = 0; index < stim_count; index++)
        hfs_demod_put_beat((long long)stim_beats[index]);
    return hfs_demod_finish();
}

/* ----------------------------------------------------------------------------
 * Stages, for the checks
 * ---------------------------------------------------------------------------- */

int hfs_demod_illegal(void)
{
    return last_illegal;
}

int hfs_demod_owner(int bundle)
{
    return model.owner[bundle];
}

int hfs_demod_exponent(int reg)
{
    return model.exponent[reg];
}

int hfs_demod_mantissa(int reg, int data_re, int part)
{
    return model.mant[reg][data_re][part];
}

/* which 0 gives a, 1 gives b */
int hfs_demod_pilot_sign(int rb, int symbol, int pilot, int which)
{
    return which ? model.sign_b[rb][symbol][pilot] : model.sign_a[rb][symbol][pilot];
}

void hfs_demod_ls(int antenna, int rb, int symbol, int pilot, int *value_i, int *value_q)
{
    *value_i = model.ls[antenna][rb][symbol][pilot].i;
    *value_q = model.ls[antenna][rb][symbol][pilot].q;
}

void hfs_demod_hest(int antenna, int rb, int pilot, int *value_i, int *value_q)
{
    *value_i = model.hest[antenna][rb][pilot].i;
    *value_q = model.hest[antenna][rb][pilot].q;
}

void hfs_demod_chan(int antenna, int rb, int subcarrier, int *value_i, int *value_q)
{
    *value_i = model.chan[antenna][rb][subcarrier].i;
    *value_q = model.chan[antenna][rb][subcarrier].q;
}

void hfs_demod_z(int reg, int data_re, long long *value_i, long long *value_q)
{
    *value_i = model.z[reg][data_re].i;
    *value_q = model.z[reg][data_re].q;
}

void hfs_demod_candidate_re(int level, int candidate, int index, int *reg, int *data_re)
{
    hfs_dm_candidate_re(&model, level, candidate, index, reg, data_re);
}

int hfs_demod_scramble_bit(int rnti, int n_id, int index)
{
    uint8_t bit;

    hfs_dm_gold(hfs_dm_scramble_init(rnti, n_id), index, 1, &bit);
    return bit;
}

int hfs_demod_gain_of(long long energy, long long numerator, int *gain, int *shift)
{
    return hfs_dm_gain((uint64_t)energy, (uint64_t)numerator, gain, shift);
}

/* ----------------------------------------------------------------------------
 * Double precision and perfect knowledge
 * ---------------------------------------------------------------------------- */

/* Runs the stimulus in double precision; perfect uses its true channel and noise */
int hfs_demod_float(int perfect)
{
    if (!model.configured || stim_count != model.cfg.beats)
        return -1;
    hfs_dm_run_float(&model, stim_beats, perfect ? &stim_truth : NULL);
    return 0;
}

double hfs_demod_float_sigma2(void)
{
    return model.sigma2_float;
}

int hfs_demod_image_float(int level, int rnti, int n_id, int quantise)
{
    image_float_count = hfs_dm_image_float(&model, level, rnti, n_id, quantise, image_float);
    return image_float_count;
}

double hfs_demod_image_float_llr(int index)
{
    if (index < 0 || index >= image_float_count)
        return 0.0;
    return image_float[index];
}

/* ----------------------------------------------------------------------------
 * Store and gain overrides
 * ---------------------------------------------------------------------------- */
/* The emitter bench replaces the store contents and the gain of a finished
 * load with values that no realistic load gives, and the image functions then
 * use them. */

#ifdef __cplusplus
extern "C" {
#endif

void      hfs_demod_set_mantissa(int reg, int data_re, int part, int value);
void      hfs_demod_set_exponent(int reg, int value);
void      hfs_demod_set_gain(int gain, int shift);

#ifdef __cplusplus
}
#endif

void hfs_demod_set_mantissa(int reg, int data_re, int part, int value)
{
    if (reg < 0 || reg >= HFS_DM_MAX_REG || data_re < 0 || data_re >= HFS_DM_DATA_RES ||
        part < 0 || part > 1)
        return;
    model.mant[reg][data_re][part] = (int8_t)value;
}

void hfs_demod_set_exponent(int reg, int value)
{
    if (reg < 0 || reg >= HFS_DM_MAX_REG)
        return;
    model.exponent[reg] = (uint8_t)value;
}

void hfs_demod_set_gain(int gain, int shift)
{
    model.gain       = gain;
    model.gain_shift = shift;
}
