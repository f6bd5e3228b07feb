// Receiver top-level test base

class imt_crx_test;
  string              name;
  virtual imt_crx_if  vif;
  virtual imt_crx_if  twin_vif;
  imt_crx_channel_cfg chan;
  imt_crx_env         env;

  // Run settings that tests change in configure(); a test that expects lock runs span words after its first
  // locked output word, or stops after acquire_limit words without one
  int                 words = 1500;
  int                 span = 800;
  int                 acquire_limit = 20000;
  int                 lock_word = -1;
  int                 cma_words = CRX_CMA_WORDS_DEFAULT;
  int                 gap_percent;
  int                 gap_max = 4;
  int                 twin_gap_percent = 20;
  bit                 expect_lock = 1;
  bit                 expect_hold = 1;
  int                 status_every = 64;
  bit                 track_status;
  int                 latency_required = -1;
  int                 lock_lead = 6;
  int                 min_twin_words = 100;
  real                ber_bound_db = -1.0;
  int                 required_slips = -1;
  bit                 stop_polling;
  int                 start_cycle;
  longint             start_time;

  // Checks a test needs beyond the common ones, as names that must be counted
  string              required[$];
  int                 passed_checks[string];

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    this.name = name;
    this.vif = vif;
    this.twin_vif = twin_vif;
    chan = new();
  endfunction

  function void require_check(string check);
    required.push_back(check);
  endfunction

  function void check_ran(string check);
    if (passed_checks.exists(check)) passed_checks[check]++;
    else passed_checks[check] = 1;
  endfunction

  // Draw the channel with the test's constraints
  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 2000;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
  endfunction

  // Events and writes placed before the run
  virtual function void place();
  endfunction

  // Events placed once the receiver has locked, relative to the next channel word
  virtual function void after_lock(int next_word);
  endfunction

  // Register writes after the reset and before the first word
  virtual task setup();
  endtask

  // Work in parallel with the traffic
  virtual task traffic();
  endtask

  // Test-specific checks after the run
  virtual function void finish();
  endfunction

  task run();
    int plus;
    bit [31:0] setting;
    if ($value$plusargs("words=%d", plus)) words = plus;
    configure();
    if ($value$plusargs("words=%d", plus)) words = plus;
    $display("test %s: %0d words, %s", name, words, chan.describe());
    env = new(vif, twin_vif, chan);
    env.sb.latency_required = latency_required;
    env.lock_lead = lock_lead;
    env.track_status = track_status;
    env.words_to_send = words;
    env.drv.gap_percent = gap_percent;
    env.drv.gap_max = gap_max;
    if (env.twin_drv != null) begin
      env.twin_drv.gap_percent = twin_gap_percent;
      env.twin_drv.gap_max = gap_max;
    end
    env.ch.configure();
    place();

    fork
      env.run();
    join_none

    // Both resets from the start, then the settings for a short acquisition before the first word
    env.pin_low[0] = 1;
    env.pin_low[1] = 1;
    env.wait_cycles(6);
    env.pin_low[0] = 0;
    env.pin_low[1] = 0;
    env.wait_cycles(4);
    if (cma_words != CRX_CMA_WORDS_DEFAULT)
      env.apb.write(CRX_REG_ACQ_WORDS, {CRX_SYNC_TIMEOUT_DEFAULT, 16'(cma_words)});
    if ($value$plusargs("freq_loop=%h", setting)) env.apb.write(CRX_REG_FREQ_LOOP, setting);
    if ($value$plusargs("bps_limit=%d", setting)) env.apb.write(CRX_REG_PHASE, setting);
    if ($value$plusargs("pilot_reg=%h", setting)) env.apb.write(CRX_REG_PILOT, setting);
    if ($value$plusargs("adapt_reg=%h", setting)) env.apb.write(CRX_REG_ADAPT, setting);
    setup();
    start_cycle = env.cycle;
    start_time = $time;
    env.drv.enabled = 1;
    if (env.twin_drv != null) env.twin_drv.enabled = 1;

    fork
      traffic();
      poll_status();
    join_none
    if (expect_lock) begin
      env.words_to_send = acquire_limit;
      while (env.sb.words_locked == 0 && env.ch.words_made < acquire_limit) env.wait_cycles(1);
      if (env.sb.words_locked > 0) begin
        lock_word = env.accepted_words;
        $display("%s: first locked output word at input word %0d", name, lock_word);
        after_lock(env.ch.words_made);
        env.words_to_send = env.ch.words_made + span;
      end
      words = env.words_to_send;
    end
    while (env.ch.words_made < env.words_to_send || env.drv.words.size() > 0 ||
           (env.twin_drv != null && env.twin_drv.words.size() > 0))
      env.wait_cycles(16);
    stop_polling = 1;
    drain();
    final_registers();
    env.sb.finish();
    finish();
    verdict();
    $finish;
  endtask

  // Read the acquisition state now and then for the mode coverage; with track_status, back to back, each read
  // checked against the model's state of the last release that its access cycle can show
  task poll_status();
    int next;
    imt_crx_apb_request r;
    next = status_every;
    while (!stop_polling) begin
      if (track_status) begin
        r = env.apb.post(0, CRX_REG_STATUS, 0);
        wait (r.done || stop_polling);
        continue;
      end
      env.wait_cycles(8);
      if (env.accepted_words >= next) begin
        void'(env.apb.post(0, CRX_REG_STATUS, 0));
        next += status_every;
      end
    end
  endtask

  // Let every released word leave and reach a quiet point
  task drain();
    int target;
    target = env.cycle + 400;
    while (env.cycle < target || !env.quiet || !env.apb.idle() ||
           (env.twin_vif != null && env.twin_outputs < env.sb.outputs_seen))
      env.wait_cycles(1);
  endtask

  // Counters, status and settings against the model at the final quiet point
  task final_registers();
    bit [31:0] value;
    bit [31:0] counts[CRX_COUNTERS];
    env.apb.write(CRX_REG_CNT_CTRL, 32'h1 << CRX_CNT_CTRL_SNAP);
    env.wait_cycles(2);
    for (int n = 0; n < CRX_COUNTERS; n++) begin
      env.apb.read(CRX_REG_CNT_BASE + 12'(4 * n), value, 1);
      counts[n] = value;
    end
    $display("%s: counters words %0d, erased %0d, slips %0d, disagreements %0d, lock losses %0d, saturated %0d, loss of signal %0d",
             name, counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6]);
    env.apb.read(CRX_REG_STATUS, value, 1);
    env.apb.read(CRX_REG_PILOT_STATUS, value, 1);
    env.apb.read(CRX_REG_FREQ, value, 1);
    env.apb.read(CRX_REG_NOISE, value, 1);
    env.apb.read(CRX_REG_IRQ_STATUS, value, 1);
    env.apb.read(CRX_REG_ACQ_WORDS, value, 1);
    env.apb.read(CRX_REG_PILOT, value, 1);
    env.apb.read(CRX_REG_ADAPT, value, 1);
    env.apb.read(CRX_REG_FREQ_LOOP, value, 1);
    env.apb.read(CRX_REG_PHASE, value, 1);
    env.apb.read(CRX_REG_DEMAP, value, 1);
    env.apb.read(CRX_REG_INPUT, value, 1);
  endtask

  // Stop the input after its first k words and wait for a quiet point; the model and the design have then
  // released exactly the words up to k - 6
  task hold_at(int k);
    if (env.drv.presented >= k) begin
      $error("%s: the input cannot stop after word %0d, %0d words are already presented", name, k,
             env.drv.presented);
      return;
    end
    env.drv.pause_after[k] = 64;
    while (env.drv.presented < k) env.wait_cycles(1);
    env.drv.enabled = 0;

    // Let the last word presented be accepted first, so that the quiet point is a new one
    env.wait_cycles(2);
    while (!env.quiet) env.wait_cycles(1);
  endtask

  task resume();
    env.drv.enabled = 1;
  endtask

  // Snapshot the counters at a quiet point and read them against the model
  task snapshot_counts();
    bit [31:0] value;
    string text;
    text = "";
    env.apb.write(CRX_REG_CNT_CTRL, 32'h1 << CRX_CNT_CTRL_SNAP);
    for (int n = 0; n < CRX_COUNTERS; n++) begin
      env.apb.read(CRX_REG_CNT_BASE + 12'(4 * n), value, 1);
      text = {text, $sformatf(" %0d", value)};
    end
    $display("%s: counters at word %0d:%s", name, env.accepted_words, text);
  endtask

  // Read all applied taps through TAP_INDEX and TAP_DATA, each read checked against the model if asked
  task read_taps(output bit [31:0] taps[CRX_TAP_COUNT], input bit check);
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      env.apb.write(CRX_REG_TAP_INDEX, i);
      env.apb.read(CRX_REG_TAP_DATA, taps[i], check);
    end
  endtask

  // Signed I and Q of a TAP_DATA or TAP_STAGE word
  static function int tap_i(bit [31:0] value);
    return $signed(value[11:0]);
  endfunction

  static function int tap_q(bit [31:0] value);
    return $signed(value[27:16]);
  endfunction

  static function bit [31:0] tap_word(int value_i, int value_q);
    return {4'd0, 12'(value_q), 4'd0, 12'(value_i)};
  endfunction

  // Wait until the model has released word w
  task wait_release(int w);
    while (env.release_log.size() <= w) env.wait_cycles(1);
  endtask

  // Slip counter as the model sees it at the end
  function int model_slips();
    return env.model.read_register(CRX_REG_CNT_BASE + 12'(4 * CRX_CNT_SLIPS));
  endfunction

  function void verdict();
    int failures;
    real seconds;
    int words_out;
    failures = env.errors + env.sb.errors;
    seconds = ($time - start_time) / 1.0e9;
    words_out = env.sb.words_compared;
    env.sb.report();
    $display("%s: %0d input words accepted, %0d dropped in reset, %0d lock checks, %0d register checks", name,
             env.accepted_words, env.dropped_in_reset, env.lock_checks, env.register_checks);
    if (track_status)
      $display("%s: %0d STATUS reads checked against the model's state by word, %0d differ", name,
               env.status_checks, env.status_mismatches);
    if (env.twin_vif != null)
      $display("%s: %0d twin words compared, %0d differ, %0d gaps", name, env.twin_compared, env.twin_mismatches,
               env.twin_drv.gaps_made);
    env.cov.report();

    // Every common check must have run
    if (env.sb.words_compared < words / 2) begin
      failures++;
      $error("%s: only %0d output words compared with the model", name, env.sb.words_compared);
    end
    if (env.lock_checks == 0) begin
      failures++;
      $error("%s: no quiet-point lock check ran", name);
    end
    if (env.register_checks < CRX_COUNTERS) begin
      failures++;
      $error("%s: the counters were not all checked", name);
    end
    if (expect_lock && lock_word < 0) begin
      failures++;
      $error("%s: no locked output word within %0d input words", name, acquire_limit);
    end
    if (expect_lock && expect_hold && lock_word >= 0)
      foreach (env.lock_fall_words[i])
        if (env.lock_fall_words[i] > lock_word) begin
          failures++;
          $error("%s: lock lost at word %0d after the first locked word %0d, on a channel that should hold it", name,
                 env.lock_fall_words[i], lock_word);
          break;
        end
    if (expect_lock && (env.sb.words_locked == 0 || env.sb.regions_checked == 0 || env.sb.ber_bits == 0)) begin
      failures++;
      $error("%s: the receiver never released aligned locked words, so the transmitted-symbol checks did not run",
             name);
    end
    if (track_status && (env.status_checks < words / 4 || env.status_mismatches > 0)) begin
      failures++;
      $error("%s: %0d STATUS reads checked against the model's state by word, %0d differ", name, env.status_checks,
             env.status_mismatches);
    end
    if (env.twin_vif != null && env.twin_compared < min_twin_words) begin
      failures++;
      $error("%s: only %0d words compared between the two inputs", name, env.twin_compared);
    end
    if (ber_bound_db >= 0.0 && env.sb.ber_bits > 0) begin
      real bound;
      // Allow four standard deviations of the count at the bound
      bound = imt_crx_theory::ber_16qam(chan.esn0_cdb / 100.0 - ber_bound_db);
      bound += 4.0 * $sqrt(bound / env.sb.ber_bits);
      $display("%s: pre-FEC BER %0.3e, theory %0.3e, bound %0.3e at %0.1f dB below the channel's Es/N0", name,
               env.sb.ber(), imt_crx_theory::ber_16qam(chan.esn0_cdb / 100.0), bound, ber_bound_db);
      if (env.sb.ber() > bound) begin
        failures++;
        $error("%s: pre-FEC BER %0.3e above the bound %0.3e", name, env.sb.ber(), bound);
      end
      check_ran("ber_bound");
    end
    if (required_slips >= 0 && model_slips() != required_slips) begin
      failures++;
      $error("%s: the model counts %0d confirmed slips, the scenario makes %0d", name, model_slips(), required_slips);
    end
    foreach (required[i])
      if (!passed_checks.exists(required[i])) begin
        failures++;
        $error("%s: check %s did not run", name, required[i]);
      end
    $display("%s: %0d output words in %0.1f us of simulated time", name, words_out, seconds * 1.0e6);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d)", failures);
  endfunction
endclass
