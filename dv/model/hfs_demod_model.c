/* ----------------------------------------------------------------------------
 * hfs_demod_model.c : PDCCH demodulator configuration and load
 * ---------------------------------------------------------------------------- */

#include <math.h>
#include <string.h>

#include "hfs_demod_model.h"

/* ----------------------------------------------------------------------------
 * Constants
 * ---------------------------------------------------------------------------- */

static const int data_subcarrier[HFS_DM_DATA_RES] = {0, 2, 3, 4, 6, 7, 8, 10, 11};

/* R(n) and w(n) by n, zero where n never occurs */
static const int32_t reciprocal[16] = {
    0,     65536, 32768, 21845, 16384, 13107, 10923, 0,
    8192,  7282,  6554,  0,     5461,  0,     0,     4369
};
static const int32_t dof_weight[16] = {
    0,     0,     2048,  2731,  3072,  3277,  3413,  0,
    3584,  3641,  3686,  0,     3755,  0,     0,     3823
};

int hfs_dm_data_subcarrier(int index)
{
    return data_subcarrier[index];
}

int hfs_dm_pilot_subcarrier(int pilot)
{
    return 4 * pilot + 1;
}

static int64_t shift_floor(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -(int64_t)(((uint64_t)(-value) + ((uint64_t)1 << shift) - 1) >> shift);
}

static int popcount64(uint64_t value)
{
    int count = 0;

    while (value) {
        value &= value - 1;
        count++;
    }
    return count;
}

/* ----------------------------------------------------------------------------
 * Configuration
 * ---------------------------------------------------------------------------- */

