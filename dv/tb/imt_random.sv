// Constrained-random top-level test

typedef class imt_test;

class imt_random_test;
  localparam int LOCK_BLOCKS = 3;
  localparam int UNLOCK_BLOCKS = 5;

  imt_test         test;
  imt_env          env;
  imt_random_cov   cov;
  imt_stream       stream;
  imt_block_txn    txns [$];
  imt_block_txn    txn_at [int];
  imt_block_txn    crossings [$];
  int              cross_entry [$];
  int              next_cross;
  int              crossings_on_time;
  int              crossings_late;
  int              randomize_failures;
  bit              monitoring;
  bit              expect_locked;
  bit              miss_table_drawn;
  int              match_run;
  int              miss_run;

  // Model state seen in the previous cycle
  int              last_counts [string];
  int              last_marker_pos;
  int              last_state;

  function new(imt_test test);
    this.test = test;
    env = test.env;
    cov = new();
  endfunction

  function void randomize_failed(string what);
    randomize_failures++;
    env.fail($sformatf("randomize() of %0s failed", what));
  endfunction

  // Follow the framer at its reset settings, ignoring resets and writes, so that the weights fit its state
  function void predict_framer(imt_block_txn t);
    if (t.slip) begin
      expect_locked = 0;
      match_run = -UNLOCK_BLOCKS;
      return;
    end
    if (expect_locked) begin
      miss_run = (t.marker == MARKER_BROKEN) ? miss_run + 1 : 0;
      if (miss_run >= UNLOCK_BLOCKS) begin
        expect_locked = 0;
        match_run = 0;
      end
      return;
    end
    match_run = (t.marker == MARKER_BROKEN) ? 0 : match_run + 1;
    if (match_run >= LOCK_BLOCKS) begin
      expect_locked = 1;
      miss_run = 0;
    end
  endfunction

  // Build the stream one block transaction at a time
  function void build(int blocks);
    imt_stream_txn stream_txn;
    stream = new();
    stream_txn = new();
    if (!stream_txn.randomize()) randomize_failed("the stream");
    stream.add_noise(stream_txn.noise_lanes);
    env.src.underrun_percent = stream_txn.underrun_permille;

    for (int i = 0; i < blocks; i++) begin
      imt_block_txn t;
      t = new();
      t.index = i;
      t.align = env.regs.align;
      t.follow_framer(expect_locked);

      // Force one table write on a missed marker in the second half, so the cross does not rest on the draw
      if (!miss_table_drawn && expect_locked && i >= blocks / 2 && i + 1 < blocks) begin
        // Drop the mode weights, because Verilator resolves a dist before the inline constraints
        t.cross_weight_c.constraint_mode(0);
        t.slip_weight_c.constraint_mode(0);
        t.marker_weight_c.constraint_mode(0);
        t.cross_group_c.constraint_mode(0);
        if (!t.randomize() with {
              cross_mode == CROSS_MISS;
              cross_group == GROUP_TABLE;
            })
          randomize_failed($sformatf("block %0d with a forced crossing", i));
      end else if (!t.randomize()) randomize_failed($sformatf("block %0d", i));
      if (t.cross_mode == CROSS_MISS && t.cross_group == GROUP_TABLE) miss_table_drawn = 1;
      predict_framer(t);
      t.start = stream.add_block(t.spec);
      txns.push_back(t);
      txn_at[t.start] = t;
      cov.sample_block(t);
      if (i < 8 || t.cross_mode != CROSS_NONE) $display("random %0s", t.describe());

      // Slip inside the block, so that the next markers leave the tracked grid
      if (t.slip_lanes != 0) stream.slip(t.start + 8000, t.slip_lanes);

      // Place the crossing on the word that holds the last bit of the marker checked there
      t.cross_position = -1;
      if (t.cross_mode == CROSS_MISS || t.cross_mode == CROSS_MATCH) t.cross_position = t.start + 63;
      if (t.cross_mode == CROSS_SLIP && i + t.cross_marker < blocks)
        t.cross_position = t.start + 16384 * t.cross_marker + 63;
      if (t.cross_position >= 0) crossings.push_back(t);
    end

    // Valid gaps, keyed by the word that follows them
    foreach (txns[i]) begin
      imt_block_txn t;
      t = txns[i];
      for (int g = 0; g < t.gap_count; g++) stream.gap_before[(t.start + t.gap_offset[g]) / 160] = t.gap_length[g];
    end
    stream.pack();

    // Order the crossings in time and drop one that follows another too closely for its timed write
    for (int i = 1; i < crossings.size(); i++)
      for (int k = i; k > 0 && crossings[k].cross_position < crossings[k-1].cross_position; k--) begin
        imt_block_txn swap;
        swap = crossings[k];
        crossings[k] = crossings[k-1];
        crossings[k-1] = swap;
      end
    for (int i = crossings.size() - 1; i >= 0; i--)
      if (crossings[i].cross_position / 160 >= stream.word_entry.size() ||
          (i > 0 && crossings[i].cross_position - crossings[i-1].cross_position < 160 * 12))
        crossings.delete(i);

    // Flag erasures on the crossing words
    foreach (crossings[i]) begin
      int entry;
      entry = stream.entry_of(crossings[i].cross_position);
      stream.entry_erase[entry] = stream.entry_erase[entry] | crossings[i].cross_erase;
      cross_entry.push_back(entry);
    end
  endfunction

  // Change of a model cover count since the previous cycle
  function int delta(string name);
    int now;
    int previous;
    now = imt_cover::count(name);
    previous = last_counts.exists(name) ? last_counts[name] : 0;
    last_counts[name] = now;
    return now - previous;
  endfunction

  // Framer event of this cycle, the most severe first
  function imt_lock_event_e lock_event_now();
    int lost;
    int acquired;
    int missed;
    int verify_missed;
    bit matched;
    lost = delta("lock_lost_by_misses") + delta("quality_drop");
    acquired = delta("lock");
    missed = delta("marker_miss");
    verify_missed = delta("verify_miss");
    matched = last_state == imt_rx_model::LOCKED && env.rx.state == imt_rx_model::LOCKED &&
              env.rx.marker_pos != last_marker_pos;
    last_state = env.rx.state;
    last_marker_pos = env.rx.marker_pos;
    if (lost > 0) return LOCK_EVENT_LOSS;
    if (acquired > 0) return LOCK_EVENT_ACQUIRE;
    if (missed > 0) return LOCK_EVENT_MISS;
    if (verify_missed > 0) return LOCK_EVENT_VERIFY_MISS;
    if (matched) return LOCK_EVENT_MATCH;
    return LOCK_EVENT_NONE;
  endfunction

  function imt_reg_write_e write_now();
    bit [11:0] a;
    if (!env.domain_running[0]) return REG_WRITE_NONE;
    if (!(env.vif.mon.psel && env.vif.mon.penable && env.vif.mon.pready && env.vif.mon.pwrite)) return REG_WRITE_NONE;
    if (env.vif.mon.pslverr) return REG_WRITE_NONE;
    a = {env.vif.mon.paddr[11:2], 2'b00};
    if (a >= 12'h100 && a < 12'h180) return REG_WRITE_TABLE;
    if (a == 12'h004 || a == 12'h008 || a == 12'h00C || a == 12'h010 || a == 12'h014) return REG_WRITE_SETTING;
    return REG_WRITE_OTHER;
  endfunction

  // Transaction that a released block was built from, found through the word holding its first bit
  function imt_block_txn source_of(imt_rx_block b);
    int entry;
    int word;
    int position;
    entry = b.first_cycle - env.rxd.start_cycle;
    if (entry < 0 || entry >= stream.entry_word.size()) return null;
    word = stream.entry_word[entry];
    if (word < 0) return null;
    position = 160 * word + b.start % 160;
    return txn_at.exists(position) ? txn_at[position] : null;
  endfunction

  function string settings_text(imt_rx_block b);
    imt_rx_settings c;
    c = b.settings;
    return $sformatf({"block %0d sampled GAIN %0d, early %0d, mean entry %0d (clip %0d, scale %0d), alpha %0d %0d %0d %0d %0d, ",
                      "beta %0d %0d %0d %0d %0d, erased %0d, mean %0d, passes %0d, corrected %0d"}, b.seq, c.gain, c.early,
                     b.mean_entry, c.clip[b.mean_entry], c.scale[b.mean_entry], c.alpha[0], c.alpha[1], c.alpha[2],
                     c.alpha[3], c.alpha[4], c.beta[0], c.beta[1], c.beta[2], c.beta[3], c.beta[4], b.erased, b.mean,
                     b.passes, b.corrected);
  endfunction

  // Sample the cycle after the environment has stepped the model
  task monitor();
    while (monitoring) begin
      bit erase_seen;
      imt_lock_event_e lock_seen;
      @(negedge env.vif.clk);
      if (env.cycle < 3) continue;
      erase_seen = env.domain_running[1] && env.vif.mon.rx_in_valid && env.vif.mon.rx_in_erase != 0;
      lock_seen = lock_event_now();
      cov.sample_cycle(erase_seen, lock_seen, write_now());
      if (lock_seen == LOCK_EVENT_ACQUIRE) test.progress("framer locked");
      if (lock_seen == LOCK_EVENT_LOSS) test.progress("framer lost lock");

      // Released blocks with the status seen on the port
      if (env.vif.mon.rx_out_valid && env.vif.mon.rx_out_eob && !env.model_only) begin
        imt_rx_block b;
        imt_block_txn t;
        int passes;
        b = null;
        while (env.released.size() > 0) begin
          b = env.released.pop_front();
          void'(env.released_agrees.pop_front());
        end
        passes = env.vif.mon.rx_out_status[8:6];
        t = (b != null) ? source_of(b) : null;

        // Describe a clean block with a wrong payload, which the scoreboard fails
        if (env.vif.mon.rx_out_status[0] && !env.payload_seen.exists(imt_env::hash(env.burst_payload))) begin
          test.progress($sformatf("clean block %0d carries a payload never sent, %0d bits off %0s", b == null ? -1 : b.seq,
                                  t == null ? 0 : $countones(t.spec.payload ^ env.burst_payload),
                                  t == null ? "no transaction" : t.describe()));
          if (b != null) test.progress(settings_text(b));
        end
        if (t == null) imt_cover::hit("random_block_off_grid");
        else if (passes >= 3 && passes <= 6) cov.sample_release(t.band, passes, env.vif.mon.rx_out_status[0]);
      end
    end
  endtask

  // Timed writes on the crossing words
  task cross_writer();
    foreach (cross_entry[i]) begin
      imt_reg_txn r;
      imt_apb_request request;
      int at;
      at = env.rxd.entry_cycle(cross_entry[i]);
      next_cross = at;
      env.wait_until(at - 6);
      if (env.cycle > at - 4 || !env.domain_running[0]) begin
        crossings_late++;
        continue;
      end
      r = new();
      r.group = crossings[i].cross_group;
      r.align = env.regs.align;
      r.at_cycle = at;
      if (!r.randomize()) randomize_failed("a crossed write");
      cov.sample_write(r);
      request = env.apb.post(1, r.address, r.data, r.at_cycle);
      test.progress($sformatf("crossed %0s of block %0d: %0s with erase flags 0x%02h in cycle %0d",
                              crossings[i].cross_mode.name(), crossings[i].index, r.describe(),
                              crossings[i].cross_erase, at));
      wait (request.done);
      if (request.done_cycle == at) crossings_on_time++;
      else crossings_late++;
    end
    next_cross = -1;
  endtask

  function bit near_crossing(int margin);
    return next_cross >= 0 && next_cross - env.cycle < margin && env.cycle - next_cross < 8;
  endfunction

  // Writes and resets at random cycles until the stream ends
  task events();
    imt_event_txn e;
    e = new();
    while (!env.rxd.finished()) begin
      imt_reg_txn r;
      if (!e.randomize()) randomize_failed("an event");
      env.wait_cycles(e.delay);
      if (env.rxd.finished()) break;
      r = null;

      // Keep resets and untimed writes clear of the next crossing, so its write lands in its cycle
      if (near_crossing(60)) continue;
      if (e.kind == EVENT_TABLE || e.kind == EVENT_SETTING) begin
        r = new();
        r.group = (e.kind == EVENT_TABLE) ? GROUP_TABLE : GROUP_SETTING;
        r.align = env.regs.align;
        if (!r.randomize()) randomize_failed("a write");
      end
      cov.sample_event(e, r);
      if (r != null) begin
        test.progress($sformatf("write %0s", r.describe()));
        test.write(r.address, r.data);
      end
      if (e.kind == EVENT_RESET) begin
        test.progress($sformatf("%0s low for %0d cycles", e.domain_name(), e.reset_length));
        env.reset_pulse(e.domain, e.reset_length);
      end
    end
  endtask

  // Bins that every run of a test must hit
  function void require_bin(string name);
    if (cov.hits(name) == 0) env.fail($sformatf("covergroup bin %0s not hit", name));
  endfunction

  task run(int blocks, bit long_run);
    next_cross = -1;
    build(blocks);
    test.progress($sformatf("random stream of %0d blocks, %0d crossings", blocks, cross_entry.size()));
    test.play(stream);
    env.src.enabled = 1;
    monitoring = 1;
    fork
      monitor();
    join_none
    fork
      cross_writer();
      events();
    join
    env.src.enabled = 0;
    test.drain();
    monitoring = 0;

    $display("random: %0d blocks built, %0d crossings on time, %0d late, %0d randomize failures", blocks,
             crossings_on_time, crossings_late, randomize_failures);
    cov.report();
    test.require_latency();
    env.check_counters();
    if (crossings_on_time == 0) env.fail("no crossed write landed in its cycle");
    require_bin("erase_lock_write.flagged.miss.table_write");
    require_bin("burst.past_256");
    require_bin("marker.broken");
    require_bin("band_passes_clean.clean.p3.clean");
    if (long_run) begin
      require_bin("erase_lock_write.flagged.miss.setting");
      require_bin("erase_lock_write.flagged.loss.table_write");
      require_bin("erase_lock_write.flagged.loss.setting");
      require_bin("erase_lock_write.flagged.match.table_write");
      require_bin("erase_lock_write.flagged.match.setting");
      require_bin("erase_lock_write.flagged.acquire.table_write");
      require_bin("band_passes_clean.high.p3.clean");
      require_bin("band_passes_clean.mid.p3.clean");
      require_bin("band_passes_clean.mid.p6.flagged");
      require_bin("band_passes_clean.low.p6.flagged");
      require_bin("slip.dropped");
      require_bin("slip.inserted");
      require_bin("false_marker.copy");
      require_bin("reset_domain.presetn");
      require_bin("reset_domain.rx_rst_n");
      require_bin("reset_domain.tx_rst_n");
    end
  endtask
endclass
