// Phase search model

class imt_crx_bps_model;
  localparam int DIST_OFFSET = 512;
  localparam int OUTLIER_FLOOR = CRX_BPS_FLOOR;

  int  rot_c[CRX_BPS_PHASES];
  int  rot_s[CRX_BPS_PHASES];

  // Squared distance of a rotated part to its nearest level, capped, index v + DIST_OFFSET
  int  dist2[2*DIST_OFFSET];

  // Held word and the word sums of the last three words
  crx_sym_word_t held;
  int  sums_prev[2][CRX_BPS_PHASES];
  int  sums_held[2][CRX_BPS_PHASES];
  int  sums_new[2][CRX_BPS_PHASES];

  // Unwrap and running mean per polarization
  int  unwrapped[2];
  int  mean[2];
  int  mean_prev[2];
  int  limit;

  // Results of the last released word
  int  u_x;
  int  u_y;
  bit  outlier_x;
  bit  outlier_y;
  int  metric_x;
  int  metric_y;

  function new();
    imt_crx_tables::build();
    for (int b = 0; b < CRX_BPS_PHASES; b++) begin
      rot_c[b] = crx_round(128.0 * $cos(2.0 * 3.141592653589793 * (b - 16) / 128.0));
      rot_s[b] = crx_round(128.0 * $sin(2.0 * 3.141592653589793 * (b - 16) / 128.0));
    end
    for (int v = -DIST_OFFSET; v < DIST_OFFSET; v++)
      dist2[v+DIST_OFFSET] = (v - level16(v)) * (v - level16(v)) > 511 ? 511 : (v - level16(v)) * (v - level16(v));
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < 2; p++)
      for (int b = 0; b < CRX_BPS_PHASES; b++) begin
        sums_prev[p][b] = 0;
        sums_held[p][b] = 0;
      end
    for (int p = 0; p < 2; p++) begin
      unwrapped[p] = 0;
      mean[p] = 0;
      mean_prev[p] = 0;
    end
    limit = 0;
  endfunction

  static function int level16(int value);
    if (value >= 32) return 48;
    if (value >= 0) return 16;
    if (value >= -32) return -16;
    return -48;
  endfunction

  // Word sums of the 32 test phases over one polarization
  function void word_sums(const ref crx_sym_word_t word, input int p);
    int r_i, r_q, x_i, x_q, m;
    int sums[CRX_BPS_PHASES];
    for (int b = 0; b < CRX_BPS_PHASES; b++) sums[b] = 0;
    for (int j = 0; j < CRX_SYMS; j++) begin
      r_i = crx_rnd_int(p == 0 ? word.xi[j] : word.yi[j], 2);
      r_q = crx_rnd_int(p == 0 ? word.xq[j] : word.yq[j], 2);
      for (int b = 0; b < CRX_BPS_PHASES; b++) begin
        x_i = r_i * rot_c[b] + r_q * rot_s[b];
        x_q = r_q * rot_c[b] - r_i * rot_s[b];
        m = dist2[((x_i + 32) >>> 6) + DIST_OFFSET] + dist2[((x_q + 32) >>> 6) + DIST_OFFSET];
        sums[b] += m > 511 ? 511 : m;
      end
    end
    sums_new[p] = sums;
  endfunction

  // Decide, unwrap and flag one polarization of the held word
  function void decide(int p, int w, output int u, output bit outlier, output int metric);
    int best;
    int best_sum;
    int total;
    int step;
    int clipped;
    longint bound;
    best = 0;
    best_sum = sums_prev[p][0] + sums_held[p][0] + sums_new[p][0];
    for (int b = 1; b < CRX_BPS_PHASES; b++) begin
      total = sums_prev[p][b] + sums_held[p][b] + sums_new[p][b];
      if (total < best_sum) begin
        best = b;
        best_sum = total;
      end
    end
    step = ((best - unwrapped[p]) & 31) - 16;
    unwrapped[p] = (unwrapped[p] + step) & 127;
    u = unwrapped[p];
    metric = sums_held[p][best];

    // Running mean, compared one word behind
    outlier = 0;
    if (w == 0) begin
      mean_prev[p] = 0;
      mean[p] = 16 * metric;
    end else if (w == 1) begin
      mean_prev[p] = mean[p];
      mean[p] = mean[p] - (mean[p] >> 4) + metric;
    end else begin
      bound = longint'(limit) * mean_prev[p] + 512 * OUTLIER_FLOOR;
      outlier = longint'(512) * metric > bound;
      clipped = outlier ? int'(bound >> 9) : metric;
      mean_prev[p] = mean[p];
      mean[p] = mean[p] - (mean[p] >> 4) + clipped;
    end
  endfunction

  // Derotate one polarization by its unwrapped index
  static function void derotate(ref int sym_i[CRX_SYMS], ref int sym_q[CRX_SYMS], input int u);
    for (int j = 0; j < CRX_SYMS; j++) imt_crx_tables::derot(sym_i[j], sym_q[j], 8 * u, sym_i[j], sym_q[j]);
  endfunction

  // Take word w; returns 1 with word w-1 in out once w >= 1
  function bit push(const ref crx_sym_word_t in_word, input int w, const ref crx_cfg_t cfg, ref crx_sym_word_t out);
    bit released;
    word_sums(in_word, 0);
    word_sums(in_word, 1);
    released = 0;
    if (w >= 1) begin
      // The copy of the held word's own commit interval sets the limit
      if (((w - 1) & 63) == 0) limit = cfg.bps_limit;
      out = held;
      decide(0, w - 1, u_x, outlier_x, metric_x);
      decide(1, w - 1, u_y, outlier_y, metric_y);
      derotate(out.xi, out.xq, u_x);
      derotate(out.yi, out.yq, u_y);
      released = 1;
    end
    sums_prev = sums_held;
    sums_held = sums_new;
    held = in_word;
    return released;
  endfunction
endclass
