// Input unit and equalizer constants

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

// Input unit
localparam integer CRX_IN_STAGES       = 3;
localparam integer CRX_IN_GROUP        = 6;
localparam integer CRX_IN_GROUPS       = 2 * CRX_SAMPLES / CRX_IN_GROUP;
localparam integer CRX_IN_SQ_W         = 16;
localparam integer CRX_IN_GROUP_SUM_W  = 18;
localparam integer CRX_IN_GROUP_CNT_W  = 3;
localparam integer CRX_IN_SUM_W        = 22;
localparam integer CRX_IN_POWER_SHIFT  = 6;

// Equalizer
localparam integer CRX_FIR_STAGES      = 5;
localparam integer CRX_FIR_PRODUCTS    = 2 * CRX_TAPS;
localparam integer CRX_FIR_GROUP       = 3;
localparam integer CRX_FIR_GROUPS      = CRX_FIR_PRODUCTS / CRX_FIR_GROUP;
localparam integer CRX_FIR_PAIR_W      = CRX_ADC_W + 1;
localparam integer CRX_FIR_OPER_W      = CRX_SAMPLE_W + CRX_FIR_PAIR_W;
localparam integer CRX_FIR_TAP_PAIR_W  = CRX_TAP_W + 1;
localparam integer CRX_FIR_TAP_OPER_W  = CRX_TAP_W + 2 * CRX_FIR_TAP_PAIR_W;
localparam integer CRX_FIR_REAL_W      = 20;
localparam integer CRX_FIR_GROUP_W     = 22;
localparam integer CRX_FIR_SUM_W       = 25;
localparam integer CRX_FIR_SCALED_W    = CRX_FIR_SUM_W - CRX_FIR_SHIFT;

/* verilator lint_on UNUSEDPARAM */
