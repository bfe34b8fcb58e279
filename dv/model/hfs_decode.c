/* ----------------------------------------------------------------------------
 * hfs_decode.c : SCL decode of one hypothesis
 * ---------------------------------------------------------------------------- */

#include <math.h>
#include <string.h>

#include "hfs_model.h"

#define METRIC_LIMIT 65535.0

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ---------------------------------------------------------------------------- */

static double sat(const hfs_decoder_t *dec, double value)
{
    if (!dec->quantised)
        return value;
    if (value > HFS_LLR_MAX)
        return HFS_LLR_MAX;
    if (value < -HFS_LLR_MAX)
        return -HFS_LLR_MAX;
    return value;
}

static int hd(double value)
{
    return value < 0.0;
}

static double f_op(double a, double b)
{
    double magnitude = fmin(fabs(a), fabs(b));

    return (hd(a) != hd(b)) ? -magnitude : magnitude;
}

static double g_op(const hfs_decoder_t *dec, double a, double b, int beta)
{
    return sat(dec, beta ? b - a : b + a);
}

static double *alpha_of(hfs_decoder_t *dec, int lane, int stage)
{
    if (stage == dec->code->n_log2)
        return (double *)dec->lambda;
    return &dec->path[lane].alpha[1 << stage];
}

static void add_metric(hfs_decoder_t *dec, int lane, double amount)
{
    dec->path[lane].metric += amount;
    if (dec->quantised && dec->path[lane].metric > METRIC_LIMIT)
        dec->error = 1;
}

static int live_count(const hfs_decoder_t *dec)
{
    int lane, count = 0;

    for (lane = 0; lane < dec->list_size; lane++)
        count += dec->live[lane];
    return count;
}

/* ----------------------------------------------------------------------------
 * Selection and lane assignment
 * ---------------------------------------------------------------------------- */

/* Keeps min(2S, L) of the candidates 2l + b and moves clones into free lanes.
 * On return bit[l] is the bit taken by the path now in lane l. */
static void select_paths(hfs_decoder_t *dec, const double *metric0, const double *metric1,
                         int *bit)
{
    int    order[2 * HFS_L_LIMIT];
    double value[2 * HFS_L_LIMIT];
    int    kept[2 * HFS_L_LIMIT];
    int    parent[HFS_L_LIMIT];
    int    taken[HFS_L_LIMIT];
    int    clone_parent[HFS_L_LIMIT];
    int    list = dec->list_size;
    int    count = 0, keep, clones = 0, lane, index, slot, next_free;
    int    target, q;

    /* Candidates in index order */
    for (lane = 0; lane < list; lane++) {
        if (!dec->live[lane])
            continue;
        value[2 * lane]     = metric0[lane];
        value[2 * lane + 1] = metric1[lane];
        order[count++] = 2 * lane;
        order[count++] = 2 * lane + 1;
    }

    /* Stable sort by metric, so ties keep the lower index */
    for (index = 1; index < count; index++) {
        int candidate = order[index];

        slot = index;
        while (slot > 0 && value[order[slot - 1]] > value[candidate]) {
            order[slot] = order[slot - 1];
            slot--;
        }
        order[slot] = candidate;
    }

    keep = count < list ? count : list;
    memset(kept, 0, sizeof(kept));
    for (index = 0; index < keep; index++)
        kept[order[index]] = 1;

    /* Kept candidates stay, second ones become clones */
    for (lane = 0; lane < HFS_L_LIMIT; lane++) {
        parent[lane] = -1;
        taken[lane]  = 0;
        bit[lane]    = 0;
    }
    for (lane = 0; lane < list; lane++) {
        if (!dec->live[lane])
            continue;
        if (kept[2 * lane]) {
            parent[lane] = lane;
            bit[lane]    = 0;
            taken[lane]  = 1;
            if (kept[2 * lane + 1])
                clone_parent[clones++] = lane;
        } else if (kept[2 * lane + 1]) {
            parent[lane] = lane;
            bit[lane]    = 1;
            taken[lane]  = 1;
        }
    }

    /* Clones into free lanes, both in ascending order */
    next_free = 0;
    for (q = 0; q < clones; q++) {
        while (next_free < list && taken[next_free])
            next_free++;
        if (next_free >= list) {
            dec->error = 1;
            break;
        }
        target = next_free;
        taken[target]  = 1;
        parent[target] = clone_parent[q];
        bit[target]    = 1;
    }

    /* Copy clones first; parents are unchanged until every copy is done */
    for (lane = 0; lane < list; lane++)
        if (parent[lane] >= 0 && parent[lane] != lane)
            memcpy(&dec->path[lane], &dec->path[parent[lane]], sizeof(hfs_path_t));

    for (lane = 0; lane < list; lane++) {
        dec->live[lane] = parent[lane] >= 0;
        if (dec->live[lane])
            dec->path[lane].metric = bit[lane] ? metric1[parent[lane]] : metric0[parent[lane]];
    }

    /* Live count after the q-th selection is min(2^q, L) */
    dec->selections++;
    target = dec->selections >= 4 ? list : (1 << dec->selections);
    if (target > list)
        target = list;
    if (live_count(dec) != target)
        dec->error = 1;
    if (dec->quantised)
        for (lane = 0; lane < list; lane++)
            if (dec->live[lane] && dec->path[lane].metric > METRIC_LIMIT)
                dec->error = 1;
}

