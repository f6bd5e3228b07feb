// Acquisition control assertions

module imt_crx_acq_checker (
    input logic clk,
    input logic rst_n,

    input logic       pil_ev_valid,
    input logic       pil_ev_lane_ok,
    input logic       pil_ev_sync_ok,
    input logic       pil_ev_singular,
    input logic       reinit_all_next,
    input logic       reinit_y_next,
    input logic [1:0] acq_state,
    input logic       acq_locked,
    input logic       acq_out_locked,
    input logic       acq_restart,
    input logic       acq_reinit_all,
    input logic       acq_reinit_y,
    input logic       acq_freq_reload,
    input logic       acq_ev_lock_gain,
    input logic       acq_ev_lock_loss
);

  localparam logic [1:0] ST_CMA = 2'd0;
  localparam logic [1:0] ST_LANE = 2'd1;
  localparam logic [1:0] ST_SYNC = 2'd2;
  `include "imt_crx_demap.vh"

  localparam logic [1:0] ST_LOCKED = 2'd3;
  localparam int OUT_DELAY = CRX_DEM_LAT + 1;

  wire any_pulse = acq_restart || acq_reinit_all || acq_reinit_y || acq_freq_reload
      || acq_ev_lock_gain || acq_ev_lock_loss;

  // Outputs change only in the cycle after a release
  a_change_after_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && (acq_state != $past(acq_state) || any_pulse) |-> $past(pil_ev_valid));
  a_locked_output :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_locked == (acq_state == ST_LOCKED));

  // Legal transitions only
  a_cma_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_CMA |-> acq_state inside {ST_CMA, ST_LANE});
  a_lane_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LANE |-> acq_state inside {ST_LANE, ST_SYNC, ST_CMA});
  a_lane_to_sync :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LANE && acq_state == ST_SYNC |-> $past(pil_ev_lane_ok));
  a_sync_to_locked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) != ST_LOCKED && acq_state == ST_LOCKED
    |-> $past(acq_state) == ST_SYNC && $past(pil_ev_sync_ok));
  a_locked_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LOCKED |-> acq_state inside {ST_LOCKED, ST_CMA});

  // Lock events match the state changes
  a_lock_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) |-> acq_ev_lock_gain == (acq_state == ST_LOCKED && $past(acq_state) != ST_LOCKED)
    && acq_ev_lock_loss == (acq_state != ST_LOCKED && $past(acq_state) == ST_LOCKED));

  // Re-initializations: one kind at a time, each back to CMA
  a_reinit_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      {reinit_all_next, reinit_y_next}
  ));
  a_reinit_to_cma :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (acq_reinit_all || acq_reinit_y) |-> acq_state == ST_CMA);
  a_reinit_y_from_singular :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_reinit_y |-> $past(pil_ev_singular) && $past(acq_state) == ST_SYNC);
  a_restart_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_restart |-> acq_reinit_all && acq_freq_reload);
  a_reload_with_reinit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_freq_reload == acq_reinit_all);

  // The output copy of the lock state is the state of OUT_DELAY cycles before, and 0 until then
  int out_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_cycles <= 0;
    else if (out_cycles < OUT_DELAY) out_cycles <= out_cycles + 1;
  end

  a_out_locked_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_out_locked == (out_cycles >= OUT_DELAY && $past(acq_locked, OUT_DELAY)));

  c_lock_gain :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_ev_lock_gain);
  c_lock_loss :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_ev_lock_loss);
  c_reinit_all :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_reinit_all && !acq_restart);

endmodule

bind imt_crx_acq imt_crx_acq_checker u_crx_acq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pil_ev_valid    (pil_ev_valid),
    .pil_ev_lane_ok  (pil_ev_lane_ok),
    .pil_ev_sync_ok  (pil_ev_sync_ok),
    .pil_ev_singular (pil_ev_singular),
    .reinit_all_next (reinit_all_next),
    .reinit_y_next   (reinit_y_next),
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

// ---------------------------------------------------------------------------
// Formal properties in simulation (crx_acq proof)

module imt_crx_acq_formal_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_cma_words,
    input logic [15:0] cfg_sync_timeout,
    input logic [15:0] cfg_acq_timeout,
    input logic [ 3:0] cfg_loss_limit,
    input logic        cfg_hold_cma,
    input logic        cfg_restart,
    input logic        pil_ev_valid,
    input logic [15:0] pil_ev_tag,
    input logic [ 1:0] pil_ev_flags,
    input logic        pil_ev_lane_ok,
    input logic        pil_ev_sync_ok,
    input logic        pil_ev_singular,
    input logic        pil_ev_disagree,
    input logic        pil_ev_slip,
    input logic [ 1:0] acq_state,
    input logic        acq_restart,
    input logic        acq_reinit_all,
    input logic        acq_reinit_y,
    input logic        acq_freq_reload,
    input logic        acq_ev_lock_gain,
    input logic        acq_ev_lock_loss,
    input logic [15:0] state_cnt,
    input logic [15:0] acq_cnt,
    input logic [63:0] loss_win,
    input logic [ 6:0] loss_cnt
);

  localparam logic [1:0] ST_CMA = 2'd0;
  localparam logic [1:0] ST_LANE = 2'd1;
  localparam logic [1:0] ST_SYNC = 2'd2;
  localparam logic [1:0] ST_LOCKED = 2'd3;
  localparam logic [15:0] CNT_TOP = 16'hFFFF;

  // Model of the rule table, as in the proof
  logic [ 1:0] m_state;
  logic [15:0] m_state_cnt;
  logic [15:0] m_acq_cnt;
  logic [63:0] m_win;
  logic [ 6:0] m_win_cnt;
  logic [15:0] m_cma_words;
  logic [15:0] m_sync_timeout;
  logic [15:0] m_acq_timeout;
  logic [ 3:0] m_loss_limit;
  logic        m_hold;
  logic        m_restart_q;
  logic        m_reinit_all_q;
  logic        m_reinit_y_q;
  logic        m_gain_q;
  logic        m_loss_q;
  logic        timeout_due_q;

  wire        take = pil_ev_tag[5:0] == 6'd0;
  wire [15:0] e_cma = take ? cfg_cma_words : m_cma_words;
  wire [15:0] e_sync = take ? cfg_sync_timeout : m_sync_timeout;
  wire [15:0] e_acq = take ? cfg_acq_timeout : m_acq_timeout;
  wire [ 3:0] e_loss = take ? cfg_loss_limit : m_loss_limit;
  wire        e_hold = take ? cfg_hold_cma : m_hold;
  wire        e_restart = take && cfg_restart;
  wire        los = pil_ev_flags[0];
  wire        event_word = pil_ev_disagree || pil_ev_slip;
  wire [15:0] state_cnt_inc = m_state_cnt == CNT_TOP ? CNT_TOP : m_state_cnt + 1'b1;
  wire [15:0] acq_cnt_inc = m_acq_cnt == CNT_TOP ? CNT_TOP : m_acq_cnt + 1'b1;
  wire [63:0] win_next = {m_win[62:0], event_word};
  wire [ 6:0] win_count_next = m_win_cnt - m_win[63] + event_word;
  wire [15:0] cma_need = e_cma == 16'd0 ? 16'd1 : e_cma;
  wire        locked = m_state == ST_LOCKED;

  wire r_timeout = !locked && !los && e_acq != 16'd0 && acq_cnt_inc >= e_acq;
  wire r_loss = locked && (los || (e_loss != 4'd0 && win_count_next >= {3'd0, e_loss}));
  wire r_cma = m_state == ST_CMA && !los && state_cnt_inc >= cma_need;
  wire r_lane = m_state == ST_LANE && pil_ev_lane_ok;
  wire r_sync = m_state == ST_SYNC && pil_ev_sync_ok;
  wire r_singular = m_state == ST_SYNC && pil_ev_singular;
  wire r_sync_timeout = m_state == ST_SYNC && e_sync != 16'd0 && state_cnt_inc >= e_sync;

  logic [1:0] n_state;
  logic       n_reinit_all;
  logic       n_reinit_y;

  always_comb begin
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
    end else if (r_loss) begin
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_state        <= ST_CMA;
      m_state_cnt    <= '0;
      m_acq_cnt      <= '0;
      m_win          <= '0;
      m_win_cnt      <= '0;
      m_cma_words    <= '0;
      m_sync_timeout <= '0;
      m_acq_timeout  <= '0;
      m_loss_limit   <= '0;
      m_hold         <= 1'b0;
      m_restart_q    <= 1'b0;
      m_reinit_all_q <= 1'b0;
      m_reinit_y_q   <= 1'b0;
      m_gain_q       <= 1'b0;
      m_loss_q       <= 1'b0;
      timeout_due_q  <= 1'b0;
    end else begin
      m_restart_q    <= pil_ev_valid && e_restart;
      m_reinit_all_q <= pil_ev_valid && n_reinit_all;
      m_reinit_y_q   <= pil_ev_valid && n_reinit_y;
      m_gain_q       <= pil_ev_valid && !locked && n_state == ST_LOCKED;
      m_loss_q       <= pil_ev_valid && locked && n_state != ST_LOCKED;
      timeout_due_q  <= pil_ev_valid && !e_restart && !e_hold && !locked && !los
          && e_acq != 16'd0 && acq_cnt_inc >= e_acq;
      if (pil_ev_valid) begin
        m_state <= n_state;
        if (take) begin
          m_cma_words    <= cfg_cma_words;
          m_sync_timeout <= cfg_sync_timeout;
          m_acq_timeout  <= cfg_acq_timeout;
          m_loss_limit   <= cfg_loss_limit;
          m_hold         <= cfg_hold_cma;
        end
        if (clear_counts || n_state != m_state) m_state_cnt <= '0;
        else if (!(m_state == ST_CMA && los)) m_state_cnt <= state_cnt_inc;
        if (clear_counts || locked || n_state == ST_LOCKED) m_acq_cnt <= '0;
        else if (!los) m_acq_cnt <= acq_cnt_inc;
        m_win     <= locked ? win_next : '0;
        m_win_cnt <= locked ? win_count_next : '0;
      end
    end
  end

  // The unit follows the rule table at every release
  a_acq_formal_model :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      acq_state == m_state && acq_restart == m_restart_q && acq_reinit_all == m_reinit_all_q
      && acq_freq_reload == m_reinit_all_q && acq_reinit_y == m_reinit_y_q
      && acq_ev_lock_gain == m_gain_q && acq_ev_lock_loss == m_loss_q);

  // SYNC is left within SYNC_TIMEOUT releases
  a_acq_formal_sync_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      m_state == ST_SYNC && m_sync_timeout != 16'd0 |-> m_state_cnt < m_sync_timeout);

  // ACQ_TIMEOUT releases without lock re-initialize the taps
  a_acq_formal_timeout :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      timeout_due_q |-> acq_reinit_all && acq_freq_reload && acq_state == ST_CMA);

  // LOCKED is left when LOSS_LIMIT events lie in the window
  a_acq_formal_loss_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      m_state == ST_LOCKED && m_loss_limit != 4'd0 |-> m_win_cnt < {3'd0, m_loss_limit});

  // Each release counts once, and the window count is the number of events in it
  a_acq_formal_counts :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      state_cnt == m_state_cnt && (acq_cnt == m_acq_cnt || m_state == ST_LOCKED)
      && loss_win == m_win && loss_cnt == m_win_cnt && m_win_cnt == $countones(m_win));

endmodule

bind imt_crx_acq imt_crx_acq_formal_checker u_crx_acq_formal_checker (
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
    .pil_ev_sync_ok  (pil_ev_sync_ok),
    .pil_ev_singular (pil_ev_singular),
    .pil_ev_disagree (pil_ev_disagree),
    .pil_ev_slip     (pil_ev_slip),
    .acq_state       (acq_state),
    .acq_restart     (acq_restart),
    .acq_reinit_all  (acq_reinit_all),
    .acq_reinit_y    (acq_reinit_y),
    .acq_freq_reload (acq_freq_reload),
    .acq_ev_lock_gain(acq_ev_lock_gain),
    .acq_ev_lock_loss(acq_ev_lock_loss),
    .state_cnt       (state_cnt),
    .acq_cnt         (acq_cnt),
    .loss_win        (loss_win),
    .loss_cnt        (loss_cnt)
);
