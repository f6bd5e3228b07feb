// Channel generator self-test against the ideal receiver

`timescale 1ns/1ps

module tb_crx_channel;
  import imt_crx_model_pkg::*;
  import imt_crx_chan_pkg::*;

  int failures;
  int checks;

  function automatic void expect_that(bit condition, string text);
    checks++;
    if (condition) begin
      $display("  ok: %s", text);
    end else begin
      failures++;
      $error("channel check failed: %s", text);
    end
  endfunction

  function automatic imt_crx_channel_cfg quiet_cfg();
    imt_crx_channel_cfg cfg;
    cfg = new();
    if (!cfg.randomize() with {
          pol_mode == CRX_POL_IDENTITY;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
          phase_msym == 0;
          carrier_mdeg == 0;
        })
      $fatal(1, "channel settings did not randomize");
    cfg.noise_on = 0;
    return cfg;
  endfunction

  // Run a channel for a number of words through the ideal receiver
  function automatic imt_crx_ideal_rx run_channel(imt_crx_channel_cfg cfg, int words,
                                                  imt_crx_channel_event events[$], ref int slips[$]);
    imt_crx_channel ch;
    imt_crx_ideal_rx rx;
    bit [671:0] x;
    bit [671:0] y;
    int slip_count;
    ch = new(cfg);
    ch.record_channel = 1;
    foreach (events[i]) ch.add_event(events[i]);
    ch.configure();
    rx = new(ch);
    slips.delete();
    slip_count = 0;
    for (int w = 0; w < words; w++) begin
      ch.next_word(x, y);
      rx.take_word(w, x, y);
      slips.push_back(slip_count);
      slip_count += ch.word_slip_delta[w];
    end
    rx.place_jumps();
    return rx;
  endfunction

  function automatic void report(string name, imt_crx_ideal_rx rx);
    $display("%s: %0d data symbols, %0d bit errors of %0d, %0d pilots with %0d errors, mean error %0.5f, max %0.5f",
             name, rx.data_symbols, rx.bit_errors, rx.bits, rx.pilots, rx.pilot_errors,
             rx.data_symbols > 0 ? rx.error_energy / rx.data_symbols : 0.0, rx.max_error);
  endfunction

  initial begin
    imt_crx_channel_cfg cfg;
    imt_crx_channel_event events[$];
    imt_crx_channel_event ev;
    imt_crx_ideal_rx rx;
    bit skip[longint];
    int slips[$];
    int words;
    longint last;
    real mean;
    real expected;
    real ber;
    real theory;

    // Case 1: clean channel, exact levels and pilot lane
    $display("case clean: identity, no noise, sampling phase 0");
    cfg = quiet_cfg();
    $display("  %s", cfg.describe());
    words = 200;
    rx = run_channel(cfg, words, events, slips);
    last = rx.ch.sample_index / 2 - 20;
    rx.check_symbols(0, last, skip);
    rx.check_recurrence();
    for (int w = 0; w < words - 1; w++) rx.check_lane(w, slips[w]);
    report("clean", rx);
    expect_that(rx.data_symbols > 2 * 20 * (words - 2), "every data symbol decoded");
    expect_that(rx.bit_errors == 0 && rx.pilot_errors == 0, "no bit or pilot error");
    expect_that(rx.max_error < 1e-9, "levels exactly 16 and 48 codes");
    expect_that(rx.level_counts[0] > 0 && imt_crx_channel::magnitude(rx.level_sums[0] + 3.0 * rx.level_counts[0]) < 1e-6, "outer negative level");
    expect_that(imt_crx_channel::magnitude(rx.level_sums[2] - 1.0 * rx.level_counts[2]) < 1e-6, "inner positive level");
    expect_that(rx.recurrence_checks > 300 && rx.recurrence_errors == 0, "pilot bits follow both polynomials");
    expect_that(rx.lane_checks == words - 1 && rx.lane_errors == 0, "pilot on time in its lane of every word");

    // Case 2: random polarization state rotating, offset, phase noise, half-symbol sampling phase
    $display("case mixed: rotating random polarization, offset, linewidth, sampling phase 1/2");
    cfg = new();
    if (!cfg.randomize() with {
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 100;
          dgd_dps == 0;
          linewidth_khz == 200;
          freq_khz == 450000;
          phase_msym == 500;
        })
      $fatal(1, "channel settings did not randomize");
    cfg.noise_on = 0;
    $display("  %s", cfg.describe());
    words = 300;
    rx = run_channel(cfg, words, events, slips);
    rx.check_symbols(2, rx.ch.sample_index / 2 - 20, skip);
    rx.check_recurrence();
    report("mixed", rx);
    expect_that(rx.data_symbols > 2 * 20 * (words - 2) && rx.bit_errors == 0 && rx.pilot_errors == 0,
                "every symbol recovered");
    expect_that(rx.max_error < 0.005, "error within the converter's rounding");
    expect_that(rx.recurrence_errors == 0, "pilot bits follow both polynomials");

    // Case 3: DGD of two symbols on random principal states
    $display("case dgd: 238.1 ps on random principal states");
    cfg = new();
    cfg.c_dgd.constraint_mode(0);
    if (!cfg.randomize() with {
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 2381;
          pmd_angle_mdeg inside {[0 : 90000]};
          linewidth_khz == 0;
          freq_khz == -300000;
          phase_msym == 0;
        })
      $fatal(1, "channel settings did not randomize");
    cfg.noise_on = 0;
    $display("  %s", cfg.describe());
    words = 200;
    rx = run_channel(cfg, words, events, slips);
    rx.check_symbols(4, rx.ch.sample_index / 2 - 20, skip);
    report("dgd", rx);
    expect_that(rx.data_symbols > 2 * 20 * (words - 3) && rx.bit_errors == 0 && rx.pilot_errors == 0,
                "every symbol recovered through the DGD");
    expect_that(rx.max_error < 0.01, "error within the converter's rounding");

    // Case 4: events
    $display("case events: phase jumps, sample slips, loss of signal, saturation");
    cfg = quiet_cfg();
    $display("  %s", cfg.describe());
    events.delete();
    for (int k = 0; k < 21; k++) begin
      ev = new();
      ev.kind = CRX_EV_PHASE_JUMP;
      ev.word = 10 + 2 * k;
      ev.sample = 2 * k;
      ev.angle_mdeg = 90000;
      events.push_back(ev);
    end
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = 60;
    ev.sample = 0;
    ev.angle_mdeg = 50000;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_SAMPLE_DROP;
    ev.word = 70;
    ev.sample = 11;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_SAMPLE_REPEAT;
    ev.word = 90;
    ev.sample = 0;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_SAMPLE_DROP;
    ev.word = 100;
    ev.sample = 40;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_SAMPLE_DROP;
    ev.word = 101;
    ev.sample = 3;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_LOS;
    ev.word = 120;
    ev.length = 10;
    events.push_back(ev);
    ev = new();
    ev.kind = CRX_EV_SATURATION;
    ev.word = 140;
    ev.length = 5;
    ev.gain_pct = 300;
    events.push_back(ev);
    words = 170;
    rx = run_channel(cfg, words, events, slips);

    // Leave out the symbols of loss of signal and saturated words
    for (int w = 0; w < words; w++)
      if (rx.ch.word_los[w] || rx.ch.word_saturated[w])
        for (int k = -20; k < 62; k++) skip[rx.ch.sample_of(w, 0) / 2 + k] = 1;
    rx.check_symbols(0, rx.ch.sample_index / 2 - 20, skip);
    rx.check_recurrence();
    for (int w = 0; w < words - 1; w++) if (!rx.ch.word_los[w] && !rx.ch.word_saturated[w]) rx.check_lane(w, slips[w]);
    report("events", rx);
    expect_that(rx.bit_errors == 0 && rx.pilot_errors == 0, "every symbol recovered with the jumps placed from the events");
    expect_that(rx.max_error < 0.005, "error within the converter's rounding");
    expect_that(rx.lane_errors == 0 && rx.lane_checks >= 150, "pilot lane moves by one sample per slip");
    expect_that(slips[words-1] == 2, "net slip of two samples");
    begin
      int clipped_in;
      int clipped_out;
      bit los_zero;
      clipped_in = 0;
      clipped_out = 0;
      for (int w = 0; w < words; w++)
        if (rx.ch.word_saturated[w]) clipped_in += rx.ch.word_clipped[w];
        else clipped_out += rx.ch.word_clipped[w];
      expect_that(clipped_in > 100 && clipped_out == 0, $sformatf("saturation only in the burst (%0d samples clipped)",
                                                                  clipped_in));
      los_zero = 1;
      for (int w = 121; w < 129; w++)
        for (int k = 0; k < 42; k++) begin
          longint m;
          m = rx.ch.sample_of(w, k);
          if (rx.rx_x[m] != 0 || rx.rx_y[m] != 0) los_zero = 0;
        end
      expect_that(los_zero, "no signal during the loss of signal");
    end

    // Case 5: noise level and bit error rate against theory
    $display("case noise: Es/N0 13.9 dB, identity");
    cfg = quiet_cfg();
    cfg.noise_on = 1;
    cfg.esn0_cdb = 1390;
    $display("  %s", cfg.describe());
    events.delete();
    skip.delete();
    words = 2500;
    rx = run_channel(cfg, words, events, slips);
    rx.check_symbols(0, rx.ch.sample_index / 2 - 20, skip);
    report("noise", rx);
    mean = rx.error_energy / rx.data_symbols;
    expected = 10.0 / (10.0 ** 1.39);
    ber = real'(rx.bit_errors) / rx.bits;
    theory = imt_crx_theory::ber_16qam(13.9);
    $display("  noise power %0.4f against %0.4f, BER %0.5f against theory %0.5f", mean, expected, ber, theory);
    expect_that(mean > 0.97 * expected && mean < 1.03 * expected, "noise power per data symbol gives the Es/N0");
    expect_that(ber > 0.92 * theory && ber < 1.08 * theory, "bit error rate of the ideal receiver at theory");

    $display("%0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
