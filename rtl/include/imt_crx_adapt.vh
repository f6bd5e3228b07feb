// Adaptation unit constants

// Every adaptation module uses only part of these constants
/* verilator lint_off UNUSEDPARAM */

// Errors
localparam integer CRX_ADAPT_ERR_W         = 12;
localparam integer CRX_ADAPT_ERR_MAX       = 2047;
localparam integer CRX_ADAPT_CERR_W        = 2 * CRX_ADAPT_ERR_W;
localparam integer CRX_ADAPT_ERR_BUS_W     = CRX_GRAD_LANES * CRX_ADAPT_CERR_W;
localparam integer CRX_ADAPT_CMA_SHIFT     = 12;
localparam integer CRX_ADAPT_ROT_SHIFT     = 10;
localparam integer CRX_ADAPT_COS_W         = 11;
localparam integer CRX_ADAPT_DIFF_W        = 11;
localparam integer CRX_ADAPT_POW_W         = 20;
localparam integer CRX_ADAPT_RADIUS_W      = 16;

// Gradients and accumulators
localparam integer CRX_ADAPT_MU_W          = 4;
localparam integer CRX_ADAPT_GAIN_SHIFT    = 6;
localparam integer CRX_ADAPT_PROD_W        = 20;
localparam integer CRX_ADAPT_GRAD_W        = 22;
localparam integer CRX_ADAPT_SUM_W         = 28;
localparam integer CRX_ADAPT_ACC_MAX       = 8388607;
localparam integer CRX_ADAPT_FRAC          = 12;
localparam integer CRX_ADAPT_CTAPS         = CRX_FILTERS * CRX_TAPS;

// Timing and storage
localparam integer CRX_ADAPT_SAMPLE_DELAY  = 41;
localparam integer CRX_ADAPT_PTR_W         = 6;
localparam integer CRX_ADAPT_UPD_STAGES    = 7;
localparam integer CRX_ADAPT_ERR_STAGES    = 5;
localparam integer CRX_ADAPT_DATA_DEPTH    = 32;
localparam integer CRX_ADAPT_DATA_IDX_W    = 5;
localparam integer CRX_ADAPT_ERR_DEPTH     = 64;
localparam integer CRX_ADAPT_ERR_IDX_W     = 6;
localparam integer CRX_ADAPT_LANE_SYM_W    = CRX_GRAD_LANES * CRX_CSYM_W;

// Error memory entry: control bits above the errors of both outputs
localparam integer CRX_ADAPT_CTL_END       = 0;
localparam integer CRX_ADAPT_CTL_FREEZE    = 1;
localparam integer CRX_ADAPT_CTL_LOAD      = 2;
localparam integer CRX_ADAPT_CTL_REINIT    = 3;
localparam integer CRX_ADAPT_CTL_REINIT_Y  = 4;
localparam integer CRX_ADAPT_CTL_MU        = 5;
localparam integer CRX_ADAPT_CTL_W         = CRX_ADAPT_CTL_MU + CRX_ADAPT_MU_W;

/* verilator lint_on UNUSEDPARAM */
