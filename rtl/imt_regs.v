// Registers, counters and interrupt

module imt_regs (
    input wire clk,
    input wire rst_n,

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

    output wire         cfg_early_term,
    output wire [ 63:0] cfg_align,
    output wire [  5:0] cfg_threshold,
    output wire [  3:0] cfg_lock_count,
    output wire [  3:0] cfg_unlock_count,
    output wire [  3:0] cfg_fail_limit,
    output wire [  6:0] cfg_fail_dist,
    output reg          cfg_framer_write,
    output wire [  4:0] cfg_gain,
    output wire [  3:0] cfg_floor,
    output wire [ 14:0] cfg_erase_limit,
    output wire [159:0] cfg_mean_table,
    output wire [ 24:0] cfg_alpha,
    output wire [ 24:0] cfg_beta,

    input wire        st_rx_lock,
    input wire        st_tx_in_step,
    input wire        ev_lock_acq,
    input wire        ev_lock_lost,
    input wire [ 3:0] ev_erase_count,
    input wire        ev_blk_out,
    input wire [31:0] ev_blk_status,
    input wire        ev_tx_block,
    input wire        ev_tx_underrun,
    input wire        ev_tx_sync_err
);

  `include "imt_params.vh"
  `include "imt_regmap.vh"

  localparam integer DATA_W = IMT_APB_DATA_W;
  localparam integer CNT_W = 32;
  localparam integer INC_W = IMT_ST_CORR_W;
  localparam integer ENTRY_W = 2 * IMT_PARAM_W;

  // Register selects, one per mapped word
  localparam integer SEL_ID = 0;
  localparam integer SEL_CTRL = 1;
  localparam integer SEL_ALIGN_LO = 2;
  localparam integer SEL_ALIGN_HI = 3;
  localparam integer SEL_FRAMER = 4;
  localparam integer SEL_COND = 5;
  localparam integer SEL_STATUS = 6;
  localparam integer SEL_IRQ_STATUS = 7;
  localparam integer SEL_IRQ_MASK = 8;
  localparam integer SEL_CNT_CTRL = 9;
  localparam integer SEL_COUNT = 10;
  localparam integer SEL_MEAN = SEL_COUNT + IMT_COUNTERS;
  localparam integer SEL_ALPHA = SEL_MEAN + IMT_MEAN_ENTRIES;
  localparam integer SEL_BETA = SEL_ALPHA + IMT_TABLE_PASSES;
  localparam integer SELS = SEL_BETA + IMT_TABLE_PASSES;

  // Field positions
  localparam integer FRM_THRESH_LO = 0;
  localparam integer FRM_LOCK_LO = 8;
  localparam integer FRM_UNLOCK_LO = 12;
  localparam integer FRM_FAIL_LO = 16;
  localparam integer FRM_DIST_LO = 20;
  localparam integer COND_GAIN_LO = 0;
  localparam integer COND_FLOOR_LO = 8;
  localparam integer COND_ERASE_LO = 16;
  localparam integer MEAN_CLIP_LO = 0;
  localparam integer MEAN_SCALE_LO = 8;
  localparam integer CNT_CTRL_SNAP = 0;
  localparam integer CNT_CTRL_CLEAR = 1;

  localparam integer WORD_ADDR_W = IMT_APB_ADDR_W - 2;

  genvar i;

  // Decode the address every cycle, so the select is ready in the access phase
  reg [SELS-1:0] reg_sel_q;
  reg [SELS-1:0] reg_sel_next;
  integer n;

  always @* begin
    reg_sel_next                 = {SELS{1'b0}};
    reg_sel_next[SEL_ID]         = (paddr[11:2] == IMT_REG_ID[11:2]);
    reg_sel_next[SEL_CTRL]       = (paddr[11:2] == IMT_REG_CTRL[11:2]);
    reg_sel_next[SEL_ALIGN_LO]   = (paddr[11:2] == IMT_REG_ALIGN_LO[11:2]);
    reg_sel_next[SEL_ALIGN_HI]   = (paddr[11:2] == IMT_REG_ALIGN_HI[11:2]);
    reg_sel_next[SEL_FRAMER]     = (paddr[11:2] == IMT_REG_FRAMER[11:2]);
    reg_sel_next[SEL_COND]       = (paddr[11:2] == IMT_REG_COND[11:2]);
    reg_sel_next[SEL_STATUS]     = (paddr[11:2] == IMT_REG_STATUS[11:2]);
    reg_sel_next[SEL_IRQ_STATUS] = (paddr[11:2] == IMT_REG_IRQ_STATUS[11:2]);
    reg_sel_next[SEL_IRQ_MASK]   = (paddr[11:2] == IMT_REG_IRQ_MASK[11:2]);
    reg_sel_next[SEL_CNT_CTRL]   = (paddr[11:2] == IMT_REG_CNT_CTRL[11:2]);
    for (n = 0; n < IMT_COUNTERS; n = n + 1) begin
      reg_sel_next[SEL_COUNT+n] = (paddr[11:2] == IMT_REG_CNT_BASE[11:2] + n[WORD_ADDR_W-1:0]);
    end
    for (n = 0; n < IMT_MEAN_ENTRIES; n = n + 1) begin
      reg_sel_next[SEL_MEAN+n] = (paddr[11:2] == IMT_REG_MEAN_BASE[11:2] + n[WORD_ADDR_W-1:0]);
    end
    for (n = 0; n < IMT_TABLE_PASSES; n = n + 1) begin
      reg_sel_next[SEL_ALPHA+n] = (paddr[11:2] == IMT_REG_ALPHA_BASE[11:2] + n[WORD_ADDR_W-1:0]);
      reg_sel_next[SEL_BETA+n]  = (paddr[11:2] == IMT_REG_BETA_BASE[11:2] + n[WORD_ADDR_W-1:0]);
    end
  end

  // The select is reloaded every cycle and used only in an access phase, so it needs no reset
  always @(posedge clk) begin
    reg_sel_q <= reg_sel_next;
  end

  // Access phase and response
  wire reg_access = rst_n && psel && penable;
  wire reg_read_only = reg_sel_q[SEL_ID] || reg_sel_q[SEL_STATUS]
      || (|reg_sel_q[SEL_COUNT+:IMT_COUNTERS]);
  wire reg_error = !(|reg_sel_q) || (pwrite && reg_read_only);
  wire [SELS-1:0] reg_wr = {SELS{reg_access && pwrite && !reg_error}} & reg_sel_q;

  assign pready  = reg_access;
  assign pslverr = reg_access && reg_error;

  // ---------------------------------------------------------------------------
  // Settings

  reg                         ctrl_early_term_q;
  reg  [     IMT_ALIGN_W-1:0] align_q;
  reg  [    IMT_THRESH_W-1:0] frm_threshold_q;
  reg  [     IMT_COUNT_W-1:0] frm_lock_count_q;
  reg  [     IMT_COUNT_W-1:0] frm_unlock_count_q;
  reg  [     IMT_COUNT_W-1:0] frm_fail_limit_q;
  reg  [ IMT_FAIL_DIST_W-1:0] frm_fail_dist_q;
  reg  [     IMT_PARAM_W-1:0] cond_gain_q;
  reg  [      IMT_MEAN_W-1:0] cond_floor_q;
  reg  [IMT_ERASED_CNT_W-1:0] cond_erase_limit_q;
  reg  [    IMT_IRQ_BITS-1:0] irq_mask_q;

  wire [     IMT_COUNT_W-1:0] frm_lock_count_wr = pwdata[FRM_LOCK_LO+:IMT_COUNT_W];
  wire [     IMT_COUNT_W-1:0] frm_unlock_count_wr = pwdata[FRM_UNLOCK_LO+:IMT_COUNT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_early_term_q  <= 1'b1;
      align_q            <= IMT_ALIGN_DEFAULT;
      frm_threshold_q    <= IMT_THRESH_DEFAULT;
      frm_lock_count_q   <= IMT_LOCK_CNT_DEFAULT;
      frm_unlock_count_q <= IMT_UNLOCK_CNT_DEFAULT;
      frm_fail_limit_q   <= IMT_FAIL_LIM_DEFAULT;
      frm_fail_dist_q    <= IMT_FAIL_DIST_DEFAULT;
      cond_gain_q        <= IMT_GAIN_DEFAULT;
      cond_floor_q       <= IMT_FLOOR_DEFAULT;
      cond_erase_limit_q <= IMT_ERASE_LIM_DEFAULT;
      irq_mask_q         <= {IMT_IRQ_BITS{1'b0}};
    end else begin
      if (reg_wr[SEL_CTRL]) begin
        ctrl_early_term_q <= pwdata[0];
      end
      if (reg_wr[SEL_ALIGN_LO]) begin
        align_q[31:0] <= pwdata;
      end
      if (reg_wr[SEL_ALIGN_HI]) begin
        align_q[63:32] <= pwdata;
      end

      // Store a lock or unlock count written as 0 as 1
      if (reg_wr[SEL_FRAMER]) begin
        frm_threshold_q <= pwdata[FRM_THRESH_LO+:IMT_THRESH_W];
        frm_lock_count_q <= (frm_lock_count_wr == {IMT_COUNT_W{1'b0}}) ? 4'd1 : frm_lock_count_wr;
        frm_unlock_count_q <= (frm_unlock_count_wr == {IMT_COUNT_W{1'b0}}) ? 4'd1
            : frm_unlock_count_wr;
        frm_fail_limit_q <= pwdata[FRM_FAIL_LO+:IMT_COUNT_W];
        frm_fail_dist_q <= pwdata[FRM_DIST_LO+:IMT_FAIL_DIST_W];
      end

      if (reg_wr[SEL_COND]) begin
        cond_gain_q        <= pwdata[COND_GAIN_LO+:IMT_PARAM_W];
        cond_floor_q       <= pwdata[COND_FLOOR_LO+:IMT_MEAN_W];
        cond_erase_limit_q <= pwdata[COND_ERASE_LO+:IMT_ERASED_CNT_W];
      end
      if (reg_wr[SEL_IRQ_MASK]) begin
        irq_mask_q <= pwdata[IMT_IRQ_BITS-1:0];
      end
    end
  end

  // Pulse after every framer setting write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_framer_write <= 1'b0;
    end else begin
      cfg_framer_write <= reg_wr[SEL_ALIGN_LO] || reg_wr[SEL_ALIGN_HI] || reg_wr[SEL_FRAMER];
    end
  end

  assign cfg_early_term   = ctrl_early_term_q;
  assign cfg_align        = align_q;
  assign cfg_threshold    = frm_threshold_q;
  assign cfg_lock_count   = frm_lock_count_q;
  assign cfg_unlock_count = frm_unlock_count_q;
  assign cfg_fail_limit   = frm_fail_limit_q;
  assign cfg_fail_dist    = frm_fail_dist_q;
  assign cfg_gain         = cond_gain_q;
  assign cfg_floor        = cond_floor_q;
  assign cfg_erase_limit  = cond_erase_limit_q;

  // Mean, alpha and beta tables
  generate
    for (i = 0; i < IMT_MEAN_ENTRIES; i = i + 1) begin : g_mean
      localparam [IMT_PARAM_W-1:0] CLIP_DEFAULT = (8 + 2 * i > 31) ? 5'd31 : 8 + 2 * i;
      reg [IMT_PARAM_W-1:0] clip_q;
      reg [IMT_PARAM_W-1:0] scale_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clip_q  <= CLIP_DEFAULT;
          scale_q <= IMT_SCALE_DEFAULT;
        end else if (reg_wr[SEL_MEAN+i]) begin
          clip_q  <= pwdata[MEAN_CLIP_LO+:IMT_PARAM_W];
          scale_q <= pwdata[MEAN_SCALE_LO+:IMT_PARAM_W];
        end
      end

      assign cfg_mean_table[i*ENTRY_W+:ENTRY_W] = {scale_q, clip_q};
    end

    for (i = 0; i < IMT_TABLE_PASSES; i = i + 1) begin : g_pass
      reg [IMT_PARAM_W-1:0] alpha_q;
      reg [IMT_PARAM_W-1:0] beta_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alpha_q <= IMT_ALPHA_DEFAULT[i*IMT_PARAM_W+:IMT_PARAM_W];
          beta_q  <= IMT_BETA_DEFAULT[i*IMT_PARAM_W+:IMT_PARAM_W];
        end else begin
          if (reg_wr[SEL_ALPHA+i]) begin
            alpha_q <= pwdata[IMT_PARAM_W-1:0];
          end
          if (reg_wr[SEL_BETA+i]) begin
            beta_q <= pwdata[IMT_PARAM_W-1:0];
          end
        end
      end

      assign cfg_alpha[i*IMT_PARAM_W+:IMT_PARAM_W] = alpha_q;
      assign cfg_beta[i*IMT_PARAM_W+:IMT_PARAM_W]  = beta_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sticky status and interrupt

  reg [IMT_IRQ_BITS-1:0] irq_status_q;
  wire [IMT_IRQ_BITS-1:0] irq_set;
  wire [IMT_IRQ_BITS-1:0] irq_clear = {IMT_IRQ_BITS{reg_wr[SEL_IRQ_STATUS]}}
      & pwdata[IMT_IRQ_BITS-1:0];

  assign irq_set[IMT_IRQ_LOCK_ACQ]    = ev_lock_acq;
  assign irq_set[IMT_IRQ_LOCK_LOST]   = ev_lock_lost;
  assign irq_set[IMT_IRQ_UNCORR]      = ev_blk_out && ev_blk_status[IMT_ST_UNCORR];
  assign irq_set[IMT_IRQ_LOW_CONF]    = ev_blk_out && ev_blk_status[IMT_ST_LOW_CONF];
  assign irq_set[IMT_IRQ_TX_UNDERRUN] = ev_tx_underrun;
  assign irq_set[IMT_IRQ_TX_SYNC_ERR] = ev_tx_sync_err;

  // Let an event win over a clear of the same bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IMT_IRQ_BITS{1'b0}};
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq          <= |(irq_status_q & irq_mask_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and snapshots

  wire cnt_snapshot = reg_wr[SEL_CNT_CTRL] && pwdata[CNT_CTRL_SNAP];
  wire cnt_clear = reg_wr[SEL_CNT_CTRL] && pwdata[CNT_CTRL_CLEAR];
  wire [IMT_COUNTERS*INC_W-1:0] cnt_inc;

  // Select each counter's increment
  assign cnt_inc[IMT_CNT_BLOCKS_OUT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ev_blk_out};
  assign cnt_inc[IMT_CNT_CLEAN*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, ev_blk_out && ev_blk_status[IMT_ST_CLEAN]
  };
  assign cnt_inc[IMT_CNT_UNCORR*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, ev_blk_out && ev_blk_status[IMT_ST_UNCORR]
  };
  assign cnt_inc[IMT_CNT_CORR_BITS*INC_W+:INC_W]   =
      {INC_W{ev_blk_out}} & ev_blk_status[IMT_ST_CORR_LO+:IMT_ST_CORR_W];
  assign cnt_inc[IMT_CNT_MARK_MISS*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, ev_blk_out && ev_blk_status[IMT_ST_MARK_MISS]
  };
  assign cnt_inc[IMT_CNT_LOCK_LOSS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ev_lock_lost};
  assign cnt_inc[IMT_CNT_LOW_CONF*INC_W+:INC_W] = {
    {(INC_W - 1) {1'b0}}, ev_blk_out && ev_blk_status[IMT_ST_LOW_CONF]
  };
  assign cnt_inc[IMT_CNT_ERASE_FLAGS*INC_W+:INC_W] = {{(INC_W - 4) {1'b0}}, ev_erase_count};
  assign cnt_inc[IMT_CNT_TX_BLOCKS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ev_tx_block};
  assign cnt_inc[IMT_CNT_TX_UNDERRUN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ev_tx_underrun};
  assign cnt_inc[IMT_CNT_TX_SYNC_ERR*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, ev_tx_sync_err};

  wire [IMT_COUNTERS*CNT_W-1:0] cnt_snap;

  generate
    for (i = 0; i < IMT_COUNTERS; i = i + 1) begin : g_count
      reg  [CNT_W-1:0] cnt_q;
      reg  [INC_W-1:0] inc_q;
      reg  [CNT_W-1:0] snap_q;
      wire [  CNT_W:0] sum = {1'b0, cnt_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc_q};
      wire [CNT_W-1:0] total = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];

      // Hold each increment for a cycle before adding it, to keep the input ports off the adder.
      // The count is cnt_q plus inc_q, so a snapshot takes the sum and a clear keeps the new event.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= {CNT_W{1'b0}};
          inc_q <= {INC_W{1'b0}};
        end else begin
          cnt_q <= cnt_clear ? {CNT_W{1'b0}} : total;
          inc_q <= cnt_inc[i*INC_W+:INC_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snap_q <= {CNT_W{1'b0}};
        end else if (cnt_snapshot) begin
          snap_q <= total;
        end
      end

      assign cnt_snap[i*CNT_W+:CNT_W] = snap_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data

  wire [SELS*DATA_W-1:0] reg_rd_value;

  assign reg_rd_value[SEL_ID*DATA_W+:DATA_W] = IMT_ID_VALUE;
  assign reg_rd_value[SEL_CTRL*DATA_W+:DATA_W] = {31'd0, ctrl_early_term_q};
  assign reg_rd_value[SEL_ALIGN_LO*DATA_W+:DATA_W] = align_q[31:0];
  assign reg_rd_value[SEL_ALIGN_HI*DATA_W+:DATA_W] = align_q[63:32];
  assign reg_rd_value[SEL_FRAMER*DATA_W+:DATA_W] = {
    5'd0,
    frm_fail_dist_q,
    frm_fail_limit_q,
    frm_unlock_count_q,
    frm_lock_count_q,
    2'd0,
    frm_threshold_q
  };
  assign reg_rd_value[SEL_COND*DATA_W+:DATA_W] = {
    1'b0, cond_erase_limit_q, 4'd0, cond_floor_q, 3'd0, cond_gain_q
  };
  assign reg_rd_value[SEL_STATUS*DATA_W+:DATA_W] = {30'd0, st_tx_in_step, st_rx_lock};
  assign reg_rd_value[SEL_IRQ_STATUS*DATA_W+:DATA_W] = {
    {(DATA_W - IMT_IRQ_BITS) {1'b0}}, irq_status_q
  };
  assign reg_rd_value[SEL_IRQ_MASK*DATA_W+:DATA_W] = {{(DATA_W - IMT_IRQ_BITS) {1'b0}}, irq_mask_q};
  assign reg_rd_value[SEL_CNT_CTRL*DATA_W+:DATA_W] = {DATA_W{1'b0}};
  assign reg_rd_value[SEL_COUNT*DATA_W+:IMT_COUNTERS*DATA_W] = cnt_snap;

  generate
    for (i = 0; i < IMT_MEAN_ENTRIES; i = i + 1) begin : g_mean_rd
      assign reg_rd_value[(SEL_MEAN+i)*DATA_W+:DATA_W] = {
        19'd0,
        cfg_mean_table[i*ENTRY_W+IMT_PARAM_W+:IMT_PARAM_W],
        3'd0,
        cfg_mean_table[i*ENTRY_W+:IMT_PARAM_W]
      };
    end
    for (i = 0; i < IMT_TABLE_PASSES; i = i + 1) begin : g_pass_rd
      assign reg_rd_value[(SEL_ALPHA+i)*DATA_W+:DATA_W] = {
        27'd0, cfg_alpha[i*IMT_PARAM_W+:IMT_PARAM_W]
      };
      assign reg_rd_value[(SEL_BETA+i)*DATA_W+:DATA_W] = {
        27'd0, cfg_beta[i*IMT_PARAM_W+:IMT_PARAM_W]
      };
    end
  endgenerate

  // AND-OR the selected word, driving zero outside a read access
  reg [DATA_W-1:0] reg_rd_data;

  always @* begin
    reg_rd_data = {DATA_W{1'b0}};
    for (n = 0; n < SELS; n = n + 1) begin
      reg_rd_data = reg_rd_data | ({DATA_W{reg_sel_q[n]}} & reg_rd_value[n*DATA_W+:DATA_W]);
    end
  end

  assign prdata = (reg_access && !pwrite) ? reg_rd_data : {DATA_W{1'b0}};

endmodule
