/* ----------------------------------------------------------------------------
 * hfs_model_dpi.c : DPI-C wrappers of the reference model
 * ---------------------------------------------------------------------------- */

#include <stdio.h>
#include <string.h>

#include "hfs_model.h"

/* ----------------------------------------------------------------------------
 * Prototypes
 * ---------------------------------------------------------------------------- */

/* Verilator compiles this file as C++, so the wrappers need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

int                hfs_model_new(void);
int                hfs_model_load(const char *path);
void               hfs_model_free(int h);
void               hfs_model_set_cfg(int h, int mode, int list_size, int budget);
void               hfs_model_set_rnti(int h, int entry, int value, int enable);
void               hfs_model_push_desc(int h, int word);
void               hfs_model_push_llr(int h, int llr);
int                hfs_model_mode(int h);
int                hfs_model_list_size(int h);
int                hfs_model_budget(int h);
int                hfs_model_rnti(int h, int entry);
int                hfs_model_desc_count(int h);
int                hfs_model_desc(int h, int i);
int                hfs_model_llr_count(int h);
int                hfs_model_llr(int h, int i);
int                hfs_model_truth_kind(int h, int i);
int                hfs_model_truth_rnti(int h, int i);
int                hfs_model_truth_bit(int h, int i, int bit_index);
int                hfs_model_run(int h, int l_max);
unsigned long long hfs_model_beat(int h, int j);
int                hfs_model_beat_last(int h, int j);
int                hfs_model_record_count(int h);
int                hfs_model_cnt(int h, int which);

int                hfs_model_code(int a, int e, int pbch);
int                hfs_model_code_rm_mode(void);
int                hfs_model_code_frozen(int pos);
int                hfs_model_code_pi(int k);
int                hfs_model_code_crc_init(void);
int                hfs_model_code_node_type(int stage, int index);
int                hfs_model_crc_row(int exponent);
void               hfs_model_rate(int h, int first_cce, int agg_level, int a, int pbch);
int                hfs_model_rate_llr(int pos);
void               hfs_model_chan_set(int pos, int llr);
void               hfs_model_decode(int h, int list_size, int rnti_set, int pbch);
int                hfs_model_out_stopped(void);
int                hfs_model_out_live(int lane);
int                hfs_model_out_mask(int lane);
int                hfs_model_out_metric(int lane);
int                hfs_model_out_bit(int lane, int i);
int                hfs_model_out_selections(void);

#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

static hfs_job_t    *jobs[HFS_MAX_JOBS];
static hfs_code_t    stage_code;
static int           stage_code_ok;
static double        stage_rate[HFS_N_MAX];
static double        stage_chan[HFS_N_MAX];
static hfs_decoder_t stage_dec;
static int           stage_dec_ok;

static hfs_job_t *job_of(int h)
{
    if (h < 0 || h >= HFS_MAX_JOBS || !jobs[h]) {
        fprintf(stderr, "hfs_model: bad job handle %d\n", h);
        return NULL;
    }
    return jobs[h];
}

static int lane_ok(int lane)
{
    return stage_dec_ok && lane >= 0 && lane < HFS_L_LIMIT && stage_dec.live[lane];
}

/* ----------------------------------------------------------------------------
 * Jobs
 * ---------------------------------------------------------------------------- */

int hfs_model_new(void)
{
    int h;

    for (h = 0; h < HFS_MAX_JOBS; h++)
        if (!jobs[h]) {
            jobs[h] = hfs_job_new();
            return jobs[h] ? h : -1;
        }
    fprintf(stderr, "hfs_model: more than %d jobs alive\n", HFS_MAX_JOBS);
    return -1;
}

int hfs_model_load(const char *path)
{
    char error[256];
    int  h = hfs_model_new();

    if (h < 0)
        return -1;
    if (hfs_job_load(jobs[h], path, error, sizeof(error)) != 0) {
        fprintf(stderr, "hfs_model: %s\n", error);
        hfs_model_free(h);
        return -1;
    }
    return h;
}

