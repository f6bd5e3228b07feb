// Receiver register unit proof

module crx_regs_props (
    input wire         clk,
    input wire         rst_n,
    input wire         dp_rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 11:0] paddr,
    input wire [ 31:0] pwdata,
    input wire         in_valid,
    input wire [ 15:0] in_tag,
    input wire [  1:0] in_flags,
    input wire [  6:0] in_sat_count,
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

  localparam integer CNT_W = 32;
  localparam integer CFG_W = 182;
  localparam integer TAP_BUS_W = 864;

  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire [ 15:0] cfg_los_thresh;
  wire [  6:0] cfg_sat_limit;
  wire [ 23:0] cfg_freq_init;
  wire [  3:0] cfg_freq_gain;
  wire [  3:0] cfg_slope_gain;
  wire [ 15:0] cfg_fd_thresh;
  wire [  7:0] cfg_bps_limit;
  wire [  7:0] cfg_lane_margin;
  wire [  1:0] cfg_slip_confirm;
  wire [  3:0] cfg_loss_limit;
  wire [ 15:0] cfg_cma_words;
  wire [ 15:0] cfg_sync_timeout;
  wire [ 15:0] cfg_acq_timeout;
  wire         cfg_hold_cma;
  wire         cfg_freeze;
  wire         cfg_restart;
  wire [  3:0] cfg_mu_cma;
  wire [  3:0] cfg_mu_dd;
  wire [  2:0] cfg_u_log2;
  wire [ 15:0] cfg_cma_radius;
  wire         cfg_tap_load;
  wire [863:0] cfg_tap_values;
  wire [  7:0] cfg_llr_gain;
  wire [  3:0] cfg_prior;

  imt_crx_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst_n        (dp_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .in_valid        (in_valid),
      .in_tag          (in_tag),
      .in_flags        (in_flags),
      .in_sat_count    (in_sat_count),
      .cfg_los_thresh  (cfg_los_thresh),
      .cfg_sat_limit   (cfg_sat_limit),
      .cfg_freq_init   (cfg_freq_init),
      .cfg_freq_gain   (cfg_freq_gain),
      .cfg_slope_gain  (cfg_slope_gain),
      .cfg_fd_thresh   (cfg_fd_thresh),
      .cfg_bps_limit   (cfg_bps_limit),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_hold_cma    (cfg_hold_cma),
      .cfg_freeze      (cfg_freeze),
      .cfg_restart     (cfg_restart),
      .cfg_mu_cma      (cfg_mu_cma),
      .cfg_mu_dd       (cfg_mu_dd),
      .cfg_u_log2      (cfg_u_log2),
      .cfg_cma_radius  (cfg_cma_radius),
      .cfg_tap_load    (cfg_tap_load),
      .cfg_tap_values  (cfg_tap_values),
      .cfg_llr_gain    (cfg_llr_gain),
      .cfg_prior       (cfg_prior),
      .acq_state       (acq_state),
      .acq_locked      (acq_locked),
      .acq_ev_lock_gain(acq_ev_lock_gain),
      .acq_ev_lock_loss(acq_ev_lock_loss),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .pil_lane_x      (pil_lane_x),
      .pil_lane_y      (pil_lane_y),
      .pil_rot_x       (pil_rot_x),
      .pil_rot_y       (pil_rot_y),
      .pil_poly_x      (pil_poly_x),
      .pil_poly_y      (pil_poly_y),
      .pil_swap        (pil_swap),
      .pil_skew        (pil_skew),
      .nco_freq        (nco_freq),
      .dem_noise_x     (dem_noise_x),
      .dem_noise_y     (dem_noise_y),
      .dem_ev_word     (dem_ev_word),
      .dem_ev_erased   (dem_ev_erased),
      .adapt_taps      (adapt_taps)
  );

  // Settings as the datapath sees them
  wire [CFG_W-1:0] cfg_all = {
    cfg_los_thresh,
    cfg_sat_limit,
    cfg_freq_init,
    cfg_freq_gain,
    cfg_slope_gain,
    cfg_fd_thresh,
    cfg_bps_limit,
    cfg_lane_margin,
    cfg_slip_confirm,
    cfg_loss_limit,
    cfg_cma_words,
    cfg_sync_timeout,
    cfg_acq_timeout,
    cfg_hold_cma,
    cfg_freeze,
    cfg_mu_cma,
    cfg_mu_dd,
    cfg_u_log2,
    cfg_cma_radius,
    cfg_llr_gain,
    cfg_prior
  };

  // Reset values of the settings, in the same order
  localparam [CFG_W-1:0] CFG_RESET = {
    CRX_LOS_THRESH_DEFAULT,
    CRX_SAT_LIMIT_DEFAULT,
    CRX_FREQ_INIT_DEFAULT,
    CRX_FREQ_GAIN_DEFAULT,
    CRX_SLOPE_GAIN_DEFAULT,
    CRX_FD_THRESH_DEFAULT,
    CRX_BPS_LIMIT_DEFAULT,
    CRX_LANE_MARGIN_DEFAULT,
    CRX_SLIP_CONFIRM_DEFAULT,
    CRX_LOSS_LIMIT_DEFAULT,
    CRX_CMA_WORDS_DEFAULT,
    CRX_SYNC_TIMEOUT_DEFAULT,
    CRX_ACQ_TIMEOUT_DEFAULT,
    2'b00,
    CRX_MU_CMA_DEFAULT,
    CRX_MU_DD_DEFAULT,
    CRX_U_LOG2_DEFAULT,
    CRX_CMA_RADIUS_DEFAULT,
    CRX_LLR_GAIN_DEFAULT,
    CRX_PRIOR_DEFAULT
  };
  localparam [23:0] TAP_ONE = CRX_TAP_ONE;
  localparam integer CENTER_X = CRX_TAP_CENTER;
  localparam integer CENTER_Y = CRX_F_YY * CRX_TAPS + CRX_TAP_CENTER;
  localparam [TAP_BUS_W-1:0] TAP_RESET = (TAP_ONE << (24 * CENTER_X)) | (TAP_ONE << (24 * CENTER_Y));

  // Pending copy, read back in the same order
  wire [CFG_W-1:0] pend_all = {
    u_regs.set_pend_q[15:0],
    u_regs.set_pend_q[22:16],
    u_regs.set_pend_q[46:23],
    u_regs.set_pend_q[50:47],
    u_regs.set_pend_q[54:51],
    u_regs.set_pend_q[70:55],
    u_regs.set_pend_q[78:71],
    u_regs.set_pend_q[86:79],
    u_regs.set_pend_q[88:87],
    u_regs.set_pend_q[92:89],
    u_regs.set_pend_q[108:93],
    u_regs.set_pend_q[124:109],
    u_regs.set_pend_q[140:125],
    u_regs.set_pend_q[141],
    u_regs.set_pend_q[142],
    u_regs.set_pend_q[146:143],
    u_regs.set_pend_q[150:147],
    u_regs.set_pend_q[153:151],
    u_regs.set_pend_q[169:154],
    u_regs.set_pend_q[177:170],
    u_regs.set_pend_q[181:178]
  };

  // Decode the map from the address table
  wire [9:0] word = paddr[11:2];
  wire is_tap_index = word == CRX_REG_TAP_INDEX[11:2];
  wire is_cmd = word == CRX_REG_CMD[11:2];
  wire is_count = word >= CRX_REG_CNT_BASE[11:2] && word < CRX_REG_CNT_BASE[11:2] + CRX_COUNTERS;
  wire is_stage = word >= CRX_REG_TAP_STAGE_BASE[11:2]
      && word < CRX_REG_TAP_STAGE_BASE[11:2] + CRX_TAP_COUNT;
  wire read_only = word == CRX_REG_ID[11:2] || word == CRX_REG_TAP_DATA[11:2]
      || word == CRX_REG_STATUS[11:2] || word == CRX_REG_PILOT_STATUS[11:2]
      || word == CRX_REG_FREQ[11:2] || word == CRX_REG_NOISE[11:2] || is_count;
  wire writable = (word >= CRX_REG_CTRL[11:2] && word <= CRX_REG_TAP_INDEX[11:2])
      || (word >= CRX_REG_IRQ_STATUS[11:2] && word <= CRX_REG_CNT_CTRL[11:2]) || is_stage;
  wire is_setting = (word == CRX_REG_CTRL[11:2])
      || (word >= CRX_REG_INPUT[11:2] && word <= CRX_REG_DEMAP[11:2]);
  wire mapped = read_only || writable;
  wire refused = !mapped || (pwrite && read_only)
      || (pwrite && is_tap_index && pwdata[5:0] > CRX_TAP_COUNT - 1)
      || (pwrite && is_cmd && pwdata[CRX_CMD_TAP_LOAD] && !cfg_freeze);

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Hold the bus to the APB3 rules
  reg        setup_q;
  reg [11:0] paddr_q;
  reg        pwrite_q;
  reg [31:0] pwdata_q;

  always @(posedge clk) begin
    setup_q  <= psel && !penable;
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (!started) assume (!dp_rst_n);
    if (penable) assume (psel);
    if (started && psel && penable) begin
      assume (setup_q);
      assume (paddr == paddr_q);
      assume (pwrite == pwrite_q);
      assume (pwdata == pwdata_q);
    end
    if (started && !setup_q) assume (!penable);
  end

  // Keep the previous cycle's state
  wire access = rst_n && psel && penable;
  wire accepted_write = access && pwrite && !refused;
  wire commit_edge = (!u_regs.dp_started_q && !in_valid)
      || (u_regs.dp_started_q && in_valid && in_tag[5:0] == 6'd63);
  wire word_commit = u_regs.dp_started_q && in_valid && in_tag[5:0] == 6'd63;
  wire snapshot_write = accepted_write && word == CRX_REG_CNT_CTRL[11:2] && pwdata[0];
  wire clear_write = accepted_write && word == CRX_REG_IRQ_STATUS[11:2];
  wire [CRX_IRQ_BITS-1:0] irq_events = {
    in_valid && in_flags[CRX_WFLAG_LOS],
    in_valid && in_flags[CRX_WFLAG_SAT],
    pil_ev_valid && pil_ev_slip,
    acq_ev_lock_loss,
    acq_ev_lock_gain
  };

  reg                                 past_ok;
  reg                                 past_refused;
  reg                                 past_setting_write;
  reg                                 past_stage_write;
  reg                                 past_commit;
  reg                                 past_word_commit;
  reg                                 past_snapshot;
  reg                                 past_clear;
  reg     [                     31:0] past_wdata;
  reg     [         CRX_IRQ_BITS-1:0] past_events;
  reg     [         CRX_IRQ_BITS-1:0] past_status;
  reg     [         CRX_IRQ_BITS-1:0] past_mask;
  reg     [                CFG_W-1:0] past_cfg;
  reg     [                CFG_W-1:0] past_pend;
  reg     [                      1:0] past_cmd_pend;
  reg     [                      1:0] past_cmd_cfg;
  reg                                 past_pend_freeze;
  reg     [                      5:0] past_tap_index;
  reg     [                      1:0] past_cmd_wr;
  reg     [CRX_COUNTERS*CNT_W-1:0] past_snap;
  reg     [CRX_COUNTERS*CNT_W-1:0] past_count;
  reg     [        TAP_BUS_W-1:0] past_tap_cfg;
  reg     [        TAP_BUS_W-1:0] past_tap_pend;
  reg                                 past_started;
  reg                                 past_dp_ok;
  reg                                 past_write_ctrl;
  reg                                 past_write_acq_words;
  reg                                 past_write_demap;

  // Count every event from the chapter's increment table
  wire    [    CRX_COUNTERS*7-1:0] increment = {
    {6'd0, in_valid && in_flags[CRX_WFLAG_LOS]},
    {7{in_valid}} & in_sat_count,
    {6'd0, acq_ev_lock_loss},
    {6'd0, pil_ev_valid && pil_ev_disagree},
    {6'd0, pil_ev_valid && pil_ev_slip},
    {6'd0, dem_ev_erased},
    {6'd0, dem_ev_word}
  };
  wire                                count_clear = accepted_write &&
      word == CRX_REG_CNT_CTRL[11:2] && pwdata[1];
  reg     [CRX_COUNTERS*CNT_W-1:0] m_count;
  integer                             n;

  // The model's count holds every increment up to the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_count <= {(CRX_COUNTERS * CNT_W) {1'b0}};
    end else begin
      for (n = 0; n < CRX_COUNTERS; n = n + 1) begin
        if (count_clear) begin
          m_count[n*CNT_W+:CNT_W] <= {25'd0, increment[n*7+:7]};
        end else if ({1'b0, m_count[n*CNT_W+:CNT_W]} + increment[n*7+:7] > 33'hFFFFFFFF) begin
          m_count[n*CNT_W+:CNT_W] <= 32'hFFFFFFFF;
        end else begin
          m_count[n*CNT_W+:CNT_W] <= m_count[n*CNT_W+:CNT_W] + increment[n*7+:7];
        end
      end
    end
  end

  wire [CRX_COUNTERS*CNT_W-1:0] snap_now = {
    u_regs.g_count[6].snap_q,
    u_regs.g_count[5].snap_q,
    u_regs.g_count[4].snap_q,
    u_regs.g_count[3].snap_q,
    u_regs.g_count[2].snap_q,
    u_regs.g_count[1].snap_q,
    u_regs.g_count[0].snap_q
  };
  wire [CRX_COUNTERS*CNT_W-1:0] total_now = {
    u_regs.g_count[6].total,
    u_regs.g_count[5].total,
    u_regs.g_count[4].total,
    u_regs.g_count[3].total,
    u_regs.g_count[2].total,
    u_regs.g_count[1].total,
    u_regs.g_count[0].total
  };

  always @(posedge clk) begin
    past_ok            <= rst_n && started;
    past_refused       <= access && refused;
    past_setting_write <= accepted_write && is_setting;
    past_stage_write   <= accepted_write && is_stage;
    past_commit        <= commit_edge;
    past_word_commit   <= word_commit;
    past_snapshot      <= snapshot_write;
    past_clear         <= clear_write;
    past_wdata         <= pwdata;
    past_events        <= irq_events;
    past_status        <= u_regs.irq_status_q;
    past_mask          <= u_regs.irq_mask_q;
    past_cfg           <= cfg_all;
    past_pend          <= pend_all;
    past_cmd_pend      <= u_regs.cmd_pend_q;
    past_cmd_cfg       <= {cfg_tap_load, cfg_restart};
    past_pend_freeze   <= u_regs.set_pend_q[142];
    past_tap_index     <= u_regs.tap_index_q;
    past_cmd_wr        <= {2{accepted_write && is_cmd}} & pwdata[1:0];
    past_snap          <= snap_now;
    past_count         <= m_count;
    past_tap_cfg       <= cfg_tap_values;
    past_tap_pend      <= u_regs.tap_pend;
    past_started       <= started;
    past_dp_ok         <= dp_rst_n && started;
    past_write_ctrl    <= accepted_write && word == CRX_REG_CTRL[11:2];
    past_write_acq_words <= accepted_write && word == CRX_REG_ACQ_WORDS[11:2];
    past_write_demap   <= accepted_write && word == CRX_REG_DEMAP[11:2];
  end

  integer k;

  // Check each property
  always @* begin
    if (started) begin
      // a response only in an access phase and then at once, an error only with it
      assert (pready == access);
      if (pslverr) assert (pready);
      if (access) assert (pslverr == refused);

      // read data only in a read access without error
      if (!(access && !pwrite && !refused)) assert (prdata == 32'd0);
    end

    if (started && past_ok && rst_n) begin
      // a refused access changes no register
      if (past_refused) begin
        assert (pend_all == past_pend);
        assert (u_regs.cmd_pend_q == (past_word_commit ? 2'b00 : past_cmd_pend));
        assert (u_regs.irq_mask_q == past_mask);
        assert ((u_regs.irq_status_q & past_status) == past_status);
        assert (u_regs.tap_index_q == past_tap_index);
        assert (snap_now == past_snap);
      end

      // the pending settings change only by an accepted write to them, which they take
      if (!past_setting_write) assert (pend_all == past_pend);
      if (past_write_ctrl) begin
        assert (u_regs.set_pend_q[142:141] == past_wdata[1:0]);
      end
      if (past_write_acq_words) begin
        assert (u_regs.set_pend_q[108:93] == past_wdata[CRX_ACQW_CMA_LO+:16]);
        assert (u_regs.set_pend_q[124:109] == past_wdata[CRX_ACQW_SYNC_LO+:16]);
      end
      if (past_write_demap) begin
        assert (u_regs.set_pend_q[177:170] == past_wdata[CRX_DEMAP_GAIN_LO+:8]);
        assert (u_regs.set_pend_q[181:178] == past_wdata[CRX_DEMAP_PRIOR_LO+:4]);
      end

      // a command is pending from its write until a word commit
      assert (u_regs.cmd_pend_q == ((past_word_commit ? 2'b00 : past_cmd_pend) | past_cmd_wr));

      // the snapshot takes every counter of the same cycle, and only on a snapshot write
      if (past_snapshot) assert (snap_now == past_count);
      else assert (snap_now == past_snap);

      // an event wins over a clear of its own bit, and nothing else changes a bit
      for (k = 0; k < CRX_IRQ_BITS; k = k + 1) begin
        if (past_events[k]) begin
          assert (u_regs.irq_status_q[k]);
        end else if (past_clear && past_wdata[k]) begin
          assert (!u_regs.irq_status_q[k]);
        end else begin
          assert (u_regs.irq_status_q[k] == past_status[k]);
        end
      end
      assert (irq == |(past_status & past_mask));

      // induction helper: the unit's count is the model's
      assert (total_now == m_count);
    end

    // the committed copy holds the reset values while the datapath is in reset
    if (started && !dp_rst_n) begin
      assert (cfg_all == CFG_RESET);
      assert (cfg_tap_values == TAP_RESET);
      assert (!cfg_restart && !cfg_tap_load);
    end

    // the committed copy changes only at a commit edge, and then takes the pending copy as it
    // was before the edge, through a register reset too
    if (started && past_started && past_dp_ok && dp_rst_n) begin
      if (past_commit) begin
        assert (cfg_all == past_pend);
        assert (cfg_tap_values == past_tap_pend);
      end else begin
        assert (cfg_all == past_cfg);
        assert (cfg_tap_values == past_tap_cfg);
      end

      // a word commit takes the pending commands once, a tap load only with FREEZE
      if (past_word_commit) begin
        assert (cfg_restart == past_cmd_pend[CRX_CMD_RESTART]);
        assert (cfg_tap_load == (past_cmd_pend[CRX_CMD_TAP_LOAD] && past_pend_freeze));
      end else begin
        assert ({cfg_tap_load, cfg_restart} == past_cmd_cfg);
      end
      if (cfg_tap_load) assert (cfg_freeze);

      // induction helper: no command is committed before the first word
      if (!u_regs.dp_started_q) assert (!cfg_restart && !cfg_tap_load);
    end
  end

endmodule
