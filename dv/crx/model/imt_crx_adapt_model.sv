// Adaptation unit model

class imt_crx_adapt_model;
  localparam int RING = 64;
  localparam int CTAPS = CRX_FILTERS * CRX_TAPS;
  localparam int ACC_MAX = 8388607;
  localparam int ERR_MAX = 2047;

  int  cosine[257];
  int  lane_of[CRX_GRAD_LANES];

  // Gradient samples of each word, index word mod RING: [lane][polarization][tap]
  int  sample_i[RING][CRX_GRAD_LANES][2][CRX_TAPS];
  int  sample_q[RING][CRX_GRAD_LANES][2][CRX_TAPS];

  // Scaled word gradients and control bits, index word mod RING
  int  step_i[RING][CTAPS];
  int  step_q[RING][CTAPS];
  bit  word_frozen[RING];
  bit  word_load[RING];
  bit  word_reinit[RING];
  bit  word_reinit_y[RING];
  int  word_u[RING];

  // Accumulators and applied taps
  int  acc_i[CTAPS];
  int  acc_q[CTAPS];
  int  tap_i[CTAPS];
  int  tap_q[CTAPS];
  int  last_end;

  // Local settings of the word being released
  crx_cfg_t copy;

  // Errors of the last released word: [output][lane]
  int  err_i[2][CRX_GRAD_LANES];
  int  err_q[2][CRX_GRAD_LANES];

  function new();
    for (int t = 0; t <= 256; t++) cosine[t] = crx_round(1024.0 * $cos(2.0 * 3.141592653589793 * t / 1024.0));
    lane_of[0] = CRX_GRAD_LANE_0;
    lane_of[1] = CRX_GRAD_LANE_1;
    lane_of[2] = CRX_GRAD_LANE_2;
    lane_of[3] = CRX_GRAD_LANE_3;
    reset();
  endfunction

  function void reset();
    init_accumulators();
    for (int r = 0; r < RING; r++) begin
      word_frozen[r] = 0;
      word_load[r] = 0;
      word_reinit[r] = 0;
      word_reinit_y[r] = 0;
      word_u[r] = 3;
      for (int t = 0; t < CTAPS; t++) begin
        step_i[r][t] = 0;
        step_q[r][t] = 0;
      end
    end
    last_end = -1;
    copy.mu_cma = 10;
    copy.mu_dd = 11;
    copy.u_log2 = 3;
    copy.cma_radius = 13517;
    copy.freeze = 0;
    copy.tap_load = 0;
  endfunction

  function void init_accumulators();
    for (int t = 0; t < CTAPS; t++) begin
      acc_i[t] = 0;
      acc_q[t] = 0;
    end
    acc_i[CRX_F_XX*CRX_TAPS+CRX_TAP_CENTER] = 4194304;
    acc_i[CRX_F_YY*CRX_TAPS+CRX_TAP_CENTER] = 4194304;
    apply_taps();
  endfunction

  function void apply_taps();
    for (int t = 0; t < CTAPS; t++) begin
      tap_i[t] = crx_sat(crx_rnd_int(acc_i[t], 12), CRX_TAP_MAX);
      tap_q[t] = crx_sat(crx_rnd_int(acc_q[t], 12), CRX_TAP_MAX);
    end
  endfunction

  // Keep the gradient samples of delivered word w
  function void store_samples(int w, const ref crx_ext_word_t ext);
    int slot;
    int s;
    slot = w & (RING - 1);
    for (int g = 0; g < CRX_GRAD_LANES; g++)
      for (int k = 0; k < CRX_TAPS; k++) begin
        s = 2 * lane_of[g] + 8 - k;
        sample_i[slot][g][0][k] = ext.xi[s];
        sample_q[slot][g][0][k] = ext.xq[s];
        sample_i[slot][g][1][k] = ext.yi[s];
        sample_q[slot][g][1][k] = ext.yq[s];
      end
  endfunction

  // Decision-directed error of one lane
  function void dd_error(int b_i, int b_q, int u, int phase, int quadrant, bit use_pilot, bit [1:0] pilot,
                         output int e_i, output int e_q);
    int r_i, r_q, d_i, d_q, delta_i, delta_q, theta, a, f, c, s, t_i, t_q;
    case (quadrant & 3)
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
    if (use_pilot) begin
      d_i = pilot[0] ? -3 * CRX_LVL : 3 * CRX_LVL;
      d_q = pilot[1] ? -3 * CRX_LVL : 3 * CRX_LVL;
    end else begin
      d_i = crx_decide(r_i);
      d_q = crx_decide(r_q);
    end
    delta_i = d_i - r_i;
    delta_q = d_q - r_q;
    theta = (phase + 8 * u + 256 * quadrant) & 1023;
    a = theta >> 8;
    f = theta & 255;
    c = cosine[f];
    s = cosine[256-f];
    t_i = crx_rnd_int(delta_i * c - delta_q * s, 10);
    t_q = crx_rnd_int(delta_i * s + delta_q * c, 10);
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
    e_i = crx_sat(e_i, ERR_MAX);
    e_q = crx_sat(e_q, ERR_MAX);
  endfunction


  // Constant-modulus error of one lane
  function void cma_error(int y_i, int y_q, output int e_i, output int e_q);
    int power;
    int diff;
    power = y_i * y_i + y_q * y_q;
    diff = copy.cma_radius - power;
    e_i = crx_sat(int'(crx_rnd(longint'(y_i) * diff, 12)), ERR_MAX);
    e_q = crx_sat(int'(crx_rnd(longint'(y_q) * diff, 12)), ERR_MAX);
  endfunction

  // Error and scaled gradient of released word w
  //   state: acq_state in the release cycle; fir, bps: the word's equalizer and phase-search outputs
  function void release_word(int w, int state, const ref crx_sym_word_t fir, input int grad_phase[CRX_GRAD_LANES],
                             const ref crx_sym_word_t bps, input int u_x, input int u_y, input int fb_quad[2],
                             input bit fb_dd[2], input int fb_lane[2], input bit [1:0] fb_pilot[2],
                             const ref crx_cfg_t cfg);
    int slot;
    int mu;
    bit cma;
    int j;
    longint g_i, g_q;
    int x_i, x_q, e_i, e_q, f_out, f_in, t;
    slot = w & (RING - 1);
    if ((w & (CRX_COMMIT_WORDS - 1)) == 0) copy = cfg;
    cma = state != CRX_ST_LOCKED;
    mu = cma ? copy.mu_cma : copy.mu_dd;

    // Errors of both outputs
    for (int g = 0; g < CRX_GRAD_LANES; g++) begin
      j = lane_of[g];
      if (cma) begin
        cma_error(fir.xi[j], fir.xq[j], err_i[0][g], err_q[0][g]);
        cma_error(fir.yi[j], fir.yq[j], err_i[1][g], err_q[1][g]);
      end else begin
        if (fb_dd[0])
          dd_error(bps.xi[j], bps.xq[j], u_x, grad_phase[g], fb_quad[0], fb_lane[0] == j, fb_pilot[0], err_i[0][g],
                   err_q[0][g]);
        else begin
          err_i[0][g] = 0;
          err_q[0][g] = 0;
        end
        if (fb_dd[1])
          dd_error(bps.yi[j], bps.yq[j], u_y, grad_phase[g], fb_quad[1], fb_lane[1] == j, fb_pilot[1], err_i[1][g],
                   err_q[1][g]);
        else begin
          err_i[1][g] = 0;
          err_q[1][g] = 0;
        end
      end
    end

    // Word gradient, scaled by the word's step
    for (int f = 0; f < CRX_FILTERS; f++) begin
      f_out = (f == CRX_F_XX || f == CRX_F_XY) ? 0 : 1;
      f_in = (f == CRX_F_XX || f == CRX_F_YX) ? 0 : 1;
      for (int k = 0; k < CRX_TAPS; k++) begin
        g_i = 0;
        g_q = 0;
        for (int g = 0; g < CRX_GRAD_LANES; g++) begin
          x_i = sample_i[slot][g][f_in][k];
          x_q = sample_q[slot][g][f_in][k];
          e_i = err_i[f_out][g];
          e_q = err_q[f_out][g];
          g_i += e_i * x_i + e_q * x_q;
          g_q += e_q * x_i - e_i * x_q;
        end
        t = f * CRX_TAPS + k;
        if (copy.freeze) begin
          step_i[slot][t] = 0;
          step_q[slot][t] = 0;
        end else if (mu <= 6) begin
          step_i[slot][t] = int'(crx_sat_long(g_i <<< (6 - mu), ACC_MAX));
          step_q[slot][t] = int'(crx_sat_long(g_q <<< (6 - mu), ACC_MAX));
        end else begin
          step_i[slot][t] = int'(crx_sat_long(crx_rnd(g_i, mu - 6), ACC_MAX));
          step_q[slot][t] = int'(crx_sat_long(crx_rnd(g_q, mu - 6), ACC_MAX));
        end
      end
    end
    word_frozen[slot] = copy.freeze;
    word_load[slot] = (w & (CRX_COMMIT_WORDS - 1)) == 0 && copy.tap_load && copy.freeze;
    word_u[slot] = copy.u_log2 > CRX_U_LOG2_MAX ? CRX_U_LOG2_MAX : copy.u_log2;
    word_reinit[slot] = 0;
    word_reinit_y[slot] = 0;
  endfunction

  // Acquisition requests that belong to released word w
  function void request(int w, bit reinit_all, bit reinit_y);
    word_reinit[w&(RING-1)] = reinit_all;
    word_reinit_y[w&(RING-1)] = reinit_y;
  endfunction

  // Before word n is filtered: the window that ended at word n - D_A changes the taps
  function void update(int n, const ref crx_cfg_t cfg);
    int w;
    int slot;
    longint sum_i[CTAPS];
    longint sum_q[CTAPS];
    bit reinit;
    bit reinit_y;
    int xx, xy, yx, yy;
    w = n - CRX_D_A;
    if (w < 0) return;
    slot = w & (RING - 1);
    if ((w & ((1 << word_u[slot]) - 1)) != 0) return;

    // Window sum and requests of the words after the previous end
    for (int t = 0; t < CTAPS; t++) begin
      sum_i[t] = 0;
      sum_q[t] = 0;
    end
    reinit = 0;
    reinit_y = 0;
    for (int v = last_end + 1; v <= w; v++) begin
      for (int t = 0; t < CTAPS; t++) begin
        sum_i[t] += step_i[v&(RING-1)][t];
        sum_q[t] += step_q[v&(RING-1)][t];
      end
      reinit |= word_reinit[v&(RING-1)];
      reinit_y |= word_reinit_y[v&(RING-1)];
    end
    last_end = w;

    // First rule that applies
    if (word_load[slot]) begin
      for (int t = 0; t < CTAPS; t++) begin
        acc_i[t] = crx_sat(cfg.tap_i[t], CRX_TAP_MAX) * 4096;
        acc_q[t] = crx_sat(cfg.tap_q[t], CRX_TAP_MAX) * 4096;
      end
    end else if (word_frozen[slot]) begin
    end else if (reinit) begin
      init_accumulators();
    end else begin
      for (int t = 0; t < CTAPS; t++) begin
        acc_i[t] = int'(crx_sat_long(acc_i[t] + sum_i[t], ACC_MAX));
        acc_q[t] = int'(crx_sat_long(acc_q[t] + sum_q[t], ACC_MAX));
      end
      if (reinit_y)
        for (int k = 0; k < CRX_TAPS; k++) begin
          xx = CRX_F_XX * CRX_TAPS + CRX_TAPS - 1 - k;
          xy = CRX_F_XY * CRX_TAPS + CRX_TAPS - 1 - k;
          yx = CRX_F_YX * CRX_TAPS + k;
          yy = CRX_F_YY * CRX_TAPS + k;
          acc_i[yy] = acc_i[xx];
          acc_q[yy] = -acc_q[xx];
          acc_i[yx] = -acc_i[xy];
          acc_q[yx] = acc_q[xy];
        end
    end
    apply_taps();
  endfunction
endclass