int hfs_dm_decode(hfs_dm_cfg_t *cfg, const uint32_t *regs)
{
    uint32_t coreset = regs[HFS_DM_REG_CORESET];
    int      illegal = 0;
    int      d, g, lb, r, n_reg, slot_symbols;
    int      group, rb, j, previous_group;

    memset(cfg, 0, sizeof(*cfg));

    /* Fields */
    cfg->groups           = (uint64_t)regs[HFS_DM_REG_MAP_LO] |
                            ((uint64_t)(regs[HFS_DM_REG_MAP_HI] & 0x1FFFu) << 32);
    cfg->duration         = (int)(coreset & 0x3u);
    cfg->first_symbol     = (int)((coreset >> 4) & 0xFu);
    cfg->extended_cp      = (int)((coreset >> 8) & 0x1u);
    cfg->interleaved      = (int)((coreset >> 12) & 0x1u);
    cfg->bundle_size      = (int)((coreset >> 16) & 0x7u);
    cfg->interleaver_size = (int)((coreset >> 20) & 0x7u);
    cfg->precoder_all     = (int)((coreset >> 24) & 0x1u);
    cfg->antennas         = (int)((coreset >> 28) & 0x7u);
    cfg->crb_offset       = (int)(regs[HFS_DM_REG_POSITION] & 0x1FFu);
    cfg->slot             = (int)((regs[HFS_DM_REG_POSITION] >> 16) & 0x3FFu);
    cfg->dmrs_id          = (int)(regs[HFS_DM_REG_SCRAMBLE] & 0xFFFFu);
    cfg->shift            = (int)((regs[HFS_DM_REG_SCRAMBLE] >> 16) & 0x3FFu);
    cfg->window           = (int)(regs[HFS_DM_REG_DEMOD] & 0x7u);
    cfg->llr_scale        = (int)((regs[HFS_DM_REG_DEMOD] >> 8) & 0xFFu);
    cfg->fallback         = regs[HFS_DM_REG_FALLBACK];

    /* Legality */
    d            = cfg->duration;
    g            = popcount64(cfg->groups);
    lb           = cfg->interleaved ? cfg->bundle_size : 6;
    r            = cfg->interleaver_size;
    n_reg        = 6 * g * d;
    slot_symbols = cfg->extended_cp ? 12 : 14;

    if (g == 0 || g * d > HFS_DM_MAX_CCE)
        illegal |= HFS_DM_BAD_GROUPS;
    if (d < 1 || d > 3)
        illegal |= HFS_DM_BAD_DURATION;
    if (cfg->first_symbol + d > slot_symbols)
        illegal |= HFS_DM_BAD_SYMBOL;
    if (cfg->antennas < 1 || cfg->antennas > HFS_DM_MAX_ANTENNAS)
        illegal |= HFS_DM_BAD_ANTENNAS;
    if (cfg->window != 1 && cfg->window != 3 && cfg->window != 5)
        illegal |= HFS_DM_BAD_WINDOW;
    if (!cfg->interleaved) {
        if (cfg->bundle_size != 6)
            illegal |= HFS_DM_BAD_BUNDLE;
    } else {
        if (d == 3 ? (lb != 3 && lb != 6) : (lb != 2 && lb != 6))
            illegal |= HFS_DM_BAD_BUNDLE;
        if (r != 2 && r != 3 && r != 6)
            illegal |= HFS_DM_BAD_INTERLEAVE;
        if (lb * r == 0 || n_reg % (lb * r) != 0)
            illegal |= HFS_DM_BAD_DIVISION;
        if (cfg->shift > HFS_DM_MAX_SHIFT)
            illegal |= HFS_DM_BAD_SHIFT;
    }
    if (illegal)
        return illegal;

    /* Sizes */
    cfg->n_groups    = g;
    cfg->n_rb        = HFS_DM_RB_PER_GROUP * g;
    cfg->n_reg       = n_reg;
    cfg->n_cce       = g * d;
    cfg->bundle_size = lb;
    cfg->n_bundles   = n_reg / lb;
    cfg->beats       = 6 * cfg->n_rb * d * cfg->antennas;
    cfg->bundle_rbs  = lb / d;

    /* RBs, CRBs and regions */
    rb             = 0;
    previous_group = -2;
    cfg->region_count = 0;
    for (group = 0; group < HFS_DM_GROUPS; group++) {
        if (!((cfg->groups >> group) & 1u))
            continue;
        if (cfg->precoder_all && group != previous_group + 1)
            cfg->region_first[cfg->region_count++] = rb;
        for (j = 0; j < HFS_DM_RB_PER_GROUP; j++, rb++) {
            cfg->group_of_rb[rb] = group;
            cfg->crb[rb]         = cfg->crb_offset + HFS_DM_RB_PER_GROUP * group + j;
            if (cfg->precoder_all)
                cfg->region_of_rb[rb] = cfg->region_count - 1;
        }
        previous_group = group;
    }
    if (!cfg->precoder_all) {
        for (rb = 0; rb < cfg->n_rb; rb++) {
            cfg->region_of_rb[rb] = rb / cfg->bundle_rbs;
            if (rb % cfg->bundle_rbs == 0)
                cfg->region_first[cfg->region_count++] = rb;
        }
    }
    return 0;
}

int hfs_dm_interleave(const hfs_dm_cfg_t *cfg, int x)
{
    int columns, c, r;

    if (!cfg->interleaved)
        return x;
    columns = cfg->n_reg / (cfg->bundle_size * cfg->interleaver_size);
    c       = x / cfg->interleaver_size;
    r       = x % cfg->interleaver_size;
    return (r * columns + c + cfg->shift) % cfg->n_bundles;
}

/* ----------------------------------------------------------------------------
 * Gold sequences
 * ---------------------------------------------------------------------------- */

/* Bit j of a state is x(i + j) */
void hfs_dm_gold(uint32_t c_init, int start, int count, uint8_t *bits)
{
    uint32_t x1 = 1u;
    uint32_t x2 = c_init & 0x7FFFFFFFu;
    uint32_t next1, next2;
    int      i;

    for (i = 0; i < HFS_DM_GOLD_OFFSET + start + count; i++) {
        if (i >= HFS_DM_GOLD_OFFSET + start)
            bits[i - HFS_DM_GOLD_OFFSET - start] = (uint8_t)((x1 ^ x2) & 1u);
        next1 = ((x1 >> 3) ^ x1) & 1u;
        next2 = ((x2 >> 3) ^ (x2 >> 2) ^ (x2 >> 1) ^ x2) & 1u;
        x1    = (x1 >> 1) | (next1 << 30);
        x2    = (x2 >> 1) | (next2 << 30);
    }
}

