/* ----------------------------------------------------------------------------
 * hfs_model_check.c : unit checks of the reference model
 * ---------------------------------------------------------------------------- */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

static int passed;
static int failed;

static void report(const char *name, int ok, const char *detail)
{
    if (ok) {
        printf("PASS %s\n", name);
        passed++;
    } else {
        printf("FAIL %s: %s\n", name, detail);
        failed++;
    }
}

/* Fixed seed, so every run draws the same cases */
static unsigned long long rng_state = 0x2545F4914F6CDD1Dull;

static unsigned draw(unsigned range)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (unsigned)(rng_state % range);
}

/* A quarter of the cases land on N = 32 and a quarter on N = 64 */
static void draw_size(int *a, int *e)
{
    switch (draw(4)) {
    case 0:
        *a = 1 + (int)draw(8);
        *e = *a + 24 + (int)draw((unsigned)(9 - *a));
        break;
    case 1:
        *a = 1 + (int)draw(40);
        *e = *a + 24 + (int)draw((unsigned)(41 - *a));
        break;
    default:
        *a = 1 + (int)draw(HFS_A_MAX);
        *e = *a + 24 + (int)draw(1800);
        break;
    }
}

/* ----------------------------------------------------------------------------
 * Reference CRC by long division
 * ---------------------------------------------------------------------------- */

static uint32_t crc_divide(const uint8_t *bits, int count)
{
    uint32_t reg = 0;
    int      index;

    for (index = 0; index < count; index++) {
        uint32_t feedback = ((reg >> 23) & 1u) ^ bits[index];

        reg = (reg << 1) & 0xFFFFFFu;
        if (feedback)
            reg ^= 0xB2B117u;
    }
    return reg;
}

static void check_crc_rows(void)
{
    uint8_t    stream[24 + HFS_A_MAX];
    hfs_code_t code;
    char       detail[128] = "";
    int        trial, index, ok = 1;

    for (trial = 0; trial < 400 && ok; trial++) {
        int      a    = 1 + (int)draw(HFS_A_MAX);
        int      pbch = (int)draw(2);
        int      lead = pbch ? 0 : 24;
        uint32_t sum;

        hfs_code_build(&code, a, 4 * (a + 24), pbch);
        for (index = 0; index < lead; index++)
            stream[index] = 1;
        for (index = 0; index < a; index++)
            stream[lead + index] = (uint8_t)draw(2);
        sum = code.crc_init;
        for (index = 0; index < a; index++)
            if (stream[lead + index])
                sum ^= code.payload_row[index];
        if (sum != crc_divide(stream, lead + a)) {
            snprintf(detail, sizeof(detail), "A = %d pbch %d: rows %06x, division %06x", a, pbch,
                     (unsigned)sum, (unsigned)crc_divide(stream, lead + a));
            ok = 0;
        }
    }
    report("crc_rows_match_division", ok, detail);
}

/* ----------------------------------------------------------------------------
 * Parity bits follow the payload bits they depend on
 * ---------------------------------------------------------------------------- */

static void check_parity_order(void)
{
    hfs_code_t code;
    char       detail[128] = "";
    int        a, k, other, ok = 1;

    for (a = 1; a <= HFS_A_MAX && ok; a++) {
        int info_of[HFS_K_MAX];

        hfs_code_build(&code, a, 512, 0);
        for (k = 0; k < code.k; k++)
            info_of[code.pi[k]] = k;
        for (k = 0; k < code.k && ok; k++) {
            int j = code.pi[k] - a;

            if (j < 0)
                continue;
            for (other = 0; other < a; other++)
                if (((code.payload_row[other] >> (23 - j)) & 1u) && info_of[other] > k) {
                    snprintf(detail, sizeof(detail), "A = %d: parity %d at index %d before payload %d",
                             a, j, k, other);
                    ok = 0;
                    break;
                }
        }
    }
    report("parity_after_its_payload_bits", ok, detail);
}

/* ----------------------------------------------------------------------------
 * Sub-block interleaver and code sizes
 * ---------------------------------------------------------------------------- */

static void check_subblock(void)
{
    int n, m, ok = 1;

    for (n = 32; n <= 512 && ok; n *= 2) {
        uint8_t seen[HFS_N_MAX];

        memset(seen, 0, sizeof(seen));
        for (m = 0; m < n; m++)
            seen[hfs_subblock_index(m, n)]++;
        for (m = 0; m < n; m++)
            ok &= seen[m] == 1;
    }
    report("subblock_is_permutation", ok, "a position is hit twice");
}

