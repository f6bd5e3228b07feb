// Frequency unit model

class imt_crx_nco_model;
  localparam int RING = 4;

  // Oscillator
  int  freq;
  int  base;

  // Settings taken at the last two multiples of 64
  int  freq_init;
  int  gain_now[3];
  int  gain_prev[3];

  // Detector and slope sums per interval, index interval mod RING
  longint det_r[RING];
  longint det_i[RING];
  bit  det_los[RING];
  int  slope_x[RING];
  int  slope_y[RING];
  bit  all_locked[RING];
  bit  discard[RING];
  int  phase_prev_x;
  int  phase_prev_y;

  // Updates not held since the last reload or the last interval held for loss of signal
  int  updates;

  // Reloads waiting for their word
  int  reload_word[4];
  int  reloads;

  // Last detector result, for unit tests
  int  last_angle;
  int  last_magnitude;
  bit  last_held;

  function new();
    imt_crx_tables::build();
    reset();
  endfunction

  function void reset();
    freq = 0;
    base = 0;
    freq_init = 0;
    for (int n = 0; n < 3; n++) begin
      gain_now[n] = 0;
      gain_prev[n] = 0;
    end
    for (int k = 0; k < RING; k++) clear_interval(k);
    phase_prev_x = 0;
    phase_prev_y = 0;
    reloads = 0;
    updates = 0;
    last_angle = 0;
    last_magnitude = 0;
    last_held = 0;
  endfunction

  function void clear_interval(int index);
    det_r[index] = 0;
    det_i[index] = 0;
    det_los[index] = 0;
    slope_x[index] = 0;
    slope_y[index] = 0;
    all_locked[index] = 1;
    discard[index] = 0;
  endfunction

  // Vectoring CORDIC over an interval sum
  static function void cordic(longint sum_r, longint sum_i, output int angle, output int magnitude);
    longint x, y, z, x_next;
    if (sum_r >= 0) begin
      x = sum_r;
      y = sum_i;
      z = 0;
    end else if (sum_i >= 0) begin
      x = -sum_r;
      y = -sum_i;
      z = 1 << 21;
    end else begin
      x = -sum_r;
      y = -sum_i;
      z = -(1 << 21);
    end
    for (int n = 0; n < 20; n++) begin
      if (y >= 0) begin
        x_next = x + (y >>> n);
        y = y - (x >>> n);
        z = z + atan_step(n);
      end else begin
        x_next = x - (y >>> n);
        y = y + (x >>> n);
        z = z - atan_step(n);
      end
      x = x_next;
    end
    angle = crx_wrap(z, 22);
    magnitude = int'(x >>> 8);
  endfunction

  static function int atan_step(int n);
    return crx_round(4194304.0 * $atan(1.0 / real'(longint'(1) << n)) / (2.0 * 3.141592653589793));
  endfunction

  // Interval boundary: apply the update of interval k = w/64 - 2 and any reload
  function void boundary(int w, const ref crx_cfg_t cfg);
    int k;
    int index;
    int angle;
    int magnitude;
    longint step;
    int shift;
    bit reload;
    for (int n = 0; n < 3; n++) gain_prev[n] = gain_now[n];
    gain_now[0] = cfg.freq_gain;
    gain_now[1] = cfg.slope_gain;
    gain_now[2] = cfg.fd_thresh;
    freq_init = crx_sat(cfg.freq_init, CRX_NCO_LIMIT);
    k = (w >> 6) - 2;

    // Loop update from interval k with the gains taken at word 64(k+1)
    if (k >= 0) begin
      index = k % RING;
      cordic(det_r[index], det_i[index], angle, magnitude);
      last_angle = angle;
      last_magnitude = magnitude;
      last_held = det_los[index] || magnitude < gain_prev[2] || discard[index];
      if (!last_held) begin
        // The detector's shift grows by two after 64 updates, and an interval released
        // entirely in lock moves the increment by its slope alone
        shift = updates < 64 ? gain_prev[0] : (gain_prev[0] + 2 > 15 ? 15 : gain_prev[0] + 2);
        step = longint'(freq) + (all_locked[index] ? 0 : crx_rnd(angle, shift))
             + crx_rnd(128 * longint'(slope_x[index] + slope_y[index]), gain_prev[1]);
        freq = int'(crx_sat_long(step, CRX_NCO_LIMIT));
        updates++;
      end

      // Loss of signal starts the count again; a hold for a low magnitude leaves it
      if (det_los[index]) updates = 0;
      clear_interval(index);
    end

    // Reload at this word, discarding the two intervals measured against the old frequency
    reload = 0;
    for (int r = 0; r < reloads; r++) if (reload_word[r] == w) reload = 1;
    if (reload) begin
      freq = freq_init;
      updates = 0;
      discard[((w>>6)-1)%RING] = 1;
      for (int r = 0; r < reloads; r++)
        if (reload_word[r] == w) begin
          reload_word[r] = reload_word[reloads-1];
          reloads--;
          r--;
        end
    end
  endfunction

  // Derotate one equalizer word and feed the detector
  function void process(const ref crx_sym_word_t in_word, input int w, const ref crx_cfg_t cfg, ref crx_sym_word_t out,
                        output int grad_phase[CRX_GRAD_LANES]);
    int phase;
    int index;
    if (w == 0) begin
      gain_now[0] = cfg.freq_gain;
      gain_now[1] = cfg.slope_gain;
      gain_now[2] = cfg.fd_thresh;
      freq_init = crx_sat(cfg.freq_init, CRX_NCO_LIMIT);
      freq = freq_init;
      base = 0;
    end else if ((w & 63) == 0) boundary(w, cfg);

    for (int j = 0; j < CRX_SYMS; j++) begin
      phase = (((base + j * freq) & 24'hffffff) + (1 << 13)) >> 14;
      phase = phase & 1023;
      imt_crx_tables::derot(in_word.xi[j], in_word.xq[j], phase, out.xi[j], out.xq[j]);
      imt_crx_tables::derot(in_word.yi[j], in_word.yq[j], phase, out.yi[j], out.yq[j]);
      if (j == CRX_GRAD_LANE_0) grad_phase[0] = phase;
      if (j == CRX_GRAD_LANE_1) grad_phase[1] = phase;
      if (j == CRX_GRAD_LANE_2) grad_phase[2] = phase;
      if (j == CRX_GRAD_LANE_3) grad_phase[3] = phase;
    end
    base = (base + 21 * freq) & 24'hffffff;
    out.tag = in_word.tag;
    out.flags = in_word.flags;

    // Detector sums of the interval
    index = (w >> 6) % RING;
    if (in_word.flags[CRX_WFLAG_LOS]) det_los[index] = 1;
    detect(out.xi, out.xq, index);
    detect(out.yi, out.yq, index);
  endfunction

  function void detect(const ref int sym_i[CRX_SYMS], const ref int sym_q[CRX_SYMS], input int index);
    int a_r, a_i, b_r, b_i;
    longint d_r, d_i, e_r, e_i;
    for (int i = 0; i < CRX_FREQ_PAIRS; i++) begin
      a_r = crx_rnd_int(sym_i[2*i+1], 3);
      a_i = crx_rnd_int(sym_q[2*i+1], 3);
      b_r = crx_rnd_int(sym_i[2*i], 3);
      b_i = crx_rnd_int(sym_q[2*i], 3);
      d_r = a_r * b_r + a_i * b_i;
      d_i = a_i * b_r - a_r * b_i;

      // Leave out pairs with a symbol on the middle ring
      if (middle_ring(a_r, a_i) || middle_ring(b_r, b_i)) begin
        d_r = 0;
        d_i = 0;
      end
      e_r = crx_sat_long(crx_rnd(d_r * d_r - d_i * d_i, 6), 32767);
      e_i = crx_sat_long(crx_rnd(2 * d_r * d_i, 6), 32767);
      det_r[index] += crx_rnd(e_r * e_r - e_i * e_i, 10);
      det_i[index] += crx_rnd(2 * e_r * e_i, 10);
    end
  endfunction

  static function bit middle_ring(int value_r, int value_i);
    int power;
    power = value_r * value_r + value_i * value_i;
    return power > 96 && power < 224;
  endfunction

  // Slope of a released word; locked is acq_locked in its release cycle
  function void release_word(int w, int u_x, int u_y, int quad_x, int quad_y, bit locked);
    int phase_x;
    int phase_y;
    int index;
    phase_x = (u_x + 32 * quad_x) & 127;
    phase_y = (u_y + 32 * quad_y) & 127;
    index = (w >> 6) % RING;
    if (!locked) all_locked[index] = 0;
    if (locked) begin
      slope_x[index] += crx_wrap(phase_x - phase_prev_x, 7);
      slope_y[index] += crx_wrap(phase_y - phase_prev_y, 7);
    end
    phase_prev_x = phase_x;
    phase_prev_y = phase_y;
  endfunction

  // Reload decided at the release of word w
  function void reload(int w);
    int b;
    b = ((w + CRX_D_A + 63) >> 6) << 6;
    for (int r = 0; r < reloads; r++) if (reload_word[r] == b) return;
    reload_word[reloads] = b;
    reloads++;
  endfunction
endclass
