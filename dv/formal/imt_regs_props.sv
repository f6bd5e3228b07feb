// Register unit proof

module imt_regs_props (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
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

  localparam integer CFG_W = 324;

  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire         cfg_early_term;
  wire [ 63:0] cfg_align;
  wire [  5:0] cfg_threshold;
  wire [  3:0] cfg_lock_count;
  wire [  3:0] cfg_unlock_count;
  wire [  3:0] cfg_fail_limit;
  wire [  6:0] cfg_fail_dist;
  wire         cfg_framer_write;
  wire [  4:0] cfg_gain;
  wire [  3:0] cfg_floor;
  wire [ 14:0] cfg_erase_limit;
  wire [159:0] cfg_mean_table;
  wire [ 24:0] cfg_alpha;
  wire [ 24:0] cfg_beta;

  imt_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .cfg_early_term  (cfg_early_term),
      .cfg_align       (cfg_align),
      .cfg_threshold   (cfg_threshold),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_fail_limit  (cfg_fail_limit),
      .cfg_fail_dist   (cfg_fail_dist),
      .cfg_framer_write(cfg_framer_write),
      .cfg_gain        (cfg_gain),
      .cfg_floor       (cfg_floor),
      .cfg_erase_limit (cfg_erase_limit),
      .cfg_mean_table  (cfg_mean_table),
      .cfg_alpha       (cfg_alpha),
      .cfg_beta        (cfg_beta),
      .st_rx_lock      (st_rx_lock),
      .st_tx_in_step   (st_tx_in_step),
      .ev_lock_acq     (ev_lock_acq),
      .ev_lock_lost    (ev_lock_lost),
      .ev_erase_count  (ev_erase_count),
      .ev_blk_out      (ev_blk_out),
      .ev_blk_status   (ev_blk_status),
      .ev_tx_block     (ev_tx_block),
      .ev_tx_underrun  (ev_tx_underrun),
      .ev_tx_sync_err  (ev_tx_sync_err)
  );

  wire [CFG_W-1:0] cfg_all = {
    cfg_early_term,
    cfg_align,
    cfg_threshold,
    cfg_lock_count,
    cfg_unlock_count,
    cfg_fail_limit,
    cfg_fail_dist,
    cfg_gain,
    cfg_floor,
    cfg_erase_limit,
    cfg_mean_table,
    cfg_alpha,
    cfg_beta
  };

  // Decode the map from the address table
  wire [9:0] word = paddr[11:2];
  wire read_only = word == IMT_REG_ID[11:2] || word == IMT_REG_STATUS[11:2]
      || (word >= IMT_REG_CNT_BASE[11:2] && word < IMT_REG_CNT_BASE[11:2] + IMT_COUNTERS);
  wire writable = (word >= IMT_REG_CTRL[11:2] && word <= IMT_REG_COND[11:2])
      || (word >= IMT_REG_IRQ_STATUS[11:2] && word <= IMT_REG_CNT_CTRL[11:2])
      || (word >= IMT_REG_MEAN_BASE[11:2] && word < IMT_REG_MEAN_BASE[11:2] + IMT_MEAN_ENTRIES)
      || (word >= IMT_REG_ALPHA_BASE[11:2] && word < IMT_REG_ALPHA_BASE[11:2] + IMT_TABLE_PASSES)
      || (word >= IMT_REG_BETA_BASE[11:2] && word < IMT_REG_BETA_BASE[11:2] + IMT_TABLE_PASSES);
  wire mapped = read_only || writable;

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Hold the bus to the APB3 rules
  reg        setup_q;
  reg [11:0] paddr_q;
  reg        pwrite_q;

  always @(posedge clk) begin
    setup_q  <= psel && !penable;
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (penable) assume (psel);
    if (started && psel && penable) begin
      assume (setup_q);
      assume (paddr == paddr_q);
      assume (pwrite == pwrite_q);
    end
    if (started && !setup_q) assume (!penable);
  end

  // Keep the previous cycle's state
  wire access = rst_n && psel && penable;
  wire no_effect_write = access && pwrite && !writable;
  wire clear_write = access && pwrite && word == IMT_REG_IRQ_STATUS[11:2];
  wire [IMT_IRQ_BITS-1:0] irq_events = {
    ev_tx_sync_err,
    ev_tx_underrun,
    ev_blk_out && ev_blk_status[IMT_ST_LOW_CONF],
    ev_blk_out && ev_blk_status[IMT_ST_UNCORR],
    ev_lock_lost,
    ev_lock_acq
  };

  reg                    past_rst_n;
  reg                    past_no_effect;
  reg                    past_clear;
  reg [            31:0] past_wdata;
  reg [IMT_IRQ_BITS-1:0] past_events;
  reg [IMT_IRQ_BITS-1:0] past_status;
  reg [IMT_IRQ_BITS-1:0] past_mask;
  reg [       CFG_W-1:0] past_cfg;
  reg [            31:0] past_snap;

  always @(posedge clk) begin
    past_rst_n     <= rst_n && started;
    past_no_effect <= no_effect_write;
    past_clear     <= clear_write;
    past_wdata     <= pwdata;
    past_events    <= irq_events;
    past_status    <= u_regs.irq_status_q;
    past_mask      <= u_regs.irq_mask_q;
    past_cfg       <= cfg_all;
    past_snap      <= u_regs.g_count[0].snap_q;
  end

  integer k;

  // Check each property
  always @* begin
    if (started) begin
      // a response only in an access phase, an error only with it
      assert (pready == access);
      if (pslverr) assert (pready);
      if (!access) assert (prdata == 32'd0);

      // an unmapped address or a read-only write gets an error
      if (access) assert (pslverr == (!mapped || (pwrite && read_only)));
      if (access && !pwrite && !mapped) assert (prdata == 32'd0);
    end

    if (started && rst_n && past_rst_n) begin
      // a rejected write changes nothing
      if (past_no_effect) begin
        assert (cfg_all == past_cfg);
        assert (!cfg_framer_write);
        assert (u_regs.irq_mask_q == past_mask);
        assert ((u_regs.irq_status_q & past_status) == past_status);
        assert (u_regs.g_count[0].snap_q == past_snap);
      end

      // an event wins over a clear of its own bit
      for (k = 0; k < IMT_IRQ_BITS; k = k + 1) begin
        if (past_events[k]) begin
          assert (u_regs.irq_status_q[k]);
        end else if (past_clear && past_wdata[k]) begin
          assert (!u_regs.irq_status_q[k]);
        end else begin
          assert (u_regs.irq_status_q[k] == past_status[k]);
        end
      end
    end
  end

endmodule
