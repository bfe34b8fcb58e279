/* ----------------------------------------------------------------------------
 * hfs_code.c : code construction, CRC rows and rate recovery
 * ---------------------------------------------------------------------------- */

#include <string.h>

#include "hfs_model.h"
#include "hfs_tables.h"

/* ----------------------------------------------------------------------------
 * Constants
 * ---------------------------------------------------------------------------- */

/* g(x) of CRC24C without the x^24 term */
#define CRC24C_LOW 0xB2B117u

static const uint8_t subblock_pattern[32] = {
    0,  1,  2,  4,  3,  5,  6,  7,  8,  16, 9,  17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
};

/* ----------------------------------------------------------------------------
 * Helpers
 * ---------------------------------------------------------------------------- */

static int ceil_log2(int value)
{
    int log = 0;

    while ((1 << log) < value)
        log++;
    return log;
}

static int ceil_div(int numerator, int denominator)
{
    return (numerator + denominator - 1) / denominator;
}

static int min_int(int a, int b)
{
    return a < b ? a : b;
}

static int max_int(int a, int b)
{
    return a > b ? a : b;
}

/* ----------------------------------------------------------------------------
 * Mother code, rate matching mode, sub-block interleaver
 * ---------------------------------------------------------------------------- */

int hfs_mother_log2(int k, int e)
{
    int c  = ceil_log2(e);
    int n1 = c;
    int n2 = ceil_log2(8 * k);

    if (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e)
        n1 = c - 1;
    return max_int(min_int(min_int(n1, n2), HFS_N_LOG2_MAX), HFS_N_LOG2_MIN);
}

int hfs_rm_mode_of(int k, int e, int n)
{
    if (e >= n)
        return HFS_RM_REPETITION;
    if (16 * k <= 7 * e)
        return HFS_RM_PUNCTURING;
    return HFS_RM_SHORTENING;
}

int hfs_subblock_index(int m, int n)
{
    int block = n / 32;

    return subblock_pattern[(32 * m) / n] * block + m % block;
}

/* ----------------------------------------------------------------------------
 * CRC rows
 * ---------------------------------------------------------------------------- */

uint32_t hfs_crc_row(int exponent)
{
    uint32_t row = 1;
    int      step;

    for (step = 0; step < exponent; step++) {
        row <<= 1;
        if (row & (1u << HFS_CRC_BITS))
            row = (row & 0xFFFFFFu) ^ CRC24C_LOW;
    }
    return row;
}

/* ----------------------------------------------------------------------------
 * Construction
 * ---------------------------------------------------------------------------- */