/* ----------------------------------------------------------------------------
 * Decided bits
 * ---------------------------------------------------------------------------- */

static void take_payload(hfs_decoder_t *dec, int lane, int k, int u)
{
    hfs_path_t *path = &dec->path[lane];
    int         i    = dec->code->pi[k];

    path->decided[k] = (uint8_t)u;
    path->bits[i]    = (uint8_t)u;
    if (u)
        path->crc ^= dec->code->payload_row[i];
}

static void take_parity(hfs_decoder_t *dec, int lane, int k, int u)
{
    hfs_path_t *path     = &dec->path[lane];
    int         j        = dec->code->pi[k] - dec->code->a;
    int         expected = (int)((path->crc >> (HFS_CRC_BITS - 1 - j)) & 1u);
    uint32_t    mask     = 0;
    int         entry;

    path->decided[k] = (uint8_t)u;
    if (dec->pbch || j < 8) {
        if (u != expected)
            path->mask = 0;
        return;
    }
    for (entry = 0; entry < HFS_RNTI_ENTRIES; entry++) {
        int rnti_bit;

        if (!(path->mask & (1u << entry)))
            continue;
        rnti_bit = (dec->rnti[entry] >> (15 - (j - 8))) & 1;
        if ((expected ^ rnti_bit) == u)
            mask |= 1u << entry;
    }
    path->mask = mask;
}

/* ----------------------------------------------------------------------------
 * Node rules
 * ---------------------------------------------------------------------------- */

static void rate0_node(hfs_decoder_t *dec, int stage, int base)
{
    int size = 1 << stage;
    int lane, x;

    for (lane = 0; lane < dec->list_size; lane++) {
        const double *alpha = alpha_of(dec, lane, stage);
        double        penalty = 0.0;

        if (!dec->live[lane])
            continue;
        for (x = 0; x < size; x++)
            if (alpha[x] < 0.0)
                penalty += fabs(alpha[x]);
        add_metric(dec, lane, penalty);
        memset(&dec->path[lane].beta[base], 0, (size_t)size);
    }
}

static void info_leaf(hfs_decoder_t *dec, int pos)
{
    double metric0[HFS_L_LIMIT], metric1[HFS_L_LIMIT];
    int    bit[HFS_L_LIMIT];
    int    k      = dec->code->leaf_index[pos];
    int    parity = dec->code->leaf[pos] == HFS_LEAF_PARITY;
    int    lane, flagged = 1;

    for (lane = 0; lane < dec->list_size; lane++) {
        double a;

        if (!dec->live[lane])
            continue;
        a = alpha_of(dec, lane, 0)[0];
        metric0[lane] = dec->path[lane].metric + (hd(a) != 0 ? fabs(a) : 0.0);
        metric1[lane] = dec->path[lane].metric + (hd(a) != 1 ? fabs(a) : 0.0);
    }

    select_paths(dec, metric0, metric1, bit);

    for (lane = 0; lane < dec->list_size; lane++) {
        if (!dec->live[lane])
            continue;
        dec->path[lane].beta[pos] = (uint8_t)bit[lane];
        if (parity)
            take_parity(dec, lane, k, bit[lane]);
        else
            take_payload(dec, lane, k, bit[lane]);
        if (dec->path[lane].mask)
            flagged = 0;
    }
    dec->decided = k + 1;

    if (parity && flagged)
        dec->stopped = 1;
}

