/* ----------------------------------------------------------------------------
 * hfs_model_cli.c : command-line driver of the reference model
 * ---------------------------------------------------------------------------- */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

/* ----------------------------------------------------------------------------
 * Usage
 * ---------------------------------------------------------------------------- */

static int usage(void)
{
    fprintf(stderr,
            "usage: hfs_model_cli [-l L_MAX] [-c] JOB_FILE\n"
            "       hfs_model_cli -code A E PBCH\n"
            "       hfs_model_cli -batch FRAME_FILE\n");
    return 2;
}

/* ----------------------------------------------------------------------------
 * Job: record stream, one beat a line
 * ---------------------------------------------------------------------------- */

static int run_job(const char *path, int l_max, int counters)
{
    char       error[256];
    hfs_job_t *job = hfs_job_new();
    int        beats, beat;

    if (!job)
        return 1;
    if (hfs_job_load(job, path, error, sizeof(error)) != 0) {
        fprintf(stderr, "hfs_model_cli: %s\n", error);
        hfs_job_free(job);
        return 1;
    }
    beats = hfs_job_run(job, l_max);
    if (beats < 0) {
        fprintf(stderr, "hfs_model_cli: START refused for this configuration\n");
        hfs_job_free(job);
        return 3;
    }
    for (beat = 0; beat < beats; beat++)
        printf("%016llx%s\n", (unsigned long long)job->beat[beat], job->beat_last[beat] ? " L" : "");
    if (counters)
        printf("# counters %u %u %u %u records %d cce %d\n", job->cnt[HFS_CNT_DECODED],
               job->cnt[HFS_CNT_DUPLICATE], job->cnt[HFS_CNT_SKIPPED], job->cnt[HFS_CNT_INVALID],
               job->record_count, job->cce_count);
    hfs_job_free(job);
    return 0;
}

/* ----------------------------------------------------------------------------
 * Code construction dump
 * ---------------------------------------------------------------------------- */

static int dump_code(int a, int e, int pbch)
{
    static hfs_code_t code;
    int index;

    if (hfs_code_build(&code, a, e, pbch) < 0) {
        printf("none\n");
        return 0;
    }
    printf("n_log2 %d\nrm_mode %d\ncrc_init %06x\ninfo", code.n_log2, code.rm_mode,
           (unsigned)code.crc_init);
    for (index = 0; index < code.k; index++)
        printf(" %d", code.info_pos[index]);
    printf("\npi");
    for (index = 0; index < code.k; index++)
        printf(" %d", code.pi[index]);
    printf("\nsubblock");
    for (index = 0; index < code.n; index++)
        printf(" %d", hfs_subblock_index(index, code.n));
    printf("\n");
    return 0;
}

/* ----------------------------------------------------------------------------
 * Batch of single decodes
 * ---------------------------------------------------------------------------- */

/* Each frame is a header line
 *   frame fixed|float A E PBCH LIST_SIZE RNTI_HEX soft|chan COUNT
 * and COUNT values: soft bits (rate recovery in the frame's precision) or N
 * channel LLRs. RNTI entry 0 holds RNTI_HEX and is the only one enabled.
 * Each frame prints one line:
 *   STOPPED FOUND METRIC SELECTIONS DECIDED PAYLOAD LANE0_DECISIONS */
static int run_batch(const char *path)
{
    static hfs_code_t    code;
    static hfs_decoder_t dec;
    static double        values[16384];
    double               lambda[HFS_N_MAX];
    uint16_t             rnti[HFS_RNTI_ENTRIES];
    FILE                *file = strcmp(path, "-") ? fopen(path, "r") : stdin;
    char                 precision[16], kind[16];
    unsigned             rnti_value;
    int                  a, e, pbch, list_size, count, index, lane;

    if (!file) {
        fprintf(stderr, "hfs_model_cli: cannot open %s\n", path);
        return 1;
    }
    while (fscanf(file, " frame %15s %d %d %d %d %x %15s %d", precision, &a, &e, &pbch,
                  &list_size, &rnti_value, kind, &count) == 8) {
        int quantised = !strcmp(precision, "fixed");

        if (count < 0 || count > 16384 || hfs_code_build(&code, a, e, pbch) < 0) {
            fprintf(stderr, "hfs_model_cli: bad frame\n");
            return 1;
        }
        for (index = 0; index < count; index++)
            if (fscanf(file, "%lf", &values[index]) != 1) {
                fprintf(stderr, "hfs_model_cli: short frame\n");
                return 1;
            }

        if (!strcmp(kind, "chan")) {
            if (count != code.n) {
                fprintf(stderr, "hfs_model_cli: frame needs %d channel LLRs\n", code.n);
                return 1;
            }
            memcpy(lambda, values, sizeof(double) * (size_t)code.n);
        } else if (count != e) {
            fprintf(stderr, "hfs_model_cli: frame needs %d soft bits\n", e);
            return 1;
        } else if (quantised) {
            int soft[16384];

            for (index = 0; index < e; index++) {
                int raw = (int)values[index] & 0x3F;

                soft[index] = raw >= 32 ? raw - 64 : raw;
            }
            hfs_rate_fixed(&code, soft, lambda);
        } else {
            hfs_rate_float(&code, values, lambda);
        }

        memset(rnti, 0, sizeof(rnti));
        rnti[0] = (uint16_t)rnti_value;
        hfs_decode(&dec, &code, lambda, list_size, 1u, rnti, pbch, quantised);
        if (dec.error) {
            fprintf(stderr, "hfs_model_cli: decoder invariant failed\n");
            return 1;
        }

        lane = hfs_decode_winner(&dec, 1u);
        printf("%d %d %.17g %d %d ", dec.stopped, lane >= 0, lane >= 0 ? dec.path[lane].metric : 0.0,
               dec.selections, dec.decided);
        if (lane >= 0)
            for (index = 0; index < a; index++)
                putchar('0' + dec.path[lane].bits[index]);
        else
            putchar('-');
        putchar(' ');
        for (index = 0; index < dec.decided; index++)
            putchar('0' + dec.path[0].decided[index]);
        if (dec.decided == 0)
            putchar('-');
        putchar('\n');
    }
    if (file != stdin)
        fclose(file);
    return 0;
}

/* ----------------------------------------------------------------------------
 * Main
 * ---------------------------------------------------------------------------- */

int main(int argc, char **argv)
{
    int l_max = HFS_L_LIMIT;
    int counters = 0;
    int arg = 1;

    if (argc >= 5 && !strcmp(argv[1], "-code"))
        return dump_code(atoi(argv[2]), atoi(argv[3]), atoi(argv[4]));
    if (argc == 3 && !strcmp(argv[1], "-batch"))
        return run_batch(argv[2]);

    while (arg < argc - 1) {
        if (!strcmp(argv[arg], "-l") && arg + 1 < argc - 1) {
            l_max = atoi(argv[arg + 1]);
            arg += 2;
        } else if (!strcmp(argv[arg], "-c")) {
            counters = 1;
            arg++;
        } else {
            return usage();
        }
    }
    if (arg != argc - 1)
        return usage();
    return run_job(argv[arg], l_max, counters);
}