static void check_port_sizes(void)
{
    static const int levels[5] = { 1, 2, 4, 8, 16 };
    char detail[128] = "";
    int  level, a, ok = 1;

    for (level = 0; level < 5 && ok; level++)
        for (a = HFS_A_MIN; a <= HFS_A_MAX && ok; a++) {
            int e = HFS_CCE_LLRS * levels[level];
            int expected = levels[level] == 1 ? 7 : levels[level] == 2 ? 8 : 9;

            if (a + 24 > e)
                continue;
            if (hfs_mother_log2(a + 24, e) != expected) {
                snprintf(detail, sizeof(detail), "AL %d A %d gives n = %d", levels[level], a,
                         hfs_mother_log2(a + 24, e));
                ok = 0;
            }
        }
    report("port_mother_code_sizes", ok, detail);

    ok = hfs_rm_mode_of(47, 108, 128) == HFS_RM_PUNCTURING &&
         hfs_rm_mode_of(48, 108, 128) == HFS_RM_SHORTENING &&
         hfs_rm_mode_of(94, 216, 256) == HFS_RM_PUNCTURING &&
         hfs_rm_mode_of(95, 216, 256) == HFS_RM_SHORTENING &&
         hfs_rm_mode_of(164, 432, 512) == HFS_RM_PUNCTURING;
    report("switch_points_of_the_spec", ok, "A 23/24 at AL 1 or 70/71 at AL 2");
}

/* ----------------------------------------------------------------------------
 * Rate recovery saturation
 * ---------------------------------------------------------------------------- */

static void check_rate_saturation(void)
{
    static hfs_code_t code;
    int    soft[16 * HFS_CCE_LLRS];
    double lambda[HFS_N_MAX];
    int    index, ok = 1;

    hfs_code_build(&code, 40, 16 * HFS_CCE_LLRS, 0);
    for (index = 0; index < 16 * HFS_CCE_LLRS; index++)
        soft[index] = -32;
    hfs_rate_fixed(&code, soft, lambda);
    for (index = 0; index < 512; index++) {
        double expected = index < 1728 - 3 * 512 ? -127.0 : -96.0;

        ok &= lambda[hfs_subblock_index(index, 512)] == expected;
    }
    report("repetition_saturates", ok, "AL 16 of -32 does not give -127 and -96");
}

/* ----------------------------------------------------------------------------
 * Encoder from the specification, for loopback
 * ---------------------------------------------------------------------------- */

static void encode(const hfs_code_t *code, const uint8_t *payload, uint16_t rnti, uint8_t *out)
{
    uint8_t  block[HFS_K_MAX], u[HFS_N_MAX], y[HFS_N_MAX];
    uint32_t parity = code->crc_init;
    int      n = code->n, index, half;

    for (index = 0; index < code->a; index++) {
        block[index] = payload[index];
        if (payload[index])
            parity ^= code->payload_row[index];
    }
    for (index = 0; index < 24; index++) {
        int bit = (int)((parity >> (23 - index)) & 1u);

        if (!code->pbch && index >= 8)
            bit ^= (rnti >> (15 - (index - 8))) & 1;
        block[code->a + index] = (uint8_t)bit;
    }

    memset(u, 0, sizeof(u));
    for (index = 0; index < code->k; index++)
        u[code->info_pos[index]] = block[code->pi[index]];
    for (half = 1; half < n; half *= 2)
        for (index = 0; index < n; index++)
            if (!(index & half))
                u[index] ^= u[index + half];

    for (index = 0; index < n; index++)
        y[index] = u[hfs_subblock_index(index, n)];
    for (index = 0; index < code->e; index++) {
        if (code->rm_mode == HFS_RM_REPETITION)
            out[index] = y[index % n];
        else if (code->rm_mode == HFS_RM_PUNCTURING)
            out[index] = y[index + n - code->e];
        else
            out[index] = y[index];
    }
}

static void check_loopback(void)
{
    static hfs_code_t    code;
    static hfs_decoder_t dec;
    uint8_t  payload[HFS_A_MAX], coded[4096];
    int      soft[4096];
    double   lambda[HFS_N_MAX];
    uint16_t rnti[HFS_RNTI_ENTRIES];
    char     detail[160] = "";
    int      sizes[6] = { 0, 0, 0, 0, 0, 0 };
    int      trial, index, ok = 1;

    for (trial = 0; trial < 3000 && ok; trial++) {
        int a, e;
        int pbch = (int)draw(4) == 0;
        int list = 1 + (int)draw(HFS_L_LIMIT);
        int scale = 1 + (int)draw(31);
        int entry = (int)draw(HFS_RNTI_ENTRIES);
        int lane;

        draw_size(&a, &e);
        if (hfs_code_build(&code, a, e, pbch) < 0)
            continue;
        sizes[code.n_log2 - 4]++;
        for (index = 0; index < HFS_RNTI_ENTRIES; index++)
            rnti[index] = (uint16_t)draw(65536);
        for (index = 0; index < a; index++)
            payload[index] = (uint8_t)draw(2);
        encode(&code, payload, rnti[entry], coded);
        for (index = 0; index < e; index++)
            soft[index] = coded[index] ? -scale : scale;
        hfs_rate_fixed(&code, soft, lambda);
        hfs_decode(&dec, &code, lambda, list, 0xFFFFFFFFu, rnti, pbch, 1);

        lane = hfs_decode_winner(&dec, pbch ? 1u : 1u << entry);
        if (dec.error || lane < 0 || memcmp(dec.path[lane].bits, payload, (size_t)a) != 0 ||
            dec.path[lane].metric != 0.0) {
            snprintf(detail, sizeof(detail), "A %d E %d pbch %d L %d scale %d: error %d lane %d",
                     a, e, pbch, list, scale, dec.error, lane);
            ok = 0;
        }
    }
    if (ok && (sizes[1] < 20 || sizes[2] < 20)) {
        snprintf(detail, sizeof(detail), "no case at N = 32 or 64");
        ok = 0;
    }
    report("clean_loopback_all_sizes", ok, detail);
}

