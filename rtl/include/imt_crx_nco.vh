// Frequency unit constants

/* verilator lint_off UNUSEDPARAM */

// Oscillator and derotation
localparam integer CRX_NCO_LATENCY    = 5;
localparam integer CRX_NCO_PHASE_LSB  = CRX_NCO_W - CRX_PHASE_W;
localparam integer CRX_WORD_SHIFT     = 6;
localparam integer CRX_SIN_ENTRIES    = 257;
localparam integer CRX_SIN_W          = 12;
localparam integer CRX_TRIG_W         = CRX_SIN_W + 1;
localparam integer CRX_SIN_SHIFT      = 11;
localparam integer CRX_ROT_PROD_W     = CRX_SYM_W + CRX_TRIG_W;

// Fourth-power detector
localparam integer CRX_FD_IN_SHIFT    = 3;
localparam integer CRX_FD_IN_W        = 8;
localparam integer CRX_FD_RING_LOW    = 96;
localparam integer CRX_FD_RING_HIGH   = 224;
localparam integer CRX_FD_D_W         = 15;
localparam integer CRX_FD_SQ_SHIFT    = 6;
localparam integer CRX_FD_SQ_W        = 16;
localparam integer CRX_FD_SQ_MAX      = 32767;
localparam integer CRX_FD_QUAD_SHIFT  = 10;
localparam integer CRX_FD_QUAD_W      = 23;
localparam integer CRX_FD_ACC_W       = 32;

// CORDIC and loop
localparam integer CRX_CORDIC_ITERS   = 20;
localparam integer CRX_CORDIC_W       = 35;
localparam integer CRX_ANGLE_W        = 22;
localparam integer CRX_ATAN_W         = 20;
localparam integer CRX_FD_MAG_SHIFT   = 8;
localparam integer CRX_SLOPE_W        = 14;
localparam integer CRX_SLOPE_SHIFT    = 7;
localparam integer CRX_FB_RING        = 16;
localparam integer CRX_FB_RING_W      = 4;

/* verilator lint_on UNUSEDPARAM */