uint32_t hfs_dm_dmrs_init(const hfs_dm_cfg_t *cfg, int symbol)
{
    uint64_t slot_symbols = cfg->extended_cp ? 12u : 14u;
    uint64_t s            = (uint64_t)(cfg->first_symbol + symbol);
    uint64_t n_id         = (uint64_t)cfg->dmrs_id;
    uint64_t value;

    value = ((uint64_t)1 << 17) * (slot_symbols * (uint64_t)cfg->slot + s + 1) * (2 * n_id + 1) +
            2 * n_id;
    return (uint32_t)(value & 0x7FFFFFFFu);
}

uint32_t hfs_dm_scramble_init(int rnti, int n_id)
{
    uint64_t value = ((uint64_t)(rnti & 0xFFFF) << 16) + (uint64_t)(n_id & 0xFFFF);

    return (uint32_t)(value & 0x7FFFFFFFu);
}

void hfs_dm_pilot_signs(const hfs_dm_cfg_t *cfg, int8_t sign_a[][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS],
                        int8_t sign_b[][HFS_DM_MAX_SYMBOLS][HFS_DM_PILOTS])
{
    static uint8_t bits[2 * HFS_DM_PILOTS * 1024];
    int            symbol, rb, pilot, m, length;

    length = 2 * (HFS_DM_PILOTS * (cfg->crb[cfg->n_rb - 1] + 1));
    for (symbol = 0; symbol < cfg->duration; symbol++) {
        hfs_dm_gold(hfs_dm_dmrs_init(cfg, symbol), 0, length, bits);
        for (rb = 0; rb < cfg->n_rb; rb++) {
            for (pilot = 0; pilot < HFS_DM_PILOTS; pilot++) {
                m = HFS_DM_PILOTS * cfg->crb[rb] + pilot;
                sign_a[rb][symbol][pilot] = (int8_t)(1 - 2 * bits[2 * m]);
                sign_b[rb][symbol][pilot] = (int8_t)(1 - 2 * bits[2 * m + 1]);
            }
        }
    }
}

/* ----------------------------------------------------------------------------
 * Setup
 * ---------------------------------------------------------------------------- */

int hfs_dm_setup(hfs_dm_model_t *model, const uint32_t *regs)
{
    hfs_dm_cfg_t cfg;
    int          illegal, x;

    illegal = hfs_dm_decode(&cfg, regs);
    if (illegal)
        return illegal;

    model->cfg        = cfg;
    model->configured = 1;
    model->finished   = 0;
    model->float_done = 0;
    hfs_dm_pilot_signs(&model->cfg, model->sign_a, model->sign_b);

    /* Bundle owners */
    for (x = 0; x < cfg.n_bundles; x++)
        model->owner[hfs_dm_interleave(&cfg, x)] = x * cfg.bundle_size / 6;
    return 0;
}

int hfs_dm_re_index(const hfs_dm_cfg_t *cfg, int rb, int symbol, int antenna, int subcarrier)
{
    return ((rb * cfg->duration + symbol) * cfg->antennas + antenna) * HFS_DM_SUBCARRIERS + subcarrier;
}

static hfs_dm_pair_t received(const hfs_dm_cfg_t *cfg, const uint64_t *beats, int rb, int symbol,
                              int antenna, int subcarrier)
{
    int           index = hfs_dm_re_index(cfg, rb, symbol, antenna, subcarrier);
    uint32_t      word  = (uint32_t)(beats[index / 2] >> (32 * (index % 2)));
    hfs_dm_pair_t y;

    y.i = (int16_t)(word & 0xFFFFu);
    y.q = (int16_t)(word >> 16);
    return y;
}

/* ----------------------------------------------------------------------------
 * Gain
 * ---------------------------------------------------------------------------- */

