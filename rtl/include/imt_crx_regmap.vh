// Coherent receiver register map

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

localparam integer CRX_APB_ADDR_W = 12;
localparam integer CRX_APB_DATA_W = 32;

// Addresses
localparam [11:0] CRX_REG_ID = 12'h000;
localparam [11:0] CRX_REG_CTRL = 12'h004;
localparam [11:0] CRX_REG_CMD = 12'h008;
localparam [11:0] CRX_REG_INPUT = 12'h00C;
localparam [11:0] CRX_REG_FREQ_INIT = 12'h010;
localparam [11:0] CRX_REG_FREQ_LOOP = 12'h014;
localparam [11:0] CRX_REG_PHASE = 12'h018;
localparam [11:0] CRX_REG_PILOT = 12'h01C;
localparam [11:0] CRX_REG_ACQ_WORDS = 12'h020;
localparam [11:0] CRX_REG_ACQ_TIMEOUT = 12'h024;
localparam [11:0] CRX_REG_ADAPT = 12'h028;
localparam [11:0] CRX_REG_DEMAP = 12'h02C;
localparam [11:0] CRX_REG_TAP_INDEX = 12'h030;
localparam [11:0] CRX_REG_TAP_DATA = 12'h034;
localparam [11:0] CRX_REG_STATUS = 12'h040;
localparam [11:0] CRX_REG_PILOT_STATUS = 12'h044;
localparam [11:0] CRX_REG_FREQ = 12'h048;
localparam [11:0] CRX_REG_NOISE = 12'h04C;
localparam [11:0] CRX_REG_IRQ_STATUS = 12'h050;
localparam [11:0] CRX_REG_IRQ_MASK = 12'h054;
localparam [11:0] CRX_REG_CNT_CTRL = 12'h058;
localparam [11:0] CRX_REG_CNT_BASE = 12'h080;
localparam [11:0] CRX_REG_TAP_STAGE_BASE = 12'h100;

// CTRL and CMD bits
localparam integer CRX_CTRL_HOLD_CMA = 0;
localparam integer CRX_CTRL_FREEZE = 1;
localparam integer CRX_CTRL_BITS = 2;
localparam integer CRX_CMD_RESTART = 0;
localparam integer CRX_CMD_TAP_LOAD = 1;
localparam integer CRX_CMD_BITS = 2;

// Field positions
localparam integer CRX_INPUT_LOS_LO = 0;
localparam integer CRX_INPUT_SAT_LO = 16;
localparam integer CRX_FLOOP_FREQ_GAIN_LO = 0;
localparam integer CRX_FLOOP_SLOPE_GAIN_LO = 4;
localparam integer CRX_FLOOP_FD_THRESH_LO = 16;
localparam integer CRX_PHASE_BPS_LIMIT_LO = 0;
localparam integer CRX_PILOT_MARGIN_LO = 0;
localparam integer CRX_PILOT_SLIP_LO = 8;
localparam integer CRX_PILOT_LOSS_LO = 12;
localparam integer CRX_ACQW_CMA_LO = 0;
localparam integer CRX_ACQW_SYNC_LO = 16;
localparam integer CRX_ACQT_TIMEOUT_LO = 0;
localparam integer CRX_ADAPT_MU_CMA_LO = 0;
localparam integer CRX_ADAPT_MU_DD_LO = 4;
localparam integer CRX_ADAPT_U_LOG2_LO = 8;
localparam integer CRX_ADAPT_RADIUS_LO = 16;
localparam integer CRX_DEMAP_GAIN_LO = 0;
localparam integer CRX_DEMAP_PRIOR_LO = 8;
localparam integer CRX_TAP_I_LO = 0;
localparam integer CRX_TAP_Q_LO = 16;
localparam integer CRX_STATUS_STATE_LO = 0;
localparam integer CRX_STATUS_LOCKED = 2;
localparam integer CRX_STATUS_SWAP = 3;
localparam integer CRX_STATUS_SKEW_LO = 4;
localparam integer CRX_PSTAT_LANE_X_LO = 0;
localparam integer CRX_PSTAT_LANE_Y_LO = 8;
localparam integer CRX_PSTAT_ROT_X_LO = 16;
localparam integer CRX_PSTAT_ROT_Y_LO = 18;
localparam integer CRX_PSTAT_POLY_X = 20;
localparam integer CRX_PSTAT_POLY_Y = 21;
localparam integer CRX_NOISE_X_LO = 0;
localparam integer CRX_NOISE_Y_LO = 16;
localparam integer CRX_CNT_CTRL_SNAP = 0;
localparam integer CRX_CNT_CTRL_CLEAR = 1;

