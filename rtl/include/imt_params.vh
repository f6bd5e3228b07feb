// Imatra-TPC shared constants

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

// Line and LLR format
localparam integer IMT_BUS_LANES      = 160;
localparam integer IMT_LLR_W          = 5;
localparam integer IMT_BUS_LLR_W      = IMT_BUS_LANES * IMT_LLR_W;
localparam integer IMT_ERASE_GROUPS   = 8;
localparam integer IMT_ERASE_SPAN     = 20;
localparam integer IMT_LANE_IDX_W     = 8;

// Component and product code
localparam integer IMT_N              = 128;
localparam integer IMT_K              = 120;
localparam integer IMT_CYC_N          = 127;
localparam integer IMT_SYN_W          = 7;
localparam integer IMT_ROWS           = 128;
localparam integer IMT_ROW_IDX_W      = 7;
localparam integer IMT_BLOCK_BITS     = 16384;
localparam integer IMT_BLOCK_POS_W    = 14;
localparam integer IMT_INFO_BITS      = 14400;
localparam integer IMT_ALIGN_W        = 64;
localparam integer IMT_PAYLOAD_BITS   = 14336;
localparam integer IMT_PAYLOAD_WORDS  = 90;
localparam integer IMT_PAYLOAD_LAST_W = 96;
localparam integer IMT_WORD_IDX_W     = 7;

// Soft value formats (sign and magnitude)
localparam integer IMT_CMAG_W         = 4;
localparam integer IMT_CMAG_MAX       = 15;
localparam integer IMT_RMAG_W         = 5;
localparam integer IMT_RMAG_MAX       = 31;
localparam integer IMT_METRIC_W       = 8;
localparam integer IMT_PARAM_W        = 5;
localparam integer IMT_MEAN_W         = 4;
localparam integer IMT_MEAN_ENTRIES   = 16;
localparam integer IMT_MAG_SUM_W      = 18;
localparam integer IMT_ERASED_CNT_W   = 15;
localparam integer IMT_ERASE_COL_DEPTH = 2;
localparam integer IMT_ERASE_COL_COUNT = 4;

// SISO and schedule
localparam integer IMT_SISO_LANES     = 8;
localparam integer IMT_GROUPS         = 16;
localparam integer IMT_GROUP_IDX_W    = 4;
localparam integer IMT_SLOT_CYCLES    = 16;
localparam integer IMT_PASSES         = 6;
localparam integer IMT_PASS_W         = 3;
localparam integer IMT_TABLE_PASSES   = 5;
localparam integer IMT_LANE_STAGES    = 16;
localparam integer IMT_CONTEXTS       = 2;
localparam integer IMT_CTX_PERIOD     = 32;
localparam integer IMT_DECODE_CYCLES  = 192;
localparam integer IMT_READOUT_CYCLES = 64;

// SISO lane
localparam integer IMT_SISO_LRP       = 4;
localparam integer IMT_SISO_PATTERNS  = 16;
localparam integer IMT_SISO_SLOTS     = IMT_SISO_LRP + IMT_SISO_PATTERNS;

// Receive pipeline timing (cycles)
localparam integer IMT_FRM_DELAY      = 9;
localparam integer IMT_FRM_SPLIT_MAX  = 4;
localparam integer IMT_FRM_LOCK_LAT   = 4;
localparam integer IMT_COND_DELAY     = 3;
localparam integer IMT_OUT_REL_LAT    = 4;
localparam integer IMT_L_REL          = 316;
localparam integer IMT_BLK_MIN_GAP    = 102;

// Framer counts
localparam integer IMT_THRESH_W       = 6;
localparam integer IMT_COUNT_W        = 4;
localparam integer IMT_EPOCH_W        = 3;
localparam integer IMT_FAIL_DIST_W    = 7;

// Block status word
localparam integer IMT_ST_CLEAN       = 0;
localparam integer IMT_ST_UNCORR      = 1;
localparam integer IMT_ST_LOCK_LOST   = 2;
localparam integer IMT_ST_MARK_MISS   = 3;
localparam integer IMT_ST_LOW_CONF    = 4;
localparam integer IMT_ST_ALIGN_ERR   = 5;
localparam integer IMT_ST_PASSES_LO   = 6;
localparam integer IMT_ST_CORR_LO     = 9;
localparam integer IMT_ST_CORR_W      = 15;
localparam integer IMT_ST_SEQ_LO      = 24;
localparam integer IMT_ST_SEQ_W       = 8;

/* verilator lint_on UNUSEDPARAM */
