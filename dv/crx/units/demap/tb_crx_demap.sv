// Demapper unit testbench

module tb_crx_demap;

  localparam int LAT = 6;
  localparam int L = 32;
  localparam int SYMS = 21;
  localparam int DATA_SYMS = 20;
  localparam int LANES = 160;
  localparam int WINDOW = 1024;
  localparam int APPLY_DELAY = 16;
  localparam int NOISE_INIT = 512;
  localparam int WATCHDOG_CYCLES = 2000000;

  // Minimum amounts of checking for a pass
  localparam int MIN_WORDS = 12000;
  localparam int MIN_ESTIMATES = 120;
  localparam int MIN_SAT_ESTIMATES = 2;
  localparam int MIN_ERASED_SYMS = 20000;
  localparam int MIN_RESETS = 3;

  // ---------------------------------------------------------------------------
  // Design under test

  logic         clk;
  logic         rst_n;
  logic [  7:0] cfg_llr_gain;
  logic [  3:0] cfg_prior;
  logic         pil_valid;
  logic [ 15:0] pil_tag;
  logic [  4:0] pil_lane;
  logic [419:0] pil_x;
  logic [419:0] pil_y;
  logic [ 20:0] pil_erase;
  logic         crx_out_valid;
  logic [799:0] crx_out_llr;
  logic [  7:0] crx_out_erase;
  logic [ 15:0] dem_noise_x;
  logic [ 15:0] dem_noise_y;
  logic         dem_ev_word;
  logic         dem_ev_erased;

  imt_crx_demap dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_llr_gain (cfg_llr_gain),
      .cfg_prior    (cfg_prior),
      .pil_valid    (pil_valid),
      .pil_tag      (pil_tag),
      .pil_lane     (pil_lane),
      .pil_x        (pil_x),
      .pil_y        (pil_y),
      .pil_erase    (pil_erase),
      .crx_out_valid(crx_out_valid),
      .crx_out_llr  (crx_out_llr),
      .crx_out_erase(crx_out_erase),
      .dem_noise_x  (dem_noise_x),
      .dem_noise_y  (dem_noise_y),
      .dem_ev_word  (dem_ev_word),
      .dem_ev_erased(dem_ev_erased)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model of the demapper chapter

  typedef struct {
    int        due;
    bit [799:0] llr;
    bit [7:0]   erase;
    int         tag;
  } out_t;

  // Real-valued LLRs of each output, for the accuracy check
  typedef struct {
    real llr[LANES];
    bit  erased[DATA_SYMS];
    int  noise[2];
    int  gain;
    int  prior;
  } ideal_t;

  out_t   expect_q[$];
  ideal_t ideal_q [$];

  int     m_count;
  longint m_acc   [2];
  bit     m_pend;
  int     m_pend_tag;
  int     m_pend_noise[2];
  int     m_noise [2];
  int     m_gain;
  int     m_prior;

  int     cyc;
  int     errors;
  int     checks;
  int     words_in;
  int     words_out;
  int     estimates;
  int     sat_estimates;
  int     erased_syms;
  int     resets;
  int     accuracy_checks;
  bit     lanes_seen [SYMS];
  real    worst_error;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void model_reset();
    m_count = 0;
    m_acc[0] = 0;
    m_acc[1] = 0;
    m_pend = 1'b0;
    m_noise[0] = NOISE_INIT;
    m_noise[1] = NOISE_INIT;
    m_gain = 16;
    m_prior = 0;
    expect_q.delete();
    ideal_q.delete();
  endfunction

  // Nearest level, ties to the higher one
  function automatic int decide(int r);
    int best;
    int best_d;
    best   = -3 * L;
    best_d = (r + 3 * L) * (r + 3 * L);
    for (int level = -L; level <= 3 * L; level += 2 * L) begin
      if ((r - level) * (r - level) <= best_d) begin
        best   = level;
        best_d = (r - level) * (r - level);
      end
    end
    return best;
  endfunction

  // Max-log distance difference D(bit = 1) - D(bit = 0) of one dimension, by search over the levels
  function automatic int dist_diff(int r, bit amplitude);
    int d0;
    int d1;
    int distance;
    bit bit_value;
    d0 = 1 << 30;
    d1 = 1 << 30;
    for (int level = -3 * L; level <= 3 * L; level += 2 * L) begin
      distance = (r - level) * (r - level);
      bit_value = amplitude ? (level == 3 * L || level == -3 * L) : (level < 0);
      if (bit_value) d1 = (distance < d1) ? distance : d1;
      else d0 = (distance < d0) ? distance : d0;
    end
    return d1 - d0;
  endfunction

  function automatic int recip_entry(int j);
    return $rtoi($floor(65536.0 / (129 + 2 * j) + 0.5));
  endfunction

  // Integer LLR of the chapter: scale, round half away from zero, clamp, prior, saturate
  function automatic int llr_of(int r, bit amplitude, int noise, int gain, int prior);
    int f;
    int n1;
    int p;
    int j;
    longint s;
    longint mag;
    int value;
    f = dist_diff(r, amplitude) / (4 * L);
    n1 = (noise < 1) ? 1 : noise;
    p = 0;
    while ((n1 >> (p + 1)) != 0) p++;
    j = (n1 * 64) / (1 << p) - 64;
    s = gain * recip_entry(j);
    mag = ((f < 0 ? -f : f) * s + (longint'(1) << (p + 5))) >> (p + 6);
    if (mag > 31) mag = 31;
    value = (f < 0) ? -int'(mag) : int'(mag);
    if (amplitude) value += prior;
    if (value > 15) value = 15;
    if (value < -15) value = -15;
    return value;
  endfunction

  function automatic int sym_value(logic [419:0] bus, int lane, int dim);
    return int'($signed(bus[lane*20+dim*10+:10]));
  endfunction

  // Step the model by one word and queue its expected output
  function automatic void model_word(int tag, int lane, logic [419:0] x, logic [419:0] y,
                                     logic [20:0] erase, int gain, int prior);
    out_t o;
    ideal_t id;
    int src;
    int r;
    int need;
    int counted;
    longint err[2];
    bit end_window;
    bit [4:0] code;

    // Apply a waiting estimate and the settings copy
    if (m_pend && tag == m_pend_tag) begin
      m_noise = m_pend_noise;
      m_pend  = 1'b0;
    end
    if (tag % 64 == 0) begin
      m_gain  = gain;
      m_prior = prior;
    end

    // Expected LLRs
    o.llr = '0;
    o.erase = '0;
    o.tag = tag;
    for (int s = 0; s < DATA_SYMS; s++) begin
      src = (s < lane) ? s : s + 1;
      id.erased[s] = erase[src];
      for (int d = 0; d < 4; d++) begin
        r = (d < 2) ? sym_value(x, src, d % 2) : sym_value(y, src, d % 2);
        for (int b = 0; b < 2; b++) begin
          code = 5'(llr_of(r, b[0], m_noise[d/2], m_gain, m_prior));
          if (erase[src]) code = '0;
          o.llr[(8*s+2*d+b)*5+:5] = code;
          id.llr[8*s+2*d+b] = real'(dist_diff(r, b[0])) / ((m_noise[d/2] < 1) ? 1.0
              : real'(m_noise[d/2])) * m_gain / 16.0 + (b ? m_prior : 0);
        end
      end
      if (erase[src]) begin
        o.erase[(8*s)/20] = 1'b1;
        o.erase[(8*s+7)/20] = 1'b1;
        erased_syms++;
      end
    end
    o.due = cyc + LAT;
    id.noise = m_noise;
    id.gain = m_gain;
    id.prior = m_prior;
    expect_q.push_back(o);
    ideal_q.push_back(id);

    // Noise window over the counted symbols in lane order
    need = WINDOW - m_count;
    counted = 0;
    err[0] = 0;
    err[1] = 0;
    end_window = 1'b0;
    for (int k = 0; k < SYMS; k++) begin
      if (k == lane || erase[k]) continue;
      if (counted < need) begin
        for (int d = 0; d < 2; d++) begin
          r = sym_value(x, k, d);
          err[0] += (r - decide(r)) * (r - decide(r));
          r = sym_value(y, k, d);
          err[1] += (r - decide(r)) * (r - decide(r));
        end
      end
      counted++;
    end
    if (counted >= need) begin
      for (int p = 0; p < 2; p++) begin
        m_pend_noise[p] = int'((m_acc[p] + err[p]) / 1024);
        if (m_pend_noise[p] > 65535) m_pend_noise[p] = 65535;
        if (m_pend_noise[p] == 65535) sat_estimates++;
        m_acc[p] = 0;
      end
      m_count = 0;
      m_pend = 1'b1;
      m_pend_tag = (tag + APPLY_DELAY) % 65536;
      estimates++;
    end else begin
      m_acc[0] += err[0];
      m_acc[1] += err[1];
      m_count += counted;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, every cycle at the falling edge

  int exp_noise[2];

  function automatic void check_cycle();
    out_t o;
    ideal_t id;
    bit due;
    int got;
    real error;
    real base;
    due = (expect_q.size() > 0) && (expect_q[0].due == cyc);
    checks++;
    if (crx_out_valid !== due) fail($sformatf("crx_out_valid %b, expected %b", crx_out_valid, due));
    if (dem_ev_word !== crx_out_valid) fail("dem_ev_word differs from crx_out_valid");
    if (dem_noise_x !== 16'(exp_noise[0]) || dem_noise_y !== 16'(exp_noise[1]))
      fail($sformatf("noise %0d %0d, expected %0d %0d", dem_noise_x, dem_noise_y, exp_noise[0],
                     exp_noise[1]));
    if (!due) return;
    o  = expect_q.pop_front();
    id = ideal_q.pop_front();
    words_out++;
    if (crx_out_erase !== o.erase)
      fail($sformatf("word %0d erase %b, expected %b", o.tag, crx_out_erase, o.erase));
    if (dem_ev_erased !== (o.erase != 0)) fail($sformatf("word %0d dem_ev_erased", o.tag));
    for (int i = 0; i < LANES; i++) begin
      checks++;
      if (crx_out_llr[i*5+:5] !== o.llr[i*5+:5]) begin
        fail($sformatf("word %0d lane %0d LLR %0d, expected %0d", o.tag, i,
                       $signed(crx_out_llr[i*5+:5]), $signed(o.llr[i*5+:5])));
      end

      // Real-valued max-log value, within the table's 1% and the rounding
      if (!id.erased[i/8] && id.llr[i] < 14.0 && id.llr[i] > -14.0) begin
        got = int'($signed(crx_out_llr[i*5+:5]));
        error = real'(got) - id.llr[i];
        if (error < 0) error = -error;
        accuracy_checks++;
        if (error > worst_error) worst_error = error;
        base = id.llr[i] - ((i % 2) ? id.prior : 0);
        if (error > 0.5 + 0.01 * (base < 0 ? -base : base) + 0.01)
          fail($sformatf("word %0d lane %0d LLR %0d, real value %f (noise %0d %0d, gain %0d, prior %0d)",
                         o.tag, i, got, id.llr[i], id.noise[0], id.noise[1], id.gain, id.prior));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus

  int  noise_amp;
  int  extreme_rate;
  int  erase_rate;
  int  word_erase_rate;
  int  gap_rate;
  int  lane_mode;
  int  fixed_lane;
  int  tag;

  function automatic logic [9:0] draw_value();
    int level;
    int v;
    if ($urandom_range(999) < extreme_rate) return ($urandom_range(1)) ? 10'sd511 : -10'sd511;
    level = (2 * $urandom_range(3) - 3) * L;
    v = level;
    if (noise_amp > 0) begin
      v += $urandom_range(2 * noise_amp) - noise_amp;
      v += $urandom_range(2 * noise_amp) - noise_amp;
    end
    if (v > 511) v = 511;
    if (v < -511) v = -511;
    return 10'(v);
  endfunction

  task automatic drive_word();
    pil_valid = 1'b1;
    pil_tag = 16'(tag);
    pil_lane = (lane_mode == 0) ? 5'(fixed_lane) : 5'($urandom_range(20));
    for (int k = 0; k < SYMS; k++) begin
      pil_x[k*20+:10] = draw_value();
      pil_x[k*20+10+:10] = draw_value();
      pil_y[k*20+:10] = draw_value();
      pil_y[k*20+10+:10] = draw_value();
    end
    pil_erase = '0;
    if ($urandom_range(99) < word_erase_rate) pil_erase = '1;
    else for (int k = 0; k < SYMS; k++) pil_erase[k] = ($urandom_range(99) < erase_rate);
    lanes_seen[pil_lane] = 1'b1;
    model_word(tag, pil_lane, pil_x, pil_y, pil_erase, cfg_llr_gain, cfg_prior);
    tag = (tag + 1) % 65536;
    words_in++;
  endtask

  // One cycle: check this cycle's outputs, then drive its inputs
  task automatic cycle(bit send);
    @(negedge clk);
    check_cycle();
    pil_valid = 1'b0;
    pil_tag = $urandom;
    pil_lane = $urandom;
    pil_erase = $urandom;

    // Settings change at any cycle; the unit samples them at tag multiples of 64
    if ($urandom_range(99) < 3) begin
      cfg_llr_gain = ($urandom_range(3) == 0) ? 8'($urandom_range(1) * 255) : 8'($urandom_range(64));
      cfg_prior = $urandom;
    end
    if (send && rst_n) drive_word();
    exp_noise = m_noise;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog expired at cycle %0d", cyc);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic run_words(int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      if ($urandom_range(99) < gap_rate) begin
        cycle(1'b0);
      end else begin
        cycle(1'b1);
        sent++;
      end
    end
  endtask

  task automatic drain();
    repeat (LAT + 2) cycle(1'b0);
  endtask

  // Datapath reset in mid-traffic, then a word in the first cycle after it
  task automatic reset_in_traffic();
    @(negedge clk);
    check_cycle();
    rst_n = 1'b0;
    pil_valid = 1'b0;
    model_reset();
    tag = 0;
    exp_noise = m_noise;
    cyc++;
    repeat ($urandom_range(1, 4)) begin
      @(negedge clk);
      check_cycle();
      cyc++;
    end
    @(negedge clk);
    check_cycle();
    rst_n = 1'b1;
    drive_word();
    exp_noise = m_noise;
    cyc++;
    resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_crx_demap: seed %0d", seed);
    void'($urandom(seed));

    rst_n = 1'b0;
    pil_valid = 1'b0;
    cfg_llr_gain = 8'd16;
    cfg_prior = 4'd0;
    noise_amp = 6;
    extreme_rate = 0;
    erase_rate = 0;
    word_erase_rate = 0;
    gap_rate = 0;
    lane_mode = 0;
    fixed_lane = 0;
    tag = 0;
    model_reset();
    exp_noise = m_noise;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every fixed pilot lane, moderate noise, no gaps
    $display("tb_crx_demap: fixed pilot lanes 0..20");
    for (int lane = 0; lane < SYMS; lane++) begin
      fixed_lane = lane;
      run_words(120);
    end

    // Random lanes, gaps, sparse erasures and noise levels
    $display("tb_crx_demap: random lanes, gaps and erasures");
    lane_mode = 1;
    gap_rate = 30;
    erase_rate = 10;
    word_erase_rate = 10;
    for (int level = 0; level < 8; level++) begin
      noise_amp = (level == 0) ? 0 : 4 << (level % 5);
      run_words(600);
    end

    // Clean grid symbols: the estimate drops to zero and the LLRs saturate
    $display("tb_crx_demap: clean symbols");
    noise_amp = 0;
    erase_rate = 0;
    word_erase_rate = 0;
    run_words(400);

    // Heavy disturbance and full-scale values: the estimate saturates
    $display("tb_crx_demap: full-scale values");
    noise_amp = 200;
    extreme_rate = 300;
    run_words(400);
    extreme_rate = 0;

    // Long gaps between words
    $display("tb_crx_demap: long gaps");
    noise_amp = 10;
    gap_rate = 90;
    run_words(300);
    gap_rate = 20;

    // Mostly erased words: windows take many words
    $display("tb_crx_demap: dense erasures");
    erase_rate = 60;
    word_erase_rate = 40;
    run_words(1500);
    erase_rate = 5;
    word_erase_rate = 5;

    // Resets in mid-traffic
    $display("tb_crx_demap: datapath resets in traffic");
    for (int i = 0; i < MIN_RESETS; i++) begin
      run_words($urandom_range(50, 300));
      reset_in_traffic();
    end

    // Random mix to finish
    $display("tb_crx_demap: random mix");
    for (int i = 0; i < 12; i++) begin
      noise_amp = $urandom_range(0, 60);
      gap_rate = $urandom_range(0, 50);
      erase_rate = $urandom_range(0, 30);
      word_erase_rate = $urandom_range(0, 20);
      run_words(500);
    end
    drain();

    $display("tb_crx_demap: %0d words in, %0d out, %0d checks, %0d estimates (%0d saturated)",
             words_in, words_out, checks, estimates, sat_estimates);
    $display("tb_crx_demap: %0d erased symbols, %0d resets, %0d accuracy checks, worst %f",
             erased_syms, resets, accuracy_checks, worst_error);
    if (expect_q.size() != 0) fail($sformatf("%0d words never left", expect_q.size()));
    foreach (lanes_seen[k]) if (!lanes_seen[k]) fail($sformatf("pilot lane %0d never driven", k));
    if (words_out < MIN_WORDS) fail($sformatf("only %0d words checked", words_out));
    if (estimates < MIN_ESTIMATES) fail($sformatf("only %0d estimates", estimates));
    if (sat_estimates < MIN_SAT_ESTIMATES) fail("no saturated estimate");
    if (erased_syms < MIN_ERASED_SYMS) fail($sformatf("only %0d erased symbols", erased_syms));
    if (resets < MIN_RESETS) fail("too few resets");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
