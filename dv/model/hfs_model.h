/* ----------------------------------------------------------------------------
 * hfs_model.h : Heifer-SCL bit-true reference model
 * ---------------------------------------------------------------------------- */

#ifndef HFS_MODEL_H
#define HFS_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Sizes
 * ---------------------------------------------------------------------------- */

#define HFS_N_LOG2_MIN     5
#define HFS_N_LOG2_MAX     9
#define HFS_N_MAX          512
#define HFS_L_LIMIT        8
#define HFS_CRC_BITS       24
#define HFS_A_MAX          140
#define HFS_K_MAX          164
#define HFS_PI_MAX_SIZE    164
#define HFS_CRC_EXP_MAX    (HFS_A_MAX + 47)
#define HFS_LLR_MAX        127
#define HFS_LLR_IN_MIN     (-32)
#define HFS_LLR_IN_MAX     31
#define HFS_FIXED_SHORTENED 127.0
#define HFS_FLOAT_SHORTENED 1.0e6

#define HFS_CCE_LLRS       108
#define HFS_CCE_DEPTH      32
#define HFS_BEAT_LLRS      8
#define HFS_STORED_BEATS   (HFS_CCE_LLRS * HFS_CCE_DEPTH / HFS_BEAT_LLRS)
#define HFS_CORESET_LLRS   (HFS_CCE_LLRS * HFS_CCE_DEPTH)
#define HFS_QUEUE_DEPTH    48
#define HFS_RNTI_ENTRIES   32
#define HFS_RNTI_LISTS     4
#define HFS_RNTI_PER_LIST  8
#define HFS_A_MIN          12
#define HFS_PBCH_A         32
#define HFS_PBCH_E         864
#define HFS_PBCH_CCES      8
#define HFS_PBCH_AGG       8
#define HFS_MAX_JOBS       64

enum hfs_rm_mode { HFS_RM_REPETITION = 0, HFS_RM_PUNCTURING = 1, HFS_RM_SHORTENING = 2 };
enum hfs_node    { HFS_NODE_MIXED = 0, HFS_NODE_RATE0 = 1, HFS_NODE_RATE1 = 2 };
enum hfs_leaf    { HFS_LEAF_FROZEN = 0, HFS_LEAF_PAYLOAD = 1, HFS_LEAF_PARITY = 2 };
enum hfs_mode    { HFS_MODE_PDCCH = 0, HFS_MODE_PBCH = 1 };
enum hfs_status  { HFS_FOUND = 0, HFS_NOT_FOUND = 1, HFS_SKIPPED = 2, HFS_INVALID = 3 };
enum hfs_truth   { HFS_TRUTH_NONE = 0, HFS_TRUTH_FOUND = 1, HFS_TRUTH_ABSENT = 2, HFS_TRUTH_ANY = 3 };
enum hfs_counter { HFS_CNT_DECODED = 0, HFS_CNT_DUPLICATE = 1, HFS_CNT_SKIPPED = 2, HFS_CNT_INVALID = 3 };

/* ----------------------------------------------------------------------------
 * Code construction
 * ---------------------------------------------------------------------------- */

/* CRC vectors are 24-bit integers with bit p the coefficient of x^p, so
 * element j of the specification's vectors is bit 23 - j. */
typedef struct {
    int      a;
    int      k;
    int      e;
    int      pbch;
    int      n_log2;
    int      n;
    int      rm_mode;
    uint8_t  frozen[HFS_N_MAX];
    uint8_t  leaf[HFS_N_MAX];                     /* enum hfs_leaf */
    int16_t  leaf_index[HFS_N_MAX];               /* information index k, or -1 */
    int16_t  info_pos[HFS_K_MAX];
    int16_t  pi[HFS_K_MAX];
    uint32_t crc_init;
    uint32_t payload_row[HFS_A_MAX];              /* r(A + 23 - i) of payload bit i */
    uint8_t  node[HFS_N_LOG2_MAX + 1][HFS_N_MAX]; /* enum hfs_node by (stage, index) */
} hfs_code_t;

int      hfs_code_build(hfs_code_t *code, int a, int e, int pbch);
int      hfs_mother_log2(int k, int e);
int      hfs_rm_mode_of(int k, int e, int n);
int      hfs_subblock_index(int m, int n);
uint32_t hfs_crc_row(int exponent);

/* ----------------------------------------------------------------------------
 * Rate recovery
 * ---------------------------------------------------------------------------- */

