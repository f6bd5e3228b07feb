// Ideal receiver that inverts a known channel

class imt_crx_ideal_rx;
  imt_crx_channel ch;

  // Received samples by converter sample index
  bit [15:0]      rx_x[longint];
  bit [15:0]      rx_y[longint];

  // Phase jumps placed from the event list: converter sample and angle
  longint         jump_sample[$];
  real            jump_angle[$];

  // Results
  longint         data_symbols;
  longint         bit_errors;
  longint         bits;
  longint         pilots;
  longint         pilot_errors;
  longint         recurrence_checks;
  longint         recurrence_errors;
  real            error_energy;
  real            max_error;
  longint         level_counts[4];
  real            level_sums[4];
  int             lane_errors;
  int             lane_checks;
  bit             pilot_bits[2][$];

  function new(imt_crx_channel ch);
    this.ch = ch;
  endfunction

  function void take_word(int w, bit [671:0] x, bit [671:0] y);
    for (int k = 0; k < 42; k++) begin
      longint m;
      m = ch.sample_of(w, k);
      rx_x[m] = x[16*k+:16];
      rx_y[m] = y[16*k+:16];
    end
  endfunction

  // Place each phase jump at the converter sample of its output sample
  function void place_jumps();
    jump_sample.delete();
    jump_angle.delete();
    foreach (ch.events[i])
      if (ch.events[i].kind == CRX_EV_PHASE_JUMP && ch.events[i].word < ch.words_made) begin
        jump_sample.push_back(ch.sample_of(ch.events[i].word, ch.events[i].sample));
        jump_angle.push_back(ch.events[i].angle_mdeg * imt_crx_channel::PI / 180000.0);
      end
  endfunction

  function real phase_at(longint m);
    real theta;
    theta = ch.record_phase[m];
    foreach (jump_sample[i]) if (m >= jump_sample[i]) theta += jump_angle[i];
    return theta;
  endfunction

  // Principal component a of converter sample m with mixing and carrier undone
  function bit component(longint m, int a, output real value_re, output real value_im);
    real r_re[2];
    real r_im[2];
    real t_re[2];
    real t_im[2];
    real theta;
    real c;
    real s;
    imt_crx_jones mix;
    if (!rx_x.exists(m) || m >= ch.record_phase.size()) return 0;
    r_re[0] = $signed(rx_x[m][7:0]) / imt_crx_channel::CODES_PER_LEVEL;
    r_im[0] = $signed(rx_x[m][15:8]) / imt_crx_channel::CODES_PER_LEVEL;
    r_re[1] = $signed(rx_y[m][7:0]) / imt_crx_channel::CODES_PER_LEVEL;
    r_im[1] = $signed(rx_y[m][15:8]) / imt_crx_channel::CODES_PER_LEVEL;
    theta = phase_at(m);
    c = $cos(theta);
    s = $sin(theta);
    for (int p = 0; p < 2; p++) begin
      t_re[p] = r_re[p] * c + r_im[p] * s;
      t_im[p] = r_im[p] * c - r_re[p] * s;
    end
    mix = ch.record_mix[ch.record_word[m]];
    value_re = mix.re[0][a] * t_re[0] + mix.im[0][a] * t_im[0] + mix.re[1][a] * t_re[1] + mix.im[1][a] * t_im[1];
    value_im = mix.re[0][a] * t_im[0] - mix.im[0][a] * t_re[0] + mix.re[1][a] * t_im[1] - mix.im[1][a] * t_re[1];
    return 1;
  endfunction

  // Converter sample on time for symbol n in principal component a, or -1 off the sample grid
  function longint on_time(longint n, int a);
    real delay;
    real position;
    longint m;
    delay = (ch.cfg.dgd_dps * 0.1e-12) * imt_crx_channel::SYMBOL_RATE / 2.0;
    if (a == 1) delay = -delay;
    position = 2.0 * (n - ch.cfg.phase_msym / 1000.0 + delay);
    m = $rtoi($floor(position + 0.5));
    if (imt_crx_channel::magnitude(position - m) > 0.01) return -1;
    return m;
  endfunction

  static function int decide(real v);
    if (v >= 2.0) return 3;
    if (v >= 0.0) return 1;
    if (v >= -2.0) return -1;
    return -3;
  endfunction

  static function int level_slot(int level);
    return (level + 3) / 2;
  endfunction

  // Decode symbol n of both polarizations; 0 if a sample is missing
  function bit decode(longint n, output real re[2], output real im[2]);
    real comp_re[2];
    real comp_im[2];
    for (int a = 0; a < 2; a++) begin
      longint m;
      m = on_time(n, a);
      if (m < 0) return 0;
      if (!component(m, a, comp_re[a], comp_im[a])) return 0;
    end
    for (int p = 0; p < 2; p++) begin
      re[p] = ch.pmd.re[0][p] * comp_re[0] + ch.pmd.im[0][p] * comp_im[0] + ch.pmd.re[1][p] * comp_re[1] +
          ch.pmd.im[1][p] * comp_im[1];
      im[p] = ch.pmd.re[0][p] * comp_im[0] - ch.pmd.im[0][p] * comp_re[0] + ch.pmd.re[1][p] * comp_im[1] -
          ch.pmd.im[1][p] * comp_re[1];
    end
    return 1;
  endfunction

  // Compare every symbol of the given range with what was sent
  function void check_symbols(longint first, longint last, ref bit skip[longint]);
    real re[2];
    real im[2];
    for (longint n = first; n <= last; n++) begin
      bit [7:0] label;
      if (skip.exists(n)) continue;
      if (!decode(n, re, im)) continue;
      label = ch.tx_label[n];
      for (int p = 0; p < 2; p++) begin
        int sent_i;
        int sent_q;
        int got_i;
        int got_q;
        bit [3:0] got_bits;
        real error;
        crx_map_16qam(label[4*p+:4], sent_i, sent_q);
        got_i = decide(re[p]);
        got_q = decide(im[p]);
        error = (re[p] - sent_i) * (re[p] - sent_i) + (im[p] - sent_q) * (im[p] - sent_q);
        if (ch.tx_pilot[n]) begin
          pilots++;
          if (got_i != sent_i || got_q != sent_q) pilot_errors++;
          pilot_bits[p].push_back(got_i < 0);
          pilot_bits[p].push_back(got_q < 0);
        end else begin
          data_symbols++;
          error_energy += error;
          if (error > max_error) max_error = error;
          got_bits = crx_demap_16qam(got_i, got_q);
          bits += 4;
          for (int b = 0; b < 4; b++) if (got_bits[b] != label[4*p+b]) bit_errors++;
          level_counts[level_slot(sent_i)]++;
          level_sums[level_slot(sent_i)] += re[p];
        end
      end
    end
  endfunction

  // The decided pilot bits must follow the sequence of each polarization
  function void check_recurrence();
    for (int p = 0; p < 2; p++) begin
      int tap;
      tap = (p == 0) ? 6 : 3;
      for (int i = 7; i < pilot_bits[p].size(); i++) begin
        recurrence_checks++;
        if (pilot_bits[p][i] != (pilot_bits[p][i-tap] ^ pilot_bits[p][i-7])) recurrence_errors++;
      end
    end
  endfunction

  // The pilot of output word w must sit on time at sample 2 x lane minus the slips so far, modulo 42
  function void check_lane(int w, int slips_before);
    int expected;
    longint m;
    bit found;
    if (ch.cfg.phase_msym != 0 || ch.cfg.dgd_dps != 0 || ch.word_slip_sample[w] >= 0) return;
    expected = ((2 * ch.cfg.pilot_lane - slips_before) % 42 + 42) % 42;
    found = 0;
    for (int k = 0; k < 42; k++) begin
      m = ch.sample_of(w, k);
      if (m % 2 == 0 && ch.tx_pilot[m/2]) begin
        lane_checks++;
        if (k != expected) begin
          lane_errors++;
          if (lane_errors <= 5) $display("  word %0d: pilot on time at sample %0d, expected %0d", w, k, expected);
        end
        found = 1;
      end
    end
    if (!found) lane_errors++;
  endfunction
endclass
