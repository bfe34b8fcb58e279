/* ----------------------------------------------------------------------------
 * hfs_job.c : job files, search scan and record stream
 * ---------------------------------------------------------------------------- */

#define _POSIX_C_SOURCE 200809L

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

/* ----------------------------------------------------------------------------
 * Job state
 * ---------------------------------------------------------------------------- */

hfs_job_t *hfs_job_new(void)
{
    hfs_job_t *job = (hfs_job_t *)calloc(1, sizeof(*job));

    if (!job)
        return NULL;
    job->mode      = HFS_MODE_PDCCH;
    job->list_size = 1;
    job->budget    = 48;
    return job;
}

void hfs_job_free(hfs_job_t *job)
{
    if (!job)
        return;
    free(job->llr);
    free(job->beat);
    free(job->beat_last);
    free(job);
}

/* Values are kept as the JOB_CFG fields would hold them */
void hfs_job_set_cfg(hfs_job_t *job, int mode, int list_size, int budget)
{
    job->mode      = mode & 0x3;
    job->list_size = list_size & 0xF;
    job->budget    = budget & 0x3F;
}

void hfs_job_set_rnti(hfs_job_t *job, int entry, int value, int enable)
{
    if (entry < 0 || entry >= HFS_RNTI_ENTRIES)
        return;
    job->rnti[entry] = ((uint32_t)value & 0xFFFFu) | ((enable & 1) ? 1u << 16 : 0u);
}

/* A push into a full queue is refused, as the register would */
int hfs_job_push_desc(hfs_job_t *job, uint32_t word)
{
    if (job->desc_count >= HFS_QUEUE_DEPTH)
        return -1;
    job->desc[job->desc_count++] = word & HFS_DESC_MASK;
    return 0;
}

void hfs_job_push_llr(hfs_job_t *job, int llr)
{
    int value = llr & 0x3F;

    if (job->llr_count == job->llr_alloc) {
        int  size = job->llr_alloc ? 2 * job->llr_alloc : 4096;
        int *grown = (int *)realloc(job->llr, (size_t)size * sizeof(int));

        if (!grown)
            abort();
        job->llr       = grown;
        job->llr_alloc = size;
    }
    job->llr[job->llr_count++] = value >= 32 ? value - 64 : value;
}

/* ----------------------------------------------------------------------------
 * CORESET buffer
 * ---------------------------------------------------------------------------- */

int hfs_job_cce_count(const hfs_job_t *job)
{
    int beats = (job->llr_count + HFS_BEAT_LLRS - 1) / HFS_BEAT_LLRS;
    int count = HFS_BEAT_LLRS * beats / HFS_CCE_LLRS;

    return count > HFS_CCE_DEPTH ? HFS_CCE_DEPTH : count;
}

/* Beats past 432 are dropped and the last beat is padded with zeros */
int hfs_job_soft(const hfs_job_t *job, int index)
{
    if (index < 0 || index >= HFS_CORESET_LLRS || index >= job->llr_count)
        return 0;
    return job->llr[index];
}

/* ----------------------------------------------------------------------------
 * Job file
 * ---------------------------------------------------------------------------- */

static int parse_int(const char *token, int base, int *value)
{
    char *end;
    long  parsed;

    if (!token)
        return -1;
    parsed = strtol(token, &end, base);
    if (*end != '\0' || end == token)
        return -1;
    *value = (int)parsed;
    return 0;
}

#define PARSE_FAIL(...)                                                 \
    do {                                                                \
        if (error)                                                      \
            snprintf(error, error_size, __VA_ARGS__);                   \
        fclose(file);                                                   \
        free(line);                                                     \
        return -1;                                                      \
    } while (0)

