// ----------------------------------------------------------------------------
// hfs_demod_pkg.sv : PDCCH demodulator widths, limits and records
// ----------------------------------------------------------------------------

package hfs_demod_pkg;

  // ==========================================================================
  // CORESET limits
  // ==========================================================================

  localparam int MAX_GROUPS = 45;
  localparam int RBS_PER_GROUP = 6;
  localparam int MAX_CCE = 32;
  localparam int MAX_REG = 192;
  localparam int MAX_RB = 192;
  localparam int MAX_SYMBOLS = 3;
  localparam int MAX_ANTENNAS = 4;
  localparam int MAX_BUNDLES = 96;
  localparam int QUEUE_DEPTH = 8;
  localparam int MAX_SHIFT = 1007;

  localparam int GROUP_W = 6;
  localparam int RB_W = 8;
  localparam int REG_W = 8;
  localparam int CCE_W = 6;
  localparam int BUNDLE_W = 7;
  localparam int BEAT_COUNT_W = 13;
  localparam int SYMBOL_W = 2;
  localparam int ANTENNA_W = 2;
  localparam int QUEUE_COUNT_W = 4;

  // ==========================================================================
  // Resource elements
  // ==========================================================================

  localparam int RE_W = 16;
  localparam int IN_BEAT_W = 64;
  localparam int RB_SUBCARRIERS = 12;
  localparam int RB_PILOTS = 3;
  localparam int REG_DATA_RES = 9;
  localparam int BEATS_PER_GROUP = 6;

  // In-phase part in the low half
  typedef struct packed {
    logic signed [RE_W-1:0] q;
    logic signed [RE_W-1:0] i;
  } re_t;

  // ==========================================================================
  // Estimation and combining
  // ==========================================================================

  localparam int LS_W = 18;
  localparam int TSUM_W = 19;
  localparam int WSUM_W = 21;
  localparam int HEST_W = 18;
  localparam int Z_W = 37;
  localparam int Z_SHIFT = 12;
  localparam int MANT_W = 7;
  localparam int MANT_MAX = 63;
  localparam int EXP_W = 4;
  localparam int RECIP_W = 17;
  localparam int RECIP_SHIFT = 16;
  localparam int DOF_W = 12;

  typedef struct packed {
    logic signed [HEST_W-1:0] q;
    logic signed [HEST_W-1:0] i;
  } hest_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] q;
    logic signed [MANT_W-1:0] i;
  } mant_t;

  // ==========================================================================
  // Memories
  // ==========================================================================

  localparam int RING_BEATS = 256;
  localparam int RING_BEAT_ADDR_W = 8;
  localparam int RING_ROW_W = 7;
  localparam int RING_PTR_W = 9;
  localparam int RING_ROW_BITS = 128;

  localparam int STORE_ROWS = MAX_REG;
  localparam int STORE_ROW_W = 8;
  localparam int STORE_BITS = 128;

  // Store row: data RE i in bits 14i+13:14i, padding in 127:126
  typedef struct packed {
    logic [1:0]                   pad;
    mant_t [REG_DATA_RES-1:0]     res;
  } store_row_t;

  // ==========================================================================
  // Noise and gain
  // ==========================================================================

  localparam int ENERGY_W = 48;
  localparam int WEIGHT_W = 24;
  localparam int POWER_W = 48;
  localparam int PILOT_COUNT_W = 12;
  localparam int GAIN_W = 16;
  localparam int GAIN_SHIFT_W = 7;
  localparam int FALLBACK_WEIGHT = 2048;

  // ==========================================================================
  // Output
  // ==========================================================================

  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;
  localparam int OUT_LLRS = 8;
  localparam int OUT_BEAT_W = OUT_LLRS * LLR_W;
  localparam int CCE_LLRS = 108;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    logic [MAX_GROUPS-1:0] groups;
    logic [1:0]            duration;
    logic [3:0]            first_symbol;
    logic                  extended_cp;
    logic                  interleaved;
    logic [2:0]            bundle_size;
    logic [2:0]            interleaver_size;
    logic                  precoder_all;
    logic [2:0]            antennas;
    logic [8:0]            crb_offset;
    logic [9:0]            slot;
    logic [15:0]           dmrs_id;
    logic [9:0]            shift;
    logic [2:0]            window;
    logic [7:0]            llr_scale;
    logic [31:0]           fallback;
  } demod_cfg_t;

  // Sizes derived at START
  typedef struct packed {
    logic [RB_W-1:0]         n_rb;
    logic [REG_W-1:0]        n_reg;
    logic [CCE_W-1:0]        n_cce;
    logic [BUNDLE_W-1:0]     n_bundles;
    logic [BEAT_COUNT_W-1:0] beats;
  } demod_size_t;

  // ==========================================================================
  // Image commands
  // ==========================================================================

  localparam int LEVEL_LOG_W = 3;

  typedef struct packed {
    logic [LEVEL_LOG_W-1:0] level_log2;
    logic [15:0]            rnti;
    logic [15:0]            n_id;
  } image_cmd_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [31:0] DEMOD_ID = 32'h4846_444D;

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_PARAM = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_IMAGE_ID = 12'h018;
  localparam logic [11:0] ADDR_IMAGE_CMD = 12'h01C;
  localparam logic [11:0] ADDR_MAP_LO = 12'h020;
  localparam logic [11:0] ADDR_MAP_HI = 12'h024;
  localparam logic [11:0] ADDR_CORESET = 12'h028;
  localparam logic [11:0] ADDR_POSITION = 12'h02C;
  localparam logic [11:0] ADDR_SCRAMBLE = 12'h030;
  localparam logic [11:0] ADDR_DEMOD = 12'h034;
  localparam logic [11:0] ADDR_FALLBACK = 12'h038;
  localparam logic [11:0] ADDR_NOISE_ENERGY_LO = 12'h040;
  localparam logic [11:0] ADDR_NOISE_ENERGY_HI = 12'h044;
  localparam logic [11:0] ADDR_NOISE_WEIGHT = 12'h048;
  localparam logic [11:0] ADDR_SIGNAL_POWER_LO = 12'h04C;
  localparam logic [11:0] ADDR_SIGNAL_POWER_HI = 12'h050;
  localparam logic [11:0] ADDR_PILOT_COUNT = 12'h054;
  localparam logic [11:0] ADDR_GAIN = 12'h058;

  // Interrupt causes
  localparam int IRQ_LOAD_DONE = 0;
  localparam int IRQ_IMAGE_DONE = 1;
  localparam int IRQ_CONFIG_ERROR = 2;
  localparam int IRQ_LENGTH_ERROR = 3;
  localparam int IRQ_IMAGE_ERROR = 4;
  localparam int IRQ_NOISE_ZERO = 5;
  localparam int IRQ_NOISE_FALLBACK = 6;
  localparam int IRQ_CAUSES = 7;

endpackage
