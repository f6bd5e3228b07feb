// Receiver registers, counters and interrupt

module imt_crx_regs (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte address bits 1..0 are ignored
    input  wire [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output reg         irq,

    input wire        in_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag's position in the commit interval matters
    input wire [15:0] in_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 1:0] in_flags,
    input wire [ 6:0] in_sat_count,

    output wire [ 15:0] cfg_los_thresh,
    output wire [  6:0] cfg_sat_limit,
    output wire [ 23:0] cfg_freq_init,
    output wire [  3:0] cfg_freq_gain,
    output wire [  3:0] cfg_slope_gain,
    output wire [ 15:0] cfg_fd_thresh,
    output wire [  7:0] cfg_bps_limit,
    output wire [  7:0] cfg_lane_margin,
    output wire [  1:0] cfg_slip_confirm,
    output wire [  3:0] cfg_loss_limit,
    output wire [ 15:0] cfg_cma_words,
    output wire [ 15:0] cfg_sync_timeout,
    output wire [ 15:0] cfg_acq_timeout,
    output wire         cfg_hold_cma,
    output wire         cfg_freeze,
    output wire         cfg_restart,
    output wire [  3:0] cfg_mu_cma,
    output wire [  3:0] cfg_mu_dd,
    output wire [  2:0] cfg_u_log2,
    output wire [ 15:0] cfg_cma_radius,
    output wire         cfg_tap_load,
    output wire [863:0] cfg_tap_values,
    output wire [  7:0] cfg_llr_gain,
    output wire [  3:0] cfg_prior,

    input wire [  1:0] acq_state,
    input wire         acq_locked,
    input wire         acq_ev_lock_gain,
    input wire         acq_ev_lock_loss,
    input wire         pil_ev_valid,
    input wire         pil_ev_disagree,
    input wire         pil_ev_slip,
    input wire [  4:0] pil_lane_x,
    input wire [  4:0] pil_lane_y,
    input wire [  1:0] pil_rot_x,
    input wire [  1:0] pil_rot_y,
    input wire         pil_poly_x,
    input wire         pil_poly_y,
    input wire         pil_swap,
    input wire [  1:0] pil_skew,
    input wire [ 23:0] nco_freq,
    input wire [ 15:0] dem_noise_x,
    input wire [ 15:0] dem_noise_y,
    input wire         dem_ev_word,
    input wire         dem_ev_erased,
    input wire [863:0] adapt_taps
);

  `include "imt_crx_params.vh"
  `include "imt_crx_regmap.vh"

  localparam integer DATA_W = CRX_APB_DATA_W;
  localparam integer WORD_ADDR_W = CRX_APB_ADDR_W - 2;
  localparam integer CNT_W = 32;
  localparam integer INC_W = CRX_SAT_CNT_W;
  localparam integer TAPS = CRX_TAP_COUNT;
  localparam integer COMMIT_LOG2 = 6;

  // Register selects, one per mapped word
  localparam integer SEL_ID = 0;
  localparam integer SEL_CTRL = 1;
  localparam integer SEL_CMD = 2;
  localparam integer SEL_INPUT = 3;
  localparam integer SEL_FREQ_INIT = 4;
  localparam integer SEL_FREQ_LOOP = 5;
  localparam integer SEL_PHASE = 6;
  localparam integer SEL_PILOT = 7;
  localparam integer SEL_ACQ_WORDS = 8;
  localparam integer SEL_ACQ_TIMEOUT = 9;
  localparam integer SEL_ADAPT = 10;
  localparam integer SEL_DEMAP = 11;
  localparam integer SEL_TAP_INDEX = 12;
  localparam integer SEL_TAP_DATA = 13;
  localparam integer SEL_STATUS = 14;
  localparam integer SEL_PILOT_STATUS = 15;
  localparam integer SEL_FREQ = 16;
  localparam integer SEL_NOISE = 17;
  localparam integer SEL_IRQ_STATUS = 18;
  localparam integer SEL_IRQ_MASK = 19;
  localparam integer SEL_CNT_CTRL = 20;
  localparam integer SEL_COUNT = 21;
  localparam integer SEL_TAP_STAGE = SEL_COUNT + CRX_COUNTERS;
  localparam integer SELS = SEL_TAP_STAGE + TAPS;

  // Settings vector, shared by the pending and the committed copy
  localparam integer SET_LOS_LO = 0;
  localparam integer SET_SAT_LO = SET_LOS_LO + CRX_POWER_W;
  localparam integer SET_FREQ_INIT_LO = SET_SAT_LO + CRX_SAT_CNT_W;
  localparam integer SET_FREQ_GAIN_LO = SET_FREQ_INIT_LO + CRX_NCO_W;
  localparam integer SET_SLOPE_GAIN_LO = SET_FREQ_GAIN_LO + CRX_GAIN4_W;
  localparam integer SET_FD_THRESH_LO = SET_SLOPE_GAIN_LO + CRX_GAIN4_W;
  localparam integer SET_BPS_LIMIT_LO = SET_FD_THRESH_LO + CRX_THRESH16_W;
  localparam integer SET_MARGIN_LO = SET_BPS_LIMIT_LO + CRX_BYTE_W;
  localparam integer SET_SLIP_LO = SET_MARGIN_LO + CRX_BYTE_W;
  localparam integer SET_LOSS_LO = SET_SLIP_LO + CRX_SLIP_W;
  localparam integer SET_CMA_WORDS_LO = SET_LOSS_LO + CRX_GAIN4_W;
  localparam integer SET_SYNC_LO = SET_CMA_WORDS_LO + CRX_THRESH16_W;
  localparam integer SET_ACQ_TIMEOUT_LO = SET_SYNC_LO + CRX_THRESH16_W;
  localparam integer SET_CTRL_LO = SET_ACQ_TIMEOUT_LO + CRX_THRESH16_W;
  localparam integer SET_MU_CMA_LO = SET_CTRL_LO + CRX_CTRL_BITS;
  localparam integer SET_MU_DD_LO = SET_MU_CMA_LO + CRX_GAIN4_W;
  localparam integer SET_U_LOG2_LO = SET_MU_DD_LO + CRX_GAIN4_W;
  localparam integer SET_RADIUS_LO = SET_U_LOG2_LO + CRX_U_LOG2_W;
  localparam integer SET_LLR_GAIN_LO = SET_RADIUS_LO + CRX_THRESH16_W;
  localparam integer SET_PRIOR_LO = SET_LLR_GAIN_LO + CRX_LLR_GAIN_W;
  localparam integer SET_W = SET_PRIOR_LO + CRX_PRIOR_W;

  localparam [SET_W-1:0] SET_RESET = {
    CRX_PRIOR_DEFAULT,
    CRX_LLR_GAIN_DEFAULT,
    CRX_CMA_RADIUS_DEFAULT,
    CRX_U_LOG2_DEFAULT,
    CRX_MU_DD_DEFAULT,
    CRX_MU_CMA_DEFAULT,
    {CRX_CTRL_BITS{1'b0}},
    CRX_ACQ_TIMEOUT_DEFAULT,
    CRX_SYNC_TIMEOUT_DEFAULT,
    CRX_CMA_WORDS_DEFAULT,
    CRX_LOSS_LIMIT_DEFAULT,
    CRX_SLIP_CONFIRM_DEFAULT,
    CRX_LANE_MARGIN_DEFAULT,
    CRX_BPS_LIMIT_DEFAULT,
    CRX_FD_THRESH_DEFAULT,
    CRX_SLOPE_GAIN_DEFAULT,
    CRX_FREQ_GAIN_DEFAULT,
    CRX_FREQ_INIT_DEFAULT,
    CRX_SAT_LIMIT_DEFAULT,
    CRX_LOS_THRESH_DEFAULT
  };

  localparam integer TAP_MIN_VALUE = -CRX_TAP_MAX - 1;
  localparam integer TAP_MIN_SAT_VALUE = -CRX_TAP_MAX;
  localparam integer TAP_INDEX_LAST_VALUE = TAPS - 1;
  localparam [CRX_TAP_W-1:0] TAP_MIN = TAP_MIN_VALUE[CRX_TAP_W-1:0];
  localparam [CRX_TAP_W-1:0] TAP_MIN_SAT = TAP_MIN_SAT_VALUE[CRX_TAP_W-1:0];
  localparam [CRX_TAP_IDX_W-1:0] TAP_INDEX_LAST = TAP_INDEX_LAST_VALUE[CRX_TAP_IDX_W-1:0];
  localparam [CRX_U_LOG2_W-1:0] U_LOG2_TOP = CRX_U_LOG2_MAX[CRX_U_LOG2_W-1:0];
  localparam [CRX_CTAP_W-1:0] TAP_ONE = CRX_TAP_ONE[CRX_CTAP_W-1:0];
  localparam signed [CRX_NCO_W-1:0] NCO_LIMIT = CRX_NCO_LIMIT[CRX_NCO_W-1:0];

  genvar i;
  integer n;

  // Decode the address every cycle, so the select is ready in the access phase
  reg [SELS-1:0] reg_sel_q;
  reg [SELS-1:0] reg_sel_next;

  always @* begin
    reg_sel_next                   = {SELS{1'b0}};
    reg_sel_next[SEL_ID]           = (paddr[11:2] == CRX_REG_ID[11:2]);
    reg_sel_next[SEL_CTRL]         = (paddr[11:2] == CRX_REG_CTRL[11:2]);
    reg_sel_next[SEL_CMD]          = (paddr[11:2] == CRX_REG_CMD[11:2]);
    reg_sel_next[SEL_INPUT]        = (paddr[11:2] == CRX_REG_INPUT[11:2]);
    reg_sel_next[SEL_FREQ_INIT]    = (paddr[11:2] == CRX_REG_FREQ_INIT[11:2]);
    reg_sel_next[SEL_FREQ_LOOP]    = (paddr[11:2] == CRX_REG_FREQ_LOOP[11:2]);
    reg_sel_next[SEL_PHASE]        = (paddr[11:2] == CRX_REG_PHASE[11:2]);
    reg_sel_next[SEL_PILOT]        = (paddr[11:2] == CRX_REG_PILOT[11:2]);
    reg_sel_next[SEL_ACQ_WORDS]    = (paddr[11:2] == CRX_REG_ACQ_WORDS[11:2]);
    reg_sel_next[SEL_ACQ_TIMEOUT]  = (paddr[11:2] == CRX_REG_ACQ_TIMEOUT[11:2]);
    reg_sel_next[SEL_ADAPT]        = (paddr[11:2] == CRX_REG_ADAPT[11:2]);
    reg_sel_next[SEL_DEMAP]        = (paddr[11:2] == CRX_REG_DEMAP[11:2]);
    reg_sel_next[SEL_TAP_INDEX]    = (paddr[11:2] == CRX_REG_TAP_INDEX[11:2]);
    reg_sel_next[SEL_TAP_DATA]     = (paddr[11:2] == CRX_REG_TAP_DATA[11:2]);
    reg_sel_next[SEL_STATUS]       = (paddr[11:2] == CRX_REG_STATUS[11:2]);
    reg_sel_next[SEL_PILOT_STATUS] = (paddr[11:2] == CRX_REG_PILOT_STATUS[11:2]);
    reg_sel_next[SEL_FREQ]         = (paddr[11:2] == CRX_REG_FREQ[11:2]);
    reg_sel_next[SEL_NOISE]        = (paddr[11:2] == CRX_REG_NOISE[11:2]);
    reg_sel_next[SEL_IRQ_STATUS]   = (paddr[11:2] == CRX_REG_IRQ_STATUS[11:2]);
    reg_sel_next[SEL_IRQ_MASK]     = (paddr[11:2] == CRX_REG_IRQ_MASK[11:2]);
    reg_sel_next[SEL_CNT_CTRL]     = (paddr[11:2] == CRX_REG_CNT_CTRL[11:2]);
    for (n = 0; n < CRX_COUNTERS; n = n + 1) begin
      reg_sel_next[SEL_COUNT+n] = (paddr[11:2] == CRX_REG_CNT_BASE[11:2] + n[WORD_ADDR_W-1:0]);
    end
    for (n = 0; n < TAPS; n = n + 1) begin
      reg_sel_next[SEL_TAP_STAGE+n] =
          (paddr[11:2] == CRX_REG_TAP_STAGE_BASE[11:2] + n[WORD_ADDR_W-1:0]);
    end
  end

  // The select is reloaded every cycle and used only in an access phase, so it needs no reset
  always @(posedge clk) begin
    reg_sel_q <= reg_sel_next;
  end

  // ---------------------------------------------------------------------------
  // Access phase and response

  reg [SET_W-1:0] set_pend_q;
  reg [SET_W-1:0] set_cfg_q;
  reg [CRX_CMD_BITS-1:0] cmd_pend_q;
  reg [CRX_CMD_BITS-1:0] cmd_cfg_q;

  wire reg_access = rst_n && psel && penable;
  wire reg_read_only = reg_sel_q[SEL_ID] || reg_sel_q[SEL_TAP_DATA] || reg_sel_q[SEL_STATUS]
      || reg_sel_q[SEL_PILOT_STATUS] || reg_sel_q[SEL_FREQ] || reg_sel_q[SEL_NOISE]
      || (|reg_sel_q[SEL_COUNT+:CRX_COUNTERS]);
  wire reg_index_bad = reg_sel_q[SEL_TAP_INDEX] && (pwdata[CRX_TAP_IDX_W-1:0] > TAP_INDEX_LAST);
  wire reg_load_bad = reg_sel_q[SEL_CMD] && pwdata[CRX_CMD_TAP_LOAD]
      && !set_cfg_q[SET_CTRL_LO+CRX_CTRL_FREEZE];
  wire reg_error = !(|reg_sel_q) || (pwrite && (reg_read_only || reg_index_bad || reg_load_bad));
  wire [SELS-1:0] reg_wr = {SELS{reg_access && pwrite && !reg_error}} & reg_sel_q;

  assign pready  = reg_access;
  assign pslverr = reg_access && reg_error;

  // ---------------------------------------------------------------------------
  // Pending settings

  wire [CRX_SLIP_W-1:0] slip_wr = pwdata[CRX_PILOT_SLIP_LO+:CRX_SLIP_W];
  wire [CRX_GAIN4_W-1:0] loss_wr = pwdata[CRX_PILOT_LOSS_LO+:CRX_GAIN4_W];
  wire [CRX_GAIN4_W-1:0] slope_gain_wr = pwdata[CRX_FLOOP_SLOPE_GAIN_LO+:CRX_GAIN4_W];
  wire [CRX_U_LOG2_W-1:0] u_log2_wr = pwdata[CRX_ADAPT_U_LOG2_LO+:CRX_U_LOG2_W];

  // Clamp FREQ_INIT to the oscillator's range
  wire signed [CRX_NCO_W-1:0] freq_init_wr = pwdata[CRX_NCO_W-1:0];
  wire [CRX_NCO_W-1:0] freq_init_wr_sat = (freq_init_wr > NCO_LIMIT) ? NCO_LIMIT
      : (freq_init_wr < -NCO_LIMIT) ? -NCO_LIMIT : freq_init_wr;

  // Store a count of 0 as 1, U_LOG2 above its range as the top value and SLOPE_GAIN below the
  // locked loop's stable range as its lowest stable value
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_pend_q <= SET_RESET;
    end else begin
      if (reg_wr[SEL_CTRL]) begin
        set_pend_q[SET_CTRL_LO+:CRX_CTRL_BITS] <= pwdata[CRX_CTRL_BITS-1:0];
      end
      if (reg_wr[SEL_INPUT]) begin
        set_pend_q[SET_LOS_LO+:CRX_POWER_W]   <= pwdata[CRX_INPUT_LOS_LO+:CRX_POWER_W];
        set_pend_q[SET_SAT_LO+:CRX_SAT_CNT_W] <= pwdata[CRX_INPUT_SAT_LO+:CRX_SAT_CNT_W];
      end
      if (reg_wr[SEL_FREQ_INIT]) begin
        set_pend_q[SET_FREQ_INIT_LO+:CRX_NCO_W] <= freq_init_wr_sat;
      end
      if (reg_wr[SEL_FREQ_LOOP]) begin
        set_pend_q[SET_FREQ_GAIN_LO+:CRX_GAIN4_W] <= pwdata[CRX_FLOOP_FREQ_GAIN_LO+:CRX_GAIN4_W];
        set_pend_q[SET_SLOPE_GAIN_LO+:CRX_GAIN4_W] <=
            (slope_gain_wr < CRX_SLOPE_GAIN_MIN) ? CRX_SLOPE_GAIN_MIN : slope_gain_wr;
        set_pend_q[SET_FD_THRESH_LO+:CRX_THRESH16_W] <=
            pwdata[CRX_FLOOP_FD_THRESH_LO+:CRX_THRESH16_W];
      end
      if (reg_wr[SEL_PHASE]) begin
        set_pend_q[SET_BPS_LIMIT_LO+:CRX_BYTE_W] <= pwdata[CRX_PHASE_BPS_LIMIT_LO+:CRX_BYTE_W];
      end
      if (reg_wr[SEL_PILOT]) begin
        set_pend_q[SET_MARGIN_LO+:CRX_BYTE_W] <= pwdata[CRX_PILOT_MARGIN_LO+:CRX_BYTE_W];
        set_pend_q[SET_SLIP_LO+:CRX_SLIP_W] <=
            (slip_wr == {CRX_SLIP_W{1'b0}}) ? CRX_SLIP_CONFIRM_MIN : slip_wr;
        set_pend_q[SET_LOSS_LO+:CRX_GAIN4_W] <=
            (loss_wr == {CRX_GAIN4_W{1'b0}}) ? CRX_LOSS_LIMIT_MIN : loss_wr;
      end
      if (reg_wr[SEL_ACQ_WORDS]) begin
        set_pend_q[SET_CMA_WORDS_LO+:CRX_THRESH16_W] <= pwdata[CRX_ACQW_CMA_LO+:CRX_THRESH16_W];
        set_pend_q[SET_SYNC_LO+:CRX_THRESH16_W]      <= pwdata[CRX_ACQW_SYNC_LO+:CRX_THRESH16_W];
      end
      if (reg_wr[SEL_ACQ_TIMEOUT]) begin
        set_pend_q[SET_ACQ_TIMEOUT_LO+:CRX_THRESH16_W] <=
            pwdata[CRX_ACQT_TIMEOUT_LO+:CRX_THRESH16_W];
      end
      if (reg_wr[SEL_ADAPT]) begin
        set_pend_q[SET_MU_CMA_LO+:CRX_GAIN4_W] <= pwdata[CRX_ADAPT_MU_CMA_LO+:CRX_GAIN4_W];
        set_pend_q[SET_MU_DD_LO+:CRX_GAIN4_W] <= pwdata[CRX_ADAPT_MU_DD_LO+:CRX_GAIN4_W];
        set_pend_q[SET_U_LOG2_LO+:CRX_U_LOG2_W] <=
            (u_log2_wr > U_LOG2_TOP) ? U_LOG2_TOP : u_log2_wr;
        set_pend_q[SET_RADIUS_LO+:CRX_THRESH16_W] <= pwdata[CRX_ADAPT_RADIUS_LO+:CRX_THRESH16_W];
      end
      if (reg_wr[SEL_DEMAP]) begin
        set_pend_q[SET_LLR_GAIN_LO+:CRX_LLR_GAIN_W] <= pwdata[CRX_DEMAP_GAIN_LO+:CRX_LLR_GAIN_W];
        set_pend_q[SET_PRIOR_LO+:CRX_PRIOR_W]       <= pwdata[CRX_DEMAP_PRIOR_LO+:CRX_PRIOR_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit

  // Count words from the datapath reset: commits follow the pending copy until word 0
  reg dp_started_q;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_started_q <= 1'b0;
    end else if (in_valid) begin
      dp_started_q <= 1'b1;
    end
  end

  wire commit_follow = !dp_started_q && !in_valid;
  wire commit_word = dp_started_q && in_valid && (&in_tag[COMMIT_LOG2-1:0]);
  wire [CRX_CMD_BITS-1:0] cmd_wr = {CRX_CMD_BITS{reg_wr[SEL_CMD]}} & pwdata[CRX_CMD_BITS-1:0];
  wire pend_freeze = set_pend_q[SET_CTRL_LO+CRX_CTRL_FREEZE];

  // Reset the committed copy with the datapath, never with presetn. A register reset then
  // reaches the cfg_* outputs only through a commit, so every unit changes at one word.
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      set_cfg_q <= SET_RESET;
    end else if (commit_follow || commit_word) begin
      set_cfg_q <= set_pend_q;
    end
  end

  // Hold commands pending until a word commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pend_q <= {CRX_CMD_BITS{1'b0}};
    end else begin
      cmd_pend_q <= (commit_word ? {CRX_CMD_BITS{1'b0}} : cmd_pend_q) | cmd_wr;
    end
  end

  // Drop a tap load at its commit unless FREEZE goes with it
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      cmd_cfg_q <= {CRX_CMD_BITS{1'b0}};
    end else if (commit_word) begin
      cmd_cfg_q[CRX_CMD_RESTART]  <= cmd_pend_q[CRX_CMD_RESTART];
      cmd_cfg_q[CRX_CMD_TAP_LOAD] <= cmd_pend_q[CRX_CMD_TAP_LOAD] && pend_freeze;
    end
  end

  // Staged taps, with -2048 stored as -2047
  wire [CRX_TAP_W-1:0] tap_i_wr = pwdata[CRX_TAP_I_LO+:CRX_TAP_W];
  wire [CRX_TAP_W-1:0] tap_q_wr = pwdata[CRX_TAP_Q_LO+:CRX_TAP_W];
  wire [CRX_CTAP_W-1:0] tap_wr_value = {
    (tap_q_wr == TAP_MIN) ? TAP_MIN_SAT : tap_q_wr, (tap_i_wr == TAP_MIN) ? TAP_MIN_SAT : tap_i_wr
  };
  wire [CRX_TAP_BUS_W-1:0] tap_pend;

  generate
    for (i = 0; i < TAPS; i = i + 1) begin : g_stage
      localparam [CRX_CTAP_W-1:0] STAGE_RESET =
          (i == CRX_TAP_CENTER || i == CRX_F_YY * CRX_TAPS + CRX_TAP_CENTER) ? TAP_ONE
          : {CRX_CTAP_W{1'b0}};
      reg [CRX_CTAP_W-1:0] stage_q;
      reg [CRX_CTAP_W-1:0] cfg_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q <= STAGE_RESET;
        end else if (reg_wr[SEL_TAP_STAGE+i]) begin
          stage_q <= tap_wr_value;
        end
      end

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          cfg_q <= STAGE_RESET;
        end else if (commit_follow || commit_word) begin
          cfg_q <= stage_q;
        end
      end

      assign tap_pend[i*CRX_CTAP_W+:CRX_CTAP_W]       = stage_q;
      assign cfg_tap_values[i*CRX_CTAP_W+:CRX_CTAP_W] = cfg_q;
    end
  endgenerate

  assign cfg_los_thresh   = set_cfg_q[SET_LOS_LO+:CRX_POWER_W];
  assign cfg_sat_limit    = set_cfg_q[SET_SAT_LO+:CRX_SAT_CNT_W];
  assign cfg_freq_init    = set_cfg_q[SET_FREQ_INIT_LO+:CRX_NCO_W];
  assign cfg_freq_gain    = set_cfg_q[SET_FREQ_GAIN_LO+:CRX_GAIN4_W];
  assign cfg_slope_gain   = set_cfg_q[SET_SLOPE_GAIN_LO+:CRX_GAIN4_W];
  assign cfg_fd_thresh    = set_cfg_q[SET_FD_THRESH_LO+:CRX_THRESH16_W];
  assign cfg_bps_limit    = set_cfg_q[SET_BPS_LIMIT_LO+:CRX_BYTE_W];
  assign cfg_lane_margin  = set_cfg_q[SET_MARGIN_LO+:CRX_BYTE_W];
  assign cfg_slip_confirm = set_cfg_q[SET_SLIP_LO+:CRX_SLIP_W];
  assign cfg_loss_limit   = set_cfg_q[SET_LOSS_LO+:CRX_GAIN4_W];
  assign cfg_cma_words    = set_cfg_q[SET_CMA_WORDS_LO+:CRX_THRESH16_W];
  assign cfg_sync_timeout = set_cfg_q[SET_SYNC_LO+:CRX_THRESH16_W];
  assign cfg_acq_timeout  = set_cfg_q[SET_ACQ_TIMEOUT_LO+:CRX_THRESH16_W];
  assign cfg_hold_cma     = set_cfg_q[SET_CTRL_LO+CRX_CTRL_HOLD_CMA];
  assign cfg_freeze       = set_cfg_q[SET_CTRL_LO+CRX_CTRL_FREEZE];
  assign cfg_restart      = cmd_cfg_q[CRX_CMD_RESTART];
  assign cfg_mu_cma       = set_cfg_q[SET_MU_CMA_LO+:CRX_GAIN4_W];
  assign cfg_mu_dd        = set_cfg_q[SET_MU_DD_LO+:CRX_GAIN4_W];
  assign cfg_u_log2       = set_cfg_q[SET_U_LOG2_LO+:CRX_U_LOG2_W];
  assign cfg_cma_radius   = set_cfg_q[SET_RADIUS_LO+:CRX_THRESH16_W];
  assign cfg_tap_load     = cmd_cfg_q[CRX_CMD_TAP_LOAD];
  assign cfg_llr_gain     = set_cfg_q[SET_LLR_GAIN_LO+:CRX_LLR_GAIN_W];
  assign cfg_prior        = set_cfg_q[SET_PRIOR_LO+:CRX_PRIOR_W];

  // ---------------------------------------------------------------------------
  // Tap readback

  reg [CRX_TAP_IDX_W-1:0] tap_index_q;
  reg [TAPS-1:0] tap_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_index_q <= {CRX_TAP_IDX_W{1'b0}};
      tap_sel_q   <= {{(TAPS - 1) {1'b0}}, 1'b1};
    end else if (reg_wr[SEL_TAP_INDEX]) begin
      tap_index_q <= pwdata[CRX_TAP_IDX_W-1:0];
      for (n = 0; n < TAPS; n = n + 1) begin
        tap_sel_q[n] <= (pwdata[CRX_TAP_IDX_W-1:0] == n[CRX_TAP_IDX_W-1:0]);
      end
    end
  end

  // AND-OR the selected applied tap
  reg [CRX_CTAP_W-1:0] tap_read;

  always @* begin
    tap_read = {CRX_CTAP_W{1'b0}};
    for (n = 0; n < TAPS; n = n + 1) begin
      tap_read = tap_read | ({CRX_CTAP_W{tap_sel_q[n]}} & adapt_taps[n*CRX_CTAP_W+:CRX_CTAP_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky status and interrupt

  reg [CRX_IRQ_BITS-1:0] irq_status_q;
  reg [CRX_IRQ_BITS-1:0] irq_mask_q;
  wire [CRX_IRQ_BITS-1:0] irq_set;
  wire [CRX_IRQ_BITS-1:0] irq_clear = {CRX_IRQ_BITS{reg_wr[SEL_IRQ_STATUS]}}
      & pwdata[CRX_IRQ_BITS-1:0];

  assign irq_set[CRX_IRQ_LOCK_GAIN] = acq_ev_lock_gain;
  assign irq_set[CRX_IRQ_LOCK_LOSS] = acq_ev_lock_loss;
  assign irq_set[CRX_IRQ_SLIP]      = pil_ev_valid && pil_ev_slip;
  assign irq_set[CRX_IRQ_SAT]       = in_valid && in_flags[CRX_WFLAG_SAT];
  assign irq_set[CRX_IRQ_LOS]       = in_valid && in_flags[CRX_WFLAG_LOS];

  // Let an event win over a clear of the same bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {CRX_IRQ_BITS{1'b0}};
      irq_mask_q   <= {CRX_IRQ_BITS{1'b0}};
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (reg_wr[SEL_IRQ_MASK]) begin
        irq_mask_q <= pwdata[CRX_IRQ_BITS-1:0];
      end
      irq <= |(irq_status_q & irq_mask_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and snapshots

  wire cnt_snapshot = reg_wr[SEL_CNT_CTRL] && pwdata[CRX_CNT_CTRL_SNAP];
  wire cnt_clear = reg_wr[SEL_CNT_CTRL] && pwdata[CRX_CNT_CTRL_CLEAR];
  wire [CRX_COUNTERS*INC_W-1:0] cnt_inc;

  // Select each counter's increment
  assign cnt_inc[CRX_CNT_WORDS_OUT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, dem_ev_word};
  assign cnt_inc[CRX_CNT_ERASED_WORDS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, dem_ev_erased};
  assign cnt_inc[CRX_CNT_SLIPS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, pil_ev_valid && pil_ev_slip};
  assign cnt_inc[CRX_CNT_DISAGREE*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, pil_ev_valid && pil_ev_disagree
  };
  assign cnt_inc[CRX_CNT_LOCK_LOSS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, acq_ev_lock_loss};
  assign cnt_inc[CRX_CNT_SAT_SAMPLES*INC_W+:INC_W] = {INC_W{in_valid}} & in_sat_count;
  assign cnt_inc[CRX_CNT_LOS_WORDS*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, in_valid && in_flags[CRX_WFLAG_LOS]
  };

  wire [CRX_COUNTERS*CNT_W-1:0] cnt_snap;

  generate
    for (i = 0; i < CRX_COUNTERS; i = i + 1) begin : g_count
      reg  [CNT_W-1:0] cnt_q;
      reg  [INC_W-1:0] inc_q;
      reg  [CNT_W-1:0] snap_q;
      wire [  CNT_W:0] sum = {1'b0, cnt_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc_q};
      wire [CNT_W-1:0] total = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];

      // Hold each increment for a cycle before adding it, to keep the input ports off the adder.
      // The count is cnt_q plus inc_q, so a snapshot takes the sum and a clear keeps the new event.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q  <= {CNT_W{1'b0}};
          inc_q  <= {INC_W{1'b0}};
          snap_q <= {CNT_W{1'b0}};
        end else begin
          cnt_q <= cnt_clear ? {CNT_W{1'b0}} : total;
          inc_q <= cnt_inc[i*INC_W+:INC_W];
          if (cnt_snapshot) begin
            snap_q <= total;
          end
        end
      end

      assign cnt_snap[i*CNT_W+:CNT_W] = snap_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data

  wire [SELS*DATA_W-1:0] reg_rd_value;

  assign reg_rd_value[SEL_ID*DATA_W+:DATA_W] = CRX_ID_VALUE;
  assign reg_rd_value[SEL_CTRL*DATA_W+:DATA_W] = {
    {(DATA_W - CRX_CTRL_BITS) {1'b0}}, set_pend_q[SET_CTRL_LO+:CRX_CTRL_BITS]
  };
  assign reg_rd_value[SEL_CMD*DATA_W+:DATA_W] = {{(DATA_W - CRX_CMD_BITS) {1'b0}}, cmd_pend_q};
  assign reg_rd_value[SEL_INPUT*DATA_W+:DATA_W] = {
    9'd0, set_pend_q[SET_SAT_LO+:CRX_SAT_CNT_W], set_pend_q[SET_LOS_LO+:CRX_POWER_W]
  };
  assign reg_rd_value[SEL_FREQ_INIT*DATA_W+:DATA_W] = {
    8'd0, set_pend_q[SET_FREQ_INIT_LO+:CRX_NCO_W]
  };
  assign reg_rd_value[SEL_FREQ_LOOP*DATA_W+:DATA_W] = {
    set_pend_q[SET_FD_THRESH_LO+:CRX_THRESH16_W],
    8'd0,
    set_pend_q[SET_SLOPE_GAIN_LO+:CRX_GAIN4_W],
    set_pend_q[SET_FREQ_GAIN_LO+:CRX_GAIN4_W]
  };
  assign reg_rd_value[SEL_PHASE*DATA_W+:DATA_W] = {24'd0, set_pend_q[SET_BPS_LIMIT_LO+:CRX_BYTE_W]};
  assign reg_rd_value[SEL_PILOT*DATA_W+:DATA_W] = {
    16'd0,
    set_pend_q[SET_LOSS_LO+:CRX_GAIN4_W],
    2'd0,
    set_pend_q[SET_SLIP_LO+:CRX_SLIP_W],
    set_pend_q[SET_MARGIN_LO+:CRX_BYTE_W]
  };
  assign reg_rd_value[SEL_ACQ_WORDS*DATA_W+:DATA_W] = {
    set_pend_q[SET_SYNC_LO+:CRX_THRESH16_W], set_pend_q[SET_CMA_WORDS_LO+:CRX_THRESH16_W]
  };
  assign reg_rd_value[SEL_ACQ_TIMEOUT*DATA_W+:DATA_W] = {
    16'd0, set_pend_q[SET_ACQ_TIMEOUT_LO+:CRX_THRESH16_W]
  };
  assign reg_rd_value[SEL_ADAPT*DATA_W+:DATA_W] = {
    set_pend_q[SET_RADIUS_LO+:CRX_THRESH16_W],
    5'd0,
    set_pend_q[SET_U_LOG2_LO+:CRX_U_LOG2_W],
    set_pend_q[SET_MU_DD_LO+:CRX_GAIN4_W],
    set_pend_q[SET_MU_CMA_LO+:CRX_GAIN4_W]
  };
  assign reg_rd_value[SEL_DEMAP*DATA_W+:DATA_W] = {
    20'd0, set_pend_q[SET_PRIOR_LO+:CRX_PRIOR_W], set_pend_q[SET_LLR_GAIN_LO+:CRX_LLR_GAIN_W]
  };
  assign reg_rd_value[SEL_TAP_INDEX*DATA_W+:DATA_W] = {
    {(DATA_W - CRX_TAP_IDX_W) {1'b0}}, tap_index_q
  };
  assign reg_rd_value[SEL_TAP_DATA*DATA_W+:DATA_W] = {
    4'd0, tap_read[CRX_TAP_W+:CRX_TAP_W], 4'd0, tap_read[0+:CRX_TAP_W]
  };
  assign reg_rd_value[SEL_STATUS*DATA_W+:DATA_W] = {
    26'd0, pil_skew, pil_swap, acq_locked, acq_state
  };
  assign reg_rd_value[SEL_PILOT_STATUS*DATA_W+:DATA_W] = {
    10'd0, pil_poly_y, pil_poly_x, pil_rot_y, pil_rot_x, 3'd0, pil_lane_y, 3'd0, pil_lane_x
  };
  assign reg_rd_value[SEL_FREQ*DATA_W+:DATA_W] = {
    {(DATA_W - CRX_NCO_W) {nco_freq[CRX_NCO_W-1]}}, nco_freq
  };
  assign reg_rd_value[SEL_NOISE*DATA_W+:DATA_W] = {dem_noise_y, dem_noise_x};
  assign reg_rd_value[SEL_IRQ_STATUS*DATA_W+:DATA_W] = {
    {(DATA_W - CRX_IRQ_BITS) {1'b0}}, irq_status_q
  };
  assign reg_rd_value[SEL_IRQ_MASK*DATA_W+:DATA_W] = {{(DATA_W - CRX_IRQ_BITS) {1'b0}}, irq_mask_q};
  assign reg_rd_value[SEL_CNT_CTRL*DATA_W+:DATA_W] = {DATA_W{1'b0}};
  assign reg_rd_value[SEL_COUNT*DATA_W+:CRX_COUNTERS*DATA_W] = cnt_snap;

  generate
    for (i = 0; i < TAPS; i = i + 1) begin : g_stage_rd
      assign reg_rd_value[(SEL_TAP_STAGE+i)*DATA_W+:DATA_W] = {
        4'd0, tap_pend[i*CRX_CTAP_W+CRX_TAP_W+:CRX_TAP_W], 4'd0, tap_pend[i*CRX_CTAP_W+:CRX_TAP_W]
      };
    end
  endgenerate

  // AND-OR the selected word, driving zero outside an error-free read access
  reg [DATA_W-1:0] reg_rd_data;

  always @* begin
    reg_rd_data = {DATA_W{1'b0}};
    for (n = 0; n < SELS; n = n + 1) begin
      reg_rd_data = reg_rd_data | ({DATA_W{reg_sel_q[n]}} & reg_rd_value[n*DATA_W+:DATA_W]);
    end
  end

  assign prdata = (reg_access && !pwrite) ? reg_rd_data : {DATA_W{1'b0}};

endmodule