int hfs_job_load(hfs_job_t *job, const char *path, char *error, size_t error_size)
{
    FILE   *file = fopen(path, "r");
    char   *line = NULL;
    size_t  line_alloc = 0;
    int     line_number = 0;
    int     remaining = 0;
    char   *token[8];
    int     tokens, value, entry, index, bit;

    if (!file) {
        if (error)
            snprintf(error, error_size, "%s: cannot open", path);
        return -1;
    }

    while (getline(&line, &line_alloc, file) >= 0) {
        char *hash = strchr(line, '#');
        char *cursor;

        line_number++;
        if (hash)
            *hash = '\0';

        /* LLR lines */
        if (remaining > 0) {
            for (cursor = strtok(line, " \t\r\n"); cursor; cursor = strtok(NULL, " \t\r\n")) {
                if (remaining == 0 || parse_int(cursor, 10, &value) != 0)
                    PARSE_FAIL("%s:%d: bad LLR", path, line_number);
                hfs_job_push_llr(job, value);
                remaining--;
            }
            continue;
        }

        tokens = 0;
        for (cursor = strtok(line, " \t\r\n"); cursor && tokens < 8; cursor = strtok(NULL, " \t\r\n"))
            token[tokens++] = cursor;
        if (tokens == 0)
            continue;
        for (index = tokens; index < 8; index++)
            token[index] = NULL;

        if (!strcmp(token[0], "mode") && tokens == 2) {
            if (!strcmp(token[1], "pdcch"))
                job->mode = HFS_MODE_PDCCH;
            else if (!strcmp(token[1], "pbch"))
                job->mode = HFS_MODE_PBCH;
            else
                PARSE_FAIL("%s:%d: bad mode", path, line_number);
        } else if (!strcmp(token[0], "list_size") && tokens == 2) {
            if (parse_int(token[1], 10, &value) != 0)
                PARSE_FAIL("%s:%d: bad list size", path, line_number);
            job->list_size = value & 0xF;
        } else if (!strcmp(token[0], "budget") && tokens == 2) {
            if (parse_int(token[1], 10, &value) != 0)
                PARSE_FAIL("%s:%d: bad budget", path, line_number);
            job->budget = value & 0x3F;
        } else if (!strcmp(token[0], "rnti") && tokens == 4) {
            int enable;

            if (parse_int(token[1], 10, &entry) != 0 || entry < 0 || entry >= HFS_RNTI_ENTRIES ||
                parse_int(token[2], 16, &value) != 0 || value < 0 || value > 0xFFFF ||
                parse_int(token[3], 10, &enable) != 0 || (enable != 0 && enable != 1))
                PARSE_FAIL("%s:%d: bad rnti line", path, line_number);
            hfs_job_set_rnti(job, entry, value, enable);
        } else if (!strcmp(token[0], "desc") && tokens == 5) {
            int field[4];

            for (index = 0; index < 4; index++)
                if (parse_int(token[index + 1], 10, &field[index]) != 0 || field[index] < 0)
                    PARSE_FAIL("%s:%d: bad desc line", path, line_number);
            hfs_job_push_desc(job, (uint32_t)(field[0] & 0x1F) | (uint32_t)(field[1] & 0x1F) << 8 |
                                   (uint32_t)(field[2] & 0xFF) << 16 | (uint32_t)(field[3] & 0x3) << 24);
        } else if (!strcmp(token[0], "truth") && tokens >= 3) {
            hfs_truth_t *truth;

            if (parse_int(token[1], 10, &index) != 0 || index < 0 || index >= HFS_QUEUE_DEPTH)
                PARSE_FAIL("%s:%d: bad truth index", path, line_number);
            truth = &job->truth[index];
            memset(truth, 0, sizeof(*truth));
            if (!strcmp(token[2], "found") && tokens == 5) {
                int count = (int)strlen(token[4]);

                if (parse_int(token[3], 16, &value) != 0 || count > HFS_A_MAX)
                    PARSE_FAIL("%s:%d: bad truth line", path, line_number);
                truth->kind  = HFS_TRUTH_FOUND;
                truth->rnti  = value;
                truth->count = count;
                for (bit = 0; bit < count; bit++) {
                    if (token[4][bit] != '0' && token[4][bit] != '1')
                        PARSE_FAIL("%s:%d: bad truth bits", path, line_number);
                    truth->bits[bit] = (uint8_t)(token[4][bit] - '0');
                }
            } else if (!strcmp(token[2], "absent") && tokens == 3) {
                truth->kind = HFS_TRUTH_ABSENT;
            } else if (!strcmp(token[2], "any") && tokens == 3) {
                truth->kind = HFS_TRUTH_ANY;
            } else {
                PARSE_FAIL("%s:%d: bad truth line", path, line_number);
            }
        } else if (!strcmp(token[0], "llr") && tokens == 2) {
            if (parse_int(token[1], 10, &remaining) != 0 || remaining < 0)
                PARSE_FAIL("%s:%d: bad llr count", path, line_number);
        } else {
            PARSE_FAIL("%s:%d: unknown line", path, line_number);
        }
    }

    if (remaining > 0)
        PARSE_FAIL("%s: %d LLRs missing", path, remaining);
    fclose(file);
    free(line);
    return 0;
}

