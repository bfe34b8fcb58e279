/* ----------------------------------------------------------------------------
 * hfs_demod_cli.c : command-line driver of the demodulator model
 * ---------------------------------------------------------------------------- */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_demod_model.h"

#define MAX_IMAGES 64

enum precision { PRECISION_BIT = 0, PRECISION_FLOAT = 1, PRECISION_PERFECT = 2 };

typedef struct {
    int level;
    int rnti;
    int n_id;
} image_request_t;

static hfs_dm_model_t model;
static hfs_dm_truth_t truth;
static uint64_t       beats[HFS_DM_MAX_BEATS + 1];
static int8_t         llr[HFS_DM_MAX_LLRS];
static double         llr_float[HFS_DM_MAX_LLRS];
static uint64_t       out_beats[HFS_DM_MAX_OUT_BEATS];

/* ----------------------------------------------------------------------------
 * Usage
 * ---------------------------------------------------------------------------- */

static int usage(void)
{
    fprintf(stderr,
            "usage: hfs_demod_cli -c MAP_LO,MAP_HI,CORESET,POSITION,SCRAMBLE,DEMOD,FALLBACK\n"
            "                     (-i BEAT_FILE | -g SEED,SNR_CENTI_DB,CHANNEL,AMPLITUDE)\n"
            "                     [-w BEAT_FILE] [-t TRUTH_FILE] [-m bit|float|perfect] [-q]\n"
            "                     [-l LEVEL,RNTI,N_ID]... [-x] [-s ls|hest|chan|z|store|owner]\n");
    return 2;
}

/* ----------------------------------------------------------------------------
 * Files
 * ---------------------------------------------------------------------------- */

static int parse_list(const char *text, unsigned long long *values, int count)
{
    char *end;
    int   i;

    for (i = 0; i < count; i++) {
        values[i] = strtoull(text, &end, 0);
        if (end == text)
            return -1;
        text = end;
        if (i + 1 < count) {
            if (*text != ',')
                return -1;
            text++;
        }
    }
    return *text ? -1 : 0;
}

