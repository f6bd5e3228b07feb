// Receiver pre-FEC BER at one Es/N0

// Acquire at a high Es/N0, then count bit errors of unerased bits at the measured one after settling
class imt_crx_test_accuracy extends imt_crx_test;
  string  channel = "awgn";
  int     measure_cdb = 1400;
  int     acquire_cdb = 2000;
  int     settle_words = 500;
  int     measure_words = 4000;
  longint min_bits = 200000;
  int     rotation = 0;
  int     measure_from = -1;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    int value;
    void'($value$plusargs("channel=%s", channel));
    void'($value$plusargs("esn0_cdb=%d", measure_cdb));
    void'($value$plusargs("acquire_cdb=%d", acquire_cdb));
    void'($value$plusargs("settle_words=%d", settle_words));
    void'($value$plusargs("measure_words=%d", measure_words));
    void'($value$plusargs("rotation_krad_s=%d", rotation));
    if ($value$plusargs("min_bits=%d", value)) min_bits = value;

    // Draw the channel: AWGN alone, or the reference channel
    case (channel)
      "awgn":
      if (!chan.randomize() with {
            esn0_cdb == acquire_cdb;
            pol_mode == CRX_POL_IDENTITY;
            rotation_krad_s == rotation;
            dgd_dps == 0;
            linewidth_khz == 0;
            freq_khz == 0;
          })
        $fatal(1, "channel settings did not randomize");
      "reference":
      if (!chan.randomize() with {
            esn0_cdb == acquire_cdb;
            pol_mode == CRX_POL_RANDOM;
            rotation_krad_s == rotation;
            dgd_dps == 300;
            linewidth_khz == 200;
            freq_khz == 200000;
          })
        $fatal(1, "channel settings did not randomize");
      default: $fatal(1, "unknown channel %s, expected awgn or reference", channel);
    endcase

    cma_words = CRX_CMA_WORDS_DEFAULT;
    acquire_limit = 40000;
    span = settle_words + measure_words;
    require_check("min_bits");
  endfunction

  // Switch to the measured Es/N0 and count from the end of the settling words
  virtual function void after_lock(int next_word);
    env.ch.set_esn0(measure_cdb);
    env.sb.set_noise(measure_cdb / 100.0, 1);
    measure_from = next_word + settle_words;
    env.sb.ber_from_word = measure_from;
    $display("%s: Es/N0 %0.2f dB from word %0d, BER counted from word %0d for %0d words", name,
             measure_cdb / 100.0, next_word, measure_from, measure_words);
  endfunction

  // Report one point, then require enough counted bits
  virtual function void finish();
    int losses;
    losses = 0;
    foreach (env.lock_fall_words[i])
      if (lock_word >= 0 && env.lock_fall_words[i] > lock_word) losses++;
    $display("%s: result channel=%s esn0_db=%0.2f acquire_db=%0.2f rotation_krad_s=%0d errors=%0.1f bits=%0d ber=%0.4e theory=%0.4e lock_word=%0d lock_losses=%0d mismatches=%0d",
             name, channel, measure_cdb / 100.0, acquire_cdb / 100.0, rotation, env.sb.ber_errors, env.sb.ber_bits,
             env.sb.ber(), imt_crx_theory::ber_16qam(measure_cdb / 100.0), lock_word, losses,
             env.sb.word_mismatches);
    if (env.sb.ber_bits < min_bits)
      env.fail($sformatf("%s: %0d bits counted, fewer than the %0d required", name, env.sb.ber_bits, min_bits));
    else check_ran("min_bits");
  endfunction
endclass