/* ----------------------------------------------------------------------------
 * Record stream
 * ---------------------------------------------------------------------------- */

static void put_beat(hfs_job_t *job, uint64_t data, int last)
{
    if (job->beat_count == job->beat_alloc) {
        int       size = job->beat_alloc ? 2 * job->beat_alloc : 256;
        uint64_t *beat = (uint64_t *)realloc(job->beat, (size_t)size * sizeof(uint64_t));
        uint8_t  *flag;

        if (!beat)
            abort();
        job->beat = beat;
        flag = (uint8_t *)realloc(job->beat_last, (size_t)size);
        if (!flag)
            abort();
        job->beat_last  = flag;
        job->beat_alloc = size;
    }
    job->beat[job->beat_count]      = data;
    job->beat_last[job->beat_count] = (uint8_t)(last ? 1 : 0);
    job->beat_count++;
}

typedef struct {
    int             index;
    int             status;
    int             first_member;
    int             rnti_list;
    int             rnti_entry;
    int             pbch;
    int             payload;
    int             agg_level;
    int             first_cce;
    int             metric;
    const uint8_t  *bits;
} record_t;

static void put_record(hfs_job_t *job, const record_t *record)
{
    uint64_t header = 0;
    int      beats, beat, bit;

    header |= (uint64_t)(record->index & 0x3F);
    header |= (uint64_t)(record->status & 0x3) << 6;
    header |= (uint64_t)(record->first_member & 0x3F) << 8;
    header |= (uint64_t)(record->rnti_list & 0x3) << 14;
    header |= (uint64_t)(record->rnti_entry & 0x7) << 16;
    header |= (uint64_t)(record->pbch & 0x1) << 19;
    header |= (uint64_t)(record->payload & 0xFF) << 20;
    header |= (uint64_t)(record->agg_level & 0x1F) << 32;
    header |= (uint64_t)(record->first_cce & 0x1F) << 40;
    header |= (uint64_t)(record->metric & 0xFFFF) << 48;

    beats = record->status == HFS_FOUND ? (record->payload + 63) / 64 : 0;
    put_beat(job, header, beats == 0);
    for (beat = 0; beat < beats; beat++) {
        uint64_t data = 0;

        for (bit = 0; bit < 64 && 64 * beat + bit < record->payload; bit++)
            if (record->bits[64 * beat + bit])
                data |= 1ull << bit;
        put_beat(job, data, beat == beats - 1);
    }
    job->record_count++;
}

/* ----------------------------------------------------------------------------
 * Hypothesis decode
 * ---------------------------------------------------------------------------- */