/* floor(numerator 2^t / energy), or -1 once it reaches 2^16 */
static int64_t gain_at(uint64_t numerator, uint64_t energy, int t)
{
    uint64_t quotient  = numerator / energy;
    uint64_t remainder = numerator % energy;
    int      i;

    if (t < 0)
        return t <= -64 ? 0 : (int64_t)(quotient >> (-t));
    for (i = 0; i < t; i++) {
        if (quotient >= 0x10000u)
            return -1;
        quotient <<= 1;
        remainder <<= 1;
        if (remainder >= energy) {
            remainder -= energy;
            quotient |= 1u;
        }
    }
    return quotient >= 0x10000u ? -1 : (int64_t)quotient;
}

int hfs_dm_gain(uint64_t energy, uint64_t numerator, int *gain, int *shift)
{
    int64_t g;
    int     t;

    if (energy == 0) {
        *gain  = 0xFFFF;
        *shift = 0;
        return HFS_DM_FLAG_ZERO;
    }
    *gain  = 0;
    *shift = 0;
    if (numerator == 0)
        return 0;
    for (t = -64; t < 128; t++) {
        g = gain_at(numerator, energy, t);
        if (g >= 0x8000) {
            *gain  = (int)g;
            *shift = t + 2;
            break;
        }
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Bit-true load
 * ---------------------------------------------------------------------------- */

static int region_last(const hfs_dm_cfg_t *cfg, int region)
{
    return region + 1 < cfg->region_count ? cfg->region_first[region + 1] - 1 : cfg->n_rb - 1;
}

static void estimate(hfs_dm_model_t *model, const uint64_t *beats)
{
    const hfs_dm_cfg_t *cfg  = &model->cfg;
    int                 half = (cfg->window - 1) / 2;
    int                 a, rb, l, k, region, first, last, pilots, q, w, count, n;
    hfs_dm_pair_t       y;
    int64_t             sum_i, sum_q;

    /* LS estimates and time sums */
    for (a = 0; a < cfg->antennas; a++) {
        for (rb = 0; rb < cfg->n_rb; rb++) {
            for (k = 0; k < HFS_DM_PILOTS; k++) {
                model->tsum[a][rb][k].i = 0;
                model->tsum[a][rb][k].q = 0;
                for (l = 0; l < cfg->duration; l++) {
                    int sa = model->sign_a[rb][l][k];
                    int sb = model->sign_b[rb][l][k];

                    y = received(cfg, beats, rb, l, a, hfs_dm_pilot_subcarrier(k));
                    model->ls[a][rb][l][k].i = sa * y.i + sb * y.q;
                    model->ls[a][rb][l][k].q = sa * y.q - sb * y.i;
                    model->tsum[a][rb][k].i += model->ls[a][rb][l][k].i;
                    model->tsum[a][rb][k].q += model->ls[a][rb][l][k].q;
                }
            }
        }
    }

    /* Smoothing within each region */
    for (region = 0; region < cfg->region_count; region++) {
        first  = cfg->region_first[region];
        last   = region_last(cfg, region);
        pilots = HFS_DM_PILOTS * (last - first + 1);
        for (q = 0; q < pilots; q++) {
            rb    = first + q / HFS_DM_PILOTS;
            k     = q % HFS_DM_PILOTS;
            count = 0;
            for (w = q - half; w <= q + half; w++)
                if (w >= 0 && w < pilots)
                    count++;
            n                     = cfg->duration * count;
            model->pilot_n[rb][k] = n;
            for (a = 0; a < cfg->antennas; a++) {
                sum_i = 0;
                sum_q = 0;
                for (w = q - half; w <= q + half; w++) {
                    if (w < 0 || w >= pilots)
                        continue;
                    sum_i += model->tsum[a][first + w / HFS_DM_PILOTS][w % HFS_DM_PILOTS].i;
                    sum_q += model->tsum[a][first + w / HFS_DM_PILOTS][w % HFS_DM_PILOTS].q;
                }
                model->hest[a][rb][k].i = (int32_t)shift_floor(sum_i * reciprocal[n] + 32768, 16);
                model->hest[a][rb][k].q = (int32_t)shift_floor(sum_q * reciprocal[n] + 32768, 16);
            }
        }
    }
}

/* Quarter weights of the two pilots that a subcarrier takes, with pilot
 * index -1 for P2 of the RB below and 3 for P0 of the RB above */
static const int near_pilot[HFS_DM_SUBCARRIERS][2] = {
    {-1, 0}, {0, 0}, {0, 1}, {0, 1}, {0, 1}, {1, 1},
    {1, 2},  {1, 2}, {1, 2}, {2, 2}, {2, 3}, {2, 3}
};
static const int near_weight[HFS_DM_SUBCARRIERS][2] = {
    {1, 3}, {4, 0}, {3, 1}, {2, 2}, {1, 3}, {4, 0},
    {3, 1}, {2, 2}, {1, 3}, {4, 0}, {3, 1}, {2, 2}
};

static void interpolate(hfs_dm_model_t *model)
{
    const hfs_dm_cfg_t *cfg = &model->cfg;
    int                 a, rb, k, lowest, highest;
    hfs_dm_pair_t       p0, p1, p2, below, above, left, right;
    int                 wl, wr;

    for (rb = 0; rb < cfg->n_rb; rb++) {
        lowest  = rb == 0 || cfg->region_of_rb[rb - 1] != cfg->region_of_rb[rb];
        highest = rb == cfg->n_rb - 1 || cfg->region_of_rb[rb + 1] != cfg->region_of_rb[rb];
        for (a = 0; a < cfg->antennas; a++) {
            p0    = model->hest[a][rb][0];
            p1    = model->hest[a][rb][1];
            p2    = model->hest[a][rb][2];
            below = lowest ? p0 : model->hest[a][rb - 1][2];
            above = highest ? p2 : model->hest[a][rb + 1][0];
            for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                int il = near_pilot[k][0];
                int ir = near_pilot[k][1];

                left  = il < 0 ? below : il == 0 ? p0 : il == 1 ? p1 : p2;
                right = ir == 0 ? p0 : ir == 1 ? p1 : ir == 2 ? p2 : above;
                wl    = near_weight[k][0];
                wr    = near_weight[k][1];

                /* Edge RBs take the nearest pilot alone */
                if ((il < 0 && lowest) || (ir > 2 && highest)) {
                    model->chan[a][rb][k] = il < 0 ? p0 : p2;
                    continue;
                }
                model->chan[a][rb][k].i = (int32_t)shift_floor((int64_t)wl * left.i + (int64_t)wr * right.i + 2, 2);
                model->chan[a][rb][k].q = (int32_t)shift_floor((int64_t)wl * left.q + (int64_t)wr * right.q + 2, 2);
            }
        }
    }
}

static void combine(hfs_dm_model_t *model, const uint64_t *beats)
{
    const hfs_dm_cfg_t *cfg = &model->cfg;
    int                 rb, l, a, i, reg, x, part;
    hfs_dm_pair_t       y, h;
    int64_t             v, magnitude, largest;

    for (rb = 0; rb < cfg->n_rb; rb++) {
        for (l = 0; l < cfg->duration; l++) {
            reg     = rb * cfg->duration + l;
            largest = 0;
            for (i = 0; i < HFS_DM_DATA_RES; i++) {
                model->z[reg][i].i = 0;
                model->z[reg][i].q = 0;
                for (a = 0; a < cfg->antennas; a++) {
                    y = received(cfg, beats, rb, l, a, data_subcarrier[i]);
                    h = model->chan[a][rb][data_subcarrier[i]];
                    model->z[reg][i].i += (int64_t)h.i * y.i + (int64_t)h.q * y.q;
                    model->z[reg][i].q += (int64_t)h.i * y.q - (int64_t)h.q * y.i;
                }
                for (part = 0; part < 2; part++) {
                    v         = part ? model->z[reg][i].q : model->z[reg][i].i;
                    magnitude = v < 0 ? -v : v;
                    if (magnitude > largest)
                        largest = magnitude;
                }
            }

            /* Block exponent */
            for (x = 0; x < HFS_DM_EXP_MAX; x++)
                if ((largest >> (HFS_DM_Z_SHIFT + x)) <= HFS_DM_MANT_MAX)
                    break;
            model->exponent[reg] = (uint8_t)x;
            for (i = 0; i < HFS_DM_DATA_RES; i++) {
                for (part = 0; part < 2; part++) {
                    v         = part ? model->z[reg][i].q : model->z[reg][i].i;
                    magnitude = (v < 0 ? -v : v) >> (HFS_DM_Z_SHIFT + x);
                    if (magnitude > HFS_DM_MANT_MAX)
                        magnitude = HFS_DM_MANT_MAX;
                    model->mant[reg][i][part] = (int8_t)(v < 0 ? -magnitude : magnitude);
                }
            }
        }
    }
}

static void measure(hfs_dm_model_t *model)
{
    const hfs_dm_cfg_t *cfg = &model->cfg;
    int                 a, rb, k, l;
    uint64_t            energy = 0, power = 0, used_energy, used_weight;
    uint32_t            weight = 0;
    int64_t             di, dq;
    hfs_dm_pair_t       h;

    for (a = 0; a < cfg->antennas; a++) {
        for (rb = 0; rb < cfg->n_rb; rb++) {
            for (k = 0; k < HFS_DM_PILOTS; k++) {
                h = model->hest[a][rb][k];
                weight += (uint32_t)(cfg->duration * dof_weight[model->pilot_n[rb][k]]);
                power += (uint64_t)((int64_t)h.i * h.i + (int64_t)h.q * h.q);
                for (l = 0; l < cfg->duration; l++) {
                    di = (int64_t)model->ls[a][rb][l][k].i - h.i;
                    dq = (int64_t)model->ls[a][rb][l][k].q - h.q;
                    energy += (uint64_t)(di * di + dq * dq);
                }
            }
        }
    }
    model->energy      = energy;
    model->weight      = weight;
    model->power       = power;
    model->pilot_count = HFS_DM_PILOTS * cfg->n_rb * cfg->antennas;
    model->flags       = 0;

    used_energy = energy;
    used_weight = weight;
    if (weight == 0) {
        used_energy = cfg->fallback;
        used_weight = HFS_DM_FALLBACK_Q;
        model->flags |= HFS_DM_FLAG_FALLBACK;
    }
    model->flags |= hfs_dm_gain(used_energy, (uint64_t)cfg->llr_scale * used_weight, &model->gain,
                                &model->gain_shift);
}

int hfs_dm_run(hfs_dm_model_t *model, const uint64_t *beats)
{
    estimate(model, beats);
    interpolate(model);
    combine(model, beats);
    measure(model);
    model->finished = 1;
    return model->flags;
}

/* ----------------------------------------------------------------------------
 * Double-precision load
 * ---------------------------------------------------------------------------- */

void hfs_dm_run_float(hfs_dm_model_t *model, const uint64_t *beats, const hfs_dm_truth_t *truth)
{
    static hfs_dm_cplx_t hest[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_PILOTS];
    static hfs_dm_cplx_t chan[HFS_DM_MAX_ANTENNAS][HFS_DM_MAX_RB][HFS_DM_SUBCARRIERS];
    const hfs_dm_cfg_t  *cfg  = &model->cfg;
    int                  half = (cfg->window - 1) / 2;
    int                  a, rb, l, k, i, part, region, first, last, pilots, q, w, n, reg;
    double               energy = 0.0, weight = 0.0, sigma2, z[2], scale;
    hfs_dm_pair_t        y;
    hfs_dm_cplx_t        left, right, below, above, p[3];

    if (truth) {
        for (a = 0; a < cfg->antennas; a++)
            for (rb = 0; rb < cfg->n_rb; rb++)
                for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                    chan[a][rb][k].i = sqrt(2.0) * truth->h[a][rb][k].i;
                    chan[a][rb][k].q = sqrt(2.0) * truth->h[a][rb][k].q;
                }
        sigma2 = truth->sigma2;
    } else {
        /* LS and time sums are exact integers, reused from the bit-true load */
        estimate(model, beats);
        for (region = 0; region < cfg->region_count; region++) {
            first  = cfg->region_first[region];
            last   = region_last(cfg, region);
            pilots = HFS_DM_PILOTS * (last - first + 1);
            for (q = 0; q < pilots; q++) {
                rb = first + q / HFS_DM_PILOTS;
                k  = q % HFS_DM_PILOTS;
                n  = model->pilot_n[rb][k];
                for (a = 0; a < cfg->antennas; a++) {
                    double sum_i = 0.0, sum_q = 0.0;

                    for (w = q - half; w <= q + half; w++) {
                        if (w < 0 || w >= pilots)
                            continue;
                        sum_i += model->tsum[a][first + w / HFS_DM_PILOTS][w % HFS_DM_PILOTS].i;
                        sum_q += model->tsum[a][first + w / HFS_DM_PILOTS][w % HFS_DM_PILOTS].q;
                    }
                    hest[a][rb][k].i = sum_i / n;
                    hest[a][rb][k].q = sum_q / n;
                    for (l = 0; l < cfg->duration; l++) {
                        double di = model->ls[a][rb][l][k].i - hest[a][rb][k].i;
                        double dq = model->ls[a][rb][l][k].q - hest[a][rb][k].q;

                        energy += di * di + dq * dq;
                    }
                    weight += cfg->duration * (1.0 - 1.0 / n);
                }
            }
        }
        sigma2 = weight > 0.0 ? energy / (2.0 * weight) : (double)cfg->fallback;

        /* Interpolation with exact quarter weights */
        for (rb = 0; rb < cfg->n_rb; rb++) {
            int lowest  = rb == 0 || cfg->region_of_rb[rb - 1] != cfg->region_of_rb[rb];
            int highest = rb == cfg->n_rb - 1 || cfg->region_of_rb[rb + 1] != cfg->region_of_rb[rb];

            for (a = 0; a < cfg->antennas; a++) {
                p[0]  = hest[a][rb][0];
                p[1]  = hest[a][rb][1];
                p[2]  = hest[a][rb][2];
                below = lowest ? p[0] : hest[a][rb - 1][2];
                above = highest ? p[2] : hest[a][rb + 1][0];
                for (k = 0; k < HFS_DM_SUBCARRIERS; k++) {
                    int il = near_pilot[k][0];
                    int ir = near_pilot[k][1];

                    if ((il < 0 && lowest) || (ir > 2 && highest)) {
                        chan[a][rb][k] = il < 0 ? p[0] : p[2];
                        continue;
                    }
                    left             = il < 0 ? below : p[il];
                    right            = ir > 2 ? above : p[ir];
                    chan[a][rb][k].i = (near_weight[k][0] * left.i + near_weight[k][1] * right.i) / 4.0;
                    chan[a][rb][k].q = (near_weight[k][0] * left.q + near_weight[k][1] * right.q) / 4.0;
                }
            }
        }
    }
    model->sigma2_float = sigma2;

    /* Matched filter and LLRs */
    scale = cfg->llr_scale / 16.0;
    for (rb = 0; rb < cfg->n_rb; rb++) {
        for (l = 0; l < cfg->duration; l++) {
            reg = rb * cfg->duration + l;
            for (i = 0; i < HFS_DM_DATA_RES; i++) {
                z[0] = 0.0;
                z[1] = 0.0;
                for (a = 0; a < cfg->antennas; a++) {
                    hfs_dm_cplx_t h = chan[a][rb][data_subcarrier[i]];

                    y = received(cfg, beats, rb, l, a, data_subcarrier[i]);
                    z[0] += h.i * y.i + h.q * y.q;
                    z[1] += h.i * y.q - h.q * y.i;
                }
                for (part = 0; part < 2; part++) {
                    if (sigma2 > 0.0)
                        model->llr_float[reg][i][part] = 2.0 * z[part] / sigma2 * scale;
                    else
                        model->llr_float[reg][i][part] = z[part] > 0.0 ? 1e30 : z[part] < 0.0 ? -1e30 : 0.0;
                }
            }
        }
    }
    model->float_done = 1;
}
