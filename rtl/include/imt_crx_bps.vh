// Phase search constants

/* verilator lint_off UNUSEDPARAM */

localparam integer CRX_BPS_LATENCY    = 10;
localparam integer CRX_BPS_B_W        = 5;
localparam integer CRX_BPS_IN_SHIFT   = 2;
localparam integer CRX_BPS_IN_W       = 9;
localparam integer CRX_BPS_ROT_W      = 8;
localparam integer CRX_BPS_ODD        = 8;
localparam integer CRX_BPS_MULT_W     = 12;
localparam integer CRX_BPS_ROT_SHIFT  = 6;
localparam integer CRX_BPS_V_W        = 10;
localparam integer CRX_BPS_LVL        = 16;
localparam integer CRX_BPS_DIST_MAX   = 23;
localparam integer CRX_BPS_DIST_W     = 5;
localparam integer CRX_BPS_CAP        = 511;
localparam integer CRX_BPS_METRIC_W   = 9;
localparam integer CRX_BPS_WORD_W     = 14;
localparam integer CRX_BPS_WIN_W      = 16;
localparam integer CRX_BPS_MEAN_W     = 18;
localparam integer CRX_BPS_MEAN_SHIFT = 4;
localparam integer CRX_BPS_LIMIT_W    = 8;
localparam integer CRX_BPS_LIMIT_FRAC = 5;
localparam integer CRX_BPS_FLOOR      = 1536;

/* verilator lint_on UNUSEDPARAM */
