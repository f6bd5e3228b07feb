// Demapper constants

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

localparam integer CRX_DEM_LAT = 6;
localparam integer CRX_DEM_NOISE_DELAY = 16;
localparam integer CRX_DEM_NOISE_INIT = 512;
localparam integer CRX_DEM_NOISE_W = 16;
localparam integer CRX_DEM_NOISE_MAX = 65535;
localparam integer CRX_DEM_NOISE_SHIFT = 10;
localparam integer CRX_DEM_COUNT_W = 11;
localparam integer CRX_DEM_ERR_W = 19;
localparam integer CRX_DEM_ACC_W = 29;
localparam integer CRX_DEM_RECIP_W = 9;
localparam integer CRX_DEM_RECIP_IDX_W = 6;
localparam integer CRX_DEM_LEAD_W = 4;
localparam integer CRX_DEM_SHIFT_BIAS = 5;
localparam integer CRX_DEM_SHIFT_W = 5;
localparam integer CRX_DEM_GAIN_W = 8;
localparam integer CRX_DEM_PRIOR_W = 4;
localparam integer CRX_DEM_SCALE_W = 17;
localparam integer CRX_DEM_MAG_W = 10;
localparam integer CRX_DEM_PROD_W = 27;
localparam integer CRX_DEM_CLAMP = 31;
localparam integer CRX_DEM_DIMS = 4;
localparam integer CRX_DEM_LLRS = 8;

/* verilator lint_on UNUSEDPARAM */