int hfs_code_build(hfs_code_t *code, int a, int e, int pbch)
{
    uint8_t excluded[HFS_N_MAX];
    int     k = a + HFS_CRC_BITS;
    int     n, count, index, pos, s, t, m;

    memset(code, 0, sizeof(*code));
    if (a < 1 || a > HFS_A_MAX || e < k || e > 8192)
        return -1;

    code->a      = a;
    code->k      = k;
    code->e      = e;
    code->pbch   = pbch ? 1 : 0;
    code->n_log2 = hfs_mother_log2(k, e);
    code->n      = n = 1 << code->n_log2;
    code->rm_mode = hfs_rm_mode_of(k, e, n);

    /* Rate-matching exclusions */
    memset(excluded, 0, sizeof(excluded));
    if (code->rm_mode == HFS_RM_PUNCTURING) {
        int low;

        for (m = 0; m < n - e; m++)
            excluded[hfs_subblock_index(m, n)] = 1;
        if (4 * e >= 3 * n)
            low = ceil_div(3 * n - 2 * e, 4);
        else
            low = ceil_div(9 * n - 4 * e, 16);
        for (pos = 0; pos < low && pos < n; pos++)
            excluded[pos] = 1;
    } else if (code->rm_mode == HFS_RM_SHORTENING) {
        for (m = e; m < n; m++)
            excluded[hfs_subblock_index(m, n)] = 1;
    }

    /* K most reliable eligible positions */
    for (pos = 0; pos < n; pos++)
        code->frozen[pos] = 1;
    count = 0;
    for (index = HFS_N_MAX - 1; index >= 0 && count < k; index--) {
        pos = hfs_reliability[index];
        if (pos < n && !excluded[pos]) {
            code->frozen[pos] = 0;
            count++;
        }
    }
    if (count < k)
        return -1;

    /* Interleaver pattern */
    count = 0;
    for (index = 0; index < HFS_PI_MAX_SIZE; index++)
        if (hfs_pi_max[index] >= HFS_PI_MAX_SIZE - k)
            code->pi[count++] = (int16_t)(hfs_pi_max[index] - (HFS_PI_MAX_SIZE - k));

    /* Leaves in position order */
    count = 0;
    for (pos = 0; pos < n; pos++) {
        code->leaf_index[pos] = -1;
        if (code->frozen[pos]) {
            code->leaf[pos] = HFS_LEAF_FROZEN;
            continue;
        }
        code->info_pos[count]  = (int16_t)pos;
        code->leaf_index[pos]  = (int16_t)count;
        code->leaf[pos]        = code->pi[count] < a ? HFS_LEAF_PAYLOAD : HFS_LEAF_PARITY;
        count++;
    }

    /* Node types, bottom up */
    for (pos = 0; pos < n; pos++)
        code->node[0][pos] = code->leaf[pos] == HFS_LEAF_FROZEN  ? HFS_NODE_RATE0
                           : code->leaf[pos] == HFS_LEAF_PAYLOAD ? HFS_NODE_RATE1
                                                                 : HFS_NODE_MIXED;
    for (s = 1; s <= code->n_log2; s++)
        for (t = 0; t < (n >> s); t++) {
            uint8_t left  = code->node[s - 1][2 * t];
            uint8_t right = code->node[s - 1][2 * t + 1];

            code->node[s][t] = left == right ? left : (uint8_t)HFS_NODE_MIXED;
        }

    /* CRC rows and initial value, 24 leading ones for PDCCH */
    for (index = 0; index < a; index++)
        code->payload_row[index] = hfs_crc_row(a + 23 - index);
    code->crc_init = 0;
    if (!code->pbch)
        for (index = a + 24; index <= a + 47; index++)
            code->crc_init ^= hfs_crc_row(index);

    return code->n_log2;
}

/* ----------------------------------------------------------------------------
 * Rate recovery
 * ---------------------------------------------------------------------------- */

static double sat(double value)
{
    if (value > HFS_LLR_MAX)
        return HFS_LLR_MAX;
    if (value < -HFS_LLR_MAX)
        return -HFS_LLR_MAX;
    return value;
}

static void rate_recover(const hfs_code_t *code, const int *soft_fixed,
                         const double *soft_float, double *lambda)
{
    double y[HFS_N_MAX];
    int    n = code->n;
    int    e = code->e;
    int    m, index;

    for (m = 0; m < n; m++)
        y[m] = 0.0;

    switch (code->rm_mode) {
    case HFS_RM_REPETITION:
        for (index = 0; index < e; index++) {
            if (soft_fixed)
                y[index % n] = sat(y[index % n] + soft_fixed[index]);
            else
                y[index % n] += soft_float[index];
        }
        break;
    case HFS_RM_PUNCTURING:
        for (m = n - e; m < n; m++)
            y[m] = soft_fixed ? soft_fixed[m - n + e] : soft_float[m - n + e];
        break;
    default:
        for (m = 0; m < n; m++) {
            if (m >= e)
                y[m] = soft_fixed ? HFS_FIXED_SHORTENED : HFS_FLOAT_SHORTENED;
            else
                y[m] = soft_fixed ? soft_fixed[m] : soft_float[m];
        }
        break;
    }

    for (m = 0; m < n; m++)
        lambda[hfs_subblock_index(m, n)] = y[m];
}

void hfs_rate_fixed(const hfs_code_t *code, const int *soft, double *lambda)
{
    rate_recover(code, soft, NULL, lambda);
}

void hfs_rate_float(const hfs_code_t *code, const double *soft, double *lambda)
{
    rate_recover(code, NULL, soft, lambda);
}