/* Fixed: soft bits are sign-extended input LLRs, lambda ends in -127..127.
 * Float: no saturation, shortened positions get HFS_FLOAT_SHORTENED. */
void hfs_rate_fixed(const hfs_code_t *code, const int *soft, double *lambda);
void hfs_rate_float(const hfs_code_t *code, const double *soft, double *lambda);

/* ----------------------------------------------------------------------------
 * List decoder
 * ---------------------------------------------------------------------------- */

/* LLRs and metrics are held as doubles in both precisions. In fixed mode
 * every value is an integer below 2^17, so the arithmetic is exact and the
 * saturation of section 11.9 is applied explicitly. */
typedef struct {
    double   alpha[HFS_N_MAX];    /* stage s < n at offset 2^s */
    uint8_t  beta[HFS_N_MAX];     /* partial sums, in place by leaf index */
    double   metric;
    uint32_t mask;
    uint32_t crc;
    uint8_t  bits[HFS_A_MAX];
    uint8_t  decided[HFS_K_MAX];  /* decided bit by information index */
    int16_t  fork[16];
} hfs_path_t;

typedef struct {
    const hfs_code_t *code;
    const double     *lambda;
    int               list_size;
    int               pbch;
    int               quantised;
    uint16_t          rnti[HFS_RNTI_ENTRIES];
    hfs_path_t        path[HFS_L_LIMIT];
    uint8_t           live[HFS_L_LIMIT];
    int               stopped;
    int               selections;
    int               decided;        /* information leaves handled so far */
    int               error;          /* an invariant failed */
} hfs_decoder_t;

/* rnti_set is the initial survivor mask (PBCH starts at 1). With quantised
 * zero the same walk runs in double precision for the link-level comparison:
 * no saturation, soft bits from hfs_rate_float. */
void hfs_decode(hfs_decoder_t *dec, const hfs_code_t *code, const double *lambda,
                int list_size, uint32_t rnti_set, const uint16_t *rnti_value,
                int pbch, int quantised);

/* Lane of the winner among live paths whose mask meets entries, or -1 */
int  hfs_decode_winner(const hfs_decoder_t *dec, uint32_t entries);

/* ----------------------------------------------------------------------------
 * Jobs
 * ---------------------------------------------------------------------------- */

typedef struct {
    int     kind;                 /* enum hfs_truth */
    int     rnti;
    int     count;
    uint8_t bits[HFS_A_MAX];
} hfs_truth_t;

typedef struct {
    int         mode;
    int         list_size;
    int         budget;
    uint32_t    rnti[HFS_RNTI_ENTRIES];   /* value | enable << 16 */
    uint32_t    desc[HFS_QUEUE_DEPTH];    /* DESC_PUSH fields as stored */
    int         desc_count;
    int        *llr;
    int         llr_count;
    int         llr_alloc;
    hfs_truth_t truth[HFS_QUEUE_DEPTH];

    uint64_t   *beat;
    uint8_t    *beat_last;
    int         beat_count;
    int         beat_alloc;
    int         record_count;
    uint32_t    cnt[4];
    int         cce_count;
} hfs_job_t;

hfs_job_t *hfs_job_new(void);
void       hfs_job_free(hfs_job_t *job);
int        hfs_job_load(hfs_job_t *job, const char *path, char *error, size_t error_size);
void       hfs_job_set_cfg(hfs_job_t *job, int mode, int list_size, int budget);
void       hfs_job_set_rnti(hfs_job_t *job, int entry, int value, int enable);
int        hfs_job_push_desc(hfs_job_t *job, uint32_t word);
void       hfs_job_push_llr(hfs_job_t *job, int llr);

/* CORESET as stored: count of loaded CCEs, and soft bit i (zero past the stream) */
int        hfs_job_cce_count(const hfs_job_t *job);
int        hfs_job_soft(const hfs_job_t *job, int index);

/* Returns the beat count, or -1 when START would be refused */
int        hfs_job_run(hfs_job_t *job, int l_max);

/* Descriptor fields */
#define HFS_DESC_FIRST_CCE(w)  ((int)((w) & 0x1Fu))
#define HFS_DESC_AGG(w)        ((int)(((w) >> 8) & 0x1Fu))
#define HFS_DESC_PAYLOAD(w)    ((int)(((w) >> 16) & 0xFFu))
#define HFS_DESC_LIST(w)       ((int)(((w) >> 24) & 0x3u))
#define HFS_DESC_MASK          0x03FF1F1Fu

#ifdef __cplusplus
}
#endif

#endif