void hfs_model_free(int h)
{
    if (h < 0 || h >= HFS_MAX_JOBS)
        return;
    hfs_job_free(jobs[h]);
    jobs[h] = NULL;
}

void hfs_model_set_cfg(int h, int mode, int list_size, int budget)
{
    hfs_job_t *job = job_of(h);

    if (job)
        hfs_job_set_cfg(job, mode, list_size, budget);
}

void hfs_model_set_rnti(int h, int entry, int value, int enable)
{
    hfs_job_t *job = job_of(h);

    if (job)
        hfs_job_set_rnti(job, entry, value, enable);
}

void hfs_model_push_desc(int h, int word)
{
    hfs_job_t *job = job_of(h);

    if (job)
        hfs_job_push_desc(job, (uint32_t)word);
}

void hfs_model_push_llr(int h, int llr)
{
    hfs_job_t *job = job_of(h);

    if (job)
        hfs_job_push_llr(job, llr);
}

int hfs_model_mode(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->mode : -1;
}

int hfs_model_list_size(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->list_size : -1;
}

int hfs_model_budget(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->budget : -1;
}

int hfs_model_rnti(int h, int entry)
{
    hfs_job_t *job = job_of(h);

    if (!job || entry < 0 || entry >= HFS_RNTI_ENTRIES)
        return 0;
    return (int)job->rnti[entry];
}

int hfs_model_desc_count(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->desc_count : 0;
}

int hfs_model_desc(int h, int i)
{
    hfs_job_t *job = job_of(h);

    if (!job || i < 0 || i >= job->desc_count)
        return 0;
    return (int)job->desc[i];
}

int hfs_model_llr_count(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->llr_count : 0;
}

int hfs_model_llr(int h, int i)
{
    hfs_job_t *job = job_of(h);

    if (!job || i < 0 || i >= job->llr_count)
        return 0;
    return job->llr[i];
}

int hfs_model_truth_kind(int h, int i)
{
    hfs_job_t *job = job_of(h);

    if (!job || i < 0 || i >= HFS_QUEUE_DEPTH)
        return HFS_TRUTH_NONE;
    return job->truth[i].kind;
}

int hfs_model_truth_rnti(int h, int i)
{
    hfs_job_t *job = job_of(h);

    if (!job || i < 0 || i >= HFS_QUEUE_DEPTH)
        return 0;
    return job->truth[i].rnti;
}

int hfs_model_truth_bit(int h, int i, int bit_index)
{
    hfs_job_t *job = job_of(h);

    if (!job || i < 0 || i >= HFS_QUEUE_DEPTH || bit_index < 0 || bit_index >= job->truth[i].count)
        return 0;
    return job->truth[i].bits[bit_index];
}

int hfs_model_run(int h, int l_max)
{
    hfs_job_t *job = job_of(h);

    return job ? hfs_job_run(job, l_max) : -1;
}

unsigned long long hfs_model_beat(int h, int j)
{
    hfs_job_t *job = job_of(h);

    if (!job || j < 0 || j >= job->beat_count)
        return 0;
    return job->beat[j];
}

int hfs_model_beat_last(int h, int j)
{
    hfs_job_t *job = job_of(h);

    if (!job || j < 0 || j >= job->beat_count)
        return 0;
    return job->beat_last[j];
}

int hfs_model_record_count(int h)
{
    hfs_job_t *job = job_of(h);

    return job ? job->record_count : 0;
}

int hfs_model_cnt(int h, int which)
{
    hfs_job_t *job = job_of(h);

    if (!job || which < 0 || which > 3)
        return 0;
    return (int)job->cnt[which];
}

/* ----------------------------------------------------------------------------
 * Code construction
 * ---------------------------------------------------------------------------- */

int hfs_model_code(int a, int e, int pbch)
{
    int n_log2 = hfs_code_build(&stage_code, a, e, pbch);

    stage_code_ok = n_log2 >= 0;
    return n_log2;
}