static int decode_hypothesis(const hfs_job_t *job, hfs_decoder_t *dec, hfs_code_t *code,
                             double *lambda, int first_cce, int agg_level, int a,
                             uint32_t rnti_set, int pbch)
{
    int      soft[16 * HFS_CCE_LLRS];
    uint16_t value[HFS_RNTI_ENTRIES];
    int      e = pbch ? HFS_PBCH_E : HFS_CCE_LLRS * agg_level;
    int      offset = pbch ? 0 : HFS_CCE_LLRS * first_cce;
    int      index;

    if (hfs_code_build(code, a, e, pbch) < 0)
        return -1;
    for (index = 0; index < e; index++)
        soft[index] = hfs_job_soft(job, offset + index);
    hfs_rate_fixed(code, soft, lambda);
    for (index = 0; index < HFS_RNTI_ENTRIES; index++)
        value[index] = (uint16_t)(job->rnti[index] & 0xFFFFu);
    hfs_decode(dec, code, lambda, job->list_size, rnti_set, value, pbch, 1);
    return dec->error ? -1 : 0;
}

/* ----------------------------------------------------------------------------
 * Search
 * ---------------------------------------------------------------------------- */

static uint32_t list_entries(const hfs_job_t *job, int list)
{
    uint32_t entries = 0;
    int      entry;

    for (entry = HFS_RNTI_PER_LIST * list; entry < HFS_RNTI_PER_LIST * (list + 1); entry++)
        if (job->rnti[entry] & (1u << 16))
            entries |= 1u << entry;
    return entries;
}

static int desc_valid(const hfs_job_t *job, uint32_t word, int cce_count)
{
    int level = HFS_DESC_AGG(word);
    int a     = HFS_DESC_PAYLOAD(word);

    if (level != 1 && level != 2 && level != 4 && level != 8 && level != 16)
        return 0;
    if (a < HFS_A_MIN || a > HFS_A_MAX)
        return 0;
    if (HFS_DESC_FIRST_CCE(word) + level > cce_count)
        return 0;
    if (a + HFS_CRC_BITS > HFS_CCE_LLRS * level)
        return 0;
    return list_entries(job, HFS_DESC_LIST(word)) != 0;
}

static void member_record(hfs_job_t *job, const hfs_decoder_t *dec, int index, int first)
{
    uint32_t word = job->desc[index];
    int      list = HFS_DESC_LIST(word);
    uint32_t entries = list_entries(job, list);
    record_t record;
    int      lane = hfs_decode_winner(dec, entries);

    memset(&record, 0, sizeof(record));
    record.index        = index;
    record.first_member = first;
    record.rnti_list    = list;
    record.payload      = HFS_DESC_PAYLOAD(word);
    record.agg_level    = HFS_DESC_AGG(word);
    record.first_cce    = HFS_DESC_FIRST_CCE(word);
    record.status       = HFS_NOT_FOUND;
    if (lane >= 0) {
        uint32_t left = dec->path[lane].mask & entries;
        int      entry = 0;

        while (!(left & (1u << entry)))
            entry++;
        record.status     = HFS_FOUND;
        record.rnti_entry = entry - HFS_RNTI_PER_LIST * list;
        record.metric     = (int)dec->path[lane].metric;
        record.bits       = dec->path[lane].bits;
    }
    put_record(job, &record);
    if (index != first)
        job->cnt[HFS_CNT_DUPLICATE]++;
}

static void plain_record(hfs_job_t *job, int index, int status)
{
    uint32_t word = job->desc[index];
    record_t record;

    memset(&record, 0, sizeof(record));
    record.index        = index;
    record.status       = status;
    record.first_member = index;
    record.rnti_list    = HFS_DESC_LIST(word);
    record.payload      = HFS_DESC_PAYLOAD(word);
    record.agg_level    = HFS_DESC_AGG(word);
    record.first_cce    = HFS_DESC_FIRST_CCE(word);
    put_record(job, &record);
    job->cnt[status == HFS_SKIPPED ? HFS_CNT_SKIPPED : HFS_CNT_INVALID]++;
}

