// Phase search unit testbench

module tb_crx_bps;

  localparam int SYMS = 21;
  localparam int PHASES = 32;
  localparam int LATENCY = 10;
  localparam int LVL = 32;
  localparam int MIN_CHECKS = 20000;
  localparam real PI = 3.14159265358979323846;

  logic         clk = 1'b0;
  logic         rst_n;
  logic [  7:0] cfg_bps_limit;
  logic         nco_valid;
  logic [ 15:0] nco_tag;
  logic [419:0] nco_x;
  logic [419:0] nco_y;
  logic [  1:0] nco_flags;
  logic         bps_valid;
  logic [ 15:0] bps_tag;
  logic [419:0] bps_x;
  logic [419:0] bps_y;
  logic [  6:0] bps_u_x;
  logic [  6:0] bps_u_y;
  logic         bps_outlier_x;
  logic         bps_outlier_y;
  logic [  1:0] bps_flags;

  imt_crx_bps dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_bps_limit(cfg_bps_limit),
    .nco_valid    (nco_valid),
    .nco_tag      (nco_tag),
    .nco_x        (nco_x),
    .nco_y        (nco_y),
    .nco_flags    (nco_flags),
    .bps_valid    (bps_valid),
    .bps_tag      (bps_tag),
    .bps_x        (bps_x),
    .bps_y        (bps_y),
    .bps_u_x      (bps_u_x),
    .bps_u_y      (bps_u_y),
    .bps_outlier_x(bps_outlier_x),
    .bps_outlier_y(bps_outlier_y),
    .bps_flags    (bps_flags)
  );

  always #1 clk = ~clk;

  // Reference implementation, written from the chapter "Phase search"

  typedef struct {
    int re[SYMS];
    int im[SYMS];
  } word_t;

  typedef struct {
    int      tag;
    int      flags;
    word_t   x;
    word_t   y;
    int      u_x;
    int      u_y;
    bit      out_x;
    bit      out_y;
    longint  due;
  } expect_t;

  typedef struct {
    int     sum_prev[PHASES];
    int     sum_hold[PHASES];
    word_t  hold;
    int     u;
    longint mean;
    longint mean_prev;
    int     words;
  } pol_state_t;

  int sine[257];
  int test_cos[PHASES];
  int test_sin[PHASES];

  pol_state_t st_x, st_y;
  int         hold_tag;
  int         hold_flags;
  bit         holding;
  int         limit_of_interval[int];
  expect_t    expected[$];

  // Counters
  int checks = 0;
  int errors = 0;
  int ties = 0;
  int half_steps = 0;
  int quarter_moves = 0;
  int outliers = 0;
  int capped = 0;
  int saturated = 0;
  int gaps_in_window = 0;
  int step_words = 0;
  int step_flags = 0;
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

  function automatic int clamp(longint value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return int'(value);
  endfunction

  function automatic int level(longint value);
    if (value >= 2 * 16) return 48;
    if (value >= 0) return 16;
    if (value >= -2 * 16) return -16;
    return -48;
  endfunction

  function automatic int symbol_metric(int z_re, int z_im, int b);
    longint r_re, r_im, v_re, v_im, t_re, t_im, m;
    r_re = rnd(z_re, 2);
    r_im = rnd(z_im, 2);
    v_re = (r_re * test_cos[b] + r_im * test_sin[b] + 32) >>> 6;
    v_im = (r_im * test_cos[b] - r_re * test_sin[b] + 32) >>> 6;
    t_re = v_re - level(v_re);
    t_im = v_im - level(v_im);
    m = t_re * t_re + t_im * t_im;
    if (m > 511) begin
      capped++;
      m = 511;
    end
    return int'(m);
  endfunction

  function automatic void word_sums(input word_t w, output int sums[PHASES]);
    for (int b = 0; b < PHASES; b++) begin
      sums[b] = 0;
      for (int j = 0; j < SYMS; j++) sums[b] += symbol_metric(w.re[j], w.im[j], b);
    end
  endfunction

  // Fine table then quarter, as the chapter gives it
  function automatic void derotate(input word_t w, input int u, output word_t out);
    int f, a, c, s, p_re, p_im;
    f = u % 32;
    a = u / 32;
    c = sine[256 - 8 * f];
    s = sine[8 * f];
    for (int j = 0; j < SYMS; j++) begin
      p_re = clamp(rnd(longint'(w.re[j]) * c + longint'(w.im[j]) * s, 11), 511);
      p_im = clamp(rnd(longint'(w.im[j]) * c - longint'(w.re[j]) * s, 11), 511);
      case (a)
        0: begin out.re[j] = p_re;  out.im[j] = p_im;  end
        1: begin out.re[j] = p_im;  out.im[j] = -p_re; end
        2: begin out.re[j] = -p_re; out.im[j] = -p_im; end
        default: begin out.re[j] = -p_im; out.im[j] = p_re; end
      endcase
      if (out.re[j] == 511 || out.re[j] == -511 || out.im[j] == 511 || out.im[j] == -511) saturated++;
    end
  endfunction

  // Decide the held word of one polarization given the arriving word's sums
  function automatic void decide(inout pol_state_t st, input int sums_next[PHASES], input int limit,
                                 output int u, output bit flag, output word_t out);
    int window[PHASES];
    int best, winners, step, m;
    longint bound, clipped, mean_next;
    best = 0;
    for (int b = 0; b < PHASES; b++) begin
      window[b] = st.sum_prev[b] + st.sum_hold[b] + sums_next[b];
      if (window[b] < window[best]) best = b;
    end
    winners = 0;
    for (int b = 0; b < PHASES; b++) if (window[b] == window[best]) winners++;
    if (winners > 1) ties++;
    step = ((best - st.u) % 32 + 32) % 32 - 16;
    if (step == -16) half_steps++;
    u = ((st.u + step) % 128 + 128) % 128;
    if (u / 32 != st.u / 32) quarter_moves++;
    st.u = u;
    m = st.sum_hold[best];
    flag = 1'b0;
    if (st.words == 0) begin
      mean_next = 16 * longint'(m);
    end else begin
      clipped = m;
      if (st.words >= 2) begin
        bound = longint'(limit) * st.mean_prev + 1536 * 512;
        if (512 * longint'(m) > bound) begin
          flag = 1'b1;
          clipped = bound >>> 9;
        end
      end
      mean_next = st.mean - (st.mean >>> 4) + clipped;
    end
    st.mean_prev = st.mean;
    st.mean = mean_next;
    if (st.words < 2) st.words++;
    derotate(st.hold, u, out);
  endfunction

  function automatic void reset_state(inout pol_state_t st);
    for (int b = 0; b < PHASES; b++) begin
      st.sum_prev[b] = 0;
      st.sum_hold[b] = 0;
    end
    st.u = 0;
    st.mean = 0;
    st.mean_prev = 0;
    st.words = 0;
  endfunction

  function automatic int limit_for(int tag);
    int interval = tag / 64;
    if (limit_of_interval.exists(interval)) return limit_of_interval[interval];
    return limit_of_interval[-1];
  endfunction

  // Model one arriving word; the held word leaves LATENCY cycles later
  function automatic void model_word(int tag, int flags, input word_t wx, input word_t wy,
                                     longint now);
    int sums_x[PHASES], sums_y[PHASES];
    expect_t e;
    word_sums(wx, sums_x);
    word_sums(wy, sums_y);
    if (holding) begin
      e.tag = hold_tag;
      e.flags = hold_flags;
      decide(st_x, sums_x, limit_for(hold_tag), e.u_x, e.out_x, e.x);
      decide(st_y, sums_y, limit_for(hold_tag), e.u_y, e.out_y, e.y);
      if (e.out_x) outliers++;
      if (e.out_y) outliers++;
      e.due = now + LATENCY;
      expected.push_back(e);
    end
    st_x.sum_prev = holding ? st_x.sum_hold : '{default: 0};
    st_y.sum_prev = holding ? st_y.sum_hold : '{default: 0};
    st_x.sum_hold = sums_x;
    st_y.sum_hold = sums_y;
    st_x.hold = wx;
    st_y.hold = wy;
    hold_tag = tag;
    hold_flags = flags;
    holding = 1'b1;
  endfunction

  // Stimulus

  real phase_x, phase_y, noise_sd, gain;
  int  gap_percent;
  int  long_gap_percent;
  int  tag_next;
  int  words_sent;

  function automatic real gaussian();
    real a, b;
    a = (real'($urandom_range(1, 1_000_000))) / 1_000_001.0;
    b = (real'($urandom_range(0, 999_999))) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(a)) * $cos(2.0 * PI * b);
  endfunction

  function automatic int qam_level();
    case ($urandom_range(0, 3))
      0: return -3 * LVL;
      1: return -LVL;
      2: return LVL;
      default: return 3 * LVL;
    endcase
  endfunction

  function automatic void make_word(real phase, output word_t w);
    real re, im, c, s;
    c = $cos(phase);
    s = $sin(phase);
    for (int j = 0; j < SYMS; j++) begin
      re = gain * qam_level() + noise_sd * gaussian();
      im = gain * qam_level() + noise_sd * gaussian();
      w.re[j] = clamp(round_away_real(re * c - im * s), 511);
      w.im[j] = clamp(round_away_real(re * s + im * c), 511);
    end
  endfunction

  // A quarter-turn step after symbol `at`, with two symbols at the halfway phase
  function automatic void step_word(real phase, int at, output word_t w);
    word_t early, middle, late;
    make_word(phase, early);
    make_word(phase + PI / 4.0, middle);
    make_word(phase + PI / 2.0, late);
    for (int j = 0; j < SYMS; j++) begin
      w.re[j] = (j < at) ? early.re[j] : (j < at + 2) ? middle.re[j] : late.re[j];
      w.im[j] = (j < at) ? early.im[j] : (j < at + 2) ? middle.im[j] : late.im[j];
    end
  endfunction

  function automatic void extreme_word(output word_t w);
    for (int j = 0; j < SYMS; j++) begin
      w.re[j] = $urandom_range(0, 1) ? 511 : -511;
      w.im[j] = $urandom_range(0, 2) == 0 ? -511 : int'($urandom_range(0, 1022)) - 511;
    end
  endfunction

  function automatic void zero_word(output word_t w);
    for (int j = 0; j < SYMS; j++) begin
      w.re[j] = 0;
      w.im[j] = 0;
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
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      nco_valid = 1'b0;
      nco_x = 'x;
      nco_y = 'x;
      nco_tag = 'x;
    end
  endtask

  // Drive one word, with a random gap before it
  task automatic send(input word_t wx, input word_t wy, input int flags);
    if ($urandom_range(0, 99) < long_gap_percent) begin
      idle($urandom_range(15, 40));
      gaps_in_window++;
    end else if ($urandom_range(0, 99) < gap_percent) begin
      idle($urandom_range(1, 3));
      gaps_in_window++;
    end
    @(negedge clk);
    nco_valid = 1'b1;
    nco_tag = 16'(tag_next);
    nco_flags = 2'(flags);
    nco_x = pack(wx);
    nco_y = pack(wy);
    // A commit reaches the unit a few words before the interval it belongs to
    if (tag_next % 64 == 59) begin
      case ($urandom_range(0, 4))
        0: cfg_bps_limit = 8'd33;
        1: cfg_bps_limit = 8'd255;
        default: cfg_bps_limit = 8'($urandom_range(40, 96));
      endcase
      limit_of_interval[(tag_next + 5) / 64] = cfg_bps_limit;
    end
    model_word(tag_next, flags, wx, wy, cycle);
    tag_next = (tag_next + 1) % 65536;
    words_sent++;
  endtask

  task automatic send_phase(int count, real step_x, real step_y, int flags_percent);
    word_t wx, wy;
    for (int n = 0; n < count; n++) begin
      make_word(phase_x, wx);
      make_word(phase_y, wy);
      send(wx, wy, ($urandom_range(0, 99) < flags_percent) ? int'($urandom_range(1, 3)) : 0);
      phase_x += step_x;
      phase_y += step_y;
    end
  endtask

  task automatic restart(int initial_limit);
    @(negedge clk);
    rst_n = 1'b0;
    nco_valid = 1'b0;
    cfg_bps_limit = 8'(initial_limit);
    repeat (3) @(negedge clk);
    expected.delete();
    reset_state(st_x);
    reset_state(st_y);
    holding = 1'b0;
    tag_next = 0;
    limit_of_interval.delete();
    limit_of_interval[-1] = initial_limit;
    limit_of_interval[0] = initial_limit;
    rst_n = 1'b1;
  endtask

  // Compare every output word with the reference
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && bps_valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("output word %0d with none expected", bps_tag);
        errors++;
      end else begin
        e = expected.pop_front();
        checks++;
        if (cycle != e.due) begin
          $error("word %0d left in cycle %0d, expected %0d", e.tag, cycle, e.due);
          errors++;
        end
        if (bps_tag !== 16'(e.tag) || bps_flags !== 2'(e.flags)) begin
          $error("word tag %0d flags %0d, expected %0d flags %0d", bps_tag, bps_flags, e.tag, e.flags);
          errors++;
        end
        if (bps_u_x !== 7'(e.u_x) || bps_u_y !== 7'(e.u_y)) begin
          $error("word %0d u %0d/%0d, expected %0d/%0d", e.tag, bps_u_x, bps_u_y, e.u_x, e.u_y);
          errors++;
        end
        if (bps_outlier_x !== e.out_x || bps_outlier_y !== e.out_y) begin
          $error("word %0d outliers %b%b, expected %b%b", e.tag, bps_outlier_x, bps_outlier_y,
                 e.out_x, e.out_y);
          errors++;
        end
        if (bps_x !== pack(e.x) || bps_y !== pack(e.y)) begin
          $error("word %0d symbols differ (u %0d/%0d)", e.tag, e.u_x, e.u_y);
          errors++;
        end
        checks += 4;
      end
    end
  end

  // Check the generated tables against the formulas
  task automatic build_tables();
    for (int k = 0; k <= 256; k++) sine[k] = int'(round_away_real(2048.0 * $sin(2.0 * PI * k / 1024.0)));
    for (int b = 0; b < PHASES; b++) begin
      test_cos[b] = int'(round_away_real(128.0 * $cos(2.0 * PI * (b - 16) / 128.0)));
      test_sin[b] = int'(round_away_real(128.0 * $sin(2.0 * PI * (b - 16) / 128.0)));
    end
  endtask

  task automatic drain();
    int waited = 0;
    word_t wx, wy;
    // One more word releases the last held word, and its own output is not awaited
    zero_word(wx);
    zero_word(wy);
    send(wx, wy, 0);
    idle(1);
    while (expected.size() > 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (expected.size() > 0) begin
      $error("%0d expected words never left", expected.size());
      errors++;
    end
  endtask

  initial begin
    word_t wx, wy;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_tables();
    rst_n = 1'b0;
    nco_valid = 1'b0;
    nco_flags = 2'd0;
    cfg_bps_limit = 8'd64;
    gain = 1.0;
    noise_sd = 6.0;
    gap_percent = 30;
    long_gap_percent = 2;
    restart(64);

    $display("tb_crx_bps: static phase, noise and valid gaps");
    phase_x = 0.3;
    phase_y = -0.7;
    send_phase(1200, 0.0, 0.0, 10);

    $display("tb_crx_bps: phase ramps across quarters");
    send_phase(1000, 2.0 * PI * 3.0 / 128.0, -2.0 * PI * 5.0 / 128.0, 0);
    noise_sd = 3.0;
    send_phase(200, 2.0 * PI * 9.0 / 128.0, 2.0 * PI * 12.0 / 128.0, 0);

    $display("tb_crx_bps: quarter-turn slips and other steps");
    noise_sd = 6.0;
    for (int n = 0; n < 60; n++) begin
      send_phase($urandom_range(3, 12), 0.0, 0.0, 0);
      phase_x += (PI / 2.0) * $urandom_range(1, 3);
      if (n % 3 == 0) phase_y += PI / 4.0 + 0.05;
      else phase_y -= PI / 2.0;
    end

    $display("tb_crx_bps: tied metrics and the unwrap half-step");
    noise_sd = 0.0;
    for (int n = 0; n < 12; n++) begin
      zero_word(wx);
      zero_word(wy);
      send(wx, wy, 0);
      send(wx, wy, 0);
      send(wx, wy, 0);
      // Exactly 16 test steps away from the last index on X, zero phase on Y
      phase_x = 2.0 * PI * ((st_x.u + 16) % 128) / 128.0;
      phase_y = 0.0;
      send_phase(4, 0.0, 0.0, 0);
    end

    $display("tb_crx_bps: noise bursts and the outlier flag");
    noise_sd = 5.0;
    for (int n = 0; n < 60; n++) begin
      send_phase($urandom_range(4, 20), 0.001, -0.002, 0);
      noise_sd = 30.0;
      send_phase($urandom_range(1, 2), 0.0, 0.0, 0);
      noise_sd = 5.0;
    end

    // A quarter-turn step inside a word must not look like an outlier
    $display("tb_crx_bps: quarter-turn steps inside words");
    noise_sd = 2.0;
    cfg_bps_limit = 8'd96;
    for (int n = 0; n < 20; n++) begin
      send_phase(24, 0.0, 0.0, 0);
      step_word(phase_x, $urandom_range(2, 17), wx);
      make_word(phase_y, wy);
      phase_x += PI / 2.0;
      step_words++;
      send(wx, wy, 0);
      send_phase(1, 0.0, 0.0, 0);
      if (expected[expected.size() - 1].out_x) step_flags++;
    end

    $display("tb_crx_bps: extreme inputs");
    for (int n = 0; n < 40; n++) begin
      extreme_word(wx);
      make_word(phase_y, wy);
      send(wx, wy, 0);
    end
    gain = 2.5;
    send_phase(40, 0.01, 0.02, 0);
    gain = 1.0;

    $display("tb_crx_bps: long valid gaps");
    long_gap_percent = 40;
    send_phase(60, 0.05, -0.03, 0);
    long_gap_percent = 2;
    drain();

    $display("tb_crx_bps: reset in mid-traffic");
    send_phase(30, 0.0, 0.0, 0);
    restart(48);
    phase_x = 1.0;
    phase_y = 2.0;
    send_phase(200, 0.02, 0.0, 5);
    gap_percent = 0;
    send_phase(200, -0.03, 0.01, 0);
    drain();

    $display("tb_crx_bps: %0d checks, %0d errors; ties %0d, half-steps %0d, quarter moves %0d, outliers %0d, capped %0d, saturated %0d, gaps %0d",
             checks, errors, ties, half_steps, quarter_moves, outliers, capped, saturated, gaps_in_window);
    if (checks < MIN_CHECKS) begin
      $error("only %0d checks ran, at least %0d needed", checks, MIN_CHECKS);
      errors++;
    end
    $display("tb_crx_bps: %0d words with a quarter-turn step inside, %0d flagged", step_words, step_flags);
    if (step_flags != 0) begin
      $error("%0d quarter-turn steps inside a word were flagged as outliers", step_flags);
      errors++;
    end
    if (ties == 0 || half_steps == 0 || quarter_moves < 10 || outliers == 0 || capped == 0 || saturated == 0) begin
      $error("a required case was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