int hfs_model_code_rm_mode(void)
{
    return stage_code_ok ? stage_code.rm_mode : -1;
}

int hfs_model_code_frozen(int pos)
{
    if (!stage_code_ok || pos < 0 || pos >= stage_code.n)
        return 1;
    return stage_code.frozen[pos];
}

int hfs_model_code_pi(int k)
{
    if (!stage_code_ok || k < 0 || k >= stage_code.k)
        return -1;
    return stage_code.pi[k];
}

int hfs_model_code_crc_init(void)
{
    return stage_code_ok ? (int)stage_code.crc_init : 0;
}

int hfs_model_code_node_type(int stage, int index)
{
    if (!stage_code_ok || stage < 0 || stage > stage_code.n_log2 || index < 0 ||
        index >= (stage_code.n >> stage))
        return HFS_NODE_MIXED;
    return stage_code.node[stage][index];
}

int hfs_model_crc_row(int exponent)
{
    return exponent < 0 ? 0 : (int)hfs_crc_row(exponent);
}

/* ----------------------------------------------------------------------------
 * Rate recovery
 * ---------------------------------------------------------------------------- */

void hfs_model_rate(int h, int first_cce, int agg_level, int a, int pbch)
{
    static hfs_code_t code;
    int        soft[HFS_CORESET_LLRS];
    hfs_job_t *job = job_of(h);
    int        e = pbch ? HFS_PBCH_E : HFS_CCE_LLRS * agg_level;
    int        offset = pbch ? 0 : HFS_CCE_LLRS * first_cce;
    int        index;

    memset(stage_rate, 0, sizeof(stage_rate));
    if (!job || e <= 0 || e > HFS_CORESET_LLRS || hfs_code_build(&code, a, e, pbch) < 0)
        return;
    for (index = 0; index < e; index++)
        soft[index] = hfs_job_soft(job, offset + index);
    hfs_rate_fixed(&code, soft, stage_rate);
}

int hfs_model_rate_llr(int pos)
{
    if (pos < 0 || pos >= HFS_N_MAX)
        return 0;
    return (int)stage_rate[pos];
}

/* ----------------------------------------------------------------------------
 * Decode
 * ---------------------------------------------------------------------------- */

void hfs_model_chan_set(int pos, int llr)
{
    if (pos >= 0 && pos < HFS_N_MAX)
        stage_chan[pos] = llr;
}

void hfs_model_decode(int h, int list_size, int rnti_set, int pbch)
{
    uint16_t   value[HFS_RNTI_ENTRIES];
    hfs_job_t *job = job_of(h);
    int        entry;

    stage_dec_ok = 0;
    if (!job || !stage_code_ok)
        return;
    for (entry = 0; entry < HFS_RNTI_ENTRIES; entry++)
        value[entry] = (uint16_t)(job->rnti[entry] & 0xFFFFu);
    hfs_decode(&stage_dec, &stage_code, stage_chan, list_size, (uint32_t)rnti_set, value, pbch, 1);
    stage_dec_ok = 1;
    if (stage_dec.error)
        fprintf(stderr, "hfs_model: decoder invariant failed\n");
}

int hfs_model_out_stopped(void)
{
    return stage_dec_ok ? stage_dec.stopped : 0;
}

int hfs_model_out_live(int lane)
{
    return lane_ok(lane);
}

int hfs_model_out_mask(int lane)
{
    return lane_ok(lane) ? (int)stage_dec.path[lane].mask : 0;
}

int hfs_model_out_metric(int lane)
{
    return lane_ok(lane) ? (int)stage_dec.path[lane].metric : 0;
}

int hfs_model_out_bit(int lane, int i)
{
    if (!lane_ok(lane) || i < 0 || i >= stage_code.a)
        return 0;
    return stage_dec.path[lane].bits[i];
}

int hfs_model_out_selections(void)
{
    return stage_dec_ok ? stage_dec.selections : 0;
}
