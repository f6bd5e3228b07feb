// Acquisition control proof

module crx_acq_props (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] cfg_cma_words,
    input wire [15:0] cfg_sync_timeout,
    input wire [15:0] cfg_acq_timeout,
    input wire [ 3:0] cfg_loss_limit,
    input wire        cfg_hold_cma,
    input wire        cfg_restart,
    input wire        pil_ev_valid,
    input wire [15:0] pil_ev_tag,
    input wire [ 1:0] pil_ev_flags,
    input wire        pil_ev_lane_ok,
    input wire        pil_ev_lane_fail,
    input wire        pil_ev_sync_ok,
    input wire        pil_ev_singular,
    input wire        pil_ev_disagree,
    input wire        pil_ev_slip
);

  `include "imt_crx_params.vh"

  localparam integer CNT_W = 16;
  localparam integer WIN = CRX_LOSS_WINDOW;
  localparam integer WIN_CNT_W = 7;
  localparam [1:0] ST_CMA = CRX_ST_CMA[1:0];
  localparam [1:0] ST_LANE = CRX_ST_LANE[1:0];
  localparam [1:0] ST_SYNC = CRX_ST_SYNC[1:0];
  localparam [1:0] ST_LOCKED = CRX_ST_LOCKED[1:0];
  localparam [CNT_W-1:0] CNT_TOP = {CNT_W{1'b1}};

  wire [1:0] acq_state;
  wire       acq_locked;
  wire       acq_out_locked;
  wire       acq_restart;
  wire       acq_reinit_all;
  wire       acq_reinit_y;
  wire       acq_freq_reload;
  wire       acq_ev_lock_gain;
  wire       acq_ev_lock_loss;

  imt_crx_acq u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_hold_cma    (cfg_hold_cma),
      .cfg_restart     (cfg_restart),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_tag      (pil_ev_tag),
      .pil_ev_flags    (pil_ev_flags),
      .pil_ev_lane_ok  (pil_ev_lane_ok),
      .pil_ev_lane_fail(pil_ev_lane_fail),
      .pil_ev_sync_ok  (pil_ev_sync_ok),
      .pil_ev_singular (pil_ev_singular),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .acq_state       (acq_state),
      .acq_locked      (acq_locked),
      .acq_out_locked  (acq_out_locked),
      .acq_restart     (acq_restart),
      .acq_reinit_all  (acq_reinit_all),
      .acq_reinit_y    (acq_reinit_y),
      .acq_freq_reload (acq_freq_reload),
      .acq_ev_lock_gain(acq_ev_lock_gain),
      .acq_ev_lock_loss(acq_ev_lock_loss)
  );

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Model of the rule table, written from the chapter
  reg     [        1:0] m_state;
  reg     [  CNT_W-1:0] m_state_cnt;
  reg     [  CNT_W-1:0] m_acq_cnt;
  reg     [    WIN-1:0] m_win;
  reg     [WIN_CNT_W-1:0] m_win_cnt;
  reg     [  CNT_W-1:0] m_cma_words;
  reg     [  CNT_W-1:0] m_sync_timeout;
  reg     [  CNT_W-1:0] m_acq_timeout;
  reg     [        3:0] m_loss_limit;
  reg                   m_hold;
  reg                   m_restart_q;
  reg                   m_reinit_all_q;
  reg                   m_reinit_y_q;
  reg                   m_gain_q;
  reg                   m_loss_q;
  reg                   timeout_due_q;

  wire             take = pil_ev_tag[5:0] == 6'd0;
  wire [CNT_W-1:0] e_cma = take ? cfg_cma_words : m_cma_words;
  wire [CNT_W-1:0] e_sync = take ? cfg_sync_timeout : m_sync_timeout;
  wire [CNT_W-1:0] e_acq = take ? cfg_acq_timeout : m_acq_timeout;
  wire [      3:0] e_loss = take ? cfg_loss_limit : m_loss_limit;
  wire             e_hold = take ? cfg_hold_cma : m_hold;
  wire             e_restart = take && cfg_restart;
  wire             los = pil_ev_flags[CRX_WFLAG_LOS];
  wire             event_word = pil_ev_disagree || pil_ev_slip;
  wire [CNT_W-1:0] state_cnt_inc = (m_state_cnt == CNT_TOP) ? CNT_TOP : m_state_cnt + 1'b1;
  wire [CNT_W-1:0] acq_cnt_inc = (m_acq_cnt == CNT_TOP) ? CNT_TOP : m_acq_cnt + 1'b1;
  wire [WIN-1:0] win_next = {m_win[WIN-2:0], event_word};
  // Keep the window count as a running sum, which the simulation checker compares with the
  // ones in the window, because a population count of 64 bits stalls the induction
  wire [WIN_CNT_W-1:0] win_count_next = m_win_cnt - m_win[WIN-1] + event_word;
  wire [CNT_W-1:0] cma_need = (e_cma == {CNT_W{1'b0}}) ? {{(CNT_W - 1) {1'b0}}, 1'b1} : e_cma;
  wire locked = m_state == ST_LOCKED;

  wire r_timeout = !locked && !los && e_acq != {CNT_W{1'b0}} && acq_cnt_inc >= e_acq;
  wire r_los = locked && los;
  wire r_loss = locked && e_loss != 4'd0 && win_count_next >= {3'd0, e_loss};
  wire r_cma = m_state == ST_CMA && !los && state_cnt_inc >= cma_need;
  wire r_lane = m_state == ST_LANE && pil_ev_lane_ok;
  wire r_sync = m_state == ST_SYNC && pil_ev_sync_ok;
  wire r_singular = m_state == ST_SYNC && pil_ev_singular;
  wire r_sync_timeout = m_state == ST_SYNC && e_sync != {CNT_W{1'b0}} && state_cnt_inc >= e_sync;

  reg [1:0] n_state;
  reg       n_reinit_all;
  reg       n_reinit_y;

  always @* begin
    n_state      = m_state;
    n_reinit_all = 1'b0;
    n_reinit_y   = 1'b0;
    if (e_restart) begin
      n_state      = ST_CMA;
      n_reinit_all = 1'b1;
    end else if (e_hold) begin
      n_state = ST_CMA;
    end else if (r_timeout) begin
      n_state      = ST_CMA;
      n_reinit_all = 1'b1;
    end else if (r_los || r_loss) begin
      n_state = ST_CMA;
    end else if (r_cma) begin
      n_state = ST_LANE;
    end else if (r_lane) begin
      n_state = ST_SYNC;
    end else if (r_sync) begin
      n_state = ST_LOCKED;
    end else if (r_singular) begin
      n_state    = ST_CMA;
      n_reinit_y = 1'b1;
    end else if (r_sync_timeout) begin
      n_state = ST_LANE;
    end
  end

  wire clear_counts = e_restart || e_hold || n_reinit_all;

  // Step the model at each release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_state        <= ST_CMA;
      m_state_cnt    <= {CNT_W{1'b0}};
      m_acq_cnt      <= {CNT_W{1'b0}};
      m_win          <= {WIN{1'b0}};
      m_win_cnt      <= {WIN_CNT_W{1'b0}};
      m_cma_words    <= {CNT_W{1'b0}};
      m_sync_timeout <= {CNT_W{1'b0}};
      m_acq_timeout  <= {CNT_W{1'b0}};
      m_loss_limit   <= 4'd0;
      m_hold         <= 1'b0;
      m_restart_q    <= 1'b0;
      m_reinit_all_q <= 1'b0;
      m_reinit_y_q   <= 1'b0;
      m_gain_q       <= 1'b0;
      m_loss_q       <= 1'b0;
      timeout_due_q  <= 1'b0;
    end else begin
      timeout_due_q  <= pil_ev_valid && !e_restart && !e_hold && !locked && !los &&
          e_acq != {CNT_W{1'b0}} && acq_cnt_inc >= e_acq;
      m_restart_q    <= pil_ev_valid && e_restart;
      m_reinit_all_q <= pil_ev_valid && n_reinit_all;
      m_reinit_y_q   <= pil_ev_valid && n_reinit_y;
      m_gain_q       <= pil_ev_valid && !locked && n_state == ST_LOCKED;
      m_loss_q       <= pil_ev_valid && locked && n_state != ST_LOCKED;
      if (pil_ev_valid) begin
        m_state <= n_state;
        if (take) begin
          m_cma_words    <= cfg_cma_words;
          m_sync_timeout <= cfg_sync_timeout;
          m_acq_timeout  <= cfg_acq_timeout;
          m_loss_limit   <= cfg_loss_limit;
          m_hold         <= cfg_hold_cma;
        end
        if (clear_counts || n_state != m_state) m_state_cnt <= {CNT_W{1'b0}};
        else if (!(m_state == ST_CMA && los)) m_state_cnt <= state_cnt_inc;
        if (clear_counts || locked || n_state == ST_LOCKED) m_acq_cnt <= {CNT_W{1'b0}};
        else if (!los) m_acq_cnt <= acq_cnt_inc;
        m_win     <= locked ? win_next : {WIN{1'b0}};
        m_win_cnt <= locked ? win_count_next : {WIN_CNT_W{1'b0}};
      end
    end
  end

  always @* begin
    if (started && rst_n) begin
      // the unit follows the rule table at every release and changes nowhere else
      assert (acq_state == m_state);
      assert (acq_locked == (m_state == ST_LOCKED));
      assert (acq_restart == m_restart_q);
      assert (acq_reinit_all == m_reinit_all_q);
      assert (acq_freq_reload == m_reinit_all_q);
      assert (acq_reinit_y == m_reinit_y_q);
      assert (acq_ev_lock_gain == m_gain_q);
      assert (acq_ev_lock_loss == m_loss_q);

      // SYNC is left within SYNC_TIMEOUT releases
      if (m_state == ST_SYNC && m_sync_timeout != {CNT_W{1'b0}}) begin
        assert (m_state_cnt < m_sync_timeout);
      end

      // ACQ_TIMEOUT releases without lock re-initialize the taps
      if (timeout_due_q) begin
        assert (acq_reinit_all && acq_freq_reload);
        assert (acq_state == ST_CMA);
      end

      // LOCKED is left when LOSS_LIMIT events lie in the window
      if (m_state == ST_LOCKED && m_loss_limit != 4'd0) begin
        assert (m_win_cnt < {3'd0, m_loss_limit});
      end

      // each release counts once: the model's counts are the unit's
      assert (u_acq.state_cnt == m_state_cnt);
      assert (u_acq.acq_cnt == m_acq_cnt || m_state == ST_LOCKED);
      assert (u_acq.loss_win == m_win);
      assert (u_acq.loss_cnt == m_win_cnt);
      assert (u_acq.cma_words_local == m_cma_words);
      assert (u_acq.sync_timeout_local == m_sync_timeout);
      assert (u_acq.acq_timeout_local == m_acq_timeout);
      assert (u_acq.loss_limit_local == m_loss_limit);
      assert (u_acq.hold_local == m_hold);
    end
  end

endmodule