static void rate1_node(hfs_decoder_t *dec, int stage, int base)
{
    double metric0[HFS_L_LIMIT], metric1[HFS_L_LIMIT];
    int    bit[HFS_L_LIMIT];
    int    size  = 1 << stage;
    int    forks = dec->list_size - 1 < size ? dec->list_size - 1 : size;
    int    lane, x, q, slot, half;

    /* Hard decisions and fork positions */
    for (lane = 0; lane < dec->list_size; lane++) {
        const double *alpha = alpha_of(dec, lane, stage);
        hfs_path_t   *path  = &dec->path[lane];
        int           order[16];

        if (!dec->live[lane])
            continue;
        for (x = 0; x < size; x++) {
            path->beta[base + x] = (uint8_t)hd(alpha[x]);
            slot = x;
            while (slot > 0 && fabs(alpha[order[slot - 1]]) > fabs(alpha[x])) {
                order[slot] = order[slot - 1];
                slot--;
            }
            order[slot] = x;
        }
        for (q = 0; q < forks; q++)
            path->fork[q] = (int16_t)order[q];
    }

    /* Fork steps */
    for (q = 0; q < forks; q++) {
        for (lane = 0; lane < dec->list_size; lane++) {
            const double *alpha;

            if (!dec->live[lane])
                continue;
            alpha = alpha_of(dec, lane, stage);
            metric0[lane] = dec->path[lane].metric;
            metric1[lane] = dec->path[lane].metric + fabs(alpha[dec->path[lane].fork[q]]);
        }
        select_paths(dec, metric0, metric1, bit);
        for (lane = 0; lane < dec->list_size; lane++)
            if (dec->live[lane] && bit[lane])
                dec->path[lane].beta[base + dec->path[lane].fork[q]] ^= 1u;
    }

    /* Information bits u = beta G_s */
    for (lane = 0; lane < dec->list_size; lane++) {
        uint8_t u[16];

        if (!dec->live[lane])
            continue;
        memcpy(u, &dec->path[lane].beta[base], (size_t)size);
        for (half = 1; half < size; half *= 2)
            for (x = 0; x < size; x++)
                if (!(x & half))
                    u[x] ^= u[x + half];
        for (x = 0; x < size; x++)
            take_payload(dec, lane, dec->code->leaf_index[base + x], u[x]);
    }
    dec->decided = dec->code->leaf_index[base + size - 1] + 1;
}

/* ----------------------------------------------------------------------------
 * Tree walk
 * ---------------------------------------------------------------------------- */

static void decode_node(hfs_decoder_t *dec, int stage, int index)
{
    int type = dec->code->node[stage][index];
    int size = 1 << stage;
    int base = index << stage;
    int half = size / 2;
    int lane, x;

    if (dec->stopped)
        return;
    if (type == HFS_NODE_RATE0) {
        rate0_node(dec, stage, base);
        return;
    }
    if (type == HFS_NODE_RATE1 && stage >= 1 && stage <= 4) {
        rate1_node(dec, stage, base);
        return;
    }
    if (stage == 0) {
        info_leaf(dec, base);
        return;
    }

    /* Left child */
    for (lane = 0; lane < dec->list_size; lane++) {
        const double *alpha;
        double       *child;

        if (!dec->live[lane])
            continue;
        alpha = alpha_of(dec, lane, stage);
        child = alpha_of(dec, lane, stage - 1);
        for (x = 0; x < half; x++)
            child[x] = f_op(alpha[x], alpha[x + half]);
    }
    decode_node(dec, stage - 1, 2 * index);
    if (dec->stopped)
        return;

    /* Right child */
    for (lane = 0; lane < dec->list_size; lane++) {
        const double  *alpha;
        double        *child;
        const uint8_t *beta = dec->path[lane].beta;

        if (!dec->live[lane])
            continue;
        alpha = alpha_of(dec, lane, stage);
        child = alpha_of(dec, lane, stage - 1);
        for (x = 0; x < half; x++)
            child[x] = g_op(dec, alpha[x], alpha[x + half], beta[base + x]);
    }
    decode_node(dec, stage - 1, 2 * index + 1);
    if (dec->stopped)
        return;

    /* Partial sums */
    for (lane = 0; lane < dec->list_size; lane++) {
        uint8_t *beta = dec->path[lane].beta;

        if (!dec->live[lane])
            continue;
        for (x = 0; x < half; x++)
            beta[base + x] ^= beta[base + half + x];
    }
}

/* ----------------------------------------------------------------------------
 * Entry points
 * ---------------------------------------------------------------------------- */

void hfs_decode(hfs_decoder_t *dec, const hfs_code_t *code, const double *lambda,
                int list_size, uint32_t rnti_set, const uint16_t *rnti_value,
                int pbch, int quantised)
{
    int entry;

    memset(dec, 0, sizeof(*dec));
    dec->code      = code;
    dec->lambda    = lambda;
    dec->list_size = list_size < 1 ? 1 : list_size > HFS_L_LIMIT ? HFS_L_LIMIT : list_size;
    dec->pbch      = pbch ? 1 : 0;
    dec->quantised = quantised ? 1 : 0;
    if (list_size != dec->list_size)
        dec->error = 1;
    for (entry = 0; entry < HFS_RNTI_ENTRIES; entry++)
        dec->rnti[entry] = rnti_value ? rnti_value[entry] : 0;

    dec->live[0]        = 1;
    dec->path[0].metric = 0.0;
    dec->path[0].crc    = code->crc_init;
    dec->path[0].mask   = dec->pbch ? 1u : rnti_set;

    decode_node(dec, code->n_log2, 0);
}

int hfs_decode_winner(const hfs_decoder_t *dec, uint32_t entries)
{
    int lane, best = -1;

    if (dec->stopped)
        return -1;
    for (lane = 0; lane < dec->list_size; lane++) {
        if (!dec->live[lane] || !(dec->path[lane].mask & entries))
            continue;
        if (best < 0 || dec->path[lane].metric < dec->path[best].metric)
            best = lane;
    }
    return best;
}
