// Receiver scoreboard: model comparison and transmitted-symbol checks

// A locked output word kept for the alignment search
class imt_crx_out_word;
  bit [799:0] llr;
  bit [7:0]   erase;
  int         index;
  int         channel_word;
endclass

class imt_crx_scoreboard;
  imt_crx_model   model;
  imt_crx_channel ch;

  int             errors;
  int             messages;
  string          name;

  // Accepted words since the datapath reset
  int             accept_cycle[$];
  int             accept_channel_word[$];
  int             outputs_seen;

  // Model comparison
  int             words_compared;
  int             word_mismatches;
  int             latency = -1;
  int             latency_required = -1;
  int             words_locked;
  int             words_unlocked;
  int             unlocked_not_erased;
  int             llr_out_of_range;

  // Alignment to the transmitted symbols
  bit             aligned;
  int             align_offset;
  int             align_searches;
  int             align_failures;
  int             locked_unaligned;
  imt_crx_out_word pending_words[$];

  // Regions between pilots, by 2 r + polarization
  int             region_total[longint];
  int             region_wrong[longint];
  int             regions_checked;
  int             regions_failed;
  longint         region_high_water;
  real            quadrant_p;
  real            false_alarm = 1e-9;
  int             symbols_checked;
  int             symbols_wrong;

  // Symbols between a quarter-turn step and its next pilot, by data index, one bit per polarization
  bit [1:0]       after_step[longint];
  int             step_total;
  int             step_wrong;
  longint         step_region[$];
  int             step_flags[$];
  int             step_words[$];
  bit             check_step_erasure;
  bit             verbose_steps;

  // Bit errors of unerased bits after lock, from a channel word on
  int             ber_from_word;
  real            ber_errors;
  longint         ber_bits;

  function new(string name, imt_crx_model model, imt_crx_channel ch);
    this.name = name;
    this.model = model;
    this.ch = ch;
  endfunction

  function void fail(string text);
    errors++;
    if (messages < 30) $error("%s: %s", name, text);
    else if (messages == 30) $display("%s: further mismatches are counted, not printed", name);
    messages++;
  endfunction

  // Quadrant error rate that noise may cause: theory 3 dB below the channel's Es/N0, and never below the
  // receiver quality that the rule assumes, which finish() checks against the measured rate
  real            quadrant_floor = 0.05;

  function void set_noise(real esn0_db, bit noise_on);
    quadrant_p = noise_on ? imt_crx_theory::quadrant_error(esn0_db - 3.0) : 0.0;
    if (quadrant_p < quadrant_floor) quadrant_p = quadrant_floor;
  endfunction

  function void datapath_reset();
    accept_cycle.delete();
    accept_channel_word.delete();
    outputs_seen = 0;
    lose_alignment();
  endfunction

  function void accepted(imt_crx_word word, int cycle);
    accept_cycle.push_back(cycle);
    accept_channel_word.push_back(word.channel_word);
  endfunction

  static function int lane(bit [799:0] llr, int i);
    return $signed(llr[5*i+:5]);
  endfunction

  // Compare one output word with the model and the transmitted symbols
  function void output_word(bit [799:0] llr, bit [7:0] erase, bit lock, int cycle);
    bit [799:0] want_llr;
    bit [7:0] want_erase;
    int unsigned want_index;
    int o;
    o = outputs_seen;
    outputs_seen++;

    // Port invariants
    for (int i = 0; i < CRX_LANES; i++)
      if (lane(llr, i) == -16) begin
        llr_out_of_range++;
        fail($sformatf("output word %0d lane %0d holds -16", o, i));
      end
    if (lock) words_locked++;
    else begin
      words_unlocked++;
      if (erase != 8'hff || llr != '0) begin
        unlocked_not_erased++;
        fail($sformatf("output word %0d released unlocked is not wholly erased (flags %02h)", o, erase));
      end
    end

    // Latency from input word o + 5
    if (o + 5 >= accept_cycle.size()) fail($sformatf("output word %0d before input word %0d was accepted", o, o + 5));
    else begin
      int seen;
      seen = cycle - accept_cycle[o+5];
      if (latency < 0) latency = seen;
      if (seen != latency) fail($sformatf("output word %0d at latency %0d, earlier words %0d", o, seen, latency));
      if (latency_required >= 0 && seen != latency_required)
        fail($sformatf("output word %0d at latency %0d, the specification's value is %0d", o, seen,
                       latency_required));
    end

    // Model
    if (model.outputs_ready() == 0) fail($sformatf("output word %0d that the model does not release", o));
    else begin
      model.pop_output(want_llr, want_erase, want_index);
      words_compared++;
      if (want_index != o || want_llr != llr || want_erase != erase) begin
        word_mismatches++;
        fail($sformatf("output word %0d differs from the model's word %0d: flags %02h against %02h, %0d lanes differ%s",
                       o, want_index, erase, want_erase, lanes_differing(llr, want_llr),
                       word_mismatches <= 3 ? first_lanes(llr, want_llr) : ""));
      end
    end

    // Transmitted symbols
    if (o < accept_channel_word.size()) transmitted(llr, erase, lock, o, accept_channel_word[o]);
  endfunction

  // The first differing lanes as lane: seen/model
  static function string first_lanes(bit [799:0] seen, bit [799:0] want);
    string text;
    int shown;
    text = "";
    for (int i = 0; i < CRX_LANES && shown < 8; i++)
      if (seen[5*i+:5] != want[5*i+:5]) begin
        text = {text, $sformatf(" %0d: %0d/%0d", i, lane(seen, i), lane(want, i))};
        shown++;
      end
    return text;
  endfunction

  static function int lanes_differing(bit [799:0] a, bit [799:0] b);
    int count;
    for (int i = 0; i < CRX_LANES; i++) if (a[5*i+:5] != b[5*i+:5]) count++;
    return count;
  endfunction

  // Data symbol s is erased when its eight lanes are zero under set flags
  static function bit symbol_erased(bit [799:0] llr, bit [7:0] erase, int s);
    for (int i = 8 * s; i < 8 * s + 8; i++) if (llr[5*i+:5] != 0 || !erase[i/CRX_ERASE_SPAN]) return 0;
    return 1;
  endfunction

  // Hard decision of polarization p of symbol s, 4 bits in lane order
  static function bit [3:0] decision(bit [799:0] llr, int s, int p);
    bit [3:0] bits;
    for (int b = 0; b < 4; b++) bits[b] = lane(llr, 8 * s + 4 * p + b) < 0;
    return bits;
  endfunction

  function void lose_alignment();
    close_regions(1);
    aligned = 0;
    pending_words.delete();
  endfunction

  function void transmitted(bit [799:0] llr, bit [7:0] erase, bit lock, int o, int channel_word);
    imt_crx_out_word w;
    if (!lock) begin
      if (aligned || pending_words.size() > 0) lose_alignment();
      return;
    end
    w = new();
    w.llr = llr;
    w.erase = erase;
    w.index = o;
    w.channel_word = channel_word;
    if (aligned) begin
      account(w);
      return;
    end
    pending_words.push_back(w);
    if (pending_words.size() >= 4) search();
    if (!aligned && pending_words.size() >= 16) begin
      locked_unaligned += pending_words.size();
      align_failures++;
      fail($sformatf("output words %0d to %0d are locked but match the transmitted data at no offset",
                     pending_words[0].index, o));
      pending_words.delete();
    end
  endfunction

  // Find the data index offset of the locked words: data index of symbol s of word o is 20 cw + offset + s
  function void search();
    int best[2];
    real best_ratio[2];
    longint nominal;
    int total;
    align_searches++;
    nominal = ch.data_index_at(ch.sample_of(pending_words[0].channel_word, 0)) - 20 * pending_words[0].channel_word;
    for (int p = 0; p < 2; p++) begin
      best_ratio[p] = -1.0;
      for (int delta = -45; delta <= 45; delta++) begin
        int agree;
        int count;
        agree = 0;
        count = 0;
        foreach (pending_words[i])
          for (int s = 0; s < CRX_DATA_SYMS; s++) begin
            longint d;
            if (symbol_erased(pending_words[i].llr, pending_words[i].erase, s)) continue;
            d = 20 * pending_words[i].channel_word + nominal + delta + s;
            if (d < 0 || d >= ch.tx_data.size()) continue;
            count++;
            if (decision(pending_words[i].llr, s, p) == ch.tx_data[d][4*p+:4]) agree++;
          end
        if (count >= 40 && real'(agree) / count > best_ratio[p]) begin
          best_ratio[p] = real'(agree) / count;
          best[p] = nominal + delta;
        end
        if (p == 0) total = count > total ? count : total;
      end
    end
    if (total < 40) begin
      // Too few unerased symbols yet, keep the most recent words
      while (pending_words.size() > 12) void'(pending_words.pop_front());
      return;
    end
    if (best_ratio[0] < 0.5 || best_ratio[1] < 0.5) return;
    if (best[0] != best[1])
      fail($sformatf("outputs X and Y locked at data offsets %0d and %0d, not aligned", best[0], best[1]));
    aligned = 1;
    align_offset = best[0];
    $display("%s: output word %0d aligned to the transmitted data at offset %0d (agree %0.3f, %0.3f)", name,
             pending_words[0].index, align_offset, best_ratio[0], best_ratio[1]);
    foreach (pending_words[i]) account(pending_words[i]);
    pending_words.delete();
  endfunction

  // Count quadrant errors per region and bit errors of one aligned locked word
  function void account(imt_crx_out_word w);
    longint first;
    first = 20 * w.channel_word + align_offset;
    for (int s = 0; s < CRX_DATA_SYMS; s++) begin
      longint d;
      longint r;
      bit [7:0] sent;
      if (symbol_erased(w.llr, w.erase, s)) continue;
      d = first + s;
      if (d < 0 || d >= ch.tx_data.size()) continue;
      sent = ch.tx_data[d];
      r = (d - ch.cfg.pilot_lane) >= 0 ? (d - ch.cfg.pilot_lane) / 20 : -1;
      for (int p = 0; p < 2; p++) begin
        int sign_i;
        int sign_q;
        bit wrong;
        sign_i = lane(w.llr, 8 * s + 4 * p);
        sign_q = lane(w.llr, 8 * s + 4 * p + 2);
        for (int b = 0; b < 4; b++) begin
          int v;
          if (w.channel_word < ber_from_word) break;
          v = lane(w.llr, 8 * s + 4 * p + b);
          ber_bits++;
          if (v == 0) ber_errors += 0.5;
          else if ((v < 0) != sent[4*p+b]) ber_errors += 1.0;
        end
        if (sign_i == 0 || sign_q == 0) continue;
        wrong = ((sign_i < 0) != sent[4*p]) || ((sign_q < 0) != sent[4*p+2]);
        region_total[2*r+p]++;
        if (wrong) region_wrong[2*r+p]++;
        symbols_checked++;
        if (wrong) symbols_wrong++;
        if (after_step.exists(d) && after_step[d][p]) begin
          step_total++;
          if (wrong) step_wrong++;
        end
      end
      if (r > region_high_water) region_high_water = r;
    end
    foreach (step_region[i])
      if (first <= 20 * (step_region[i] + 1) + ch.cfg.pilot_lane - 1 &&
          first + 19 >= 20 * step_region[i] + ch.cfg.pilot_lane) begin
        step_flags[i] += $countones(w.erase);
        step_words[i]++;
        if (verbose_steps)
          $display("%s: step %0d region %0d: output word %0d (data %0d..%0d) flags %08b", name, i, step_region[i],
                   w.index, first, first + 19, w.erase);
      end
    close_regions(0);
  endfunction

  // Judge every region that can get no more symbols
  function void close_regions(bit all_regions);
    longint keys[$];
    foreach (region_total[k]) keys.push_back(k);
    foreach (keys[i]) begin
      longint k;
      int limit;
      k = keys[i];
      if (!all_regions && (k >>> 1) >= region_high_water - 1) continue;
      limit = imt_crx_theory::binomial_limit(region_total[k], quadrant_p, false_alarm);
      regions_checked++;
      if (region_wrong.exists(k) && region_wrong[k] >= limit) begin
        regions_failed++;
        fail($sformatf("region %0d of output %s released with %0d of %0d unerased symbols in a wrong quadrant (limit %0d)",
                       k >>> 1, (k & 1) ? "Y" : "X", region_wrong[k], region_total[k], limit));
      end
      region_total.delete(k);
      if (region_wrong.exists(k)) region_wrong.delete(k);
    end
  endfunction

  // Mark the symbols that a quarter-turn step rotates before the next pilot
  function void mark_step(imt_crx_channel_event ev, bit [1:0] pols = 2'b11);
    longint m;
    longint n;
    m = ch.sample_of(ev.word, ev.sample);
    n = (m + 1) / 2 + 1;
    if (ch.cfg.phase_msym != 0) n++;
    while (n < ch.tx_pilot.size() && !ch.tx_pilot[n]) begin
      if (!after_step.exists(ch.tx_data_index[n])) after_step[ch.tx_data_index[n]] = 0;
      after_step[ch.tx_data_index[n]] |= pols;
      n++;
    end
    step_region.push_back((ch.tx_data_index[(m+1)/2] - ch.cfg.pilot_lane) / 20);
    step_flags.push_back(0);
    step_words.push_back(0);
  endfunction

  // Final checks of the transmitted-symbol rules
  function void finish();
    int limit;
    close_regions(1);
    if (symbols_checked >= 4000 && real'(symbols_wrong) / symbols_checked > quadrant_floor)
      fail($sformatf("%0d of %0d unerased symbols in a wrong quadrant, above the rate %0.3f the region rule assumes",
                     symbols_wrong, symbols_checked, quadrant_floor));
    limit = imt_crx_theory::binomial_limit(step_total, quadrant_p, false_alarm);
    if (step_total > 0 && step_wrong >= limit)
      fail($sformatf("%0d of %0d unerased symbols after quarter-turn steps in a wrong quadrant (limit %0d)", step_wrong,
                     step_total, limit));
    if (check_step_erasure)
      foreach (step_region[i])
        if (step_words[i] > 0 && step_flags[i] > 9)
          fail($sformatf("quarter-turn step %0d erased %0d flags (%0d lanes) around its region", i, step_flags[i],
                         20 * step_flags[i]));
  endfunction

  function real ber();
    return ber_bits > 0 ? ber_errors / ber_bits : 0.0;
  endfunction

  function void report();
    $display("%s: %0d words compared with the model, %0d mismatches, latency %0d cycles from input word w+5", name,
             words_compared, word_mismatches, latency);
    $display("%s: %0d words locked, %0d unlocked; %0d regions checked, %0d failed; %0d symbols, %0d in a wrong quadrant",
             name, words_locked, words_unlocked, regions_checked, regions_failed, symbols_checked, symbols_wrong);
    $display("%s: pre-FEC BER of unerased bits after lock %0.3e over %0d bits; %0d step symbols, %0d wrong", name,
             ber(), ber_bits, step_total, step_wrong);
  endfunction
endclass
