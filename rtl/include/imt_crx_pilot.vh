// Pilot unit constants

/* verilator lint_off UNUSEDPARAM */

// Lane search
localparam integer PIL_POW_W        = 20;
localparam integer PIL_SUM_W        = 28;
localparam integer PIL_LANE_CNT_W   = 9;
localparam integer PIL_LANE_REPORT  = 295;
localparam integer PIL_SEQ_W        = 6;
localparam integer PIL_MARGIN_W     = 8;
localparam integer PIL_MARGIN_ONE   = 64;
localparam integer PIL_PROD_W       = PIL_SUM_W + PIL_MARGIN_W + 1;

// Checkers
localparam integer PIL_HYP          = 8;
localparam integer PIL_HYP_W        = 3;
localparam integer PIL_FILL         = 4;
localparam integer PIL_RUN_W        = 5;

// Pilot decisions
localparam integer PIL_DEC_W        = 2;
localparam integer PIL_DEC_GOOD     = 0;
localparam integer PIL_DEC_SLIP     = 1;
localparam integer PIL_DEC_DIS      = 2;

// Fill of the delay line
localparam integer PIL_FILL_W       = 3;

// Tag bits below a commit word boundary (CRX_COMMIT_WORDS is 2^6)
localparam integer PIL_COMMIT_LOG2  = 6;

/* verilator lint_on UNUSEDPARAM */