/* ----------------------------------------------------------------------------
 * Random soft bits: invariants and bounds
 * ---------------------------------------------------------------------------- */

static void check_random_invariants(void)
{
    static hfs_code_t    code;
    static hfs_decoder_t dec;
    int      soft[4096];
    double   lambda[HFS_N_MAX];
    uint16_t rnti[HFS_RNTI_ENTRIES];
    char     detail[160] = "";
    int      trial, index, lane, ok = 1;

    for (trial = 0; trial < 3000 && ok; trial++) {
        int a, e;
        int pbch = (int)draw(4) == 0;
        int list = 1 + (int)draw(HFS_L_LIMIT);
        int live = 0, target;

        draw_size(&a, &e);
        if (hfs_code_build(&code, a, e, pbch) < 0)
            continue;
        for (index = 0; index < HFS_RNTI_ENTRIES; index++)
            rnti[index] = (uint16_t)draw(65536);
        for (index = 0; index < e; index++)
            soft[index] = (int)draw(64) - 32;
        hfs_rate_fixed(&code, soft, lambda);
        hfs_decode(&dec, &code, lambda, list, 0xFFFFFFFFu, rnti, pbch, 1);

        target = dec.selections >= 4 ? list : (1 << dec.selections) < list ? 1 << dec.selections : list;
        for (lane = 0; lane < HFS_L_LIMIT; lane++) {
            live += dec.live[lane];
            if (lane >= list && dec.live[lane])
                ok = 0;
            if (dec.live[lane] && (dec.path[lane].metric < 0 || dec.path[lane].metric > 65535 ||
                                   dec.path[lane].metric != floor(dec.path[lane].metric)))
                ok = 0;
        }
        if (dec.error || live != target)
            ok = 0;
        for (index = 0; index < code.n; index++)
            if (fabs(lambda[index]) > 127)
                ok = 0;
        if (!ok)
            snprintf(detail, sizeof(detail), "A %d E %d pbch %d L %d: error %d live %d of %d",
                     a, e, pbch, list, dec.error, live, target);
    }
    report("random_decodes_keep_invariants", ok, detail);
}

/* ----------------------------------------------------------------------------
 * Ties: an all-zero channel
 * ---------------------------------------------------------------------------- */

/* Every metric ties, so lane 0 keeps bit 0 throughout and lane 1 is lane 0
 * with only the last selection's bit flipped. */
static void check_zero_channel_ties(void)
{
    static hfs_code_t    code;
    static hfs_decoder_t dec;
    double   lambda[HFS_N_MAX];
    uint16_t rnti[HFS_RNTI_ENTRIES];
    char     detail[160] = "";
    int      a, index, ok = 1;

    memset(rnti, 0, sizeof(rnti));
    for (index = 0; index < HFS_N_MAX; index++)
        lambda[index] = 0.0;
    for (a = 12; a <= HFS_A_MAX && ok; a += 8) {
        int differ = 0;

        hfs_code_build(&code, a, 864, 1);
        hfs_decode(&dec, &code, lambda, 2, 0, rnti, 1, 1);
        for (index = 0; index < dec.decided; index++) {
            if (dec.path[0].decided[index])
                ok = 0;
            differ += dec.path[0].decided[index] != dec.path[1].decided[index];
        }
        if (!dec.live[0] || !dec.live[1] || differ != 1 || dec.path[0].metric != 0.0 ||
            dec.path[1].metric != 0.0)
            ok = 0;
        if (!ok)
            snprintf(detail, sizeof(detail), "A %d: lanes differ in %d decisions", a, differ);
    }
    report("zero_channel_tie_order", ok, detail);
}

/* ----------------------------------------------------------------------------
 * Main
 * ---------------------------------------------------------------------------- */

int main(void)
{
    check_crc_rows();
    check_parity_order();
    check_subblock();
    check_port_sizes();
    check_rate_saturation();
    check_loopback();
    check_random_invariants();
    check_zero_channel_ties();

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