static int run_pdcch(hfs_job_t *job, int cce_count)
{
    static hfs_decoder_t dec;
    static hfs_code_t    code;
    double   lambda[HFS_N_MAX];
    uint8_t  valid[HFS_QUEUE_DEPTH];
    uint8_t  done[HFS_QUEUE_DEPTH];
    int      first[HFS_QUEUE_DEPTH];
    int      decoded = 0;
    int      index, other;

    /* Validity, then membership among valid descriptors */
    for (index = 0; index < job->desc_count; index++) {
        valid[index] = (uint8_t)desc_valid(job, job->desc[index], cce_count);
        done[index]  = 0;
        first[index] = index;
    }
    for (index = 0; index < job->desc_count; index++) {
        if (!valid[index])
            continue;
        for (other = 0; other < index; other++)
            if (valid[other] && (job->desc[other] & 0x00FF1F1Fu) == (job->desc[index] & 0x00FF1F1Fu)) {
                first[index] = first[other];
                break;
            }
    }

    /* Scan */
    for (index = 0; index < job->desc_count; index++) {
        uint32_t word = job->desc[index];
        uint32_t rnti_set = 0;

        if (!valid[index]) {
            plain_record(job, index, HFS_INVALID);
            continue;
        }
        if (first[index] != index) {
            if (!done[index])
                plain_record(job, index, HFS_SKIPPED);
            continue;
        }
        if (decoded >= job->budget) {
            plain_record(job, index, HFS_SKIPPED);
            continue;
        }

        for (other = index; other < job->desc_count; other++)
            if (valid[other] && first[other] == index)
                rnti_set |= list_entries(job, HFS_DESC_LIST(job->desc[other]));
        if (decode_hypothesis(job, &dec, &code, lambda, HFS_DESC_FIRST_CCE(word),
                              HFS_DESC_AGG(word), HFS_DESC_PAYLOAD(word), rnti_set, 0) < 0)
            return -2;
        decoded++;
        job->cnt[HFS_CNT_DECODED]++;
        for (other = index; other < job->desc_count; other++)
            if (valid[other] && first[other] == index) {
                member_record(job, &dec, other, index);
                done[other] = 1;
            }
    }
    return 0;
}

static int run_pbch(hfs_job_t *job, int cce_count)
{
    static hfs_decoder_t dec;
    static hfs_code_t    code;
    double   lambda[HFS_N_MAX];
    record_t record;
    int      lane;

    memset(&record, 0, sizeof(record));
    record.pbch      = 1;
    record.payload   = HFS_PBCH_A;
    record.agg_level = HFS_PBCH_AGG;

    if (cce_count < HFS_PBCH_CCES) {
        record.status = HFS_INVALID;
        put_record(job, &record);
        job->cnt[HFS_CNT_INVALID]++;
        return 0;
    }

    if (decode_hypothesis(job, &dec, &code, lambda, 0, HFS_PBCH_AGG, HFS_PBCH_A, 1u, 1) < 0)
        return -2;
    job->cnt[HFS_CNT_DECODED]++;
    lane = hfs_decode_winner(&dec, 1u);
    record.status = HFS_NOT_FOUND;
    if (lane >= 0) {
        record.status = HFS_FOUND;
        record.metric = (int)dec.path[lane].metric;
        record.bits   = dec.path[lane].bits;
    }
    put_record(job, &record);
    return 0;
}

int hfs_job_run(hfs_job_t *job, int l_max)
{
    int status;

    job->beat_count   = 0;
    job->record_count = 0;
    memset(job->cnt, 0, sizeof(job->cnt));

    /* START refusal */
    if (job->list_size < 1 || job->list_size > l_max || job->list_size > HFS_L_LIMIT)
        return -1;
    if (job->mode != HFS_MODE_PDCCH && job->mode != HFS_MODE_PBCH)
        return -1;
    if (job->mode == HFS_MODE_PBCH && job->desc_count > 0)
        return -1;

    job->cce_count = hfs_job_cce_count(job);
    if (job->mode == HFS_MODE_PBCH)
        status = run_pbch(job, job->cce_count);
    else
        status = run_pdcch(job, job->cce_count);
    if (status < 0) {
        fprintf(stderr, "hfs_model: decoder invariant failed\n");
        abort();
    }
    return job->beat_count;
}