/* One hexadecimal beat a line; blank lines and lines from '#' are skipped */
static int read_beats(const char *path)
{
    FILE *file = strcmp(path, "-") ? fopen(path, "r") : stdin;
    char  line[256];
    int   count = 0;

    if (!file) {
        fprintf(stderr, "hfs_demod_cli: cannot open %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        char *text = line;

        while (*text == ' ' || *text == '\t')
            text++;
        if (*text == '#' || *text == '\n' || *text == '\0')
            continue;
        if (count > HFS_DM_MAX_BEATS)
            break;
        beats[count++] = strtoull(text, NULL, 16);
    }
    if (file != stdin)
        fclose(file);
    return count;
}

/* First the noise variance, then h_i h_q by antenna, RB and subcarrier */
static int read_truth(const char *path, const hfs_dm_cfg_t *cfg)
{
    FILE *file = fopen(path, "r");
    int   a, rb, k;

    if (!file || fscanf(file, "%lf", &truth.sigma2) != 1) {
        fprintf(stderr, "hfs_demod_cli: cannot read %s\n", path);
        if (file)
            fclose(file);
        return -1;
    }
    for (a = 0; a < cfg->antennas; a++)
        for (rb = 0; rb < cfg->n_rb; rb++)
            for (k = 0; k < HFS_DM_SUBCARRIERS; k++)
                if (fscanf(file, "%lf %lf", &truth.h[a][rb][k].i, &truth.h[a][rb][k].q) != 2) {
                    fprintf(stderr, "hfs_demod_cli: %s is short\n", path);
                    fclose(file);
                    return -1;
                }
    fclose(file);
    return 0;
}

static int write_load(const char *path, int count)
{
    FILE *file = fopen(path, "w");
    int   a, rb, k, beat;

    if (!file) {
        fprintf(stderr, "hfs_demod_cli: cannot write %s\n", path);
        return -1;
    }
    for (beat = 0; beat < count; beat++)
        fprintf(file, "%016llx\n", (unsigned long long)beats[beat]);
    fclose(file);

    /* The true channel goes alongside, in the form -t reads */
    {
        char  name[1024];
        FILE *side;

        snprintf(name, sizeof(name), "%s.truth", path);
        side = fopen(name, "w");
        if (!side)
            return -1;
        fprintf(side, "%.17g\n", truth.sigma2);
        for (a = 0; a < model.cfg.antennas; a++)
            for (rb = 0; rb < model.cfg.n_rb; rb++)
                for (k = 0; k < HFS_DM_SUBCARRIERS; k++)
                    fprintf(side, "%.17g %.17g\n", truth.h[a][rb][k].i, truth.h[a][rb][k].q);
        fclose(side);
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Stage dumps
 * ---------------------------------------------------------------------------- */

static int dump_stage(const char *stage)
{
    const hfs_dm_cfg_t *cfg = &model.cfg;
    int                 a, rb, l, k, reg, i;

    if (!strcmp(stage, "ls")) {
        for (a = 0; a < cfg->antennas; a++)
            for (rb = 0; rb < cfg->n_rb; rb++)
                for (l = 0; l < cfg->duration; l++)
                    for (k = 0; k < HFS_DM_PILOTS; k++)
                        printf("ls %d %d %d %d %d %d\n", a, rb, l, k, model.ls[a][rb][l][k].i,
                               model.ls[a][rb][l][k].q);
    } else if (!strcmp(stage, "hest")) {
        for (a = 0; a < cfg->antennas; a++)
            for (rb = 0; rb < cfg->n_rb; rb++)
                for (k = 0; k < HFS_DM_PILOTS; k++)
                    printf("hest %d %d %d %d %d\n", a, rb, k, model.hest[a][rb][k].i,
                           model.hest[a][rb][k].q);
    } else if (!strcmp(stage, "chan")) {
        for (a = 0; a < cfg->antennas; a++)
            for (rb = 0; rb < cfg->n_rb; rb++)
                for (k = 0; k < HFS_DM_SUBCARRIERS; k++)
                    printf("chan %d %d %d %d %d\n", a, rb, k, model.chan[a][rb][k].i,
                           model.chan[a][rb][k].q);
    } else if (!strcmp(stage, "z")) {
        for (reg = 0; reg < cfg->n_reg; reg++)
            for (i = 0; i < HFS_DM_DATA_RES; i++)
                printf("z %d %d %lld %lld\n", reg, i, (long long)model.z[reg][i].i,
                       (long long)model.z[reg][i].q);
    } else if (!strcmp(stage, "store")) {
        for (reg = 0; reg < cfg->n_reg; reg++) {
            printf("store %d %d", reg, model.exponent[reg]);
            for (i = 0; i < HFS_DM_DATA_RES; i++)
                printf(" %d %d", model.mant[reg][i][0], model.mant[reg][i][1]);
            printf("\n");
        }
    } else if (!strcmp(stage, "owner")) {
        for (i = 0; i < cfg->n_bundles; i++)
            printf("owner %d %d\n", i, model.owner[i]);
    } else {
        fprintf(stderr, "hfs_demod_cli: no stage %s\n", stage);
        return -1;
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Main
 * ---------------------------------------------------------------------------- */

int main(int argc, char **argv)
{
    unsigned long long values[HFS_DM_REGS];
    uint32_t           regs[HFS_DM_REGS];
    image_request_t    images[MAX_IMAGES];
    const char        *load_path = NULL, *write_path = NULL, *truth_path = NULL, *stage = NULL;
    unsigned long long stimulus[4];
    int                have_cfg = 0, have_stimulus = 0, precision = PRECISION_BIT;
    int                quantise = 0, per_llr = 0, image_count = 0;
    int                arg, i, count, illegal, flags, total, beat;

    for (arg = 1; arg < argc; arg++) {
        const char *option = argv[arg];
        const char *value  = arg + 1 < argc ? argv[arg + 1] : NULL;

        if (!strcmp(option, "-q")) {
            quantise = 1;
            continue;
        }
        if (!strcmp(option, "-x")) {
            per_llr = 1;
            continue;
        }
        if (!value)
            return usage();
        arg++;
        if (!strcmp(option, "-c")) {
            if (parse_list(value, values, HFS_DM_REGS))
                return usage();
            for (i = 0; i < HFS_DM_REGS; i++)
                regs[i] = (uint32_t)values[i];
            have_cfg = 1;
        } else if (!strcmp(option, "-i")) {
            load_path = value;
        } else if (!strcmp(option, "-g")) {
            if (parse_list(value, stimulus, 4))
                return usage();
            have_stimulus = 1;
        } else if (!strcmp(option, "-w")) {
            write_path = value;
        } else if (!strcmp(option, "-t")) {
            truth_path = value;
        } else if (!strcmp(option, "-s")) {
            stage = value;
        } else if (!strcmp(option, "-m")) {
            if (!strcmp(value, "bit"))
                precision = PRECISION_BIT;
            else if (!strcmp(value, "float"))
                precision = PRECISION_FLOAT;
            else if (!strcmp(value, "perfect"))
                precision = PRECISION_PERFECT;
            else
                return usage();
        } else if (!strcmp(option, "-l")) {
            unsigned long long fields[3];

            if (image_count == MAX_IMAGES || parse_list(value, fields, 3))
                return usage();
            images[image_count].level = (int)fields[0];
            images[image_count].rnti  = (int)fields[1];
            images[image_count].n_id  = (int)fields[2];
            image_count++;
        } else {
            return usage();
        }
    }
    if (!have_cfg || have_stimulus == (load_path != NULL))
        return usage();

    /* Configuration */
    illegal = hfs_dm_setup(&model, regs);
    if (illegal) {
        printf("refused 0x%03x\n", illegal);
        return 3;
    }
    printf("beats %d\ncces %d\n", model.cfg.beats, model.cfg.n_cce);

    /* Load */
    if (have_stimulus) {
        count = hfs_dm_make_load(&model.cfg, stimulus[0], (int)stimulus[1], (int)stimulus[2],
                                 (int)stimulus[3], beats, &truth);
        if (write_path && write_load(write_path, count))
            return 1;
    } else {
        count = read_beats(load_path);
        if (count < 0)
            return 1;
        if (truth_path && read_truth(truth_path, &model.cfg))
            return 1;
    }
    if (count != model.cfg.beats) {
        fprintf(stderr, "hfs_demod_cli: %d beats, the configuration needs %d\n", count,
                model.cfg.beats);
        return 1;
    }
    if (precision == PRECISION_PERFECT && !have_stimulus && !truth_path) {
        fprintf(stderr, "hfs_demod_cli: perfect knowledge needs -g or -t\n");
        return 1;
    }

    flags = hfs_dm_run(&model, beats);
    printf("flags %d\nenergy %llu\nweight %u\npower %llu\npilots %d\ngain %d\nshift %d\n", flags,
           (unsigned long long)model.energy, model.weight, (unsigned long long)model.power,
           model.pilot_count, model.gain, model.gain_shift);
    if (precision != PRECISION_BIT) {
        hfs_dm_run_float(&model, beats, precision == PRECISION_PERFECT ? &truth : NULL);
        printf("sigma2 %.17g\n", model.sigma2_float);
    }
    if (stage && dump_stage(stage))
        return 1;

    /* Images */
    for (i = 0; i < image_count; i++) {
        if (precision == PRECISION_BIT)
            total = hfs_dm_image(&model, images[i].level, images[i].rnti, images[i].n_id, llr);
        else
            total = hfs_dm_image_float(&model, images[i].level, images[i].rnti, images[i].n_id,
                                       quantise, llr_float);
        if (total < 0) {
            printf("image %d %d %d none\n", images[i].level, images[i].rnti, images[i].n_id);
            continue;
        }
        if (precision != PRECISION_BIT) {
            printf("image %d %d %d %d\n", images[i].level, images[i].rnti, images[i].n_id, total);
            for (beat = 0; beat < total; beat++)
                printf("%.17g\n", llr_float[beat]);
        } else if (per_llr) {
            printf("image %d %d %d %d\n", images[i].level, images[i].rnti, images[i].n_id, total);
            for (beat = 0; beat < total; beat++)
                printf("%d\n", llr[beat]);
        } else {
            count = hfs_dm_pack(llr, total, out_beats);
            printf("image %d %d %d %d\n", images[i].level, images[i].rnti, images[i].n_id, count);
            for (beat = 0; beat < count; beat++)
                printf("%012llx\n", (unsigned long long)out_beats[beat]);
        }
    }
    return 0;
}
