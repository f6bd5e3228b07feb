// Adaptation unit testbench

module tb_crx_adapt;

`ifdef CRX_ADAPT_XMODEL
  import imt_crx_model_pkg::*;
`endif

  localparam int WORDS = 64 * 40;
  localparam int RESET_WORDS = 300;
  localparam int RESTART_WORDS = 64 * 6;
  localparam int D_A = 48;
  localparam int TAPS = 9;
  localparam int FILTERS = 4;
  localparam int LVL = 32;
  localparam longint ACC_MAX = 8388607;
  localparam int TAP_MAX = 2047;
  localparam int ERR_MAX = 2047;
  localparam int LOCKED = 3;
  localparam int MIN_TAP_CHECKS = 3000;
  localparam int MIN_CHANGES = 100;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int GRAD_LANE[4] = '{2, 7, 12, 17};

  bit clk = 1'b0;
  always #1 clk = ~clk;

  // Stimulus and ports
  logic          rst_n;
  logic [   3:0] cfg_mu_cma;
  logic [   3:0] cfg_mu_dd;
  logic [   2:0] cfg_u_log2;
  logic [  15:0] cfg_cma_radius;
  logic          cfg_freeze;
  logic          cfg_tap_load;
  logic [ 863:0] cfg_tap_values;
  logic [   1:0] acq_state;
  logic          acq_reinit_all;
  logic          acq_reinit_y;
  logic          in_valid;
  logic [  15:0] in_tag;
  logic [1151:0] in_grad_samples;
  logic          fir_valid;
  logic [  15:0] fir_tag;
  logic [ 419:0] fir_x;
  logic [ 419:0] fir_y;
  logic          nco_valid;
  logic [  15:0] nco_tag;
  logic [  39:0] nco_grad_phase;
  logic          bps_valid;
  logic [  15:0] bps_tag;
  logic [ 419:0] bps_x;
  logic [ 419:0] bps_y;
  logic [   6:0] bps_u_x;
  logic [   6:0] bps_u_y;
  logic          pil_fb_valid;
  logic [  15:0] pil_fb_tag;
  logic [   1:0] pil_fb_quad_x;
  logic [   1:0] pil_fb_quad_y;
  logic          pil_fb_dd_x;
  logic          pil_fb_dd_y;
  logic [   4:0] pil_fb_lane_x;
  logic [   4:0] pil_fb_lane_y;
  logic [   1:0] pil_fb_pilot_x;
  logic [   1:0] pil_fb_pilot_y;
  wire  [ 863:0] adapt_taps;

  imt_crx_adapt u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_mu_cma     (cfg_mu_cma),
      .cfg_mu_dd      (cfg_mu_dd),
      .cfg_u_log2     (cfg_u_log2),
      .cfg_cma_radius (cfg_cma_radius),
      .cfg_freeze     (cfg_freeze),
      .cfg_tap_load   (cfg_tap_load),
      .cfg_tap_values (cfg_tap_values),
      .acq_state      (acq_state),
      .acq_reinit_all (acq_reinit_all),
      .acq_reinit_y   (acq_reinit_y),
      .in_valid       (in_valid),
      .in_tag         (in_tag),
      .in_grad_samples(in_grad_samples),
      .fir_valid      (fir_valid),
      .fir_tag        (fir_tag),
      .fir_x          (fir_x),
      .fir_y          (fir_y),
      .nco_valid      (nco_valid),
      .nco_tag        (nco_tag),
      .nco_grad_phase (nco_grad_phase),
      .bps_valid      (bps_valid),
      .bps_tag        (bps_tag),
      .bps_x          (bps_x),
      .bps_y          (bps_y),
      .bps_u_x        (bps_u_x),
      .bps_u_y        (bps_u_y),
      .pil_fb_valid   (pil_fb_valid),
      .pil_fb_tag     (pil_fb_tag),
      .pil_fb_quad_x  (pil_fb_quad_x),
      .pil_fb_quad_y  (pil_fb_quad_y),
      .pil_fb_dd_x    (pil_fb_dd_x),
      .pil_fb_dd_y    (pil_fb_dd_y),
      .pil_fb_lane_x  (pil_fb_lane_x),
      .pil_fb_lane_y  (pil_fb_lane_y),
      .pil_fb_pilot_x (pil_fb_pilot_x),
      .pil_fb_pilot_y (pil_fb_pilot_y),
      .adapt_taps     (adapt_taps)
  );

  // Settings of one commit interval
  typedef struct {
    int mu_cma;
    int mu_dd;
    int u_log2;
    int radius;
    bit freeze;
    bit load;
    bit [863:0] values;
    int state_kind;
    int reinit_rate;
    int gap_rate;
  } interval_t;

  // Words of one run
  interval_t          plan             [];
  bit        [1151:0] w_samples        [];
  bit        [ 419:0] w_fir_x          [];
  bit        [ 419:0] w_fir_y          [];
  bit        [ 419:0] w_bps_x          [];
  bit        [ 419:0] w_bps_y          [];
  bit        [  39:0] w_phase          [];
  bit        [   6:0] w_u_x            [];
  bit        [   6:0] w_u_y            [];
  bit        [   1:0] w_quad_x         [];
  bit        [   1:0] w_quad_y         [];
  bit                 w_dd_x           [];
  bit                 w_dd_y           [];
  bit        [   4:0] w_lane_x         [];
  bit        [   4:0] w_lane_y         [];
  bit        [   1:0] w_pilot_x        [];
  bit        [   1:0] w_pilot_y        [];
  bit        [   1:0] w_state          [];
  bit                 w_reinit_all     [];
  bit                 w_reinit_y       [];
  bit        [ 863:0] expected         [];

  int                 errors = 0;
  int                 tap_checks = 0;
  int                 changes = 0;
  int                 seed;
  int                 latency_extra;
  int                 words = WORDS;

  // Scenario counts from the model
  int                 n_cma_words = 0;
  int                 n_dd_words = 0;
  int                 n_none_words = 0;
  int                 n_pilot_refs = 0;
  int                 n_loads = 0;
  int                 n_ignored_loads = 0;
  int                 n_holds = 0;
  int                 n_reinit_all = 0;
  int                 n_reinit_y = 0;
  int                 n_acc_sat = 0;
  int                 n_tap_sat = 0;
  int                 n_err_sat = 0;
  int                 n_windows[5];
  int                 n_mode_changes = 0;
  int                 n_gap_cycles = 0;

  // Rounding and saturation of the specification
  function automatic longint rnd(longint x, int n);
    if (n == 0) return x;
    return (x + (longint'(1) <<< (n - 1)) - (x < 0 ? 1 : 0)) >>> n;
  endfunction

  function automatic longint sat(longint x, longint limit);
    if (x > limit) return limit;
    if (x < -limit) return -limit;
    return x;
  endfunction

  function automatic int sym_i(bit [419:0] bus, int lane);
    return int'($signed(bus[20*lane+:10]));
  endfunction

  function automatic int sym_q(bit [419:0] bus, int lane);
    return int'($signed(bus[20*lane+10+:10]));
  endfunction

  function automatic int decide(int v);
    if (v >= 2 * LVL) return 3 * LVL;
    if (v >= 0) return LVL;
    if (v >= -2 * LVL) return -LVL;
    return -3 * LVL;
  endfunction

  function automatic longint cos_table(int t);
    real value;
    value = 1024.0 * $cos(2.0 * 3.14159265358979323846 * t / 1024.0);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  // Draw a symbol component near the grid or anywhere in range
  function automatic int draw_component();
    int level;
    if ($urandom_range(0, 1) == 0) return $urandom_range(0, 1022) - 511;
    level = (int'($urandom_range(0, 3)) * 2 - 3) * LVL;
    return level + int'($urandom_range(0, 40)) - 20;
  endfunction

  function automatic bit [419:0] draw_symbols();
    bit [419:0] bus;
    for (int j = 0; j < 21; j++) begin
      bus[20*j+:10]    = 10'(draw_component());
      bus[20*j+10+:10] = 10'(draw_component());
    end
    return bus;
  endfunction

  // Plan the settings of every commit interval
  function automatic void plan_intervals(int count, bit directed);
    plan = new[count];
    for (int j = 0; j < count; j++) begin
      plan[j].mu_cma = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 5) : $urandom_range(6, 15);
      plan[j].mu_dd = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 5) : $urandom_range(6, 15);
      plan[j].u_log2 = $urandom_range(0, 7);
      plan[j].radius = $urandom_range(0, 1) ? 13517 : $urandom_range(0, 65535);
      plan[j].freeze = ($urandom_range(0, 5) == 0);
      plan[j].load = $urandom_range(0, 1) && (plan[j].freeze || $urandom_range(0, 3) == 0);
      plan[j].state_kind = $urandom_range(0, 2);
      plan[j].reinit_rate = $urandom_range(0, 1) ? 0 : 30;
      plan[j].gap_rate = (j % 2 == 0) ? 0 : $urandom_range(5, 40);
      for (int t = 0; t < 72; t++) plan[j].values[12*t+:12] = 12'($urandom_range(0, 4095));
    end
    if (!directed) return;

    // Directed intervals ahead of the random ones
    for (int j = 0; j < 16 && j < count; j++) begin
      plan[j].freeze = 1'b0;
      plan[j].load = 1'b0;
      plan[j].reinit_rate = 0;
      plan[j].mu_cma = 11;
      plan[j].mu_dd = 9;
    end
    plan[0].u_log2 = 3;
    plan[0].state_kind = 0;
    plan[1].u_log2 = 0;
    plan[1].state_kind = 0;
    plan[2].u_log2 = 4;
    plan[2].state_kind = 0;
    plan[3].u_log2 = 1;
    plan[3].state_kind = 1;
    plan[4].u_log2 = 2;
    plan[4].state_kind = 1;
    plan[5].u_log2 = 3;
    plan[5].state_kind = 2;
    plan[6].freeze = 1'b1;
    plan[6].reinit_rate = 20;
    plan[7].freeze = 1'b1;
    plan[7].load = 1'b1;
    plan[7].values[12*4+:12] = 12'h800;
    plan[8].freeze = 1'b1;
    plan[9].reinit_rate = 20;
    plan[9].state_kind = 0;
    plan[10].reinit_rate = 20;
    plan[10].state_kind = 1;
    plan[11].mu_cma = 0;
    plan[11].u_log2 = 0;
    plan[11].state_kind = 0;
    plan[12].mu_dd = 0;
    plan[12].u_log2 = 4;
    plan[12].state_kind = 1;
    plan[13].reinit_rate = 20;
    plan[13].load = 1'b1;
    plan[14].u_log2 = 6;
    plan[15].u_log2 = 5;
  endfunction

  // Draw every word of a run
  function automatic void draw_words(int count);
    int state_run;
    w_samples = new[count];
    w_fir_x = new[count];
    w_fir_y = new[count];
    w_bps_x = new[count];
    w_bps_y = new[count];
    w_phase = new[count];
    w_u_x = new[count];
    w_u_y = new[count];
    w_quad_x = new[count];
    w_quad_y = new[count];
    w_dd_x = new[count];
    w_dd_y = new[count];
    w_lane_x = new[count];
    w_lane_y = new[count];
    w_pilot_x = new[count];
    w_pilot_y = new[count];
    w_state = new[count];
    w_reinit_all = new[count];
    w_reinit_y = new[count];
    state_run = 0;
    for (int w = 0; w < count; w++) begin
      interval_t iv;
      iv = plan[w/64];
      for (int s = 0; s < 72; s++) begin
        w_samples[w][16*s+:8]   = 8'($urandom_range(0, 254) - 127);
        w_samples[w][16*s+8+:8] = 8'($urandom_range(0, 254) - 127);
      end
      w_fir_x[w] = draw_symbols();
      w_fir_y[w] = draw_symbols();
      w_bps_x[w] = draw_symbols();
      w_bps_y[w] = draw_symbols();
      w_phase[w] = {10'($urandom), 10'($urandom), 10'($urandom), 10'($urandom)};
      w_u_x[w] = 7'($urandom);
      w_u_y[w] = 7'($urandom);
      w_quad_x[w] = 2'($urandom);
      w_quad_y[w] = 2'($urandom);
      w_dd_x[w] = ($urandom_range(0, 4) != 0);
      w_dd_y[w] = ($urandom_range(0, 4) != 0);
      w_lane_x[w] = $urandom_range(0, 1) ? 5'(GRAD_LANE[$urandom_range(0, 3)]) : 5'($urandom_range(0, 20));
      w_lane_y[w] = $urandom_range(0, 1) ? 5'(GRAD_LANE[$urandom_range(0, 3)]) : 5'($urandom_range(0, 20));
      w_pilot_x[w] = 2'($urandom);
      w_pilot_y[w] = 2'($urandom);
      case (iv.state_kind)
        0: w_state[w] = 2'($urandom_range(0, 2));
        1: w_state[w] = 2'(LOCKED);
        default: begin
          if (state_run == 0) state_run = $urandom_range(1, 12);
          state_run--;
          w_state[w] = (state_run == 0 || w == 0) ? 2'($urandom_range(0, 3)) : w_state[w-1];
        end
      endcase
      w_reinit_all[w] = (iv.reinit_rate != 0) && ($urandom_range(1, iv.reinit_rate * 3) == 1);
      w_reinit_y[w] = (iv.reinit_rate != 0) && ($urandom_range(1, iv.reinit_rate) == 1);
    end
  endfunction

  // Model: error of one output and gradient lane of a word
  function automatic void model_error(int w, int p, int g, output longint e_i, output longint e_q);
    bit locked;
    bit dd;
    int lane;
    locked = (w_state[w] == 2'(LOCKED));
    dd = (p == 0) ? w_dd_x[w] : w_dd_y[w];
    lane = GRAD_LANE[g];
    e_i = 0;
    e_q = 0;
    if (!locked) begin
      longint y_i, y_q, diff;
      y_i = sym_i(p == 0 ? w_fir_x[w] : w_fir_y[w], lane);
      y_q = sym_q(p == 0 ? w_fir_x[w] : w_fir_y[w], lane);
      diff = longint'(plan[w/64].radius) - (y_i * y_i + y_q * y_q);
      e_i = sat(rnd(y_i * diff, 12), ERR_MAX);
      e_q = sat(rnd(y_q * diff, 12), ERR_MAX);
      if (rnd(y_i * diff, 12) != e_i || rnd(y_q * diff, 12) != e_q) n_err_sat++;
    end else if (dd) begin
      longint b_i, b_q, r_i, r_q, d_i, d_q, dl_i, dl_q, c, s, t_i, t_q;
      int q, u, phi, theta, a, f;
      bit [1:0] pilot;
      b_i = sym_i(p == 0 ? w_bps_x[w] : w_bps_y[w], lane);
      b_q = sym_q(p == 0 ? w_bps_x[w] : w_bps_y[w], lane);
      q = (p == 0) ? w_quad_x[w] : w_quad_y[w];
      u = (p == 0) ? w_u_x[w] : w_u_y[w];
      phi = w_phase[w][10*g+:10];
      case (q)
        0: begin
          r_i = b_i;
          r_q = b_q;
        end
        1: begin
          r_i = b_q;
          r_q = -b_i;
        end
        2: begin
          r_i = -b_i;
          r_q = -b_q;
        end
        default: begin
          r_i = -b_q;
          r_q = b_i;
        end
      endcase
      if (((p == 0) ? w_lane_x[w] : w_lane_y[w]) == 5'(lane)) begin
        pilot = (p == 0) ? w_pilot_x[w] : w_pilot_y[w];
        d_i = pilot[0] ? -3 * LVL : 3 * LVL;
        d_q = pilot[1] ? -3 * LVL : 3 * LVL;
        n_pilot_refs++;
      end else begin
        d_i = decide(int'(r_i));
        d_q = decide(int'(r_q));
      end
      dl_i = d_i - r_i;
      dl_q = d_q - r_q;
      theta = (phi + 8 * u + 256 * q) % 1024;
      a = theta / 256;
      f = theta % 256;
      c = cos_table(f);
      s = cos_table(256 - f);
      t_i = rnd(dl_i * c - dl_q * s, 10);
      t_q = rnd(dl_i * s + dl_q * c, 10);
      case (a)
        0: begin
          e_i = t_i;
          e_q = t_q;
        end
        1: begin
          e_i = -t_q;
          e_q = t_i;
        end
        2: begin
          e_i = -t_i;
          e_q = -t_q;
        end
        default: begin
          e_i = t_q;
          e_q = -t_i;
        end
      endcase
      e_i = sat(e_i, ERR_MAX);
      e_q = sat(e_q, ERR_MAX);
    end
  endfunction

  function automatic longint sample(int w, int g, int p, int k, bit imag);
    return longint'($signed(w_samples[w][16*(18*g+9*p+k)+(imag ? 8 : 0)+:8]));
  endfunction

  function automatic bit [863:0] taps_of(longint acc[FILTERS][TAPS][2]);
    bit [863:0] bus;
    for (int f = 0; f < FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        for (int c = 0; c < 2; c++) begin
          longint t;
          t = rnd(acc[f][k][c], 12);
          if (t > TAP_MAX || t < -TAP_MAX) n_tap_sat++;
          bus[24*(9*f+k)+12*c+:12] = 12'(sat(t, TAP_MAX));
        end
      end
    end
    return bus;
  endfunction

  // Model: expected taps for every word of a run
  function automatic void run_model(int count);
    longint acc[FILTERS][TAPS][2];
    longint win[FILTERS][TAPS][2];
    longint next[FILTERS][TAPS][2];
    bit win_reinit_all, win_reinit_y;
    bit start;
    bit [863:0] current;
    bit [1:0] last_state;

    expected = new[count];
    for (int f = 0; f < FILTERS; f++)
    for (int k = 0; k < TAPS; k++) begin
      acc[f][k][0] = 0;
      acc[f][k][1] = 0;
      win[f][k][0] = 0;
      win[f][k][1] = 0;
    end
    acc[0][4][0] = 1024 * 4096;
    acc[3][4][0] = 1024 * 4096;
    current = taps_of(acc);
    for (int t = 0; t < count; t++) expected[t] = current;
    start = 1'b1;
    win_reinit_all = 1'b0;
    win_reinit_y = 1'b0;
    last_state = 2'd0;

    for (int w = 0; w < count; w++) begin
      interval_t iv;
      longint e[2][4][2];
      bit locked, frozen, load, is_end;
      int m, u;
      iv = plan[w/64];
      locked = (w_state[w] == 2'(LOCKED));
      if (w > 0 && (w_state[w] == 2'(LOCKED)) != (last_state == 2'(LOCKED))) n_mode_changes++;
      last_state = w_state[w];
      m = locked ? iv.mu_dd : iv.mu_cma;
      u = (iv.u_log2 > 4) ? 4 : iv.u_log2;
      is_end = (w % (1 << u)) == 0;
      frozen = iv.freeze;
      load = (w % 64 == 0) && iv.load && iv.freeze;
      if (w % 64 == 0 && iv.load && !iv.freeze) n_ignored_loads++;
      if (!locked) n_cma_words++;
      else if (w_dd_x[w] || w_dd_y[w]) n_dd_words++;
      else n_none_words++;
      for (int p = 0; p < 2; p++)
      for (int g = 0; g < 4; g++) model_error(w, p, g, e[p][g][0], e[p][g][1]);

      // Gradient, scaling and window sum of every tap
      if (start) begin
        for (int f = 0; f < FILTERS; f++)
        for (int k = 0; k < TAPS; k++) begin
          win[f][k][0] = 0;
          win[f][k][1] = 0;
        end
        win_reinit_all = 1'b0;
        win_reinit_y = 1'b0;
      end
      for (int f = 0; f < FILTERS; f++) begin
        int out_pol, in_pol;
        out_pol = f / 2;
        in_pol = f % 2;
        for (int k = 0; k < TAPS; k++) begin
          longint g_i, g_q, s_i, s_q;
          g_i = 0;
          g_q = 0;
          for (int g = 0; g < 4; g++) begin
            longint x_i, x_q;
            x_i = sample(w, g, in_pol, k, 1'b0);
            x_q = sample(w, g, in_pol, k, 1'b1);
            g_i += e[out_pol][g][0] * x_i + e[out_pol][g][1] * x_q;
            g_q += e[out_pol][g][1] * x_i - e[out_pol][g][0] * x_q;
          end
          if (m <= 6) begin
            s_i = sat(g_i * (longint'(1) << (6 - m)), ACC_MAX);
            s_q = sat(g_q * (longint'(1) << (6 - m)), ACC_MAX);
          end else begin
            s_i = sat(rnd(g_i, m - 6), ACC_MAX);
            s_q = sat(rnd(g_q, m - 6), ACC_MAX);
          end
          if (frozen) begin
            s_i = 0;
            s_q = 0;
          end
          win[f][k][0] += s_i;
          win[f][k][1] += s_q;
        end
      end
      win_reinit_all |= w_reinit_all[w];
      win_reinit_y |= w_reinit_y[w];
      start = is_end;
      if (!is_end) continue;
      n_windows[u]++;

      // Window end: change the accumulators by the first rule that applies
      if (load) begin
        n_loads++;
        for (int f = 0; f < FILTERS; f++)
        for (int k = 0; k < TAPS; k++)
        for (int c = 0; c < 2; c++) begin
          longint v;
          v = longint'($signed(iv.values[24*(9*f+k)+12*c+:12]));
          if (v < -TAP_MAX) v = -TAP_MAX;
          acc[f][k][c] = v * 4096;
        end
      end else if (frozen) begin
        n_holds++;
      end else if (win_reinit_all) begin
        n_reinit_all++;
        for (int f = 0; f < FILTERS; f++)
        for (int k = 0; k < TAPS; k++) begin
          acc[f][k][0] = 0;
          acc[f][k][1] = 0;
        end
        acc[0][4][0] = 1024 * 4096;
        acc[3][4][0] = 1024 * 4096;
      end else begin
        for (int f = 0; f < FILTERS; f++)
        for (int k = 0; k < TAPS; k++)
        for (int c = 0; c < 2; c++) begin
          longint sum;
          sum = acc[f][k][c] + win[f][k][c];
          if (sum > ACC_MAX || sum < -ACC_MAX) n_acc_sat++;
          next[f][k][c] = sat(sum, ACC_MAX);
        end
        if (win_reinit_y) begin
          n_reinit_y++;
          for (int k = 0; k < TAPS; k++) begin
            next[3][k][0] = next[0][8-k][0];
            next[3][k][1] = -next[0][8-k][1];
            next[2][k][0] = -next[1][8-k][0];
            next[2][k][1] = next[1][8-k][1];
          end
        end
        acc = next;
      end
      current = taps_of(acc);
      for (int t = w + D_A; t < count; t++) expected[t] = current;
    end
  endfunction

  // Cross-check the receiver model's adaptation class against this testbench's model
  int model_checks = 0;
  int model_mismatches = 0;

`ifdef CRX_ADAPT_XMODEL
  function automatic void cross_check_model(int count);
    imt_crx_adapt_model model;
    crx_cfg_t cfg;
    crx_ext_word_t ext;
    crx_sym_word_t fir;
    crx_sym_word_t bps;
    int phase[4];
    int quad[2];
    bit dd[2];
    int lane[2];
    bit [1:0] pilot[2];
    int w;
    int u_x;
    int u_y;
    int state;

    model = new();
    for (int n = 0; n < count; n++) begin
      // Apply the window that ends at word n - 48 and compare the taps
      settings_of(n / 64, cfg);
      model.update(n, cfg);
      model_checks++;
      for (int t = 0; t < 36; t++) begin
        if (model.tap_i[t] != int'($signed(expected[n][24*t+:12]))
            || model.tap_q[t] != int'($signed(expected[n][24*t+12+:12]))) begin
          model_mismatches++;
          if (model_mismatches < 5)
            $display("ERROR: receiver model and testbench model differ at word %0d tap %0d", n, t);
          break;
        end
      end

      // Deliver word n
      foreach (ext.xi[i]) begin
        ext.xi[i] = 0;
        ext.xq[i] = 0;
        ext.yi[i] = 0;
        ext.yq[i] = 0;
      end
      for (int g = 0; g < 4; g++)
      for (int k = 0; k < TAPS; k++) begin
        ext.xi[2*GRAD_LANE[g]+8-k] = int'(sample(n, g, 0, k, 1'b0));
        ext.xq[2*GRAD_LANE[g]+8-k] = int'(sample(n, g, 0, k, 1'b1));
        ext.yi[2*GRAD_LANE[g]+8-k] = int'(sample(n, g, 1, k, 1'b0));
        ext.yq[2*GRAD_LANE[g]+8-k] = int'(sample(n, g, 1, k, 1'b1));
      end
      model.store_samples(n, ext);

      // Release word n - 5 with its requests
      w = n - 5;
      if (w < 0) continue;
      for (int j = 0; j < 21; j++) begin
        fir.xi[j] = sym_i(w_fir_x[w], j);
        fir.xq[j] = sym_q(w_fir_x[w], j);
        fir.yi[j] = sym_i(w_fir_y[w], j);
        fir.yq[j] = sym_q(w_fir_y[w], j);
        bps.xi[j] = sym_i(w_bps_x[w], j);
        bps.xq[j] = sym_q(w_bps_x[w], j);
        bps.yi[j] = sym_i(w_bps_y[w], j);
        bps.yq[j] = sym_q(w_bps_y[w], j);
      end
      for (int g = 0; g < 4; g++) phase[g] = w_phase[w][10*g+:10];
      quad[0] = w_quad_x[w];
      quad[1] = w_quad_y[w];
      dd[0] = w_dd_x[w];
      dd[1] = w_dd_y[w];
      lane[0] = w_lane_x[w];
      lane[1] = w_lane_y[w];
      pilot[0] = w_pilot_x[w];
      pilot[1] = w_pilot_y[w];
      settings_of(w / 64, cfg);
      u_x = w_u_x[w];
      u_y = w_u_y[w];
      state = w_state[w];
      model.release_word(w, state, fir, phase, bps, u_x, u_y, quad, dd, lane, pilot, cfg);
      model.request(w, w_reinit_all[w], w_reinit_y[w]);
    end
  endfunction

  function automatic void settings_of(int j, output crx_cfg_t cfg);
    cfg.mu_cma = plan[j].mu_cma;
    cfg.mu_dd = plan[j].mu_dd;
    cfg.u_log2 = plan[j].u_log2;
    cfg.cma_radius = plan[j].radius;
    cfg.freeze = plan[j].freeze;
    cfg.tap_load = plan[j].load;
    for (int t = 0; t < 36; t++) begin
      cfg.tap_i[t] = int'($signed(plan[j].values[24*t+:12]));
      cfg.tap_q[t] = int'($signed(plan[j].values[24*t+12+:12]));
    end
  endfunction
`endif

  // Drive one run: words in order with gaps, the other units at their latencies
  int cycle;
  int in_at     [];
  int fir_at    [];
  int nco_at    [];
  int bps_at    [];
  int pil_at    [];

  task automatic drive_run(int count, int check_count, int reset_after_cycles);
    int next_in, next_fir, next_nco, next_bps, next_pil;
    int fir_lat, nco_lat, bps_lat, pil_lat;
    int released;
    int gap_left;
    int start_cycle;
    bit [863:0] previous;

    in_at = new[count];
    fir_at = new[count];
    nco_at = new[count];
    bps_at = new[count];
    pil_at = new[count];
    foreach (in_at[i]) begin
      in_at[i] = -1;
      fir_at[i] = -1;
      nco_at[i] = -1;
      bps_at[i] = -1;
      pil_at[i] = -1;
    end
    fir_lat = 5 + latency_extra / 3;
    nco_lat = 5 + latency_extra / 3;
    bps_lat = 10 + latency_extra - 2 * (latency_extra / 3);
    pil_lat = 1;
    next_in = 0;
    next_fir = 0;
    next_nco = 0;
    next_bps = 0;
    next_pil = 0;
    released = -1;
    gap_left = 0;
    start_cycle = cycle;
    previous = adapt_taps;

    // The first word can be delivered in the first cycle after the reset
    while (next_pil < count - 5) begin
      if (reset_after_cycles > 0 && cycle - start_cycle >= reset_after_cycles) break;
      if (cycle - start_cycle > WATCHDOG_CYCLES) begin
        $display("ERROR: watchdog, run stalled at word %0d", next_pil);
        errors++;
        break;
      end

      // Check the applied taps of the next word in every cycle
      if (adapt_taps !== previous) changes++;
      previous = adapt_taps;
      if (next_in < check_count) begin
        tap_checks++;
        if (adapt_taps !== expected[next_in]) begin
          errors++;
          if (errors < 10) begin
            for (int t = 0; t < 72; t++) begin
              if (adapt_taps[12*t+:12] !== expected[next_in][12*t+:12]) begin
                $display("ERROR: word %0d tap filter %0d k %0d %s: got %0d expected %0d", next_in, t / 18,
                         (t % 18) / 2, (t % 2) ? "Q" : "I", $signed(adapt_taps[12*t+:12]),
                         $signed(expected[next_in][12*t+:12]));
                break;
              end
            end
          end
        end
      end

      // Input word, with gaps
      in_valid <= 1'b0;
      if (gap_left > 0) begin
        gap_left--;
        n_gap_cycles++;
      end else if (next_in < count) begin
        int rate;
        rate = plan[next_in/64].gap_rate;
        if (rate != 0 && $urandom_range(1, 100) <= rate) begin
          gap_left = ($urandom_range(0, 9) == 0) ? $urandom_range(5, 30) : 0;
          n_gap_cycles++;
        end else begin
          in_valid <= 1'b1;
          in_tag <= 16'(next_in);
          in_grad_samples <= w_samples[next_in];
          in_at[next_in] = cycle;
          // Commit the settings of the next interval after word 64n + 63
          next_in++;
        end
      end

      // Equalizer output
      fir_valid <= 1'b0;
      if (next_fir < next_in && in_at[next_fir] >= 0 && cycle == in_at[next_fir] + fir_lat) begin
        fir_valid <= 1'b1;
        fir_tag <= 16'(next_fir);
        fir_x <= w_fir_x[next_fir];
        fir_y <= w_fir_y[next_fir];
        fir_at[next_fir] = cycle;
        next_fir++;
      end

      // Frequency unit output
      nco_valid <= 1'b0;
      if (next_nco < next_fir && cycle == fir_at[next_nco] + nco_lat) begin
        nco_valid <= 1'b1;
        nco_tag <= 16'(next_nco);
        nco_grad_phase <= w_phase[next_nco];
        nco_at[next_nco] = cycle;
        next_nco++;
      end

      // Phase search releases word w once word w + 1 has reached it
      bps_valid <= 1'b0;
      if (next_bps + 1 < next_nco && cycle == nco_at[next_bps+1] + bps_lat) begin
        bps_valid <= 1'b1;
        bps_tag <= 16'(next_bps);
        bps_x <= w_bps_x[next_bps];
        bps_y <= w_bps_y[next_bps];
        bps_u_x <= w_u_x[next_bps];
        bps_u_y <= w_u_y[next_bps];
        bps_at[next_bps] = cycle;
        next_bps++;
      end

      // Acquisition requests of the word released in the previous cycle
      acq_reinit_all <= 1'b0;
      acq_reinit_y <= 1'b0;
      if (released >= 0) begin
        acq_reinit_all <= w_reinit_all[released];
        acq_reinit_y <= w_reinit_y[released];
        if (released + 1 < count) acq_state <= w_state[released+1];
        released = -1;
      end

      // Pilot unit releases word w once word w + 4 has reached it
      pil_fb_valid <= 1'b0;
      if (next_pil + 4 < next_bps && cycle == bps_at[next_pil+4] + pil_lat) begin
        pil_fb_valid <= 1'b1;
        pil_fb_tag <= 16'(next_pil);
        pil_fb_quad_x <= w_quad_x[next_pil];
        pil_fb_quad_y <= w_quad_y[next_pil];
        pil_fb_dd_x <= w_dd_x[next_pil];
        pil_fb_dd_y <= w_dd_y[next_pil];
        pil_fb_lane_x <= w_lane_x[next_pil];
        pil_fb_lane_y <= w_lane_y[next_pil];
        pil_fb_pilot_x <= w_pilot_x[next_pil];
        pil_fb_pilot_y <= w_pilot_y[next_pil];
        pil_at[next_pil] = cycle;
        released = next_pil;
        next_pil++;
      end
      @(negedge clk);
      cycle++;
    end
  endtask

  // Commit the settings at the edge that accepts word 64n + 63
  // Count delivered words here, since the tag wraps
  int delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered <= 0;
    end else if (in_valid) begin
      if (delivered % 64 == 63 && delivered / 64 + 1 < plan.size()) apply_settings(delivered / 64 + 1);
      delivered <= delivered + 1;
    end
  end

  task automatic apply_settings(int j);
    cfg_mu_cma <= 4'(plan[j].mu_cma);
    cfg_mu_dd <= 4'(plan[j].mu_dd);
    cfg_u_log2 <= 3'(plan[j].u_log2);
    cfg_cma_radius <= 16'(plan[j].radius);
    cfg_freeze <= plan[j].freeze;
    cfg_tap_load <= plan[j].load;
    cfg_tap_values <= plan[j].values;
  endtask

  // Reset the unit and the drivers, settings of the first interval
  task automatic reset_unit();
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    fir_valid <= 1'b0;
    nco_valid <= 1'b0;
    bps_valid <= 1'b0;
    pil_fb_valid <= 1'b0;
    acq_reinit_all <= 1'b0;
    acq_reinit_y <= 1'b0;
    acq_state <= w_state[0];
    apply_settings(0);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Check the reset values of the taps
  task automatic check_reset_taps();
    bit [863:0] init;
    init = '0;
    init[24*4+:12] = 12'd1024;
    init[24*(27+4)+:12] = 12'd1024;
    tap_checks++;
    if (adapt_taps !== init) begin
      $display("ERROR: taps after reset are not the initial taps");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    latency_extra = $urandom_range(0, 9);
    void'($value$plusargs("extra_latency=%d", latency_extra));
    void'($value$plusargs("words=%d", words));
    words = (words / 64) * 64;
    cycle = 0;
    rst_n = 1'b0;
    $display("tb_crx_adapt: seed %0d, other units %0d cycles slower than their chapters", seed, latency_extra);

    // Directed and random intervals with a full check of every word
    plan_intervals(words / 64, 1'b1);
    draw_words(words);
    run_model(words);
`ifdef CRX_ADAPT_XMODEL
    cross_check_model(words);
    $display("receiver model: %0d words compared, %0d differ", model_checks, model_mismatches);
    if (model_checks < MIN_TAP_CHECKS / 2) begin
      $display("ERROR: only %0d words compared with the receiver model", model_checks);
      errors++;
    end
`endif
    reset_unit();
    check_reset_taps();
    $display("run 1: %0d words, %0d commit intervals", words, words / 64);
    drive_run(words, words - 8, 0);
    $display("run 1 done: %0d tap checks, %0d tap changes, %0d errors", tap_checks, changes, errors);

    // Reset in mid-traffic, then a fresh run
    plan_intervals(RESET_WORDS / 64 + 1, 1'b0);
    draw_words(RESET_WORDS + 64);
    run_model(RESET_WORDS + 64);
    reset_unit();
    $display("run 2: reset after %0d cycles of traffic", RESET_WORDS / 2);
    drive_run(RESET_WORDS + 64, RESET_WORDS, RESET_WORDS / 2);
    plan_intervals(RESTART_WORDS / 64, 1'b0);
    draw_words(RESTART_WORDS);
    run_model(RESTART_WORDS);
    reset_unit();
    check_reset_taps();
    $display("run 3: %0d words after the reset", RESTART_WORDS);
    drive_run(RESTART_WORDS, RESTART_WORDS - 8, 0);

    // Scenario counts
    $display("words: CMA %0d, DD %0d, no gradient %0d, pilot references %0d, mode changes %0d",
             n_cma_words, n_dd_words, n_none_words, n_pilot_refs, n_mode_changes);
    $display("windows by U = 1, 2, 4, 8, 16: %0d %0d %0d %0d %0d", n_windows[0], n_windows[1], n_windows[2],
             n_windows[3], n_windows[4]);
    $display("window ends: loads %0d (%0d ignored without freeze), frozen %0d, re-init all %0d, Y from X %0d",
             n_loads, n_ignored_loads, n_holds, n_reinit_all, n_reinit_y);
    $display("saturation: accumulators %0d, taps %0d, errors %0d; gap cycles %0d", n_acc_sat, n_tap_sat,
             n_err_sat, n_gap_cycles);
    $display("checks: %0d tap bus checks, %0d tap changes seen, %0d errors", tap_checks, changes, errors);

    // Every scenario must have run
    if (model_mismatches != 0) errors++;
    if (tap_checks < MIN_TAP_CHECKS) begin
      $display("ERROR: only %0d tap checks ran", tap_checks);
      errors++;
    end
    if (changes < MIN_CHANGES) begin
      $display("ERROR: only %0d tap changes seen", changes);
      errors++;
    end
    if (n_cma_words == 0 || n_dd_words == 0 || n_none_words == 0 || n_pilot_refs == 0 || n_mode_changes == 0
        || n_loads == 0 || n_ignored_loads == 0 || n_holds == 0 || n_reinit_all == 0 || n_reinit_y == 0 || n_acc_sat == 0
        || n_tap_sat == 0 || n_err_sat == 0 || n_gap_cycles == 0) begin
      $display("ERROR: a scenario did not run");
      errors++;
    end
    foreach (n_windows[i]) begin
      if (n_windows[i] == 0) begin
        $display("ERROR: no window with U = %0d", 1 << i);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