// Field widths not given by the shared constants
localparam integer CRX_GAIN4_W = 4;
localparam integer CRX_THRESH16_W = 16;
localparam integer CRX_BYTE_W = 8;
localparam integer CRX_SLIP_W = 2;
localparam integer CRX_U_LOG2_W = 3;
localparam integer CRX_LLR_GAIN_W = 8;
localparam integer CRX_PRIOR_W = 4;
localparam integer CRX_NOISE_W = 16;
localparam integer CRX_TAP_COUNT = 36;

// Counters, in address order from CRX_REG_CNT_BASE
localparam integer CRX_CNT_WORDS_OUT = 0;
localparam integer CRX_CNT_ERASED_WORDS = 1;
localparam integer CRX_CNT_SLIPS = 2;
localparam integer CRX_CNT_DISAGREE = 3;
localparam integer CRX_CNT_LOCK_LOSS = 4;
localparam integer CRX_CNT_SAT_SAMPLES = 5;
localparam integer CRX_CNT_LOS_WORDS = 6;
localparam integer CRX_COUNTERS = 7;

// Interrupt and sticky status bits
localparam integer CRX_IRQ_LOCK_GAIN = 0;
localparam integer CRX_IRQ_LOCK_LOSS = 1;
localparam integer CRX_IRQ_SLIP = 2;
localparam integer CRX_IRQ_SAT = 3;
localparam integer CRX_IRQ_LOS = 4;
localparam integer CRX_IRQ_BITS = 5;

// Reset values
localparam [31:0] CRX_ID_VALUE = 32'h4352_5801;
localparam [15:0] CRX_LOS_THRESH_DEFAULT = 16'd320;
localparam [6:0] CRX_SAT_LIMIT_DEFAULT = 7'd4;
localparam [23:0] CRX_FREQ_INIT_DEFAULT = 24'd0;
localparam [3:0] CRX_FREQ_GAIN_DEFAULT = 4'd3;
localparam [3:0] CRX_SLOPE_GAIN_DEFAULT = 4'd4;
localparam [15:0] CRX_FD_THRESH_DEFAULT = 16'd64;
localparam [7:0] CRX_BPS_LIMIT_DEFAULT = 8'd96;
localparam [7:0] CRX_LANE_MARGIN_DEFAULT = 8'd32;
localparam [1:0] CRX_SLIP_CONFIRM_DEFAULT = 2'd2;
localparam [3:0] CRX_LOSS_LIMIT_DEFAULT = 4'd4;
localparam [15:0] CRX_CMA_WORDS_DEFAULT = 16'd8192;
localparam [15:0] CRX_SYNC_TIMEOUT_DEFAULT = 16'd1024;
localparam [15:0] CRX_ACQ_TIMEOUT_DEFAULT = 16'd24576;
localparam [3:0] CRX_MU_CMA_DEFAULT = 4'd8;
localparam [3:0] CRX_MU_DD_DEFAULT = 4'd7;
localparam [2:0] CRX_U_LOG2_DEFAULT = 3'd3;
localparam [15:0] CRX_CMA_RADIUS_DEFAULT = 16'd13517;
localparam [7:0] CRX_LLR_GAIN_DEFAULT = 8'd16;
localparam [3:0] CRX_PRIOR_DEFAULT = 4'd0;
localparam [1:0] CRX_SLIP_CONFIRM_MIN = 2'd1;
localparam [3:0] CRX_LOSS_LIMIT_MIN = 4'd1;
localparam [3:0] CRX_SLOPE_GAIN_MIN = 4'd2;

/* verilator lint_on UNUSEDPARAM */
