// Frequency unit testbench

module tb_crx_nco;

  localparam int SYMS = 21;
  localparam int LATENCY = 5;
  localparam int LIMIT = 2097152;
  localparam int LVL = 32;
  localparam int BPS_DELAY = 10;
  localparam int FB_DELAY = 14;
  localparam int FB_LAG = 4;
  localparam int MIN_CHECKS = 20000;
  localparam real PI = 3.14159265358979323846;

  logic         clk = 1'b0;
  logic         rst_n;
  logic [ 23:0] cfg_freq_init;
  logic [  3:0] cfg_freq_gain;
  logic [  3:0] cfg_slope_gain;
  logic [ 15:0] cfg_fd_thresh;
  logic         acq_locked;
  logic         acq_freq_reload;
  logic         fir_valid;
  logic [ 15:0] fir_tag;
  logic [419:0] fir_x;
  logic [419:0] fir_y;
  logic [  1:0] fir_flags;
  logic         bps_valid;
  logic [ 15:0] bps_tag;
  logic [  6:0] bps_u_x;
  logic [  6:0] bps_u_y;
  logic         pil_fb_valid;
  logic [ 15:0] pil_fb_tag;
  logic [  1:0] pil_fb_quad_x;
  logic [  1:0] pil_fb_quad_y;
  logic         nco_valid;
  logic [ 15:0] nco_tag;
  logic [419:0] nco_x;
  logic [419:0] nco_y;
  logic [  1:0] nco_flags;
  logic [ 39:0] nco_grad_phase;
  logic [ 23:0] nco_freq;

  imt_crx_nco dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_freq_init  (cfg_freq_init),
    .cfg_freq_gain  (cfg_freq_gain),
    .cfg_slope_gain (cfg_slope_gain),
    .cfg_fd_thresh  (cfg_fd_thresh),
    .acq_locked     (acq_locked),
    .acq_freq_reload(acq_freq_reload),
    .fir_valid      (fir_valid),
    .fir_tag        (fir_tag),
    .fir_x          (fir_x),
    .fir_y          (fir_y),
    .fir_flags      (fir_flags),
    .bps_valid      (bps_valid),
    .bps_tag        (bps_tag),
    .bps_u_x        (bps_u_x),
    .bps_u_y        (bps_u_y),
    .pil_fb_valid   (pil_fb_valid),
    .pil_fb_tag     (pil_fb_tag),
    .pil_fb_quad_x  (pil_fb_quad_x),
    .pil_fb_quad_y  (pil_fb_quad_y),
    .nco_valid      (nco_valid),
    .nco_tag        (nco_tag),
    .nco_x          (nco_x),
    .nco_y          (nco_y),
    .nco_flags      (nco_flags),
    .nco_grad_phase (nco_grad_phase),
    .nco_freq       (nco_freq)
  );

  always #1 clk = ~clk;

  // Reference implementation, written from the chapter "Frequency unit"

  typedef struct {
    int re[SYMS];
    int im[SYMS];
  } word_t;

  typedef struct {
    int     tag;
    int     flags;
    word_t  x;
    word_t  y;
    int     phase[SYMS];
    longint due;
  } expect_t;

  typedef struct {
    int gain;
    int slope_gain;
    int thresh;
    int init;
  } settings_t;

  int sine[257];
  int atan_step[20];

  // Per-word facts the unit learns later, kept by absolute word index
  int        u_x_of[int];
  int        u_y_of[int];
  int        q_x_of[int];
  int        q_y_of[int];
  bit        locked_of[int];
  bit        released[int];
  settings_t settings_of[int];
  longint    sum_re_of[int];
  longint    sum_im_of[int];
  bit        los_of[int];
  bit        reload_at[int];
  bit        discard[int];

  longint  base;
  longint  freq;
  int      fast_updates;
  int      fast_restarts = 0;
  int      word_index;
  expect_t expected[$];

  // Scheduled feedback
  typedef struct {
    longint due;
    int     word;
  } event_t;
  event_t bps_queue[$];
  event_t fb_queue[$];
  typedef struct {
    longint due;
    int     word;
    longint value;
  } freq_check_t;
  freq_check_t freq_checks[$];
  bit     reload_next;
  bit     lock_after_release;
  int     reload_word;

  int     checks = 0;
  int     errors = 0;
  int     holds_los = 0;
  int     holds_magnitude = 0;
  int     updates = 0;
  int     reloads = 0;
  int     limit_hits = 0;
  int     slope_words = 0;
  int     slope_only = 0;
  longint cycle = 0;

  function automatic longint round_away_real(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  function automatic longint rnd(longint value, int shift);
    longint half;
    if (shift == 0) return value;
    half = 64'sd1 <<< (shift - 1);
    if (value >= 0) return (value + half) >>> shift;
    return -((-value + half) >>> shift);
  endfunction

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint wrap(longint value, int bits);
    longint span = 64'sd1 <<< bits;
    longint folded = ((value % span) + span) % span;
    if (folded >= span / 2) folded -= span;
    return folded;
  endfunction

  function automatic longint signed24(logic [23:0] value);
    return longint'($signed(value));
  endfunction

  function automatic void derot(int z_re, int z_im, int phi, output int o_re, output int o_im);
    int a, k, c, s;
    a = phi / 256;
    k = phi % 256;
    case (a)
      0: begin c = sine[256 - k]; s = sine[k]; end
      1: begin c = -sine[k]; s = sine[256 - k]; end
      2: begin c = -sine[256 - k]; s = -sine[k]; end
      default: begin c = sine[k]; s = -sine[256 - k]; end
    endcase
    o_re = int'(clamp(rnd(longint'(z_re) * c + longint'(z_im) * s, 11), 511));
    o_im = int'(clamp(rnd(longint'(z_im) * c - longint'(z_re) * s, 11), 511));
  endfunction

  // Fourth-power term of one pair
  function automatic void fourth(int late_re, int late_im, int early_re, int early_im,
                                 output longint g_re, output longint g_im);
    longint a_re, a_im, b_re, b_im, d_re, d_im, e_re, e_im;
    a_re = rnd(late_re, 3);
    a_im = rnd(late_im, 3);
    b_re = rnd(early_re, 3);
    b_im = rnd(early_im, 3);
    d_re = a_re * b_re + a_im * b_im;
    d_im = a_im * b_re - a_re * b_im;
    // A pair with a symbol of the middle ring gives no term
    if ((a_re * a_re + a_im * a_im > 96 && a_re * a_re + a_im * a_im < 224)
        || (b_re * b_re + b_im * b_im > 96 && b_re * b_re + b_im * b_im < 224)) begin
      d_re = 0;
      d_im = 0;
    end
    e_re = clamp(rnd(d_re * d_re - d_im * d_im, 6), 32767);
    e_im = clamp(rnd(2 * d_re * d_im, 6), 32767);
    g_re = rnd(e_re * e_re - e_im * e_im, 10);
    g_im = rnd(2 * e_re * e_im, 10);
  endfunction

  function automatic void cordic(longint g_re, longint g_im, output longint angle, output longint magnitude);
    longint x, y, z, x_next, y_next;
    if (g_re >= 0) begin
      x = g_re; y = g_im; z = 0;
    end else begin
      x = -g_re; y = -g_im; z = (g_im >= 0) ? 2097152 : -2097152;
    end
    for (int n = 0; n < 20; n++) begin
      if (y >= 0) begin
        x_next = x + (y >>> n);
        y_next = y - (x >>> n);
        z = z + atan_step[n];
      end else begin
        x_next = x - (y >>> n);
        y_next = y + (x >>> n);
        z = z - atan_step[n];
      end
      x = x_next;
      y = y_next;
    end
    angle = wrap(z, 22);
    magnitude = x >>> 8;
  endfunction

  // Slope sum of one interval and polarization
  function automatic longint slope_sum(int k, bit pol_y);
    longint total = 0;
    for (int w = 64 * k; w < 64 * k + 64; w++) begin
      int p_now, p_prev;
      if (!released.exists(w)) begin
        $error("model: word %0d not released before its update", w);
        errors++;
      end
      p_now = pol_y ? (u_y_of[w] + 32 * q_y_of[w]) % 128 : (u_x_of[w] + 32 * q_x_of[w]) % 128;
      if (w == 0) p_prev = 0;
      else p_prev = pol_y ? (u_y_of[w-1] + 32 * q_y_of[w-1]) % 128 : (u_x_of[w-1] + 32 * q_x_of[w-1]) % 128;
      if (locked_of[w]) total += wrap(p_now - p_prev, 7);
    end
    return total;
  endfunction

  // Increment of word w, with the reload and update rules
  function automatic longint freq_of_word(int w, longint previous);
    int m;
    longint angle, magnitude, step_det, step_slope, slope;
    bit locked_all;
    int gain_now;
    settings_t cfg;
    if (w % 64 != 0) return previous;
    m = w / 64;
    if (w == 0 || reload_at.exists(w)) begin
      fast_updates = 0;
      if (w != 0) begin
        discard[m-2] = 1'b1;
        discard[m-1] = 1'b1;
        reloads++;
      end
      if (settings_of[m].init > LIMIT || settings_of[m].init < -LIMIT) limit_hits++;
      return clamp(settings_of[m].init, LIMIT);
    end
    if (m < 2 || discard.exists(m - 2)) return previous;
    cfg = settings_of[m-1];
    cordic(sum_re_of[m-2], sum_im_of[m-2], angle, magnitude);
    // Full gain for the first 64 updates since a reload or loss of signal, a quarter of it later
    if (los_of[m-2]) begin
      holds_los++;
      if (fast_updates >= 64) fast_restarts++;
      fast_updates = 0;
      return previous;
    end
    if (magnitude < cfg.thresh) begin
      holds_magnitude++;
      return previous;
    end
    slope = slope_sum(m - 2, 1'b0) + slope_sum(m - 2, 1'b1);
    gain_now = (fast_updates < 64) ? cfg.gain : (cfg.gain + 2 > 15 ? 15 : cfg.gain + 2);
    fast_updates++;
    step_det = rnd(angle, gain_now);
    // An interval released wholly in lock steers by its slope alone
    locked_all = 1'b1;
    for (int w = 64 * (m - 2); w < 64 * (m - 2) + 64; w++) if (!locked_of[w]) locked_all = 1'b0;
    if (locked_all) begin
      step_det = 0;
      slope_only++;
    end
    step_slope = rnd(128 * slope, cfg.slope_gain);
    updates++;
    if (previous + step_det + step_slope > LIMIT || previous + step_det + step_slope < -LIMIT) limit_hits++;
    return clamp(previous + step_det + step_slope, LIMIT);
  endfunction

  // Model one input word and return the expected output
  function automatic void model_word(int w, int flags, input word_t wx, input word_t wy,
                                     output expect_t e);
    longint p, g_re, g_im;
    int m = w / 64;
    freq = freq_of_word(w, freq);
    e.tag = w % 65536;
    e.flags = flags;
    for (int j = 0; j < SYMS; j++) begin
      p = (base + j * freq) & 64'hFFFFFF;
      e.phase[j] = int'(((p + 8192) >> 14) % 1024);
      derot(wx.re[j], wx.im[j], e.phase[j], e.x.re[j], e.x.im[j]);
      derot(wy.re[j], wy.im[j], e.phase[j], e.y.re[j], e.y.im[j]);
    end
    base = (base + 21 * freq) & 64'hFFFFFF;
    if (w % 64 == 0) begin
      sum_re_of[m] = 0;
      sum_im_of[m] = 0;
      los_of[m] = 1'b0;
    end
    for (int i = 0; i < 8; i++) begin
      fourth(e.x.re[2*i+1], e.x.im[2*i+1], e.x.re[2*i], e.x.im[2*i], g_re, g_im);
      sum_re_of[m] += g_re;
      sum_im_of[m] += g_im;
      fourth(e.y.re[2*i+1], e.y.im[2*i+1], e.y.re[2*i], e.y.im[2*i], g_re, g_im);
      sum_re_of[m] += g_re;
      sum_im_of[m] += g_im;
    end
    if (flags[0]) los_of[m] = 1'b1;
  endfunction

  // Stimulus

  real offset;
  real phase_x, phase_y;
  real noise_sd;
  bit  zero_symbols;
  bit  corners_only;
  bit  ideal_search;
  int  los_percent;
  int  gap_percent;
  int  lock_mode;
  int  reload_percent;
  int  u_x_walk, u_y_walk, q_x_walk, q_y_walk;
  settings_t next_settings;

  function automatic real gaussian();
    real a, b;
    a = (real'($urandom_range(1, 1_000_000))) / 1_000_001.0;
    b = (real'($urandom_range(0, 999_999))) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(a)) * $cos(2.0 * PI * b);
  endfunction

  function automatic int qam_level();
    if (corners_only) return $urandom_range(0, 1) ? 3 * LVL : -3 * LVL;
    case ($urandom_range(0, 3))
      0: return -3 * LVL;
      1: return -LVL;
      2: return LVL;
      default: return 3 * LVL;
    endcase
  endfunction

  function automatic void make_word(ref real phase, output word_t w, output real middle);
    real re, im;
    middle = phase + 2.0 * PI * offset * 10.0;
    for (int j = 0; j < SYMS; j++) begin
      if (zero_symbols) begin
        w.re[j] = 0;
        w.im[j] = 0;
      end else begin
        re = qam_level() + noise_sd * gaussian();
        im = qam_level() + noise_sd * gaussian();
        w.re[j] = int'(clamp(round_away_real(re * $cos(phase) - im * $sin(phase)), 511));
        w.im[j] = int'(clamp(round_away_real(re * $sin(phase) + im * $cos(phase)), 511));
      end
      phase += 2.0 * PI * offset;
    end
  endfunction

  function automatic logic [419:0] pack(input word_t w);
    logic [419:0] bus;
    for (int j = 0; j < SYMS; j++) begin
      bus[20*j+:10] = w.re[j][9:0];
      bus[20*j+10+:10] = w.im[j][9:0];
    end
    return bus;
  endfunction

  // Drive at the falling edge; the word is taken at the next rising edge
  task automatic send_words(int count);
    word_t wx, wy;
    expect_t e;
    int flags;
    real middle_x, middle_y;
    for (int n = 0; n < count; n++) begin
      while ($urandom_range(0, 99) < gap_percent) begin
        @(negedge clk);
        fir_valid = 1'b0;
        fir_x = 'x;
        fir_y = 'x;
      end
      @(negedge clk);
      make_word(phase_x, wx, middle_x);
      make_word(phase_y, wy, middle_y);
      flags = ($urandom_range(0, 999) < los_percent) ? 1 : 0;
      if ($urandom_range(0, 9) == 0) flags |= 2;
      model_word(word_index, flags, wx, wy, e);
      // The feedback of this word, decided now and delivered later
      if (ideal_search) begin
        // Measure the phase left after the oscillator, as a perfect phase search would
        u_x_walk = int'(round_away_real(128.0 * (middle_x - 2.0 * PI * e.phase[10] / 1024.0) / (2.0 * PI)));
        u_y_walk = int'(round_away_real(128.0 * (middle_y - 2.0 * PI * e.phase[10] / 1024.0) / (2.0 * PI)));
        u_x_walk = ((u_x_walk % 128) + 128) % 128;
        u_y_walk = ((u_y_walk % 128) + 128) % 128;
        q_x_walk = 0;
        q_y_walk = 0;
      end else begin
        u_x_walk = (u_x_walk + int'($urandom_range(0, 6)) - 3 + 128) % 128;
        u_y_walk = (u_y_walk + int'($urandom_range(0, 4)) - 2 + 128) % 128;
        if ($urandom_range(0, 49) == 0) q_x_walk = $urandom_range(0, 3);
        if ($urandom_range(0, 49) == 0) q_y_walk = $urandom_range(0, 3);
      end
      u_x_of[word_index] = u_x_walk;
      u_y_of[word_index] = u_y_walk;
      q_x_of[word_index] = q_x_walk;
      q_y_of[word_index] = q_y_walk;
      e.due = cycle + LATENCY;
      expected.push_back(e);
      freq_checks.push_back('{due: cycle + 1, word: word_index, value: freq});
      fir_valid = 1'b1;
      fir_tag = 16'(word_index);
      fir_flags = 2'(flags);
      fir_x = pack(wx);
      fir_y = pack(wy);
      // A commit reaches the unit a few words before the interval it belongs to
      if (word_index % 64 == 60) begin
        cfg_freq_init = 24'(next_settings.init);
        cfg_freq_gain = 4'(next_settings.gain);
        cfg_slope_gain = 4'(next_settings.slope_gain);
        cfg_fd_thresh = 16'(next_settings.thresh);
        settings_of[word_index / 64 + 1] = next_settings;
      end
      word_index++;
    end
    @(negedge clk);
    fir_valid = 1'b0;
  endtask

  // Check every output word and schedule the feedback that follows it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && freq_checks.size() > 0 && freq_checks[0].due == cycle) begin
      freq_check_t fc;
      fc = freq_checks.pop_front();
      checks++;
      if (signed24(nco_freq) != fc.value) begin
        $error("word %0d increment %0d, expected %0d", fc.word, signed24(nco_freq), fc.value);
        errors++;
      end
    end
    if (rst_n && nco_valid) begin
      expect_t e;
      event_t ev;
      if (expected.size() == 0) begin
        $error("output word %0d with none expected", nco_tag);
        errors++;
      end else begin
        e = expected.pop_front();
        checks++;
        if (cycle != e.due || nco_tag !== 16'(e.tag) || nco_flags !== 2'(e.flags)) begin
          $error("word %0d: cycle %0d tag %0d flags %0d, expected cycle %0d flags %0d", e.tag, cycle,
                 nco_tag, nco_flags, e.due, e.flags);
          errors++;
        end
        if (nco_x !== pack(e.x) || nco_y !== pack(e.y)) begin
          $error("word %0d symbols differ", e.tag);
          errors++;
        end
        if (nco_grad_phase !== {10'(e.phase[17]), 10'(e.phase[12]), 10'(e.phase[7]), 10'(e.phase[2])}) begin
          $error("word %0d gradient phases differ", e.tag);
          errors++;
        end
        checks += 2;
        ev.word = word_of_tag(int'(nco_tag));
        ev.due = cycle + BPS_DELAY;
        bps_queue.push_back(ev);
        if (ev.word >= FB_LAG) begin
          ev.word -= FB_LAG;
          ev.due = cycle + FB_DELAY;
          fb_queue.push_back(ev);
        end
      end
    end
  end

  function automatic int word_of_tag(int tag);
    // Tags are the word index modulo 2^16; the run stays below that
    return tag;
  endfunction

  // Deliver the scheduled feedback
  always @(posedge clk) begin
    bps_valid <= 1'b0;
    pil_fb_valid <= 1'b0;
    acq_freq_reload <= 1'b0;
    if (rst_n) begin
      // The unit samples the lock state with each release; it changes in the cycle after
      if (pil_fb_valid) begin
        released[int'(pil_fb_tag)] = 1'b1;
        locked_of[int'(pil_fb_tag)] = acq_locked;
        if (acq_locked) slope_words++;
        acq_locked <= lock_after_release;
      end
      if (reload_next) begin
        acq_freq_reload <= 1'b1;
        reload_at[((reload_word + 48 + 63) / 64) * 64] = 1'b1;
        reload_next = 1'b0;
      end
      if (bps_queue.size() > 0 && bps_queue[0].due == cycle + 1) begin
        event_t ev;
        ev = bps_queue.pop_front();
        bps_valid <= 1'b1;
        bps_tag <= 16'(ev.word);
        bps_u_x <= 7'(u_x_of[ev.word]);
        bps_u_y <= 7'(u_y_of[ev.word]);
      end
      if (fb_queue.size() > 0 && fb_queue[0].due == cycle + 1) begin
        event_t ev;
        ev = fb_queue.pop_front();
        pil_fb_valid <= 1'b1;
        pil_fb_tag <= 16'(ev.word);
        pil_fb_quad_x <= 2'(q_x_of[ev.word]);
        pil_fb_quad_y <= 2'(q_y_of[ev.word]);
        // The lock state changes only in the cycle after a release
        lock_after_release = (lock_mode == 2) ? 1'($urandom_range(0, 1)) : 1'(lock_mode);
        if ($urandom_range(0, 999) < reload_percent) begin
          reload_next = 1'b1;
          reload_word = ev.word;
        end
      end
    end
  end

  task automatic build_tables();
    for (int k = 0; k <= 256; k++) sine[k] = int'(round_away_real(2048.0 * $sin(2.0 * PI * k / 1024.0)));
    for (int n = 0; n < 20; n++) atan_step[n] = int'(round_away_real(4194304.0 * $atan(2.0 ** (-n)) / (2.0 * PI)));
  endtask

  task automatic restart(settings_t first);
    @(negedge clk);
    rst_n = 1'b0;
    fir_valid = 1'b0;
    cfg_freq_init = 24'(first.init);
    cfg_freq_gain = 4'(first.gain);
    cfg_slope_gain = 4'(first.slope_gain);
    cfg_fd_thresh = 16'(first.thresh);
    acq_locked <= 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    freq_checks.delete();
    bps_queue.delete();
    fb_queue.delete();
    u_x_of.delete();
    u_y_of.delete();
    q_x_of.delete();
    q_y_of.delete();
    locked_of.delete();
    released.delete();
    settings_of.delete();
    sum_re_of.delete();
    sum_im_of.delete();
    los_of.delete();
    reload_at.delete();
    discard.delete();
    reload_next = 1'b0;
    settings_of[0] = first;
    next_settings = first;
    base = 0;
    freq = 0;
    fast_updates = 0;
    word_index = 0;
    u_x_walk = 0;
    u_y_walk = 0;
    q_x_walk = 0;
    q_y_walk = 0;
    checks++;
    if (nco_freq !== 24'd0) begin
      $error("increment %0d during reset", nco_freq);
      errors++;
    end
    rst_n = 1'b1;
  endtask

  task automatic settle();
    @(negedge clk);
    fir_valid = 1'b0;
    repeat (80) @(negedge clk);
    checks++;
    if (expected.size() != 0) begin
      $error("%0d output words never left", expected.size());
      errors++;
    end
  endtask

  initial begin
    settings_t cfg;
    real first_freq, last_error, start_error;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_tables();
    rst_n = 1'b0;
    fir_valid = 1'b0;
    fir_flags = 2'd0;
    bps_valid = 1'b0;
    pil_fb_valid = 1'b0;
    acq_freq_reload = 1'b0;
    acq_locked = 1'b0;
    offset = 0.0;
    phase_x = 0.2;
    phase_y = 1.1;
    noise_sd = 2.0;
    zero_symbols = 1'b0;
    corners_only = 1'b0;
    ideal_search = 1'b0;
    los_percent = 0;
    gap_percent = 20;
    lock_mode = 0;
    reload_percent = 0;

    // Corner symbols have a constant fourth power, so the estimate carries no pattern noise
    $display("tb_crx_nco: frequency pull-in from a start offset");
    corners_only = 1'b1;
    cfg = '{gain: 2, slope_gain: 4, thresh: 64, init: 0};
    restart(cfg);
    offset = 30000.0 / 16777216.0;
    send_words(64 * 24);
    start_error = 30000.0;
    last_error = 30000.0 - real'(freq);
    $display("tb_crx_nco: residual %0.0f of %0.0f after 24 intervals", last_error, start_error);
    checks++;
    corners_only = 1'b0;
    if (last_error > 0.05 * start_error || last_error < -0.05 * start_error) begin
      $error("the loop did not pull in: residual %0.0f", last_error);
      errors++;
    end

    // A slope over 64 words of 10 MHz passes 6.25 MHz, where a difference over the interval aliases
    $display("tb_crx_nco: phase slope removes a 10 MHz residual with the detector nearly off");
    cfg = '{gain: 15, slope_gain: 3, thresh: 0, init: 0};
    restart(cfg);
    offset = 19972.0 / 16777216.0;
    ideal_search = 1'b1;
    lock_mode = 1;
    send_words(64 * 24);
    last_error = 19972.0 - real'(freq);
    $display("tb_crx_nco: residual %0.0f of 19972 after 24 intervals", last_error);
    checks++;
    if (last_error > 500.0 || last_error < -500.0) begin
      $error("the slope did not remove the residual: %0.0f", last_error);
      errors++;
    end
    ideal_search = 1'b0;
    lock_mode = 0;
    offset = 30000.0 / 16777216.0;
    next_settings = '{gain: 2, slope_gain: 4, thresh: 64, init: 0};

    $display("tb_crx_nco: frequency ramp with slope, gaps and settings changes");
    lock_mode = 2;
    for (int k = 0; k < 20; k++) begin
      offset += 2000.0 / 16777216.0;
      next_settings = '{gain: $urandom_range(0, 8), slope_gain: $urandom_range(0, 8), thresh: $urandom_range(0, 200), init: 0};
      send_words(64);
    end
    lock_mode = 1;
    send_words(64 * 6);

    $display("tb_crx_nco: hold on loss of signal and low magnitude");
    lock_mode = 0;
    los_percent = 30;
    send_words(64 * 4);
    los_percent = 0;
    zero_symbols = 1'b1;
    send_words(64 * 4);
    zero_symbols = 1'b0;
    next_settings.thresh = 65535;
    send_words(64 * 4);
    next_settings.thresh = 64;
    send_words(64 * 2);

    $display("tb_crx_nco: reloads and the limit");
    reload_percent = 30;
    next_settings = '{gain: 0, slope_gain: 0, thresh: 0, init: 2000000};
    offset = 0.124;
    send_words(64 * 8);
    next_settings.init = -8388608;
    send_words(64 * 6);
    next_settings.init = 8388607;
    lock_mode = 1;
    send_words(64 * 6);
    reload_percent = 0;
    settle();

    $display("tb_crx_nco: reset in mid-traffic, then gap-free input");
    offset = -0.01;
    send_words(100);
    cfg = '{gain: 5, slope_gain: 4, thresh: 64, init: -120000};
    restart(cfg);
    gap_percent = 0;
    lock_mode = 2;
    send_words(64 * 10);
    settle();

    // A loss of signal after the fast updates gives the detector its full gain again
    $display("tb_crx_nco: fast pull-in again after a loss of signal");
    corners_only = 1'b1;
    lock_mode = 0;
    gap_percent = 20;
    cfg = '{gain: 2, slope_gain: 4, thresh: 64, init: 0};
    restart(cfg);
    offset = 10000.0 / 16777216.0;
    send_words(64 * 70);
    los_percent = 100;
    send_words(64 * 2);
    los_percent = 0;
    offset = -20000.0 / 16777216.0;
    start_error = -20000.0 - real'(freq);
    send_words(64 * 12);
    last_error = -20000.0 - real'(freq);
    $display("tb_crx_nco: residual %0.0f of %0.0f after 12 intervals", last_error, start_error);
    checks++;
    if (last_error > 0.1 * -start_error || last_error < 0.1 * start_error) begin
      $error("the loop did not pull in at full gain after the loss of signal: residual %0.0f", last_error);
      errors++;
    end
    corners_only = 1'b0;
    settle();

    $display("tb_crx_nco: %0d checks, %0d errors; updates %0d, LOS holds %0d, fast restarts %0d, magnitude holds %0d, reloads %0d, limit hits %0d, slope words %0d, slope-only updates %0d",
             checks, errors, updates, holds_los, fast_restarts, holds_magnitude, reloads, limit_hits, slope_words, slope_only);
    if (checks < MIN_CHECKS) begin
      $error("only %0d checks ran, at least %0d needed", checks, MIN_CHECKS);
      errors++;
    end
    if (updates < 20 || holds_los == 0 || fast_restarts == 0 || holds_magnitude == 0 || reloads == 0 || limit_hits == 0 || slope_words == 0 || slope_only == 0) begin
      $error("a required case was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #10000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
