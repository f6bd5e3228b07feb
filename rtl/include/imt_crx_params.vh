// Coherent receiver shared constants

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

// Word format
localparam integer CRX_TAG_W          = 16;
localparam integer CRX_SYMS           = 21;
localparam integer CRX_DATA_SYMS      = 20;
localparam integer CRX_LANE_W         = 5;
localparam integer CRX_SAMPLES        = 42;
localparam integer CRX_HIST           = 8;
localparam integer CRX_EXT            = CRX_HIST + CRX_SAMPLES;
localparam integer CRX_ADC_W          = 8;
localparam integer CRX_ADC_MAX        = 127;
localparam integer CRX_SAMPLE_W       = 2 * CRX_ADC_W;
localparam integer CRX_WORD_W         = CRX_SAMPLES * CRX_SAMPLE_W;
localparam integer CRX_EXT_W          = CRX_EXT * CRX_SAMPLE_W;
localparam integer CRX_SAT_CNT_W      = 7;
localparam integer CRX_POWER_W        = 16;

// Word flags that travel with every word
localparam integer CRX_WFLAG_LOS      = 0;
localparam integer CRX_WFLAG_SAT      = 1;
localparam integer CRX_WFLAG_W        = 2;

// Equalizer
localparam integer CRX_FILTERS        = 4;
localparam integer CRX_F_XX           = 0;
localparam integer CRX_F_XY           = 1;
localparam integer CRX_F_YX           = 2;
localparam integer CRX_F_YY           = 3;
localparam integer CRX_TAPS           = 9;
localparam integer CRX_TAP_CENTER     = 4;
localparam integer CRX_TAP_W          = 12;
localparam integer CRX_TAP_MAX        = 2047;
localparam integer CRX_TAP_ONE        = 1024;
localparam integer CRX_CTAP_W         = 2 * CRX_TAP_W;
localparam integer CRX_TAP_BUS_W      = CRX_FILTERS * CRX_TAPS * CRX_CTAP_W;
localparam integer CRX_TAP_IDX_W      = 6;
localparam integer CRX_FIR_SHIFT      = 9;
localparam integer CRX_ACC_W          = 24;

// Symbol format after the equalizer
localparam integer CRX_SYM_W          = 10;
localparam integer CRX_SYM_MAX        = 511;
localparam integer CRX_CSYM_W         = 2 * CRX_SYM_W;
localparam integer CRX_SYM_BUS_W      = CRX_SYMS * CRX_CSYM_W;
localparam integer CRX_LVL            = 32;

// Carrier frequency
localparam integer CRX_NCO_W          = 24;
localparam integer CRX_NCO_LIMIT      = 2097152;
localparam integer CRX_PHASE_W        = 10;
localparam integer CRX_FREQ_WORDS     = 64;
localparam integer CRX_FREQ_PAIRS     = 8;

// Blind phase search
localparam integer CRX_BPS_PHASES     = 32;
localparam integer CRX_BPS_IDX_W      = 7;
localparam integer CRX_BPS_STEP_MAX   = 16;

// Pilots and acquisition
localparam integer CRX_PRBS_W         = 7;
localparam integer CRX_LANE_WORDS     = 256;
localparam integer CRX_ALIGN_MAX      = 2;
localparam integer CRX_SYNC_PILOTS    = 16;
localparam integer CRX_LOSS_WINDOW    = 64;
localparam integer CRX_PILOT_DELAY    = 4;
localparam integer CRX_ST_CMA         = 0;
localparam integer CRX_ST_LANE        = 1;
localparam integer CRX_ST_SYNC        = 2;
localparam integer CRX_ST_LOCKED      = 3;
localparam integer CRX_ST_W           = 2;

// Adaptation
localparam integer CRX_GRAD_LANES     = 4;
localparam integer CRX_GRAD_LANE_0    = 2;
localparam integer CRX_GRAD_LANE_1    = 7;
localparam integer CRX_GRAD_LANE_2    = 12;
localparam integer CRX_GRAD_LANE_3    = 17;
localparam integer CRX_GRAD_BUS_W     = CRX_GRAD_LANES * 2 * CRX_TAPS * CRX_SAMPLE_W;
localparam integer CRX_D_A            = 48;
localparam integer CRX_U_LOG2_MAX     = 4;

// Output word w leaves this many cycles after the cycle that accepts input word w+5
localparam integer CRX_OUT_LAT        = 31;

// Register commits
localparam integer CRX_COMMIT_WORDS   = 64;

// Demapper
localparam integer CRX_NOISE_SYMS     = 1024;
localparam integer CRX_RECIP_ENTRIES  = 64;
localparam integer CRX_LLR_W          = 5;
localparam integer CRX_LLR_MAX        = 15;
localparam integer CRX_LANES          = 160;
localparam integer CRX_LLR_BUS_W      = CRX_LANES * CRX_LLR_W;
localparam integer CRX_ERASE_GROUPS   = 8;
localparam integer CRX_ERASE_SPAN     = 20;

/* verilator lint_on UNUSEDPARAM */
