/* ----------------------------------------------------------------------------
 * hfs_demod_image.c : PDCCH demodulator images and output beats
 * ---------------------------------------------------------------------------- */

#include <math.h>
#include <string.h>

#include "hfs_demod_model.h"

/* ----------------------------------------------------------------------------
 * Candidate order
 * ---------------------------------------------------------------------------- */

static int legal_level(int level)
{
    return level == 1 || level == 2 || level == 4 || level == 8 || level == 16;
}

/* RBs of a candidate in increasing order; returns their count */
static int candidate_rbs(const hfs_dm_model_t *model, int level, int candidate, int *rbs)
{
    const hfs_dm_cfg_t *cfg   = &model->cfg;
    int                 count = 0;
    int                 bundle, j;

    for (bundle = 0; bundle < cfg->n_bundles; bundle++) {
        if (model->owner[bundle] / level != candidate)
            continue;
        for (j = 0; j < cfg->bundle_rbs; j++)
            rbs[count++] = bundle * cfg->bundle_rbs + j;
    }
    return count;
}

void hfs_dm_candidate_re(const hfs_dm_model_t *model, int level, int candidate, int index,
                         int *reg, int *data_re)
{
    int rbs[HFS_DM_MAX_RB];
    int count      = candidate_rbs(model, level, candidate, rbs);
    int per_symbol = count * HFS_DM_DATA_RES;
    int symbol     = index / per_symbol;
    int within     = index % per_symbol;

    *reg     = rbs[within / HFS_DM_DATA_RES] * model->cfg.duration + symbol;
    *data_re = within % HFS_DM_DATA_RES;
}

/* ----------------------------------------------------------------------------
 * LLRs
 * ---------------------------------------------------------------------------- */

static int saturate(int64_t value)
{
    if (value > HFS_DM_LLR_MAX)
        return HFS_DM_LLR_MAX;
    if (value < -HFS_DM_LLR_MAX)
        return -HFS_DM_LLR_MAX;
    return (int)value;
}

int hfs_dm_llr(const hfs_dm_model_t *model, int reg, int data_re, int part)
{
    int64_t  product = (int64_t)model->mant[reg][data_re][part] * model->gain;
    int      shift   = model->gain_shift - model->exponent[reg];
    uint64_t magnitude;

    if (product == 0)
        return 0;
    if (shift <= 0) {
        /* A product of 2^22 at most, so a shift past 40 saturates anyway */
        if (-shift > 40)
            return product > 0 ? HFS_DM_LLR_MAX : -HFS_DM_LLR_MAX;
        return saturate(product * ((int64_t)1 << -shift));
    }
    magnitude = (uint64_t)(product < 0 ? -product : product);
    if (shift >= 63)
        magnitude = 0;
    else
        magnitude = (magnitude + ((uint64_t)1 << (shift - 1))) >> shift;
    return saturate(product < 0 ? -(int64_t)magnitude : (int64_t)magnitude);
}

/* ----------------------------------------------------------------------------
 * Images
 * ---------------------------------------------------------------------------- */

/* Walks every candidate of the level and hands each soft bit to a sink */
typedef void (*soft_sink_t)(const hfs_dm_model_t *model, int reg, int data_re, int part,
                            int flip, int position, void *out, int quantise);

static int walk_image(const hfs_dm_model_t *model, int level, int rnti, int n_id, soft_sink_t sink,
                      void *out, int quantise)
{
    static uint8_t      scramble[HFS_DM_MAX_LLRS];
    const hfs_dm_cfg_t *cfg = &model->cfg;
    int                 rbs[HFS_DM_MAX_RB];
    int                 candidates, candidate, count, symbol, slot_rb, i, part, index, base;

    if (!legal_level(level))
        return -1;
    candidates = cfg->n_cce / level;
    if (candidates == 0)
        return -1;

    hfs_dm_gold(hfs_dm_scramble_init(rnti, n_id), 0, HFS_DM_CCE_LLRS * level, scramble);
    for (candidate = 0; candidate < candidates; candidate++) {
        count = candidate_rbs(model, level, candidate, rbs);
        base  = HFS_DM_CCE_LLRS * level * candidate;
        index = 0;
        for (symbol = 0; symbol < cfg->duration; symbol++)
            for (slot_rb = 0; slot_rb < count; slot_rb++)
                for (i = 0; i < HFS_DM_DATA_RES; i++, index++)
                    for (part = 0; part < 2; part++)
                        sink(model, rbs[slot_rb] * cfg->duration + symbol, i, part,
                             scramble[2 * index + part], base + 2 * index + part, out, quantise);
    }
    return HFS_DM_CCE_LLRS * cfg->n_cce;
}

static void fixed_sink(const hfs_dm_model_t *model, int reg, int data_re, int part, int flip,
                       int position, void *out, int quantise)
{
    int llr = hfs_dm_llr(model, reg, data_re, part);

    (void)quantise;
    ((int8_t *)out)[position] = (int8_t)(flip ? -llr : llr);
}

static void float_sink(const hfs_dm_model_t *model, int reg, int data_re, int part, int flip,
                       int position, void *out, int quantise)
{
    double llr = model->llr_float[reg][data_re][part];

    if (quantise) {
        llr = llr < 0.0 ? -floor(-llr + 0.5) : floor(llr + 0.5);
        if (llr > HFS_DM_LLR_MAX)
            llr = HFS_DM_LLR_MAX;
        if (llr < -HFS_DM_LLR_MAX)
            llr = -HFS_DM_LLR_MAX;
    }
    /* Keeps a negated zero from printing as -0 */
    ((double *)out)[position] = flip && llr != 0.0 ? -llr : llr;
}

int hfs_dm_image(const hfs_dm_model_t *model, int level, int rnti, int n_id, int8_t *llr)
{
    memset(llr, 0, HFS_DM_MAX_LLRS);
    if (!model->finished)
        return -1;
    return walk_image(model, level, rnti, n_id, fixed_sink, llr, 0);
}

int hfs_dm_image_float(const hfs_dm_model_t *model, int level, int rnti, int n_id, int quantise,
                       double *llr)
{
    int i;

    if (!model->float_done)
        return -1;
    for (i = 0; i < HFS_DM_MAX_LLRS; i++)
        llr[i] = 0.0;
    return walk_image(model, level, rnti, n_id, float_sink, llr, quantise);
}

/* ----------------------------------------------------------------------------
 * Output beats
 * ---------------------------------------------------------------------------- */

int hfs_dm_pack(const int8_t *llr, int count, uint64_t *beats)
{
    int beat_count = (count + HFS_DM_BEAT_LLRS - 1) / HFS_DM_BEAT_LLRS;
    int beat, m, index;

    for (beat = 0; beat < beat_count; beat++) {
        beats[beat] = 0;
        for (m = 0; m < HFS_DM_BEAT_LLRS; m++) {
            index = HFS_DM_BEAT_LLRS * beat + m;
            if (index < count)
                beats[beat] |= (uint64_t)(llr[index] & 0x3F) << (6 * m);
        }
    }
    return beat_count;
}
