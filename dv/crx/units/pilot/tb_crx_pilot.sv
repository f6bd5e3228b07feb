// Pilot unit testbench

module tb_crx_pilot;

  `include "imt_crx_params.vh"

  localparam int LVL = CRX_LVL;
  localparam int SYMS = CRX_SYMS;
  localparam int MAX_WORDS = 17200;
  localparam int OFF = 64;
  localparam int MAX_SYMS = MAX_WORDS * SYMS + 2 * OFF;
  localparam int MAX_EVENTS = 64;
  localparam int NOISE = 6;
  localparam int MIN_CHECKS = 150000;
  // The lane search reports at its 296th release, and a checker needs 4 pilots before its first check
  localparam int LANE_RELEASES = 296;
  localparam int CHECKER_FILL = 4;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  // Settings shared by both units under test
  logic [ 7:0] cfg_lane_margin;
  logic [ 1:0] cfg_slip_confirm;
  logic [15:0] cfg_cma_words;
  logic [15:0] cfg_sync_timeout;
  logic [15:0] cfg_acq_timeout;
  logic [ 3:0] cfg_loss_limit;

  // Unit A runs gap-free, unit B with valid gaps and pauses
  logic         a_valid;
  logic [ 15:0] a_tag;
  logic [419:0] a_x;
  logic [419:0] a_y;
  logic [  1:0] a_flags;
  logic         a_out_x;
  logic         a_out_y;
  logic         b_valid;
  logic [ 15:0] b_tag;
  logic [419:0] b_x;
  logic [419:0] b_y;
  logic [  1:0] b_flags;
  logic         b_out_x;
  logic         b_out_y;

  // Pilot unit and acquisition outputs of each pair
  logic a_pil_valid, b_pil_valid;
  logic [15:0] a_pil_tag, b_pil_tag;
  logic [4:0] a_pil_lane, b_pil_lane;
  logic [419:0] a_pil_x, b_pil_x, a_pil_y, b_pil_y;
  logic [20:0] a_pil_erase, b_pil_erase;
  logic a_fb_valid, b_fb_valid;
  logic [15:0] a_fb_tag, b_fb_tag;
  logic [1:0] a_fb_quad_x, a_fb_quad_y, b_fb_quad_x, b_fb_quad_y;
  logic a_fb_dd_x, a_fb_dd_y, b_fb_dd_x, b_fb_dd_y;
  logic [4:0] a_fb_lane_x, a_fb_lane_y, b_fb_lane_x, b_fb_lane_y;
  logic [1:0] a_fb_pilot_x, a_fb_pilot_y, b_fb_pilot_x, b_fb_pilot_y;
  logic a_ev_valid, b_ev_valid;
  logic [15:0] a_ev_tag, b_ev_tag;
  logic [1:0] a_ev_flags, b_ev_flags;
  logic a_ev_lane_ok, a_ev_lane_fail, a_ev_sync_ok, a_ev_singular, a_ev_disagree, a_ev_slip;
  logic b_ev_lane_ok, b_ev_lane_fail, b_ev_sync_ok, b_ev_singular, b_ev_disagree, b_ev_slip;
  logic [4:0] a_lane_x, a_lane_y, b_lane_x, b_lane_y;
  logic [1:0] a_rot_x, a_rot_y, b_rot_x, b_rot_y;
  logic a_poly_x, a_poly_y, b_poly_x, b_poly_y, a_swap, b_swap;
  logic [1:0] a_skew, b_skew;
  logic [1:0] a_state, b_state;
  logic a_locked, b_locked;
  logic a_restart, b_restart, a_reinit_all, b_reinit_all, a_reinit_y, b_reinit_y;
  logic a_freq_reload, b_freq_reload, a_gain, b_gain, a_loss, b_loss;
  logic a_cfg_restart, b_cfg_restart;
  logic a_cfg_hold, b_cfg_hold;

  // Restart command during the commit interval of the chosen word block
  int restart_block;
  int hold_blocks;
  assign a_cfg_restart = restart_block >= 0 && int'(a_ev_tag) / 64 == restart_block;
  assign b_cfg_restart = restart_block >= 0 && int'(b_ev_tag) / 64 == restart_block;
  assign a_cfg_hold = int'(a_ev_tag) / 64 < hold_blocks;
  assign b_cfg_hold = int'(b_ev_tag) / 64 < hold_blocks;

  imt_crx_pilot u_pilot_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .acq_state       (a_state),
      .acq_restart     (a_restart),
      .bps_valid       (a_valid),
      .bps_tag         (a_tag),
      .bps_x           (a_x),
      .bps_y           (a_y),
      .bps_outlier_x   (a_out_x),
      .bps_outlier_y   (a_out_y),
      .bps_flags       (a_flags),
      .pil_valid       (a_pil_valid),
      .pil_tag         (a_pil_tag),
      .pil_lane        (a_pil_lane),
      .pil_x           (a_pil_x),
      .pil_y           (a_pil_y),
      .pil_erase       (a_pil_erase),
      .pil_fb_valid    (a_fb_valid),
      .pil_fb_tag      (a_fb_tag),
      .pil_fb_quad_x   (a_fb_quad_x),
      .pil_fb_quad_y   (a_fb_quad_y),
      .pil_fb_dd_x     (a_fb_dd_x),
      .pil_fb_dd_y     (a_fb_dd_y),
      .pil_fb_lane_x   (a_fb_lane_x),
      .pil_fb_lane_y   (a_fb_lane_y),
      .pil_fb_pilot_x  (a_fb_pilot_x),
      .pil_fb_pilot_y  (a_fb_pilot_y),
      .pil_ev_valid    (a_ev_valid),
      .pil_ev_tag      (a_ev_tag),
      .pil_ev_flags    (a_ev_flags),
      .pil_ev_lane_ok  (a_ev_lane_ok),
      .pil_ev_lane_fail(a_ev_lane_fail),
      .pil_ev_sync_ok  (a_ev_sync_ok),
      .pil_ev_singular (a_ev_singular),
      .pil_ev_disagree (a_ev_disagree),
      .pil_ev_slip     (a_ev_slip),
      .pil_lane_x      (a_lane_x),
      .pil_lane_y      (a_lane_y),
      .pil_rot_x       (a_rot_x),
      .pil_rot_y       (a_rot_y),
      .pil_poly_x      (a_poly_x),
      .pil_poly_y      (a_poly_y),
      .pil_swap        (a_swap),
      .pil_skew        (a_skew)
  );

  imt_crx_acq u_acq_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_hold_cma    (a_cfg_hold),
      .cfg_restart     (a_cfg_restart),
      .pil_ev_valid    (a_ev_valid),
      .pil_ev_tag      (a_ev_tag),
      .pil_ev_flags    (a_ev_flags),
      .pil_ev_lane_ok  (a_ev_lane_ok),
      .pil_ev_lane_fail(a_ev_lane_fail),
      .pil_ev_sync_ok  (a_ev_sync_ok),
      .pil_ev_singular (a_ev_singular),
      .pil_ev_disagree (a_ev_disagree),
      .pil_ev_slip     (a_ev_slip),
      .acq_state       (a_state),
      .acq_locked      (a_locked),
      .acq_restart     (a_restart),
      .acq_reinit_all  (a_reinit_all),
      .acq_reinit_y    (a_reinit_y),
      .acq_freq_reload (a_freq_reload),
      .acq_ev_lock_gain(a_gain),
      .acq_ev_lock_loss(a_loss)
  );

  imt_crx_pilot u_pilot_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .acq_state       (b_state),
      .acq_restart     (b_restart),
      .bps_valid       (b_valid),
      .bps_tag         (b_tag),
      .bps_x           (b_x),
      .bps_y           (b_y),
      .bps_outlier_x   (b_out_x),
      .bps_outlier_y   (b_out_y),
      .bps_flags       (b_flags),
      .pil_valid       (b_pil_valid),
      .pil_tag         (b_pil_tag),
      .pil_lane        (b_pil_lane),
      .pil_x           (b_pil_x),
      .pil_y           (b_pil_y),
      .pil_erase       (b_pil_erase),
      .pil_fb_valid    (b_fb_valid),
      .pil_fb_tag      (b_fb_tag),
      .pil_fb_quad_x   (b_fb_quad_x),
      .pil_fb_quad_y   (b_fb_quad_y),
      .pil_fb_dd_x     (b_fb_dd_x),
      .pil_fb_dd_y     (b_fb_dd_y),
      .pil_fb_lane_x   (b_fb_lane_x),
      .pil_fb_lane_y   (b_fb_lane_y),
      .pil_fb_pilot_x  (b_fb_pilot_x),
      .pil_fb_pilot_y  (b_fb_pilot_y),
      .pil_ev_valid    (b_ev_valid),
      .pil_ev_tag      (b_ev_tag),
      .pil_ev_flags    (b_ev_flags),
      .pil_ev_lane_ok  (b_ev_lane_ok),
      .pil_ev_lane_fail(b_ev_lane_fail),
      .pil_ev_sync_ok  (b_ev_sync_ok),
      .pil_ev_singular (b_ev_singular),
      .pil_ev_disagree (b_ev_disagree),
      .pil_ev_slip     (b_ev_slip),
      .pil_lane_x      (b_lane_x),
      .pil_lane_y      (b_lane_y),
      .pil_rot_x       (b_rot_x),
      .pil_rot_y       (b_rot_y),
      .pil_poly_x      (b_poly_x),
      .pil_poly_y      (b_poly_y),
      .pil_swap        (b_swap),
      .pil_skew        (b_skew)
  );

  imt_crx_acq u_acq_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_hold_cma    (b_cfg_hold),
      .cfg_restart     (b_cfg_restart),
      .pil_ev_valid    (b_ev_valid),
      .pil_ev_tag      (b_ev_tag),
      .pil_ev_flags    (b_ev_flags),
      .pil_ev_lane_ok  (b_ev_lane_ok),
      .pil_ev_lane_fail(b_ev_lane_fail),
      .pil_ev_sync_ok  (b_ev_sync_ok),
      .pil_ev_singular (b_ev_singular),
      .pil_ev_disagree (b_ev_disagree),
      .pil_ev_slip     (b_ev_slip),
      .acq_state       (b_state),
      .acq_locked      (b_locked),
      .acq_restart     (b_restart),
      .acq_reinit_all  (b_reinit_all),
      .acq_reinit_y    (b_reinit_y),
      .acq_freq_reload (b_freq_reload),
      .acq_ev_lock_gain(b_gain),
      .acq_ev_lock_loss(b_loss)
  );

  // Check bookkeeping
  int n_checks;
  int n_errors;
  string scenario;

  task automatic check(input bit ok, input string what);
    n_checks++;
    if (!ok) begin
      n_errors++;
      if (n_errors <= 40) $display("ERROR [%s] %s at %0t", scenario, what, $time);
    end
  endtask

  // Scenario settings
  int sc_words;
  int sc_lane;
  int sc_delay[2];
  int sc_src[2];
  int sc_src_y_after;
  bit sc_singular;
  bit sc_random_pilots_x;
  int sc_drop_n;
  bit sc_expect_lock;
  int sc_switch_word;

  // Transmitted symbols, with OFF symbols of data before time 0
  int tx_i[2][MAX_SYMS];
  int tx_q[2][MAX_SYMS];
  bit tx_pilot[MAX_SYMS];
  bit [1:0] tx_bits[2][MAX_SYMS];

  // Channel per equalizer output and raw symbol index
  int ch_quad[2][MAX_SYMS];
  int ch_corrupt[2][MAX_SYMS];
  int ch_noise_i[2][MAX_SYMS];
  int ch_noise_q[2][MAX_SYMS];
  bit [1:0] word_flags[MAX_WORDS];
  bit [1:0] word_outlier[MAX_WORDS];

  // Expected pilot events, by aligned pilot index
  bit exp_slip[MAX_WORDS + 8];
  int track_lag[2][MAX_WORDS + 8];
  bit exp_dis[MAX_WORDS + 8];
  bit exp_weak[MAX_WORDS + 8];
  int n_exp_slip;
  int n_exp_dis;

  // A weak pilot with the predicted signs agrees when the pilot after it is
  // undisturbed and the pilot before it is undisturbed or a slip. A weak
  // confirming pilot of a step also agrees under this rule, and the step
  // stays one slip at its first pilot.
  function automatic bit weak_held(input int k);
    return k > 0 && !exp_dis[k-1] && !exp_weak[k-1] && !exp_slip[k+1] && !exp_dis[k+1] && !exp_weak[k+1];
  endfunction

  function automatic bit dis_at(input int k);
    return exp_dis[k] || (exp_weak[k] && !weak_held(k));
  endfunction

  // Region k lies between aligned pilots k-1 and k
  function automatic bit region_erased(input int k);
    return exp_slip[k] || dis_at(k) || (k > 0 && dis_at(k - 1));
  endfunction

  function automatic bit word_flagged(input int w);
    return |word_flags[w] || |word_outlier[w];
  endfunction

  function automatic int common_delay();
    return sc_delay[0] > sc_delay[1] ? sc_delay[0] : sc_delay[1];
  endfunction

  // Transmitted index of an aligned or raw position after the dropped symbol
  function automatic int tx_index(input int n);
    if (sc_drop_n >= 0 && n >= sc_drop_n) return n + 1 + OFF;
    return n + OFF;
  endfunction

  function automatic int level(input int v);
    if (v >= 2 * LVL) return 3 * LVL;
    if (v >= 0) return LVL;
    if (v >= -2 * LVL) return -LVL;
    return -3 * LVL;
  endfunction

  function automatic int clip(input int v);
    if (v > 511) return 511;
    if (v < -511) return -511;
    return v;
  endfunction

  // Build the transmitted streams and an undisturbed channel
  task automatic build_tx(input int pilot_lane);
    bit [6:0] prbs[2];
    bit b0, b1;
    for (int p = 0; p < 2; p++) begin
      prbs[p] = 7'($urandom_range(1, 127));
    end
    // Build only the symbols that the scenario sends
    for (int n = 0; n < MAX_SYMS && n < (sc_words + 8) * SYMS + 2 * OFF; n++) begin
      int t;
      t = n - OFF;
      tx_pilot[n] = t >= 0 && (t % SYMS) == pilot_lane;
      for (int p = 0; p < 2; p++) begin
        if (tx_pilot[n]) begin
          // Step the PRBS twice, newest bit in bit 0
          if (p == 0) b0 = prbs[p][5] ^ prbs[p][6];
          else b0 = prbs[p][2] ^ prbs[p][6];
          prbs[p] = {prbs[p][5:0], b0};
          if (p == 0) b1 = prbs[p][5] ^ prbs[p][6];
          else b1 = prbs[p][2] ^ prbs[p][6];
          prbs[p] = {prbs[p][5:0], b1};
          tx_bits[p][n] = {b1, b0};
          tx_i[p][n] = b0 ? -3 * LVL : 3 * LVL;
          tx_q[p][n] = b1 ? -3 * LVL : 3 * LVL;
        end else begin
          tx_bits[p][n] = 2'b00;
          tx_i[p][n] = (2 * $urandom_range(0, 3) - 3) * LVL;
          tx_q[p][n] = (2 * $urandom_range(0, 3) - 3) * LVL;
        end
        ch_quad[p][n] = 0;
        ch_corrupt[p][n] = 0;
        ch_noise_i[p][n] = $urandom_range(0, 2 * NOISE) - NOISE;
        ch_noise_q[p][n] = $urandom_range(0, 2 * NOISE) - NOISE;
      end
    end
    for (int w = 0; w < MAX_WORDS; w++) begin
      word_flags[w] = 2'b00;
      word_outlier[w] = 2'b00;
    end
    for (int k = 0; k < MAX_WORDS + 8; k++) begin
      track_lag[0][k] = -1;
      track_lag[1][k] = -1;
      exp_slip[k] = 1'b0;
      exp_dis[k]  = 1'b0;
      exp_weak[k] = 1'b0;
    end
    n_exp_slip = 0;
    n_exp_dis  = 0;
  endtask

  // Raw index of aligned pilot k of output p, before any dropped symbol
  function automatic int raw_pilot(input int p, input int k);
    return SYMS * k + sc_lane + sc_delay[p];
  endfunction

  // Aligned pilot index of the first pilot of output p at or after raw index m
  function automatic int first_pilot(input int p, input int m);
    int k;
    k = (m - sc_lane - sc_delay[p] + SYMS - 1) / SYMS;
    if (m - sc_lane - sc_delay[p] < 0) k = 0;
    return k + (sc_lane + common_delay()) / SYMS;
  endfunction

  // Turn the channel of output p by q quarter turns from raw index m on
  task automatic add_step(input int p, input int m, input int q);
    int k;
    for (int n = m; n < MAX_SYMS; n++) ch_quad[p][n] = (ch_quad[p][n] + q) % 4;
    k = (m - sc_lane - sc_delay[p] + SYMS - 1) / SYMS;
    k = k + (sc_lane + common_delay()) / SYMS;
    if (!exp_slip[k]) n_exp_slip++;
    exp_slip[k] = 1'b1;
  endtask

  // Turn pilot k of output p by 1, 2 or 3 quarters (kinds 1, 6 and 5), or take
  // it off the corners (kind 2) or to the inner level (kind 4). With
  // SLIP_CONFIRM 1 a turn is a slip at the pilot and a slip back at the next one.
  // A weak pilot whose signs are the predicted ones is judged by its neighbours.
  task automatic add_bad_pilot(input int p, input int k, input int kind);
    int kk, m, n, src;
    kk = k + (sc_lane + common_delay()) / SYMS;
    m = raw_pilot(p, k);
    n = tx_index(m - sc_delay[p]);
    src = sc_src[p];
    if (p == 1 && sc_singular && m / SYMS >= sc_switch_word) src = sc_src_y_after;
    ch_corrupt[p][m] = kind;
    if (kind == 4 || (kind == 2 && tx_i[src][n] > 0 && tx_q[src][n] < 0)) begin
      exp_weak[kk] = 1'b1;
    end else if (cfg_slip_confirm == 2'd1 && kind != 2 && kind != 4) begin
      if (!exp_slip[kk]) n_exp_slip++;
      if (!exp_slip[kk+1]) n_exp_slip++;
      exp_slip[kk] = 1'b1;
      exp_slip[kk+1] = 1'b1;
      track_lag[p][kk] = (ch_quad[p][m] + (kind == 1 ? 1 : (kind == 6 ? 2 : 3))) % 4;
    end else begin
      if (!exp_dis[kk]) n_exp_dis++;
      exp_dis[kk] = 1'b1;
    end
  endtask

  // Raw symbol m of output p as the phase search would give it
  function automatic logic [19:0] raw_symbol(input int p, input int m);
    int n, src, vi, vq, ti, tq;
    n = tx_index(m - sc_delay[p]);
    src = sc_src[p];
    if (p == 1 && sc_singular && m / SYMS >= sc_switch_word) src = sc_src_y_after;
    if (n < 0) n = 0;
    vi = tx_i[src][n];
    vq = tx_q[src][n];
    if (ch_corrupt[p][m] == 3) begin
      vi = ch_noise_i[p][m] >= 0 ? 3 * LVL : -3 * LVL;
      vq = ch_noise_q[p][m] >= 0 ? 3 * LVL : -3 * LVL;
    end else if (ch_corrupt[p][m] == 1) begin
      ti = -vq;
      tq = vi;
      vi = ti;
      vq = tq;
    end else if (ch_corrupt[p][m] == 2) begin
      vi = LVL;
      vq = -LVL;
    end else if (ch_corrupt[p][m] == 4) begin
      vi = vi / 3;
      vq = vq / 3;
    end else if (ch_corrupt[p][m] == 5) begin
      ti = vq;
      tq = -vi;
      vi = ti;
      vq = tq;
    end else if (ch_corrupt[p][m] == 6) begin
      vi = -vi;
      vq = -vq;
    end
    for (int r = 0; r < ch_quad[p][m]; r++) begin
      ti = -vq;
      tq = vi;
      vi = ti;
      vq = tq;
    end
    vi = clip(vi + ch_noise_i[p][m]);
    vq = clip(vq + ch_noise_q[p][m]);
    return {vq[9:0], vi[9:0]};
  endfunction

  function automatic logic [419:0] raw_word(input int p, input int w);
    logic [419:0] word;
    for (int j = 0; j < SYMS; j++) word[20*j+:20] = raw_symbol(p, SYMS * w + j);
    return word;
  endfunction

  // Drivers
  int a_sent;
  int b_sent;
  bit run_a;
  bit run_b;
  int b_pause_word[MAX_EVENTS];
  int n_pause;

  always @(posedge clk) begin
    if (!rst_n || !run_a || a_sent >= sc_words) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= 1'b1;
      a_tag   <= 16'(a_sent);
      a_x     <= raw_word(0, a_sent);
      a_y     <= raw_word(1, a_sent);
      a_flags <= word_flags[a_sent];
      a_out_x <= word_outlier[a_sent][0];
      a_out_y <= word_outlier[a_sent][1];
      a_sent  <= a_sent + 1;
    end
  end

  int b_idle;
  always @(posedge clk) begin
    if (!rst_n || !run_b || b_sent >= sc_words) begin
      b_valid <= 1'b0;
      b_idle  <= 0;
    end else if (b_idle > 0) begin
      b_valid <= 1'b0;
      b_idle  <= b_idle - 1;
    end else begin
      b_valid <= 1'b1;
      b_tag   <= 16'(b_sent);
      b_x     <= raw_word(0, b_sent);
      b_y     <= raw_word(1, b_sent);
      b_flags <= word_flags[b_sent];
      b_out_x <= word_outlier[b_sent][0];
      b_out_y <= word_outlier[b_sent][1];
      b_sent  <= b_sent + 1;
      b_idle  <= ($urandom_range(0, 9) < 3) ? $urandom_range(1, 3) : 0;
      for (int e = 0; e < n_pause; e++) if (b_pause_word[e] == b_sent) b_idle <= 12;
    end
  end

  // Released words of unit A, kept for the comparison with unit B
  logic [419:0] rec_x[MAX_WORDS];
  logic [419:0] rec_y[MAX_WORDS];
  logic [20:0] rec_erase[MAX_WORDS];
  logic [4:0] rec_lane[MAX_WORDS];
  logic [15:0] rec_ev[MAX_WORDS];
  logic [15:0] rec_fb[MAX_WORDS];
  bit rec_have[MAX_WORDS];
  int a_released;
  int b_released;
  int a_ev_count;
  int b_ev_count;

  // Monitor results
  int lock_word;
  int n_lock_gain;
  int n_lock_loss;
  int n_singular;
  int n_reinit_y;
  int n_restart_pulse;
  int n_lane_fail;
  int n_slip_seen;
  int n_dis_seen;
  int n_erased_syms;
  int n_unerased_wrong;
  int n_checked_syms;
  int drop_word;
  int loss_word;
  int first_locked;
  bit locked_at_release[MAX_WORDS];

  // Constant offsets of unit A and unit B
  logic a_valid_d, b_valid_d;
  int a_arrived, b_arrived;
  logic a_ev_d, b_ev_d;
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_d <= 1'b0;
      b_valid_d <= 1'b0;
      a_ev_d <= 1'b0;
      b_ev_d <= 1'b0;
      a_arrived <= 0;
      b_arrived <= 0;
    end else begin
      a_valid_d <= a_valid;
      b_valid_d <= b_valid;
      a_ev_d <= a_ev_valid;
      b_ev_d <= b_ev_valid;
      if (a_valid) a_arrived <= a_arrived + 1;
      if (b_valid) b_arrived <= b_arrived + 1;
      check(a_ev_valid == (a_valid_d && a_arrived > 4), "A release one cycle after word w+4");
      check(b_ev_valid == (b_valid_d && b_arrived > 4), "B release one cycle after word w+4");
      check(a_pil_valid == a_ev_d, "A pil_valid one cycle after the events");
      check(b_pil_valid == b_ev_d, "B pil_valid one cycle after the events");
      check(a_fb_valid == a_ev_valid && b_fb_valid == b_ev_valid, "feedback with the events");
    end
  end

  // Events of unit A
  always @(posedge clk) begin
    if (rst_n && a_ev_valid) begin
      int w;
      w = int'(a_ev_tag);
      check(w == a_ev_count, "A releases words in order");
      a_ev_count++;
      locked_at_release[w] = a_state == CRX_ST_LOCKED;
      if (a_state == CRX_ST_LOCKED && first_locked < 0) first_locked = w;
      acq_model_step(w);
      rec_ev[w] = {
        a_ev_flags,
        a_ev_lane_ok,
        a_ev_lane_fail,
        a_ev_sync_ok,
        a_ev_singular,
        a_ev_disagree,
        a_ev_slip,
        a_state,
        6'd0
      };
      rec_fb[w] = {a_fb_quad_x, a_fb_quad_y, a_fb_dd_x, a_fb_dd_y, a_fb_pilot_x, a_fb_pilot_y, 6'd0};
      if (a_ev_singular) n_singular++;
      if (a_ev_lane_fail) n_lane_fail++;
      if (a_ev_slip) begin
        n_slip_seen++;
        check(exp_slip[w+1] || (sc_drop_n >= 0 && w >= drop_word - 4),
              $sformatf("slip at pilot %0d is an injected one", w + 1));
      end
      if (a_ev_disagree) begin
        n_dis_seen++;
        check(dis_at(w + 1) || (sc_drop_n >= 0 && w >= drop_word - 4),
              $sformatf("disagreement at pilot %0d is an injected one", w + 1));
      end
      if (a_ev_slip && sc_drop_n < 0) check(!exp_dis[w+1] && !exp_weak[w+1], "no slip on a disturbed pilot");
      if (a_ev_valid && a_state == CRX_ST_LOCKED) check_feedback(w);
      if (restart_block >= 0 && w > 64 * restart_block && w < 64 * restart_block + 100) begin
        check((w == 64 * restart_block + 1) == (a_fb_lane_x == 5'(sc_lane + sc_delay[0])), $sformatf(
              "lane kept at the first release after the restart and cleared after it, word %0d", w));
      end
    end
  end

  // Feedback of unit A against the channel
  task automatic check_feedback(input int w);
    int m, n, src, k0;
    bit dd_exp;
    logic [1:0] quad[2];
    logic [1:0] pilot[2];
    logic dd[2];
    logic [4:0] lane[2];
    if (sc_drop_n >= 0 && w >= drop_word - 8) return;
    quad[0] = a_fb_quad_x;
    quad[1] = a_fb_quad_y;
    pilot[0] = a_fb_pilot_x;
    pilot[1] = a_fb_pilot_y;
    dd[0] = a_fb_dd_x;
    dd[1] = a_fb_dd_y;
    lane[0] = a_fb_lane_x;
    lane[1] = a_fb_lane_y;
    for (int p = 0; p < 2; p++) begin
      check(int'(lane[p]) == (sc_lane + sc_delay[p]) % SYMS, "feedback lane is the raw pilot lane");
      k0 = w + ((sc_lane + sc_delay[p]) % SYMS + common_delay() - sc_delay[p]) / SYMS;
      dd_exp = !word_flagged(w) && !region_erased(k0) && !region_erased(k0 + 1);
      check(dd[p] == dd_exp, $sformatf("feedback dd of output %0d word %0d: %0d, expected %0d", p, w,
                                       dd[p], dd_exp));
      if (dd[p]) begin
        m = SYMS * w + int'(lane[p]);
        n = tx_index(m - sc_delay[p]);
        src = sc_src[p];
        if (p == 1 && sc_singular) src = sc_src_y_after;
        check(tx_pilot[n], "feedback lane holds a pilot");
        check(int'(quad[p]) == ch_quad[p][m], $sformatf(
              "feedback quadrant of output %0d word %0d: %0d, channel %0d", p, w, quad[p], ch_quad[p][m]));
        check(pilot[p] == tx_bits[src][n], "feedback pilot equals the sent pilot");
      end
    end
  endtask

  // Released words of unit A against the sent symbols
  always @(posedge clk) begin
    if (rst_n && a_pil_valid) begin
      int w;
      w = int'(a_pil_tag);
      a_released = w + 1;
      rec_x[w] = a_pil_x;
      rec_y[w] = a_pil_y;
      rec_erase[w] = a_pil_erase;
      rec_lane[w] = a_pil_lane;
      rec_have[w] = 1'b1;
      check_word(w);
    end
  end

  task automatic check_word(input int w);
    int m, n, got_i, got_q, unerased, erased, region;
    bit flagged;
    unerased = 0;
    erased = 0;
    if (!locked_at_release[w]) begin
      check(&a_pil_erase, $sformatf("word %0d not released in LOCKED is erased", w));
      return;
    end
    flagged = word_flagged(w) || (w > 0 && common_delay() != 0 && word_flagged(w - 1));
    if (flagged) check(&a_pil_erase, $sformatf("flagged word %0d is erased", w));
    for (int j = 0; j < SYMS; j++) begin
      m = SYMS * w + j;
      n = tx_index(m - common_delay());
      if (tx_pilot[n]) begin
        // The lane is stale between a sample slip and the next lock
        if (!(sc_drop_n >= 0 && w >= drop_word && n_lock_gain < 2)) begin
          check(int'(a_pil_lane) == j, $sformatf("pilot lane of word %0d", w));
        end
        if (!flagged && sc_drop_n < 0) begin
          check(a_pil_erase[j] == (region_erased(w) || region_erased(w + 1)), $sformatf(
                "pilot lane erase of word %0d", w));
        end
        continue;
      end
      if (!flagged && sc_drop_n < 0) begin
        region = j < (sc_lane + common_delay()) % SYMS ? w : w + 1;
        check(a_pil_erase[j] == region_erased(region), $sformatf(
              "erase of word %0d lane %0d in region %0d", w, j, region));
      end
      if (!flagged && sc_drop_n < 0) check_turn(w, j, n);
      if (a_pil_erase[j]) begin
        erased++;
        continue;
      end
      unerased++;
      for (int p = 0; p < 2; p++) begin
        logic [19:0] sym;
        sym = p == 0 ? a_pil_x[20*j+:20] : a_pil_y[20*j+:20];
        got_i = level(int'($signed(sym[9:0])));
        got_q = level(int'($signed(sym[19:10])));
        n_checked_syms++;
        check(got_i == tx_i[p][n] && got_q == tx_q[p][n], $sformatf(
              "word %0d lane %0d pol %0d: got (%0d,%0d) sent (%0d,%0d)", w, j, p, got_i, got_q,
              tx_i[p][n], tx_q[p][n]));
        if (!(got_i == tx_i[p][n] && got_q == tx_q[p][n])) n_unerased_wrong++;
      end
    end
    if (!flagged) n_erased_syms += erased;
    if (sc_drop_n >= 0 && w > drop_word && loss_word < 0) begin
      check(unerased == 0, $sformatf("no unerased symbol after the sample slip, word %0d", w));
    end
  endtask

  // Every data symbol turned by the quadrant at the pilot before its region
  task automatic check_turn(input int w, input int j, input int n);
    int lane_common, e, a, m, k, m_ref, q, vi, vq, ti, got_i, got_q;
    logic [19:0] sym;
    lane_common = (sc_lane + common_delay()) % SYMS;
    k = j < lane_common ? w - 1 : w;
    for (int p = 0; p < 2; p++) begin
      e = sc_src[0] == p ? 0 : 1;
      a = SYMS * w + j;
      m = a - (common_delay() - sc_delay[e]);
      m_ref = SYMS * k + lane_common - (common_delay() - sc_delay[e]);
      if (m_ref < 0) continue;
      q = ch_quad[e][m] - (track_lag[e][k] >= 0 ? track_lag[e][k] : ch_quad[e][m_ref]);
      q = (q + 4) % 4;
      vi = tx_i[p][n];
      vq = tx_q[p][n];
      for (int r = 0; r < q; r++) begin
        ti = -vq;
        vq = vi;
        vi = ti;
      end
      sym = p == 0 ? a_pil_x[20*j+:20] : a_pil_y[20*j+:20];
      got_i = level(int'($signed(sym[9:0])));
      got_q = level(int'($signed(sym[19:10])));
      check(got_i == vi && got_q == vq, $sformatf(
            "turn of word %0d lane %0d pol %0d: got (%0d,%0d) expected (%0d,%0d)", w, j, p, got_i, got_q,
            vi, vq));
    end
  endtask

  // Acquisition reference from the chapter's rules, driven by unit A's events
  int m_state;
  int m_state_cnt;
  int m_acq_cnt;
  bit m_win[$];
  int m_win_cnt;
  int m_cma_words;
  int m_sync_timeout;
  int m_acq_timeout;
  int m_loss_limit;
  bit m_hold;
  bit [5:0] m_pulses;
  bit [5:0] m_pulses_q;
  int m_n_reinit_all;
  int m_n_sync_timeout;

  task automatic acq_model_reset();
    m_state = CRX_ST_CMA;
    m_state_cnt = 0;
    m_acq_cnt = 0;
    m_win.delete();
    m_win_cnt = 0;
    m_cma_words = 0;
    m_sync_timeout = 0;
    m_acq_timeout = 0;
    m_loss_limit = 0;
    m_hold = 0;
    m_n_reinit_all = 0;
    m_n_sync_timeout = 0;
  endtask

  task automatic acq_model_step(input int w);
    bit take, restart, ev, timeout, change, enter_locked, reinit_all, reinit_y;
    int next, sc_inc, ac_inc, win_new;
    check(int'(a_state) == m_state, $sformatf("acquisition state at release %0d: %0d, expected %0d", w,
                                             a_state, m_state));
    take = (w % 64) == 0;
    if (take) begin
      m_cma_words = cfg_cma_words;
      m_sync_timeout = cfg_sync_timeout;
      m_acq_timeout = cfg_acq_timeout;
      m_loss_limit = cfg_loss_limit;
      m_hold = a_cfg_hold;
    end
    restart = take && a_cfg_restart;
    sc_inc = m_state_cnt < 65535 ? m_state_cnt + 1 : m_state_cnt;
    ac_inc = m_state != CRX_ST_LOCKED && m_acq_cnt < 65535 ? m_acq_cnt + 1 : m_acq_cnt;
    ev = a_ev_disagree || a_ev_slip;
    win_new = m_win_cnt + ev - (m_win.size() == CRX_LOSS_WINDOW ? int'(m_win[0]) : 0);
    next = m_state;
    reinit_all = 0;
    reinit_y = 0;
    timeout = 0;
    if (restart) begin
      next = CRX_ST_CMA;
      reinit_all = 1;
    end else if (m_hold) begin
      next = CRX_ST_CMA;
    end else if (m_state != CRX_ST_LOCKED && !a_ev_flags[CRX_WFLAG_LOS] && m_acq_timeout != 0
                 && ac_inc >= m_acq_timeout) begin
      next = CRX_ST_CMA;
      reinit_all = 1;
      timeout = 1;
      m_n_reinit_all++;
    end else if (m_state == CRX_ST_LOCKED && a_ev_flags[CRX_WFLAG_LOS]) begin
      next = CRX_ST_CMA;
    end else if (m_state == CRX_ST_LOCKED && m_loss_limit != 0 && win_new >= m_loss_limit) begin
      next = CRX_ST_CMA;
    end else if (m_state == CRX_ST_CMA && !a_ev_flags[CRX_WFLAG_LOS]
                 && sc_inc >= (m_cma_words == 0 ? 1 : m_cma_words)) begin
      next = CRX_ST_LANE;
    end else if (m_state == CRX_ST_LANE && a_ev_lane_ok) begin
      next = CRX_ST_SYNC;
    end else if (m_state == CRX_ST_SYNC && a_ev_sync_ok) begin
      next = CRX_ST_LOCKED;
    end else if (m_state == CRX_ST_SYNC && a_ev_singular) begin
      next = CRX_ST_CMA;
      reinit_y = 1;
    end else if (m_state == CRX_ST_SYNC && m_sync_timeout != 0 && sc_inc >= m_sync_timeout) begin
      next = CRX_ST_LANE;
      m_n_sync_timeout++;
    end
    change = next != m_state;
    enter_locked = change && next == CRX_ST_LOCKED;
    if (restart || m_hold || timeout || change) m_state_cnt = 0;
    else if (!(m_state == CRX_ST_CMA && a_ev_flags[CRX_WFLAG_LOS])) m_state_cnt = sc_inc;
    if (restart || m_hold || timeout || enter_locked) m_acq_cnt = 0;
    else if (m_state != CRX_ST_LOCKED && !a_ev_flags[CRX_WFLAG_LOS]) m_acq_cnt = ac_inc;
    if (enter_locked) begin
      m_win.delete();
      m_win_cnt = 0;
    end else if (m_state == CRX_ST_LOCKED) begin
      if (m_win.size() == CRX_LOSS_WINDOW) void'(m_win.pop_front());
      m_win.push_back(ev);
      m_win_cnt = win_new;
    end
    m_pulses = {
      restart,
      reinit_all,
      reinit_y,
      reinit_all,
      enter_locked,
      m_state == CRX_ST_LOCKED && next != CRX_ST_LOCKED
    };
    m_state = next;
  endtask

  // One-cycle outputs in the cycle after the release
  always @(posedge clk) begin
    if (rst_n && a_ev_valid) m_pulses_q <= m_pulses;
    if (rst_n) begin
      check({a_restart, a_reinit_all, a_reinit_y, a_freq_reload, a_gain, a_loss} ==
            (a_ev_d ? m_pulses_q : 6'd0), "acquisition one-cycle outputs");
    end
  end

  // Unit B against unit A, word by word. Sample B at the rising edge at which A records the
  // same cycle, and compare at the falling edge after it, because both can release one word in
  // one cycle and the order of the two rising-edge blocks is free.
  logic        b_ev_seen;
  logic [15:0] b_ev_tag_seen;
  logic [15:0] b_ev_bits_seen;
  logic [15:0] b_fb_bits_seen;
  logic        b_pil_seen;
  logic [15:0] b_pil_tag_seen;
  logic [419:0] b_pil_x_seen;
  logic [419:0] b_pil_y_seen;
  logic [20:0] b_pil_erase_seen;
  logic [4:0]  b_pil_lane_seen;

  always @(posedge clk) begin
    b_ev_seen <= rst_n && b_ev_valid;
    b_ev_tag_seen <= b_ev_tag;
    b_ev_bits_seen <= {
      b_ev_flags,
      b_ev_lane_ok,
      b_ev_lane_fail,
      b_ev_sync_ok,
      b_ev_singular,
      b_ev_disagree,
      b_ev_slip,
      b_state,
      6'd0
    };
    b_fb_bits_seen <= {b_fb_quad_x, b_fb_quad_y, b_fb_dd_x, b_fb_dd_y, b_fb_pilot_x, b_fb_pilot_y, 6'd0};
    b_pil_seen <= rst_n && b_pil_valid;
    b_pil_tag_seen <= b_pil_tag;
    b_pil_x_seen <= b_pil_x;
    b_pil_y_seen <= b_pil_y;
    b_pil_erase_seen <= b_pil_erase;
    b_pil_lane_seen <= b_pil_lane;
  end

  always @(negedge clk) begin
    if (b_ev_seen) begin
      int w;
      w = int'(b_ev_tag_seen);
      check(w == b_ev_count, "B releases words in order");
      b_ev_count++;
      check(rec_ev[w] == b_ev_bits_seen, $sformatf("B events of word %0d equal A's", w));
      check(rec_fb[w] == b_fb_bits_seen, $sformatf("B feedback of word %0d equals A's", w));
    end
    if (b_pil_seen) begin
      int w;
      w = int'(b_pil_tag_seen);
      b_released = w + 1;
      check(rec_have[w] && rec_x[w] == b_pil_x_seen && rec_y[w] == b_pil_y_seen &&
            rec_erase[w] == b_pil_erase_seen && rec_lane[w] == b_pil_lane_seen,
            $sformatf("B word %0d equals A's", w));
    end
  end

  // Acquisition events of unit A
  always @(posedge clk) begin
    if (rst_n) begin
      if (a_gain) begin
        n_lock_gain++;
        if (lock_word < 0) lock_word = a_released;
      end
      if (a_loss) begin
        n_lock_loss++;
        if (loss_word < 0) loss_word = a_released;
      end
      if (a_reinit_y) begin
        n_reinit_y++;
        if (sc_singular && sc_switch_word > MAX_WORDS) sc_switch_word = a_sent + 8;
      end
      if (a_restart) begin
        n_restart_pulse++;
        check(a_reinit_all && a_freq_reload, "restart re-initializes taps and frequency");
      end
      check(a_locked == (a_state == CRX_ST_LOCKED), "acq_locked follows the state");
    end
  end

  // Run one scenario
  task automatic clear_run_state();
    a_sent = 0;
    b_sent = 0;
    a_released = 0;
    b_released = 0;
    a_ev_count = 0;
    b_ev_count = 0;
    lock_word = -1;
    loss_word = -1;
    first_locked = -1;
    acq_model_reset();
    n_lock_gain = 0;
    n_lock_loss = 0;
    n_singular = 0;
    n_reinit_y = 0;
    n_restart_pulse = 0;
    n_lane_fail = 0;
    n_slip_seen = 0;
    n_dis_seen = 0;
    n_erased_syms = 0;
    n_unerased_wrong = 0;
    for (int w = 0; w < MAX_WORDS && w < sc_words + 8; w++) begin
      rec_have[w] = 1'b0;
      locked_at_release[w] = 1'b0;
    end
  endtask

  // Status outputs at their reset values
  task automatic check_reset_status();
    check(a_lane_x == 5'd0 && a_lane_y == 5'd0 && a_rot_x == 2'd0 && a_rot_y == 2'd0 && !a_poly_x
          && !a_poly_y && !a_swap && a_skew == 2'd0 && b_lane_x == 5'd0 && !b_swap && !b_poly_y,
          "status at its reset values");
    check(a_state == CRX_ST_CMA && !a_locked && b_state == CRX_ST_CMA, "acquisition state CMA in reset");
  endtask

  // Run one scenario, optionally after a reset in the middle of traffic
  task automatic run(input string name, input bit mid_reset = 1'b0);
    int guard;
    scenario = name;
    $display("scenario %s: lane %0d delays %0d %0d sources %0d %0d confirm %0d words %0d%s", name,
             sc_lane, sc_delay[0], sc_delay[1], sc_src[0], sc_src[1], cfg_slip_confirm, sc_words,
             mid_reset ? ", reset in mid-traffic" : "");
    rst_n = 1'b0;
    run_a = 1'b0;
    run_b = 1'b0;
    clear_run_state();
    repeat (4) @(posedge clk);
    check_reset_status();
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (mid_reset) begin
      // Send words, reset between clock edges, and send word 0 in the first cycle after
      run_a = 1'b1;
      run_b = 1'b1;
      repeat (40) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      // Sample before the next edge, so a synchronous reset would still show the old values
      @(posedge clk);
      check(!a_pil_valid && !a_ev_valid && !b_pil_valid && !b_ev_valid && a_state == CRX_ST_CMA
            && !a_gain && !a_restart, "outputs cleared at once by the reset");
      clear_run_state();
      repeat (2) @(posedge clk);
      check(!a_pil_valid && !a_ev_valid && !b_pil_valid && !b_ev_valid, "no output during the reset");
      check_reset_status();
      @(negedge clk);
      rst_n = 1'b1;
    end else begin
      run_a = 1'b1;
      run_b = 1'b1;
    end
    guard = 0;
    while ((b_released < sc_words - 4 || a_released < sc_words - 4) && guard < 20 * sc_words) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20 * sc_words, "both units released every word");
    repeat (4) @(posedge clk);
    run_a = 1'b0;
    run_b = 1'b0;
    $display("scenario %s: lock at word %0d, gains %0d losses %0d, slips %0d (expected %0d), disagreements %0d (expected %0d), erased symbols %0d, checked symbols %0d",
             name, lock_word, n_lock_gain, n_lock_loss, n_slip_seen, n_exp_slip, n_dis_seen, n_exp_dis,
             n_erased_syms, n_checked_syms);
  endtask

  // Lock bound: CMA words, the lane search with its report, the checker fill and 16 correct pilots
  function automatic int lock_bound();
    return int'(cfg_cma_words) + LANE_RELEASES + CHECKER_FILL + CRX_SYNC_PILOTS + 4;
  endfunction

  // Quarter-turn steps at every symbol position, spaced by gap words
  task automatic plan_steps(input int first_word, input int gap, input int outputs_mode);
    int w, q, pmask;
    for (int j = 0; j < SYMS; j++) begin
      w = first_word + gap * j;
      q = 1 + (j % 3);
      pmask = outputs_mode == 0 ? 1 + (j % 3) : outputs_mode;
      for (int p = 0; p < 2; p++) begin
        if (pmask[p]) add_step(p, SYMS * w + j, q);
      end
      b_pause_word[n_pause] = w + (j % 5);
      n_pause++;
    end
  endtask

  // A step on output X whose third pilot is at the inner level with the
  // turned signs: the weak pilot confirms, so one slip at the step pilot
  task automatic plan_lagging_slip(input int i);
    add_step(0, raw_pilot(0, i), 1);
    add_bad_pilot(0, i + 2, 4);
  endtask

  // A step on output Y whose third pilot is turned back: two disagreements,
  // an agreeing pilot, then the slip confirmed at the next pilot
  task automatic plan_turned_back_slip(input int i);
    int k, old_quad;
    k = i + (sc_lane + common_delay()) / SYMS;
    old_quad = ch_quad[1][raw_pilot(1, i)];
    for (int n = raw_pilot(1, i); n < MAX_SYMS; n++) ch_quad[1][n] = (ch_quad[1][n] + 1) % 4;
    ch_corrupt[1][raw_pilot(1, i + 2)] = 5;
    for (int d = 0; d < 3; d++) track_lag[1][k+d] = old_quad;
    exp_dis[k] = 1'b1;
    exp_dis[k+1] = 1'b1;
    exp_slip[k+3] = 1'b1;
    n_exp_dis += 2;
    n_exp_slip += 1;
  endtask

  // A quarter-turn step whose first pilot is weak with the turned signs: a
  // weak pilot is never a slip, so a disagreement, then the slip at the next pilot
  task automatic plan_weak_step(input int p, input int i);
    int k, old_quad;
    k = i + (sc_lane + common_delay()) / SYMS;
    old_quad = ch_quad[p][raw_pilot(p, i)];
    for (int n = raw_pilot(p, i); n < MAX_SYMS; n++) ch_quad[p][n] = (ch_quad[p][n] + 1) % 4;
    ch_corrupt[p][raw_pilot(p, i)] = 4;
    track_lag[p][k] = old_quad;
    exp_dis[k] = 1'b1;
    exp_slip[k+1] = 1'b1;
    n_exp_dis += 1;
    n_exp_slip += 1;
  endtask

  task automatic defaults();
    cfg_lane_margin = 8'd32;
    cfg_slip_confirm = 2'd2;
    cfg_cma_words = 16'd16;
    cfg_sync_timeout = 16'd64;
    cfg_acq_timeout = 16'd0;
    cfg_loss_limit = 4'd15;
    hold_blocks = 0;
    sc_random_pilots_x = 1'b0;
    restart_block = -1;
    sc_singular = 1'b0;
    sc_drop_n = -1;
    sc_switch_word = 1 << 30;
    sc_src[0] = 0;
    sc_src[1] = 1;
    sc_src_y_after = 1;
    n_pause = 0;
    n_checked_syms = 0;
    drop_word = 1 << 30;
  endtask

  // Checks common to the scenarios with injected steps and pilots
  task automatic check_slips(input string name, input int extra_dis, input bit exact_lock = 1'b1);
    int n_weak;
    int n_weak_dis;
    n_weak = 0;
    n_weak_dis = 0;
    for (int k = 0; k < MAX_WORDS + 8; k++) begin
      if (exp_weak[k]) n_weak++;
      if (exp_weak[k] && !weak_held(k)) n_weak_dis++;
    end
    $display("%s: %0d weak pilots with the predicted signs, %0d of them next to a disturbed pilot", name, n_weak,
             n_weak_dis);
    if (exact_lock) begin
      check(first_locked == int'(cfg_cma_words) + LANE_RELEASES + CHECKER_FILL + CRX_SYNC_PILOTS, $sformatf(
            "%s: first LOCKED release %0d", name, first_locked));
    end
    // A disturbed sync pilot delays the lock by at most eight pilots
    check(lock_word >= 0 && lock_word <= lock_bound() + (exact_lock ? 0 : 8), $sformatf(
          "%s: lock at word %0d within %0d", name, lock_word, lock_bound()));
    check(n_slip_seen == n_exp_slip, $sformatf("%s: %0d slips for %0d injected", name, n_slip_seen,
                                               n_exp_slip));
    check(n_dis_seen == n_exp_dis + n_weak_dis + extra_dis, $sformatf(
          "%s: %0d disagreements for %0d injected", name, n_dis_seen, n_exp_dis + n_weak_dis));
    check(n_erased_syms <= 20 * n_slip_seen + 40 * n_dis_seen, $sformatf(
          "%s: %0d erased symbols for %0d slips and %0d disagreements", name, n_erased_syms,
          n_slip_seen, n_dis_seen));
    check(n_unerased_wrong == 0, $sformatf("%s: no wrong unerased symbol", name));
  endtask

  // Pause unit B around each directed case, 70 words apart
  task automatic plan_pauses(input int first_word, input int cases);
    for (int c = 0; c < cases; c++) begin
      for (int d = -1; d < 4; d++) begin
        b_pause_word[n_pause] = first_word + 70 * c + d;
        n_pause++;
      end
    end
  endtask

  // Counts of the directed weak-pilot cases, worked out from the tracking
  // rules: a guarded weak pilot confirms or follows a slip, so such a step
  // costs one slip event and one erased region of 20 data symbols
  task automatic check_weak_steps(input string name, input int slips, input int disagreements,
                                  input int weak_pilots, input int regions);
    int n_weak;
    int lanes_per_slip;
    n_weak = 0;
    for (int k = 0; k < MAX_WORDS + 8; k++) if (exp_weak[k]) n_weak++;
    check(n_weak == weak_pilots, $sformatf("%s: %0d weak pilots placed", name, n_weak));
    check_slips(name, 0);
    check(n_slip_seen == slips && n_dis_seen == disagreements, $sformatf(
          "%s: %0d slips and %0d disagreements, expected %0d and %0d", name, n_slip_seen, n_dis_seen,
          slips, disagreements));
    check(n_erased_syms == 20 * regions, $sformatf("%s: %0d erased data symbols, expected %0d", name,
                                                   n_erased_syms, 20 * regions));
    check(n_lock_gain == 1 && n_lock_loss == 0, $sformatf("%s: lock kept at LOSS_LIMIT 4 (%0d losses)", name,
                                                          n_lock_loss));
    // Count eight LLR lanes per data symbol, over the regions that only a slip erased
    lanes_per_slip = 8 * 20 * (regions - 2 * disagreements) / slips;
    if (regions == slips + 2 * disagreements) begin
      check(lanes_per_slip <= 180, $sformatf("%s: %0d lanes per slip", name, lanes_per_slip));
      $display("%s: %0d slips, %0d disagreements, %0d erased data symbols, %0d lanes per slip", name,
               n_slip_seen, n_dis_seen, n_erased_syms, lanes_per_slip);
    end else begin
      $display("%s: %0d slips, %0d disagreements, %0d erased data symbols, two regions per step", name,
               n_slip_seen, n_dis_seen, n_erased_syms);
    end
  endtask

  int seed;
  int rx11_timeout;
  initial begin
    rst_n = 1'b0;
    run_a = 1'b0;
    run_b = 1'b0;
    n_checks = 0;
    n_errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Steps at every position, both outputs, noise pilots, flagged words, then a restart
    defaults();
    sc_words = 1300;
    sc_lane = 5;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    plan_steps(380, 8, 0);
    add_bad_pilot(0, 560, 1);
    add_bad_pilot(1, 570, 1);
    add_bad_pilot(0, 580, 5);
    add_bad_pilot(1, 590, 6);
    add_bad_pilot(0, 596, 2);
    add_bad_pilot(1, 620, 4);
    add_bad_pilot(0, 626, 4);
    add_bad_pilot(0, 627, 1);
    add_bad_pilot(0, 630, 4);
    add_bad_pilot(1, 630, 4);
    add_bad_pilot(1, 633, 6);
    add_bad_pilot(1, 634, 4);
    word_outlier[600] = 2'b01;
    word_flags[606] = 2'b10;
    word_outlier[612] = 2'b10;
    restart_block = 10;
    // Pause unit B after the word that releases the restart word
    b_pause_word[n_pause] = 64 * restart_block + 4;
    n_pause++;
    run("steps");
    check(n_restart_pulse == 1, "steps: one restart pulse");
    check(n_lock_loss == 1 && n_lock_gain == 2, "steps: lock lost by the restart and regained");
    check_slips("steps", 0);

    // Swap, Y one symbol late, pilot in the last lane, SLIP_CONFIRM 3
    defaults();
    cfg_slip_confirm = 2'd3;
    sc_words = 620;
    sc_lane = 20;
    sc_delay[0] = 0;
    sc_delay[1] = 1;
    sc_src[0] = 1;
    sc_src[1] = 0;
    build_tx(sc_lane);
    plan_steps(380, 8, 0);
    add_bad_pilot(0, 560, 1);
    add_bad_pilot(1, 575, 1);
    plan_lagging_slip(590);
    plan_turned_back_slip(600);
    word_flags[610] = 2'b10;
    word_outlier[618] = 2'b01;
    run("swap_skew1_wrap", 1'b1);
    check(a_swap == 1'b1, "swap_skew1_wrap: outputs swapped");
    check(a_skew == 2'd1, "swap_skew1_wrap: skew of one symbol");
    check_slips("swap_skew1_wrap", 0);

    // X two symbols late, pilot wrapping into the next word, SLIP_CONFIRM 1
    defaults();
    cfg_slip_confirm = 2'd1;
    sc_words = 620;
    sc_lane = 19;
    sc_delay[0] = 2;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    plan_steps(380, 8, 3);
    add_bad_pilot(0, 560, 6);
    add_bad_pilot(1, 575, 1);
    add_bad_pilot(0, 585, 2);
    add_bad_pilot(1, 592, 4);
    word_flags[600] = 2'b01;
    run("skew2_confirm1");
    check(a_swap == 1'b0 && a_skew == 2'd2, "skew2_confirm1: no swap, skew of two symbols");
    check(n_lock_loss == 1 && loss_word >= 600 && loss_word <= 602, $sformatf(
          "skew2_confirm1: lock lost at once by the loss-of-signal word, at %0d", loss_word));
    check_slips("skew2_confirm1", 0);

    // Y two symbols late with a swap, steps on one output only
    defaults();
    sc_words = 620;
    sc_lane = 0;
    sc_delay[0] = 1;
    sc_delay[1] = 3;
    sc_src[0] = 1;
    sc_src[1] = 0;
    build_tx(sc_lane);
    plan_steps(380, 8, 2);
    // Delay the lock of output Y, so that output X waits locked
    ch_corrupt[1][raw_pilot(1, 320)] = 1;
    run("swap_skew2");
    check(a_swap == 1'b1 && a_skew == 2'd2, "swap_skew2: swap, skew of two symbols");
    check(first_locked > int'(cfg_cma_words) + LANE_RELEASES + CHECKER_FILL + CRX_SYNC_PILOTS, "swap_skew2: Y locks late");
    check_slips("swap_skew2", 0, 1'b0);

    // Both outputs on one polarization, then Y re-initialized
    defaults();
    sc_words = 1000;
    sc_lane = 10;
    sc_delay[0] = 0;
    sc_delay[1] = 1;
    sc_singular = 1'b1;
    sc_src[0] = 0;
    sc_src[1] = 0;
    sc_src_y_after = 1;
    build_tx(sc_lane);
    run("singular", 1'b1);
    check(n_singular == 1 && n_reinit_y == 1, "singular: one singularity and one Y re-initialization");
    check(n_lock_gain == 1 && lock_word > lock_bound(), "singular: lock after the re-initialization");
    check(n_unerased_wrong == 0, "singular: no wrong unerased symbol");

    // Sample slip after lock
    defaults();
    cfg_loss_limit = 4'd4;
    sc_words = 1100;
    sc_lane = 7;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    sc_drop_n = SYMS * 400 + 9;
    drop_word = 400;
    run("sample_slip");
    check(loss_word >= drop_word && loss_word <= drop_word + CRX_LOSS_WINDOW, $sformatf(
          "sample_slip: lock lost at word %0d, within the loss window after %0d", loss_word, drop_word));
    check(n_lock_gain == 2, "sample_slip: lock regained on the new lane");
    check(a_lane_x == 5'(sc_lane - 1) && a_lane_y == 5'(sc_lane - 1), "sample_slip: new pilot lane");
    check(n_unerased_wrong == 0, "sample_slip: no wrong unerased symbol");

    // Random pilots on X: sync timeouts, a hold at the start and an acquisition timeout
    defaults();
    sc_words = 1300;
    sc_lane = 12;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    cfg_sync_timeout = 16'd40;
    cfg_acq_timeout = 16'd1000;
    hold_blocks = 2;
    build_tx(sc_lane);
    for (int i = 0; i < MAX_WORDS - 2; i++) ch_corrupt[0][raw_pilot(0, i)] = 3;
    run("timeouts", 1'b1);
    check(n_lock_gain == 0, "timeouts: no lock");
    check(m_n_sync_timeout >= 2 && m_n_reinit_all == 1, $sformatf(
          "timeouts: %0d sync timeouts and %0d acquisition timeouts", m_n_sync_timeout, m_n_reinit_all));

    // A step on X while it waits locked for Y: X must unlock and lock again
    defaults();
    sc_words = 700;
    sc_lane = 5;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    for (int k = 326; k <= 329; k++) ch_corrupt[1][raw_pilot(1, k)] = 1;
    for (int n = SYMS * 338 + 10; n < MAX_SYMS; n++) ch_quad[0][n] = (ch_quad[0][n] + 1) % 4;
    run("wait_step");
    check(n_lock_gain == 1 && n_lock_loss == 0, "wait_step: one lock, kept");
    check(first_locked > 338, $sformatf("wait_step: lock at %0d, after the step", first_locked));
    check(n_slip_seen == 0 && n_dis_seen == 0, "wait_step: no event after lock");
    check(n_unerased_wrong == 0 && n_checked_syms > 0, "wait_step: no wrong unerased symbol");

    // Loss of signal from reset: neither the CMA words nor the acquisition
    // timeout count it, so the acquisition ends in lock without a timeout
    defaults();
    sc_words = 760;
    sc_lane = 9;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    cfg_acq_timeout = 16'd400;
    build_tx(sc_lane);
    for (int w = 0; w < 300; w++) word_flags[w] = 2'b01;
    run("los_start");
    check(m_n_reinit_all == 0 && n_lock_gain == 1, $sformatf(
          "los_start: lock without an acquisition timeout (%0d timeouts)", m_n_reinit_all));
    check(first_locked == 300 + int'(cfg_cma_words) + LANE_RELEASES + CHECKER_FILL + CRX_SYNC_PILOTS,
          $sformatf("los_start: first LOCKED release %0d", first_locked));

    // Singularity after the first CMA phase at the reset acquisition settings:
    // the second CMA phase and the lane search must fit before the acquisition
    // timeout (+rx11_acq_timeout=16384 shows the timeout that came first before)
    defaults();
    cfg_cma_words = 16'd8192;
    cfg_sync_timeout = 16'd1024;
    cfg_acq_timeout = 16'd24576;
    cfg_loss_limit = 4'd4;
    if ($value$plusargs("rx11_acq_timeout=%d", rx11_timeout)) cfg_acq_timeout = 16'(rx11_timeout);
    sc_words = 17100;
    sc_lane = 13;
    sc_delay[0] = 0;
    sc_delay[1] = 1;
    sc_singular = 1'b1;
    sc_src[0] = 0;
    sc_src[1] = 0;
    sc_src_y_after = 1;
    build_tx(sc_lane);
    run("singular_reset_settings");
    check(n_singular == 1 && m_n_reinit_all == 0, $sformatf(
          "singular_reset_settings: one singularity and no acquisition timeout (%0d timeouts)",
          m_n_reinit_all));
    check(first_locked == 2 * (int'(cfg_cma_words) + LANE_RELEASES + CHECKER_FILL + CRX_SYNC_PILOTS),
          $sformatf("singular_reset_settings: first LOCKED release %0d", first_locked));

    // Lanes three symbols apart fail the search
    defaults();
    sc_words = 700;
    sc_lane = 3;
    sc_delay[0] = 0;
    sc_delay[1] = 3;
    build_tx(sc_lane);
    run("skew3_fails");
    check(n_lane_fail == 2 && n_lock_gain == 0, $sformatf(
          "skew3_fails: %0d lane failures and no lock", n_lane_fail));

    // Random settings and events, one every 10 to 13 words so that at most
    // 14 event words fall in a loss window
    for (int r = 0; r < 2; r++) begin
      int w, kind, skew, bad_kind;
      defaults();
      cfg_slip_confirm = 2'($urandom_range(1, 3));
      sc_words = 900;
      sc_lane = $urandom_range(0, 20);
      skew = $urandom_range(0, 4) - 2;
      sc_delay[0] = skew < 0 ? -skew : 0;
      sc_delay[1] = skew > 0 ? skew : 0;
      if ($urandom_range(0, 1)) begin
        sc_src[0] = 1;
        sc_src[1] = 0;
      end
      build_tx(sc_lane);
      w = 380;
      while (w < sc_words - 20) begin
        kind = $urandom_range(0, 3);
        if (kind == 0) begin
          word_flags[w] = 2'b10;
        end else if (kind == 1) begin
          word_outlier[w] = 2'($urandom_range(1, 3));
        end else if (kind == 2) begin
          bad_kind = $urandom_range(0, 4);
          add_bad_pilot($urandom_range(0, 1), w, bad_kind == 0 ? 1 : (bad_kind == 1 ? 5 : (bad_kind == 2 ? 6 : (bad_kind == 3 ? 2 : 4))));
        end else begin
          for (int p = 0; p < 2; p++) begin
            if (p == 0 || $urandom_range(0, 1)) add_step(p, SYMS * w + $urandom_range(0, 20), $urandom_range(1, 3));
          end
        end
        b_pause_word[n_pause] = w + $urandom_range(0, 4);
        n_pause++;
        w += $urandom_range(10, 13);
      end
      run($sformatf("random%0d", r), 1'($urandom_range(0, 1)));
      check_slips($sformatf("random%0d", r), 0);
    end

    // Weak confirming pilots at SLIP_CONFIRM 3, on X and on the wrapping Y
    defaults();
    cfg_slip_confirm = 2'd3;
    cfg_loss_limit = 4'd4;
    sc_words = 680;
    sc_lane = 20;
    sc_delay[0] = 0;
    sc_delay[1] = 1;
    build_tx(sc_lane);
    add_step(0, raw_pilot(0, 400), 1);
    add_bad_pilot(0, 402, 4);
    add_step(1, raw_pilot(1, 470), 1);
    add_bad_pilot(1, 472, 4);
    add_step(0, raw_pilot(0, 540), 2);
    add_bad_pilot(0, 541, 4);
    add_step(0, raw_pilot(0, 610), 3);
    plan_pauses(400, 4);
    run("weak_confirm3");
    check_weak_steps("weak_confirm3", 4, 0, 3, 4);

    // Weak confirming pilot at SLIP_CONFIRM 2, then a turned pilot in the same loss window
    defaults();
    cfg_loss_limit = 4'd4;
    sc_words = 680;
    sc_lane = 5;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    add_step(0, raw_pilot(0, 400), 1);
    add_bad_pilot(0, 401, 4);
    add_bad_pilot(0, 430, 1);
    add_step(1, raw_pilot(1, 470), 3);
    add_bad_pilot(1, 471, 4);
    add_step(0, raw_pilot(0, 540), 1);
    add_bad_pilot(0, 542, 4);
    plan_pauses(400, 4);
    run("weak_confirm2");
    check_weak_steps("weak_confirm2", 3, 1, 3, 5);

    // Weak pilot right after a slip at SLIP_CONFIRM 1, X two symbols late and wrapping
    defaults();
    cfg_slip_confirm = 2'd1;
    cfg_loss_limit = 4'd4;
    sc_words = 680;
    sc_lane = 19;
    sc_delay[0] = 2;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    add_step(0, raw_pilot(0, 400), 1);
    add_bad_pilot(0, 401, 4);
    add_step(1, raw_pilot(1, 470), 2);
    add_bad_pilot(1, 471, 4);
    add_bad_pilot(0, 540, 1);
    add_bad_pilot(0, 542, 4);
    plan_pauses(400, 3);
    run("weak_after_slip1");
    check_weak_steps("weak_after_slip1", 4, 0, 3, 4);

    // Weak pilot at a step's first pilot and just before a step: two regions each
    defaults();
    cfg_slip_confirm = 2'd1;
    cfg_loss_limit = 4'd4;
    sc_words = 540;
    sc_lane = 11;
    sc_delay[0] = 0;
    sc_delay[1] = 0;
    build_tx(sc_lane);
    plan_weak_step(0, 400);
    add_step(1, raw_pilot(1, 470), 1);
    add_bad_pilot(1, 469, 4);
    plan_pauses(400, 2);
    run("weak_step_pilot");
    check_weak_steps("weak_step_pilot", 2, 2, 1, 4);

    // Result
    $display("checks %0d, errors %0d", n_checks, n_errors);
    if (n_errors == 0 && n_checks >= MIN_CHECKS) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
