// ----------------------------------------------------------------------------
// hfs_pkg.sv : shared widths, enums and layouts
// ----------------------------------------------------------------------------

package hfs_pkg;

  // ==========================================================================
  // Soft bits
  // ==========================================================================

  localparam int LLR_IN_W = 6;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int LLRS_PER_BEAT = 8;
  localparam int IN_BEAT_W = LLRS_PER_BEAT * LLR_IN_W;
  localparam int OUT_BEAT_W = 64;

  // ==========================================================================
  // CORESET buffer
  // ==========================================================================

  localparam int LLRS_PER_CCE = 108;
  localparam int CCE_DEPTH = 32;
  localparam int CCE_COUNT_W = 6;
  localparam int CORESET_LLRS = LLRS_PER_CCE * CCE_DEPTH;
  localparam int MAX_BEATS = CORESET_LLRS / LLRS_PER_BEAT;
  localparam int ROW_LLRS = 16;
  localparam int QUAD_LLRS = 4;
  localparam int CCE_QUADS = CORESET_LLRS / QUAD_LLRS;
  localparam int CCE_QUAD_W = 10;

  // ==========================================================================
  // Bank array
  // ==========================================================================
  // Sixteen trios of three register-file macros. Rows 0 to 14 hold LLR stages,
  // rows 15 to 31 the CORESET store, one 16-soft-bit row per trio row.

  localparam int MACRO_ROWS = 32;
  localparam int MACRO_ROW_W = 5;
  localparam int MACRO_BITS = 46;
  localparam int TRIO_MACROS = 3;
  localparam int TRIO_BITS = TRIO_MACROS * MACRO_BITS;
  localparam int TRIOS = 16;
  localparam int TRIO_W = 4;
  localparam int LLR_ROWS = 15;
  localparam int LLR_ROW_W = 4;
  localparam int STORE_BASE_ROW = LLR_ROWS;
  localparam int STORE_ROWS = CORESET_LLRS / ROW_LLRS;
  localparam int STORE_ROW_W = 8;
  localparam int STORE_ROW_BITS = ROW_LLRS * LLR_IN_W;

  // ==========================================================================
  // Code parameters
  // ==========================================================================

  localparam int N_LOG2_MIN = 5;
  localparam int N_LOG2_MAX = 9;
  localparam int N_LOG2_W = 4;
  localparam int N_MAX = 1 << N_LOG2_MAX;
  localparam int POS_W = N_LOG2_MAX;
  localparam int NODE_W = N_LOG2_MAX;
  localparam int STAGE_W = 4;
  localparam int A_MIN = 12;
  localparam int A_MAX = 140;
  localparam int A_W = 8;
  localparam int CRC_W = 24;
  localparam int K_MAX = A_MAX + CRC_W;
  localparam int K_W = 8;
  localparam int E_W = 11;
  localparam int PI_W = 8;
  localparam int CRC_ROWS = K_MAX;
  localparam int SUBBLOCKS = 32;

  localparam int PBCH_A = 32;
  localparam int PBCH_K = PBCH_A + CRC_W;
  localparam int PBCH_E = 864;
  localparam int PBCH_CCES = 8;

  // ==========================================================================
  // Descriptors, RNTI table, records
  // ==========================================================================

  localparam int QUEUE_DEPTH = 48;
  localparam int DESC_IDX_W = 6;
  localparam int RNTI_ENTRIES = 32;
  localparam int RNTI_LISTS = 4;
  localparam int RNTI_PER_LIST = 8;
  localparam int RNTI_W = 16;
  localparam int LIST_W = 2;
  localparam int ENTRY_W = 3;
  localparam int BUDGET_W = 6;
  localparam int LIST_SIZE_W = 4;
  localparam int PAYLOAD_BEATS_MAX = 3;
  localparam int COUNTER_W = 32;

  // ==========================================================================
  // Decode core
  // ==========================================================================

  localparam int L_LIMIT = 8;
  localparam int LANE_W = 3;
  localparam int METRIC_W = 16;
  localparam int PE_COUNT = 16;
  localparam int CHAN_ROWS = N_MAX / ROW_LLRS;
  localparam int CHAN_ROW_W = 5;
  localparam int CHAN_GROUPS = 4;
  localparam int CHAN_COLUMNS = ROW_LLRS / QUAD_LLRS;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_CFG = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_PUSH = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DECODED = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DUPLICATE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SKIPPED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_INVALID = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CYCLES = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RNTI_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE = 12'h200;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h4846_5343;

  localparam int CTRL_START_BIT = 0;
  localparam int CTRL_DISCARD_BIT = 1;
  localparam int CTRL_CLEAR_QUEUE_BIT = 2;

  localparam int IRQ_JOB_DONE_BIT = 0;
  localparam int IRQ_STREAM_ERR_BIT = 1;
  localparam int IRQ_CONFIG_ERR_BIT = 2;
  localparam int IRQ_W = 3;

  localparam int RNTI_ENABLE_BIT = 16;

  // ==========================================================================
  // Enums
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_PDCCH = 2'd0,
    MODE_PBCH  = 2'd1
  } job_mode_e;

  typedef enum logic [1:0] {
    REC_FOUND     = 2'd0,
    REC_NOT_FOUND = 2'd1,
    REC_SKIPPED   = 2'd2,
    REC_INVALID   = 2'd3
  } rec_status_e;

  typedef enum logic [1:0] {
    RM_REPETITION = 2'd0,
    RM_PUNCTURING = 2'd1,
    RM_SHORTENING = 2'd2
  } rm_mode_e;

  // Leaves use the same code: RATE0 frozen, RATE1 payload, MIXED parity.
  typedef enum logic [1:0] {
    NODE_MIXED = 2'd0,
    NODE_RATE0 = 2'd1,
    NODE_RATE1 = 2'd2
  } node_type_e;

  // Decision events from the tree walk to the path state
  typedef enum logic [2:0] {
    DEC_START = 3'd0,
    DEC_RATE0 = 3'd1,
    DEC_INFO  = 3'd2,
    DEC_FORK  = 3'd3,
    DEC_BIT   = 3'd4,
    DEC_END   = 3'd5
  } decide_op_e;

  typedef enum logic [1:0] {
    CMD_MEMBER  = 2'd0,
    CMD_SKIPPED = 2'd1,
    CMD_INVALID = 2'd2
  } rec_cmd_e;

  // ==========================================================================
  // Layouts
  // ==========================================================================

  // DESC_PUSH fields as stored
  typedef struct packed {
    logic [LIST_W-1:0] rnti_list;
    logic [A_W-1:0]    payload;
    logic [4:0]        agg_level;
    logic [4:0]        first_cce;
  } desc_t;

  // Result record header beat
  typedef struct packed {
    logic [METRIC_W-1:0]   metric;
    logic [2:0]            reserved_47;
    logic [4:0]            first_cce;
    logic [2:0]            reserved_39;
    logic [4:0]            agg_level;
    logic [3:0]            reserved_31;
    logic [A_W-1:0]        payload;
    logic                  pbch;
    logic [ENTRY_W-1:0]    rnti_entry;
    logic [LIST_W-1:0]     rnti_list;
    logic [DESC_IDX_W-1:0] first_member;
    rec_status_e           status;
    logic [DESC_IDX_W-1:0] index;
  } rec_header_t;

  // One hypothesis as issued by the scheduler
  typedef struct packed {
    logic [DESC_IDX_W-1:0]   tag;
    logic                    pbch;
    logic [LIST_SIZE_W-1:0]  list_size;
    logic [4:0]              first_cce;
    logic [4:0]              agg_level;
    logic [E_W-1:0]          e_len;
    logic [A_W-1:0]          a_len;
    logic [K_W-1:0]          k_len;
    logic [RNTI_ENTRIES-1:0] rnti_set;
  } hyp_t;

  // One record as ordered by the scheduler
  typedef struct packed {
    rec_cmd_e              kind;
    logic                  pbch;
    logic                  last_member;
    logic [DESC_IDX_W-1:0] index;
    logic [DESC_IDX_W-1:0] first_member;
    desc_t                 desc;
  } rec_cmd_t;

endpackage
