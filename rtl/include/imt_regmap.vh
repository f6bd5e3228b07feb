// Imatra-TPC register map

// Every module uses only part of these constants, so unused ones are not lint findings
/* verilator lint_off UNUSEDPARAM */

localparam integer IMT_APB_ADDR_W       = 12;
localparam integer IMT_APB_DATA_W       = 32;

// Addresses
localparam [11:0] IMT_REG_ID            = 12'h000;
localparam [11:0] IMT_REG_CTRL          = 12'h004;
localparam [11:0] IMT_REG_ALIGN_LO      = 12'h008;
localparam [11:0] IMT_REG_ALIGN_HI      = 12'h00C;
localparam [11:0] IMT_REG_FRAMER        = 12'h010;
localparam [11:0] IMT_REG_COND          = 12'h014;
localparam [11:0] IMT_REG_STATUS        = 12'h018;
localparam [11:0] IMT_REG_IRQ_STATUS    = 12'h01C;
localparam [11:0] IMT_REG_IRQ_MASK      = 12'h020;
localparam [11:0] IMT_REG_CNT_CTRL      = 12'h024;
localparam [11:0] IMT_REG_CNT_BASE      = 12'h040;
localparam [11:0] IMT_REG_MEAN_BASE     = 12'h100;
localparam [11:0] IMT_REG_ALPHA_BASE    = 12'h140;
localparam [11:0] IMT_REG_BETA_BASE     = 12'h160;

// Counters, in address order from IMT_REG_CNT_BASE
localparam integer IMT_CNT_BLOCKS_OUT   = 0;
localparam integer IMT_CNT_CLEAN        = 1;
localparam integer IMT_CNT_UNCORR       = 2;
localparam integer IMT_CNT_CORR_BITS    = 3;
localparam integer IMT_CNT_MARK_MISS    = 4;
localparam integer IMT_CNT_LOCK_LOSS    = 5;
localparam integer IMT_CNT_LOW_CONF     = 6;
localparam integer IMT_CNT_ERASE_FLAGS  = 7;
localparam integer IMT_CNT_TX_BLOCKS    = 8;
localparam integer IMT_CNT_TX_UNDERRUN  = 9;
localparam integer IMT_CNT_TX_SYNC_ERR  = 10;
localparam integer IMT_COUNTERS         = 11;

// Interrupt and sticky status bits
localparam integer IMT_IRQ_LOCK_ACQ     = 0;
localparam integer IMT_IRQ_LOCK_LOST    = 1;
localparam integer IMT_IRQ_UNCORR       = 2;
localparam integer IMT_IRQ_LOW_CONF     = 3;
localparam integer IMT_IRQ_TX_UNDERRUN  = 4;
localparam integer IMT_IRQ_TX_SYNC_ERR  = 5;
localparam integer IMT_IRQ_BITS         = 6;

// Reset values
localparam [31:0] IMT_ID_VALUE          = 32'h494D_5401;
localparam [63:0] IMT_ALIGN_DEFAULT     = 64'hB5D3_8A1E_6C47_F902;
localparam [5:0]  IMT_THRESH_DEFAULT    = 6'd8;
localparam [3:0]  IMT_LOCK_CNT_DEFAULT  = 4'd3;
localparam [3:0]  IMT_UNLOCK_CNT_DEFAULT = 4'd5;
localparam [3:0]  IMT_FAIL_LIM_DEFAULT  = 4'd4;
localparam [6:0]  IMT_FAIL_DIST_DEFAULT = 7'd4;
localparam [4:0]  IMT_GAIN_DEFAULT      = 5'd8;
localparam [3:0]  IMT_FLOOR_DEFAULT     = 4'd1;
localparam [14:0] IMT_ERASE_LIM_DEFAULT = 15'd99;
localparam [4:0]  IMT_SCALE_DEFAULT     = 5'd16;
localparam [4:0]  IMT_CLIP_BASE_DEFAULT = 5'd8;
localparam [24:0] IMT_ALPHA_DEFAULT     = {5'd12, 5'd10, 5'd10, 5'd8, 5'd8};
localparam [24:0] IMT_BETA_DEFAULT      = {5'd16, 5'd14, 5'd12, 5'd10, 5'd8};

/* verilator lint_on UNUSEDPARAM */
