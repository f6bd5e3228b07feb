// Top-level tests

class imt_test;
  virtual imt_top_if vif;
  imt_env            env;
  string             name;
  bit                model_only;
  imt_rx_block       all_blocks [$];

  function new(virtual imt_top_if vif);
    this.vif = vif;
  endfunction

  task run();
    int cycles;
    if (!$value$plusargs("test=%s", name)) name = "top_smoke";
    model_only = $test$plusargs("model_only");
    env = new(vif);
    env.test_name = name;
    env.model_only = model_only;
    if ($value$plusargs("watchdog=%d", cycles)) env.watchdog = cycles;
    $display("test %0s starting", name);

    // Start with every domain in reset
    vif.presetn = 0;
    vif.rx_rst_n = 0;
    vif.tx_rst_n = 0;
    vif.psel = 0;
    vif.penable = 0;
    vif.rx_in_valid = 0;
    vif.tx_in_valid = 0;
    fork
      env.run();
    join_none
    env.wait_cycles(6);
    for (int d = 0; d < 3; d++) env.pin_low[d] = 0;
    env.wait_cycles(4);

    case (name)
      "top_smoke":   smoke();
      "top_noisy":   noisy();
      "top_random":  random_run();
      "top_random_long": random_run();
      "top_corners": corners();
      "top_review":  review();
      "top_review2": review2();
      "top_zero_rows": zero_rows();
      "top_zero_vary": zero_rows();
      "top_zero_mag4": zero_mag4();
      "top_fail_dist": fail_dist_run();
      "top_fail_off":  fail_off_run();
      "top_relock":    relock_run();
      "top_copy_acquire": drop_test_run();
      "top_copy_relock":  drop_test_run();
      "top_noisy_hold":   drop_test_run();
      "top_resets":  resets();
      "top_regs":    regs_test();
      "top_long":    long_run();
      "top_erasure": erasure();
      "top_erase_cols": erase_cols_run();
      "top_two_rows": two_rows();
      "top_tables":  tables_run();
      "top_latency": latency();
      "ber":         ber_run();
      default: env.fail($sformatf("unknown test %0s", name));
    endcase
    env.report_end();
  endtask

  // Common pieces

  function imt_block_spec spec(real sigma = 0.0);
    imt_block_spec s;
    s = new();
    s.payload = imt_block_spec::random_payload();
    s.align = env.regs.align;
    s.sigma = sigma;
    return s;
  endfunction

  function void add_blocks(imt_stream st, int count, real sigma = 0.0);
    for (int i = 0; i < count; i++) void'(st.add_block(spec(sigma)));
  endfunction

  task play(imt_stream st, int delay = 3);
    if (st.entry_valid.size() == 0) st.pack();
    foreach (st.blocks[i]) env.add_source_payload(st.blocks[i].payload);
    env.rxd.play(st, env.cycle + delay);
  endtask

  // Wait for the stream to end and every expected block to stream out
  task drain(int extra = 40);
    while (!env.rxd.finished()) env.wait_cycles(16);
    env.wait_cycles(420);
    while (env.rx.outputs.size() > 0) env.wait_cycles(16);
    env.wait_cycles(extra);
  endtask

  task require(string point, int minimum = 1);
    int seen;
    seen = imt_cover::count(point);
    $display("cover %0s: %0d", point, seen);
    if (seen < minimum) env.fail($sformatf("cover point %0s hit %0d times, needs %0d", point, seen, minimum));
  endtask

  // Model-only runs have no transmitter, so the clean stream must decode clean in the model
  task check_model_clean();
    if (model_only && env.blocks_clean != env.blocks_out)
      env.fail($sformatf("model: %0d of %0d clean-channel blocks not clean", env.blocks_out - env.blocks_clean, env.blocks_out));
  endtask

  task require_blocks(int minimum);
    if (env.blocks_out < minimum) env.fail($sformatf("%0d blocks out, needs %0d", env.blocks_out, minimum));
  endtask

  task require_latency();
    if (env.blocks_out > 0 && (env.latency_min != IMT_L_REL || env.latency_max != IMT_L_REL))
      env.fail($sformatf("latency from last bit %0d..%0d, expected %0d", env.latency_min, env.latency_max, IMT_L_REL));
  endtask

  task progress(string what);
    $display("cycle %0d: %0s (blocks out %0d, errors %0d)", env.cycle, what, env.blocks_out, env.errors);
  endtask

  task write(bit [11:0] address, bit [31:0] data);
    env.apb.write(address, data);
  endtask

  function bit [31:0] framer_value(int threshold, int lock_count, int unlock_count, int fail_limit,
                                   int fail_dist = 4);
    return {5'd0, 7'(fail_dist), 4'(fail_limit), 4'(unlock_count), 4'(lock_count), 2'd0, 6'(threshold)};
  endfunction

  function bit [31:0] cond_value(int gain, int floor_value, int erase_limit);
    return {1'b0, 15'(erase_limit), 4'd0, 4'(floor_value), 3'd0, 5'(gain)};
  endfunction

  // Random non-default tables and gain
  task random_tables();
    for (int i = 0; i < 16; i++)
      if ($urandom_range(0, 3) == 0) write(12'h100 + 4 * i, {19'd0, 5'($urandom_range(8, 24)), 3'd0, 5'($urandom_range(4, 31))});
    for (int m = 0; m < 5; m++) begin
      if ($urandom_range(0, 1)) write(12'h140 + 4 * m, $urandom_range(4, 16));
      if ($urandom_range(0, 1)) write(12'h160 + 4 * m, $urandom_range(4, 24));
    end
  endtask

  // Tests

  task smoke();
    env.src.enabled = 1;
    env.rxd.loopback = 1;
    progress("loopback on a clean channel");
    while (env.blocks_out < 5) env.wait_cycles(64);
    env.src.enabled = 0;
    env.wait_cycles(200);
    require_latency();
    if (env.blocks_clean != env.blocks_out) env.fail("a clean-channel block was not clean");
    require("clean", 5);
    env.check_counters();
  endtask

  task noisy();
    imt_stream st;
    real ebn0;
    if (!$value$plusargs("ebn0=%f", ebn0)) ebn0 = 5.5;
    st = new();
    st.add_noise($urandom_range(0, 159));
    add_blocks(st, 36, imt_channel::sigma_of(ebn0));
    progress($sformatf("36 blocks at Eb/N0 %0.2f dB", ebn0));
    play(st);
    drain();
    require_blocks(30);
    require("corrected", 30);
    require_latency();
    env.check_counters();
  endtask

  task long_run();
    int blocks;
    int setting;
    int framed;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2000;
    if (!$value$plusargs("settings=%d", setting)) setting = 0;
    env.match_sent = 1;
    env.rx.decode_enable = 0;
    env.watchdog = 120 * blocks + 20000;
    case (setting)
      1: begin
        random_tables();
        write(12'h014, cond_value(12, 1, 2048));
      end
      2: write(12'h004, 0);
      3: write(12'h010, framer_value(8, 1, 1, 0));
      4: write(12'h010, framer_value(4, 15, 15, 15));
      default: ;
    endcase
    progress($sformatf("%0d blocks at full rate, settings %0d", blocks, setting));
    env.src.enabled = 1;
    env.rxd.loopback = 1;
    while (env.blocks_out < blocks) begin
      env.wait_cycles(1024);
      if (env.cycle % 20480 < 1024) progress("running");
    end

    // Keep the line running until every block framed so far has come out
    framed = env.rx.framed;
    while (env.blocks_out < framed) env.wait_cycles(16);
    $display("long: %0d blocks framed, %0d released, %0d matched to consecutive transmitted blocks",
             framed, env.blocks_out, env.blocks_matched);
    if (env.blocks_out != framed) env.fail($sformatf("%0d blocks framed but %0d released", framed, env.blocks_out));
    if (env.blocks_matched != env.blocks_out) env.fail("an output block does not match its transmitted block");
    if (env.blocks_clean != env.blocks_out) env.fail("a clean-channel block was not clean");
    if (env.tx.underruns != 0) env.fail("the full-rate source underran");
    if (env.tx.checked_blocks < env.blocks_out) env.fail("fewer coded blocks checked than blocks released");
    require_blocks(blocks);
    require_latency();
  endtask

  task ber_run();
    int blocks;
    int millidb;
    int framed;
    real ebn0;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 200;
    if (!$value$plusargs("ebn0_mdb=%d", millidb)) millidb = 4000;
    ebn0 = millidb / 1000.0;
    env.measure_ber = 1;
    env.ber_limit = blocks;
    env.rx.decode_enable = 0;
    env.watchdog = 120 * blocks + 20000;

    // Send the transmit line through BPSK and AWGN at the float model's rate and LLR scale, default registers
    env.rxd.sigma = imt_channel::sigma_at_rate(ebn0, 14336.0 / 16384.0);
    env.rxd.llr_quantize = 1;
    env.rxd.loopback = 1;
    env.src.enabled = 1;
    progress($sformatf("%0d blocks at Eb/N0 %0.3f dB, sigma %0.4f", blocks, ebn0, env.rxd.sigma));
    while (env.ber_blocks < blocks) begin
      env.wait_cycles(1024);
      if (env.cycle % 4096 < 1024)
        progress($sformatf("%0d blocks measured, %0d bit errors", env.ber_blocks, env.ber_bit_errors));
    end

    // Keep the line running until every block framed so far has come out
    framed = env.rx.framed;
    while (env.blocks_out < framed) env.wait_cycles(16);
    if (env.blocks_matched != env.blocks_out)
      env.fail($sformatf("%0d of %0d output blocks not matched to consecutive transmitted blocks",
                         env.blocks_out - env.blocks_matched, env.blocks_out));
    if (env.blocks_out != framed) env.fail($sformatf("%0d blocks framed but %0d released", framed, env.blocks_out));
    require_latency();
    expect_steady_lock();
    $display("ber: %0d blocks framed, %0d released, %0d clean blocks with payload errors", framed, env.blocks_out,
             env.ber_clean_with_errors);
    $display("ber: ebn0_db %0.3f blocks %0d bit_errors %0d bits %0d", ebn0, env.ber_blocks, env.ber_bit_errors,
             longint'(env.ber_blocks) * 14336);
  endtask

  // Noisy blocks on the true phase, started at a random lane. A copy of the alignment word in every block gives each
  // block a rival, which the quality drop needs.
  task noisy_stream(int blocks, real ebn0, bit copy = 0);
    imt_stream st;
    int row;
    int column;
    st = new();
    st.add_noise($urandom_range(0, 159));
    row = $urandom_range(1, 119);
    column = $urandom_range(0, 56);
    for (int i = 0; i < blocks; i++) begin
      imt_block_spec s;
      s = spec(imt_channel::sigma_of(ebn0));
      if (copy) s.add_false_marker(row, column);
      void'(st.add_block(s));
    end
    if (copy) progress($sformatf("%0d blocks at Eb/N0 %0.2f dB, alignment word copied to row %0d column %0d", blocks, ebn0,
                                 row, column));
    else progress($sformatf("%0d blocks at Eb/N0 %0.2f dB", blocks, ebn0));
    play(st);
    drain();
  endtask

  task restart_receiver(bit [31:0] framer);
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    write(12'h010, framer);
    write(12'h024, 32'h2);
  endtask

  // A small FAIL_DIST drops the true phase on blocks whose decoded alignment field has errors
  task fail_dist_run();
    int drops;
    progress("FAIL_DIST 0, FAIL_LIMIT 1");
    restart_receiver(framer_value(8, 3, 5, 1, 0));
    noisy_stream(24, 3.75, 1);
    drops = imt_cover::count("quality_drop");
    require("quality_drop");

    progress("FAIL_DIST 2, FAIL_LIMIT 2");
    restart_receiver(framer_value(8, 3, 5, 2, 2));
    noisy_stream(24, 3.5, 1);
    $display("fail_dist: %0d drops at FAIL_DIST 0, %0d at FAIL_DIST 2", drops, imt_cover::count("quality_drop") - drops);
    require("quality_drop", drops + 1);

    // Send fields 1 and 2 bits off on clean blocks, so the point does not rest on the noise draw
    progress("FAIL_DIST 2 with alignment fields 1 and 2 bits off");
    restart_receiver(framer_value(8, 3, 5, 2, 2));
    drops = imt_cover::count("quality_drop");
    near_field_stream(8, 1);
    if (imt_cover::count("quality_drop") != drops)
      env.fail($sformatf("%0d drops on fields within FAIL_DIST", imt_cover::count("quality_drop") - drops));
    require("quality_within_dist");

    // Fields 3 bits off on correctable blocks are counted by their distance alone
    progress("FAIL_DIST 2 with alignment fields 3 bits off");
    restart_receiver(framer_value(8, 3, 5, 2, 2));
    drops = imt_cover::count("quality_drop");
    near_field_stream(4, 3);
    if (imt_cover::count("quality_drop") == drops) env.fail("no drop on fields 3 bits off at FAIL_DIST 2");
    require("quality_count_far");
    require_latency();
    env.check_counters();
  endtask

  // Clean blocks after a locking run, each with its alignment field 1 or 2 bits off the word, or exactly
  // least_off bits off when that is above 1. A copy of the word at one place in every block gives each block a rival.
  task near_field_stream(int blocks, int least_off);
    imt_stream st;
    imt_block_spec s;
    int row;
    int column;
    int off;
    st = new();
    st.add_noise($urandom_range(0, 159));
    row = $urandom_range(1, 119);
    column = $urandom_range(0, 56);
    for (int i = 0; i < blocks + 6; i++) begin
      s = spec();
      s.add_false_marker(row, column);
      off = (i < 4 || i >= blocks + 4) ? 0 : (least_off > 1) ? least_off : 1 + i % 2;
      while ($countones(s.align ^ env.regs.align) < off) begin
        int position;
        position = $urandom_range(0, 63);
        s.align[position] = !s.align[position];
      end
      void'(st.add_block(s));
    end
    play(st);
    drain();
  endtask

  // FAIL_LIMIT 0 keeps the lock on noisy blocks and on a wrong phase
  task fail_off_run();
    int rises;
    int falls;
    int align_errors;
    progress("FAIL_LIMIT 0 with FAIL_DIST 0 on noisy blocks");
    restart_receiver(framer_value(8, 3, 5, 0, 0));
    rises = env.lock_rises;
    falls = env.lock_falls;
    noisy_stream(24, 3.5, 1);
    require("quality_count");
    expect_steady_lock(rises, falls);

    progress("FAIL_LIMIT 0 on an all-zero payload framed at a wrong phase");
    restart_receiver(framer_value(8, 3, 5, 0));
    rises = env.lock_rises;
    falls = env.lock_falls;
    align_errors = imt_cover::count("align_error");
    begin
      imt_stream st;
      st = new();
      for (int i = 0; i < 12; i++) begin
        imt_block_spec s;
        s = spec();
        s.payload = 0;
        s.scale = 15;
        void'(st.add_block(s));
      end
      st.slip(0, -128 * 60);
      play(st);
      drain();
    end
    if (imt_cover::count("align_error") - align_errors < 6) env.fail("the wrong phase was not held");
    expect_steady_lock(rises, falls);
    require_latency();
  endtask

  // Quality drop with LOCK_COUNT 1 on an all-zero payload locked at its row 127 copy, whose next marker is row 0 of
  // the following block. The block framed at the lock has no rival, so the second block is the first one counted.
  // The drop falls after the word that lies offset words past the start of wrong-phase block 5, which is accepted
  // lead cycles before R and followed by hold idle cycles.
  task relock_case(int prefix, int offset, int lead, int hold);
    imt_stream st;
    int counted_end_word;
    int fifth_start;
    int drop_word;
    int arriving_start;
    int candidate;
    int new_start;
    int gap;
    int drops;
    int history;
    bit in_history;
    bit framed;
    restart_receiver(framer_value(8, 1, 5, 1));
    st = new();
    st.add_noise(prefix);
    for (int i = 0; i < 10; i++) begin
      imt_block_spec s;
      s = spec();
      s.payload = 0;
      s.scale = 15;
      void'(st.add_block(s));
    end
    st.slip(prefix, -128 * 127);

    // Place the drop with one gap after the last word of the first counted block
    counted_end_word = (prefix + 2 * 16384 - 1) / 160;
    fifth_start = prefix + 5 * 16384;
    drop_word = fifth_start / 160 + offset;
    arriving_start = (offset >= 0) ? fifth_start : fifth_start - 16384;
    candidate = arriving_start + 128;
    new_start = candidate + 16384;
    in_history = (candidate + 63) / 160 <= drop_word;
    gap = counted_end_word + IMT_L_REL - lead - drop_word;
    if (gap < 0 || hold < lead) begin
      env.fail($sformatf("relock case prefix %0d offset %0d: the drop cannot be placed", prefix, offset));
      return;
    end
    st.gap_before[counted_end_word + 20] = gap;
    if (hold > 0) st.gap_before[drop_word + 1] = hold;
    st.pack();
    progress($sformatf("relock: prefix %0d, drop after word %0d (%0d before R, %0d idle), block 5 at lane %0d of word %0d, candidate %0s, next block at lane %0d of word %0d",
                       prefix, drop_word, lead, hold, fifth_start % 160, fifth_start / 160,
                       in_history ? "evaluated" : "not yet evaluated", new_start % 160, new_start / 160));
    drops = imt_cover::count("quality_drop");
    history = imt_cover::count("quality_drop_candidate_in_history");
    env.released.delete();
    env.released_agrees.delete();
    play(st);
    drain();

    // The model must drop after the planned word, relock on the next marker and frame the block after it
    if (imt_cover::count("quality_drop") != drops + 1)
      env.fail($sformatf("prefix %0d: %0d quality drops, expected 1", prefix, imt_cover::count("quality_drop") - drops));
    else if (env.rx.drop_words != drop_word + 1)
      env.fail($sformatf("prefix %0d: drop after %0d words, planned after %0d", prefix, env.rx.drop_words, drop_word + 1));
    if (imt_cover::count("quality_drop_candidate_in_history") - history != in_history)
      env.fail($sformatf("prefix %0d: the model did not take the candidate as planned", prefix));
    framed = 0;
    foreach (env.released[i]) if (env.released[i].start == new_start && env.released[i].clean) framed = 1;
    if (!framed) env.fail($sformatf("prefix %0d: the model framed no clean block at %0d", prefix, new_start));
  endtask

  task relock_run();
    int prefixes [$];
    // Block 4 ends at lanes 159, 0, 15, 30, 31, 60, 120 and 140 of the word after the drop
    prefixes = '{0, 1, 16, 31, 32, 61, 121, 141};
    foreach (prefixes[i]) relock_case(prefixes[i], -1, 0, 0);
    relock_case(1, -1, 2, 2);
    relock_case(31, -1, 0, 3);
    relock_case(0, -1, 1, 4);

    // Block 5 starts at lanes 96, 97, 120, 159 and 50 of the last word before the drop, or one or two words earlier
    prefixes = '{96, 97, 120, 159, 50};
    foreach (prefixes[i]) relock_case(prefixes[i], 0, 0, 0);
    for (int i = 1; i < 5; i++) relock_case(prefixes[i], 1, 0, 0);
    relock_case(120, 2, 0, 0);
    relock_case(159, 2, 0, 0);
    relock_case(97, 1, 2, 2);
    require("quality_drop_candidate_in_history", 11);
    require("lock_inside_previous_block", 11);
    require_latency();
    env.check_counters();
  endtask

  // The true phase is never left: one rise of rx_lock, no fall, no lock-loss event or flag
  task expect_steady_lock(int rises = 0, int falls = 0);
    bit [31:0] value;
    rises = env.lock_rises - rises;
    falls = env.lock_falls - falls;
    $display("lock: %0d rises, %0d falls of rx_lock, %0d lock-lost blocks", rises, falls,
             imt_cover::count("lock_lost_block"));
    if (!model_only && (rises != 1 || falls != 0))
      env.fail($sformatf("rx_lock rose %0d times and fell %0d times, expected one rise and no fall", rises, falls));
    if (imt_cover::count("quality_drop") != 0 || imt_cover::count("lock_lost_by_misses") != 0 ||
        imt_cover::count("lock_lost_block") != 0)
      env.fail("the model lost the lock");
    write(12'h024, 32'h1);
    env.wait_cycles(12);
    env.apb.read(12'h040 + 4 * IMT_CNT_LOCK_LOSS, value);
    if (value != 0) env.fail($sformatf("LOCK_LOSS counted %0d losses of lock", value));
    env.apb.read(12'h01C, value);
    if (value[IMT_IRQ_LOCK_LOST]) env.fail("the lock-lost interrupt bit is set");
  endtask

  // Erase flag of every position of a block from the packed stream
  function void block_erase_flags(imt_stream st, int start, ref bit flags [16384]);
    for (int k = 0; k < 16384; k++) begin
      int p;
      p = start + k;
      flags[k] = st.entry_erase[st.word_entry[p / 160]][(p % 160) / 20];
    end
  endfunction

  // One burst per clean block, every block out with its sent payload and flagged by ERASE_LIMIT and the column rule
  task erasure();
    // Longest burst whose 20-lane groups stay within ERASE_LIMIT at any alignment
    localparam int SHORT_MAX = (ERASE_LIMIT_RESET / 20 > 1) ? 20 * (ERASE_LIMIT_RESET / 20) - 19 : 1;
    localparam int LONG_MIN = (ERASE_LIMIT_RESET < 256) ? ERASE_LIMIT_RESET + 1 : 256;
    imt_stream st;
    int block_of [int];
    bit lead_blocks [int];
    int erased [int];
    bit expect_low [int];
    int expect_clean_count;
    int expect_low_count;
    int index;
    env.keep_seen = 1;
    st = new();
    st.add_noise($urandom_range(0, 159));

    // Lock on three blocks without erasures, so that a burst over a marker cannot delay the lock
    for (int i = 0; i < 3; i++) lead_blocks[st.add_block(spec())] = 1;
    for (int i = 0; i < 24; i++) begin
      imt_block_spec s;
      int start;
      int length;
      int lowest;
      int highest;
      int first;
      s = spec();
      start = st.llr.size();

      // Draw lengths that stay within ERASE_LIMIT, lengths past it and free ones in turn, so both classes occur
      case (i % 3)
        0: length = $urandom_range(1, SHORT_MAX);
        1: length = $urandom_range(LONG_MIN, 256);
        default: length = $urandom_range(1, 256);
      endcase

      // Keep the burst's 20-lane groups inside its block, at either edge now and then
      lowest = (start + 19) / 20 * 20 - start;
      highest = (start + 16384) / 20 * 20 - 1 - start;
      case ($urandom_range(0, 3))
        0: first = lowest;
        1: first = highest - length + 1;
        default: first = $urandom_range(lowest, highest - length + 1);
      endcase
      s.erase_first.push_back(first);
      s.erase_length.push_back(length);
      block_of[st.add_block(s)] = i;
    end
    st.pack();

    // Count each block's erased positions and erasure-full columns from its flags, which must form one run
    foreach (block_of[start]) begin
      bit flags [16384];
      imt_erase_count counted;
      block_erase_flags(st, start, flags);
      counted = count_erasures(flags);
      erased[start] = counted.erased;
      if (counted.erased == 0 || counted.last - counted.first + 1 != counted.erased)
        env.fail($sformatf("burst block %0d at %0d: %0d erased positions in %0d..%0d, not one run", block_of[start],
                           start, counted.erased, counted.first, counted.last));
      expect_low[start] = counted.erased > ERASE_LIMIT_RESET || counted.column_rule;
      if (expect_low[start]) expect_low_count++;
      else expect_clean_count++;
    end
    progress($sformatf("24 clean blocks with one burst each, %0d expected clean, %0d low-confidence (ERASE_LIMIT %0d)",
                       expect_clean_count, expect_low_count, ERASE_LIMIT_RESET));
    play(st);
    drain();

    // Check every burst block against the sent payload and the low-confidence rules
    index = 0;
    foreach (env.seen[i]) begin
      imt_seen_block released;
      imt_block_spec sent;
      int start;
      bit clean;
      bit low_confidence;
      released = env.seen[i];
      start = released.block.start;
      if (lead_blocks.exists(start)) begin
        if (!released.status[IMT_ST_CLEAN]) env.fail($sformatf("lead block at %0d not clean", start));
        continue;
      end
      if (!block_of.exists(start)) begin
        env.fail($sformatf("block %0d framed at %0d, where no burst block was sent", released.block.seq, start));
        continue;
      end
      sent = st.blocks[3 + block_of[start]];
      clean = released.status[IMT_ST_CLEAN];
      low_confidence = released.status[IMT_ST_LOW_CONF];
      $display("burst block %0d at %0d: %0d erased positions, status 0x%08h, %0d payload bits off the sent block",
               block_of[start], start, erased[start], released.status, $countones(released.payload ^ sent.payload));
      if (released.payload != sent.payload)
        env.fail($sformatf("burst block %0d at %0d: %0d payload bits differ from the sent block", block_of[start],
                           start, $countones(released.payload ^ sent.payload)));
      if (!expect_low[start]) begin
        if (!clean)
          env.fail($sformatf("burst block %0d at %0d: %0d erased positions in one run, not clean (status 0x%08h)",
                             block_of[start], start, erased[start], released.status));
        else imt_cover::hit("erasure_short_run_clean");
      end else begin
        if (clean || !low_confidence)
          env.fail($sformatf("burst block %0d at %0d: %0d erased positions in one run, expected low-confidence and not clean (status 0x%08h)",
                             block_of[start], start, erased[start], released.status));
        else imt_cover::hit("erasure_long_run_flagged");
      end
      index++;
    end
    if (index != 24) env.fail($sformatf("%0d of 24 burst blocks came out", index));
    $display("erasure: %0d blocks expected clean, %0d low-confidence, %0d out", expect_clean_count, expect_low_count, index);
    require("erase_flags", 20);
    require("erasure_short_run_clean", 6);
    require("erasure_long_run_flagged", 6);
    require_latency();
  endtask

  // Read a recorded block: position, input LLR code, erase flag and sent bit on each line
  function bit read_recorded(string path, ref bit [4:0] llr [16384], ref bit erase [16384], ref bit sent [16384]);
    int handle;
    int count;
    string line;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      env.fail($sformatf("cannot open %0s", path));
      return 0;
    end
    count = 0;
    while ($fgets(line, handle) > 0) begin
      int position;
      int code;
      int flag;
      int value;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if ($sscanf(line, "%d %d %d %d", position, code, flag, value) != 4 || position != count || count >= 16384 ||
          code < -16 || code > 15 || flag < 0 || flag > 1 || value < 0 || value > 1) begin
        env.fail($sformatf("%0s: cannot read line %0d: %0s", path, count, line));
        $fclose(handle);
        return 0;
      end
      llr[count] = code[4:0];
      erase[count] = flag;
      sent[count] = value;
      count++;
    end
    $fclose(handle);
    if (count != 16384) begin
      env.fail($sformatf("%0s holds %0d positions, not 16384", path, count));
      return 0;
    end
    return 1;
  endfunction

  // Replay the recorded block whose erased rows let the decoder reach a weight-16 neighbour
  task two_rows();
    string path;
    bit [4:0] llr [16384];
    bit erase [16384];
    bit sent [16384];
    bit [14399:0] info;
    bit [127:0] rows [128];
    imt_erase_count counted;
    imt_stream st;
    imt_block_spec recorded;
    int prefix;
    int start;
    int total;
    int mean;
    bit expect_low;
    bit found;
    if (!$value$plusargs("block=%s", path)) path = "dv/tests/cases/two_rows_block.txt";
    if (!read_recorded(path, llr, erase, sent)) return;

    // Rebuild the information bits from the sent block and check the block is their codeword
    for (int r = 0; r < 120; r++) for (int c = 0; c < 120; c++) info[120 * r + c] = sent[128 * r + c];
    imt_code::encode_block(info, rows);
    for (int k = 0; k < 16384; k++)
      if (rows[k / 128][k % 128] != sent[k]) begin
        env.fail($sformatf("the sent bits of the recorded block are not a codeword (position %0d)", k));
        return;
      end
    if (info[63:0] != env.regs.align) begin
      env.fail($sformatf("the recorded block carries alignment word 0x%016h", info[63:0]));
      return;
    end

    // Count erased positions, erasure-full columns and the conditioned mean at the reset GAIN of 8
    counted = count_erasures(erase);
    total = 0;
    for (int k = 0; k < 16384; k++) begin
      int code;
      int magnitude;
      code = $signed(llr[k]);
      if (code < -15) code = -15;
      magnitude = (((code < 0) ? -code : code) * 8 + 4) >> 3;
      if (magnitude > 15) magnitude = 15;
      if (!erase[k]) total += magnitude;
    end
    mean = total >> 14;
    expect_low = mean < 1 || counted.erased > ERASE_LIMIT_RESET || counted.column_rule;
    $display("recorded block: %0d erased positions, %0d columns with %0d or more, mean %0d, %0s", counted.erased,
             counted.full_columns, IMT_ERASE_COL_DEPTH, mean, expect_low ? "low-confidence" : "confident");

    // Frame four clean blocks, the recorded one where its erased groups match the flag groups, and three more
    st = new();
    prefix = (counted.first >= 0) ? (20 * $urandom_range(0, 7) + 20 - (4 * 16384 + counted.first) % 20) % 160 : 0;
    st.add_noise(prefix);
    add_blocks(st, 4);
    start = st.llr.size();
    for (int k = 0; k < 16384; k++) begin
      st.llr.push_back(llr[k]);
      st.erase.push_back(erase[k]);
    end
    recorded = spec();
    recorded.payload = info[14399:64];
    st.block_start.push_back(start);
    st.blocks.push_back(recorded);
    add_blocks(st, 3);
    st.pack();
    for (int k = 0; k < 16384; k++) begin
      int p;
      p = start + k;
      if (st.entry_erase[st.word_entry[p / 160]][(p % 160) / 20] != erase[k]) begin
        env.fail($sformatf("the erase flags cannot carry the recorded erasures at position %0d from lane %0d", k,
                           start % 160));
        return;
      end
    end
    env.keep_seen = 1;
    progress($sformatf("recorded block at %0d (lane %0d) between clean blocks", start, start % 160));
    play(st);
    drain();

    // Check the recorded block by the rules and every other block against its sent payload
    found = 0;
    foreach (env.seen[i]) begin
      imt_seen_block released;
      bit clean;
      bit low_confidence;
      int off;
      released = env.seen[i];
      clean = released.status[IMT_ST_CLEAN];
      low_confidence = released.status[IMT_ST_LOW_CONF];
      if (released.block.start != start) begin
        if (!clean) env.fail($sformatf("clean block at %0d: status 0x%08h", released.block.start, released.status));
        continue;
      end
      found = 1;
      off = $countones(released.payload ^ recorded.payload);
      $display("recorded block out: status 0x%08h, model 0x%08h, %0d payload bits off the sent block", released.status,
               released.block.status, off);
      if (low_confidence != expect_low)
        env.fail($sformatf("recorded block: low_confidence %0d, expected %0d", low_confidence, expect_low));
      if (clean && (expect_low || off != 0))
        env.fail($sformatf("recorded block reported clean with %0d payload bits off the sent block", off));
      if (low_confidence && !clean) imt_cover::hit("recorded_block_flagged");
    end
    if (!found) env.fail($sformatf("the recorded block at %0d never came out", start));
    require("recorded_block_flagged");
    require_blocks(6);
    require_latency();
    env.check_counters();
  endtask

  task latency();
    for (int run = 0; run < 3; run++) begin
      imt_stream st;
      st = new();
      st.add_noise($urandom_range(0, 159) + 160 * run);
      add_blocks(st, 8);
      progress($sformatf("gap-free stream %0d", run));
      play(st);
      drain();
      fork
        env.reset_pulse(1, 3);
      join
      env.wait_cycles(6);
    end
    $display("latency: from last bit %0d..%0d cycles, from first bit %0d..%0d cycles", env.latency_min, env.latency_max,
             env.first_min, env.first_max);
    require_latency();
    if (env.first_max > 480) env.fail($sformatf("first-bit latency %0d above 480", env.first_max));
    require_blocks(12);
  endtask

  // Stream with a slip after block k, optionally with events at the fifth miss
  function int slip_after(imt_stream st, int k, int lanes);
    int position;
    position = st.block_start[k] + 8000;
    st.slip(position, lanes);
    return position;
  endfunction

  task corners();
    imt_stream st;
    imt_block_spec s;
    int lock_grid;
    int miss_word;
    int entry;
    int at;
    st = new();
    st.add_noise(37);

    // Copy of the alignment word in the payload during acquisition
    s = spec();
    s.add_false_marker(5, 20);
    void'(st.add_block(s));
    s = spec();
    s.add_false_marker(77, 3);
    void'(st.add_block(s));
    add_blocks(st, 5);

    // Start after the first true marker so that the copy is found first
    st.slip(0, -137);

    // Tied reliabilities and the most negative code
    for (int i = 0; i < 3; i++) begin
      s = spec();
      void'(st.add_block(s));
      for (int r = 0; r < 128; r += 3) begin
        int base;
        base = st.block_start[st.block_start.size()-1] + 128 * r;
        for (int t = 0; t < 6; t++) begin
          int c;
          bit bitv;
          c = (r * 7 + t * 19) % 128;
          bitv = st.llr[base + c][4];
          st.llr[base + c] = (t < 2) ? (bitv ? 5'd1 : 5'h1f) : (bitv ? 5'h1f : 5'd1);
        end
        st.llr[base + (r * 5) % 128] = st.llr[base + (r * 5) % 128][4] ? 5'b10000 : 5'd15;
        if (r % 9 == 0) st.llr[base + (r * 11 + 3) % 128] = st.llr[base + (r * 11 + 3) % 128][4] ? 5'd2 : 5'b10000;
      end
    end
    add_blocks(st, 2);

    // Lock lost mid-block, regained at a new offset; the fifth miss meets an erasure and a table write
    lock_grid = st.block_start[st.block_start.size()-1];
    void'(slip_after(st, st.block_start.size() - 1, -53));
    add_blocks(st, 9);
    miss_word = (lock_grid + 5 * 16384 + 63) / 160;
    for (int i = 0; i < 160; i++) st.erase[160 * miss_word + i] = (i < 40);
    st.pack();
    entry = st.entry_of(160 * miss_word);
    play(st, 3);
    at = env.rxd.entry_cycle(entry);
    progress($sformatf("table write, erasure and fifth miss at cycle %0d", at));
    void'(env.apb.post(1, 12'h104, {19'd0, 5'd12, 3'd0, 5'd20}, at));
    drain();
    require("lock", 2);
    require("lock_lost_by_misses");
    require("tie_least_reliable");
    require("llr_most_negative");
    require("verify_miss");
    require("erase_flags");
    if (env.apb.late != 0) env.fail("a timed register write missed its cycle");
    require_latency();
    env.check_counters();
  endtask

  task review();
    imt_stream st;
    imt_block_spec s;
    imt_apb_request first_access;
    int start;
    bit [31:0] value;

    // Raise ERASE_LIMIT so that the DR4 block, whose erased groups cover about 1,000 positions, is judged on its
    // corrected count and not flagged low-confidence
    write(12'h014, cond_value(8, 1, 2048));
    st = new();
    st.add_noise(11);
    add_blocks(st, 4);

    // DR2: wholly erased, all-zero and over-limit erasure blocks
    s = spec();
    s.erase_all = 1;
    void'(st.add_block(s));
    s = spec();
    s.zero_llr = 1;
    void'(st.add_block(s));
    s = spec();
    s.erase_first.push_back(3000);
    s.erase_length.push_back(2400);
    void'(st.add_block(s));

    // DR4: an erase group over negative LLRs in a clean block
    s = spec();
    start = st.add_block(s);
    for (int i = 0; i < 128 * 8; i++) if (st.llr[start + 2000 + i][4]) st.erase[start + 2000 + i] = 1;
    add_blocks(st, 2);
    progress("DR2 and DR4 blocks");
    play(st);
    drain();

    // DR4: a gain that rounds small negatives to zero
    write(12'h014, cond_value(3, 1, 2048));
    st = new();
    st.add_noise(90);
    for (int i = 0; i < 6; i++) begin
      s = spec();
      s.scale = 6;
      start = st.add_block(s);
      for (int k = 0; k < 16384; k += 37) if (st.llr[start + k][4]) st.llr[start + k] = 5'h1f;
    end
    progress("DR4 gain 3 blocks");
    play(st);
    drain();
    write(12'h014, cond_value(8, 1, ERASE_LIMIT_RESET));

    // DR3: lock count 1 and 15, slip inside a block, new marker inside the lock-lost block
    for (int i = 0; i < 2; i++) begin
      int count;
      count = (i == 0) ? 1 : 15;
      env.reset_pulse(1, 3);
      env.wait_cycles(4);
      write(12'h010, framer_value(8, count, 1, 4));
      st = new();
      st.add_noise(21 + 50 * i);
      add_blocks(st, count + 3);
      void'(slip_after(st, st.block_start.size() - 1, 71));
      add_blocks(st, count + 4);
      progress($sformatf("DR3 lock count %0d", count));
      play(st);
      drain();
    end
    write(12'h010, framer_value(8, 3, 5, 4));
    require("lock_inside_previous_block");

    // DR5: presetn alone mid-block with non-default gain and tables
    random_tables();
    write(12'h014, cond_value(11, 1, 2048));
    write(12'h004, 0);
    st = new();
    st.add_noise(5);
    add_blocks(st, 8, imt_channel::sigma_of(5.5));
    play(st);
    env.wait_cycles(3 * 103 + 50);
    progress("DR5 presetn alone mid-block");
    env.reset_pulse(0, 4);
    env.wait_cycles(1);
    first_access = env.apb.post(0, 12'h014, 0, env.first_run_cycle(0));
    drain();
    if (!(first_access.done && first_access.done_cycle == first_access.at_cycle))
      env.fail($sformatf("the COND read timed for cycle %0d after presetn completed in cycle %0d",
                         first_access.at_cycle, first_access.done_cycle));

    // DR6: gap-free streams starting at several phases
    for (int i = 0; i < 3; i++) begin
      env.reset_pulse(1, 3);
      env.wait_cycles(4);
      st = new();
      st.add_noise($urandom_range(0, 159) + 160 * i);
      add_blocks(st, 7);
      progress($sformatf("DR6 phase %0d", i));
      play(st);
      drain();
    end
    require("low_confidence", 3);
    require("reset_apb_in_traffic");
    require_latency();
    env.check_counters();
  endtask

  // Play all-zero payload blocks from a starting row until two clean blocks arrive on the true phase
  task zero_payload_from(int row, int scale = 4, int scale_max = 0);
    imt_stream st;
    imt_block_spec s;
    int true_phase;
    int on_phase;
    int drops;
    int falls;
    int first_cycle;
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    falls = env.lock_falls;
    st = new();
    for (int i = 0; i < 48; i++) begin
      s = spec();
      s.payload = 0;
      s.scale = scale;
      s.scale_max = scale_max;
      void'(st.add_block(s));
    end
    st.slip(0, -128 * row);
    true_phase = st.block_start[1] % 16384;
    drops = imt_cover::count("quality_drop");
    first_cycle = env.cycle;
    env.released.delete();
    if (scale_max > scale) progress($sformatf("zero payload from row %0d, input magnitudes %0d to %0d", row, scale, scale_max));
    else progress($sformatf("zero payload from row %0d, input magnitude %0d", row, scale));
    play(st);

    // Count clean zero-payload blocks on the true phase in a row
    on_phase = 0;
    while (on_phase < 2 && !(env.rxd.finished() && env.rx.outputs.size() == 0)) begin
      env.wait_cycles(16);
      while (env.released.size() > 0) begin
        imt_rx_block b;
        bit agrees;
        b = env.released.pop_front();
        agrees = env.released_agrees.pop_front();
        if (agrees && b.clean && b.start % 16384 == true_phase && b.payload == 0) on_phase++;
        else on_phase = 0;
      end
    end
    drops = imt_cover::count("quality_drop") - drops;
    falls = env.lock_falls - falls;
    $display("row %0d: %0d quality drops, %0d falls of rx_lock, %0d clean blocks on the true phase after %0d cycles",
             row, drops, falls, on_phase, env.cycle - first_cycle);
    if (on_phase < 2) env.fail($sformatf("row %0d: no two clean blocks on the true phase in 48 blocks", row));
    if (drops > 3) env.fail($sformatf("row %0d: %0d quality drops, at most 3 expected", row, drops));
    if (!model_only && falls > 3) env.fail($sformatf("row %0d: rx_lock fell %0d times, at most 3 expected", row, falls));
    if (env.rx.state != imt_rx_model::LOCKED || env.rx.next_start % 16384 != true_phase)
      env.fail($sformatf("row %0d: the model is not locked on the true phase", row));
    if (!model_only && !vif.rx_lock) env.fail($sformatf("row %0d: rx_lock low at the end", row));

    // Stop the stream and let the released blocks finish
    env.rxd.playing = 0;
    while (env.rx.outputs.size() > 0) env.wait_cycles(16);
  endtask

  // All-zero payload from the start rows first..last, a share of the 128 for one job
  task zero_rows();
    string range;
    int first;
    int last;
    int scale;
    int scale_max;
    if (!$value$plusargs("rows=%s", range) || $sscanf(range, "%d:%d", first, last) != 2) begin
      env.fail($sformatf("%0s needs +rows=FIRST:LAST", name));
      return;
    end
    if (!$value$plusargs("zero_scale=%d", scale)) scale = (name == "top_zero_vary") ? 1 : 15;
    if (!$value$plusargs("zero_scale_max=%d", scale_max)) scale_max = (name == "top_zero_vary") ? 15 : 0;
    progress($sformatf("start rows %0d to %0d", first, last));
    for (int row = first; row <= last; row++) zero_payload_from(row, scale, scale_max);
    if (last > 0) require("quality_drop");
    if (last > 0 && scale_max > scale) require("quality_count_uncorrectable");
  endtask

  // All-zero payload at the testbench's clean input magnitude of 4, every ninth start row
  task zero_mag4();
    for (int row = 0; row < 128; row += 9) zero_payload_from(row);
    require("quality_drop");
  endtask

  task review2();
    imt_stream st;
    imt_block_spec s;
    // Alignment word programmed after the hunt began
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    st = new();
    st.add_noise(300);
    begin
      bit [63:0] word;
      word = {$urandom, $urandom};
      for (int i = 0; i < 8; i++) begin
        s = spec();
        s.align = word;
        void'(st.add_block(s));
      end
      play(st);
      env.wait_cycles(1);
      write(12'h008, word[31:0]);
      write(12'h00C, word[63:32]);
    end
    progress("alignment word written during the hunt");
    drain();

    // Transmit underrun and a late-starting source in loopback
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    env.rxd.loopback = 1;
    env.src.start_cycle = env.cycle + 700;
    env.src.enabled = 1;
    env.src.underrun_cycles[env.cycle + 2000] = 1;
    env.src.underrun_cycles[env.cycle + 3333] = 1;
    progress("late source and underruns in loopback");
    while (env.cycle < env.src.start_cycle + 4000) env.wait_cycles(64);
    env.src.enabled = 0;
    env.wait_cycles(800);
    if (env.tx.underruns == 0) env.fail("no transmit underrun was seen");
  endtask

  // Return after the closing edge of a cycle, with that cycle's port values in the monitor
  task wait_cycle_end(int target, output bit on_time);
    on_time = env.cycle < target;
    if (!on_time) begin
      env.fail($sformatf("cycle %0d: cycle %0d has already passed", env.cycle, target));
      return;
    end
    do @(negedge vif.clk); while (env.cycle < target);
  endtask

  // Time a register read to complete in the first cycle after presetn
  task first_access_apb();
    imt_apb_request access;
    env.reset_pulse(0, 3);
    env.wait_cycles(1);
    access = env.apb.post(0, IMT_REG_ID, 0, env.first_run_cycle(0));
    env.wait_cycles(8);
    if (access.done && access.done_cycle == access.at_cycle) imt_cover::hit("first_access_apb");
    else
      env.fail($sformatf("the register access timed for cycle %0d after presetn completed in cycle %0d",
                         access.at_cycle, access.done_cycle));
  endtask

  // Put erase flags on the last word ignored in a receive reset and on the first word taken after it
  task first_access_rx();
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [7:0] late_flags;
    bit [7:0] first_flags;
    bit [11:0] counter_address;
    bit on_time;
    int first;
    int counted;
    int expected;

    // Read ERASE_FLAGS before the reset
    counter_address = IMT_REG_CNT_BASE + 12'(4 * IMT_CNT_ERASE_FLAGS);
    env.apb.write(IMT_REG_CNT_CTRL, 32'h1);
    env.apb.read(counter_address, count_before);

    env.reset_pulse(1, 4);
    env.wait_cycles(1);
    first = env.first_run_cycle(1);

    // Use 3 and 5 flags, so the count tells which of the two words was taken
    late_flags = 8'h07 << $urandom_range(0, 5);
    first_flags = 8'h1F << $urandom_range(0, 3);
    env.rxd.erase_at[first - 1] = late_flags;
    env.rxd.erase_at[first] = first_flags;

    // Check both words reached the port
    wait_cycle_end(first - 1, on_time);
    if (on_time && !(vif.mon.rx_in_valid && vif.mon.rx_in_erase == late_flags))
      env.fail($sformatf("cycle %0d: the word with erase flags 0x%02h was not presented", first - 1, late_flags));
    wait_cycle_end(first, on_time);
    if (on_time && !(vif.mon.rx_in_valid && vif.mon.rx_in_erase == first_flags))
      env.fail($sformatf("cycle %0d: the word with erase flags 0x%02h was not presented", first, first_flags));
    env.rxd.erase_at.delete();

    // Read ERASE_FLAGS again well after both words
    env.wait_cycles(40);
    env.apb.write(IMT_REG_CNT_CTRL, 32'h1);
    env.apb.read(counter_address, count_after);
    counted = count_after - count_before;
    expected = $countones(first_flags);
    progress($sformatf("receive domain runs from cycle %0d, ERASE_FLAGS rose by %0d", first, counted));
    if (counted == expected) imt_cover::hit("first_access_rx");
    else
      env.fail($sformatf("ERASE_FLAGS rose by %0d, expected %0d from cycle %0d (flags 0x%02h) and none from cycle %0d (flags 0x%02h)",
                         counted, expected, first, first_flags, first - 1, late_flags));
  endtask

  // Check tx_in_ready low in the last cycle of a transmit reset and high in the first cycle after it
  task check_first_tx_slot(int first, output bit ready);
    bit on_time;
    ready = 0;
    wait_cycle_end(first - 1, on_time);
    if (on_time && vif.mon.tx_in_ready) env.fail($sformatf("cycle %0d: tx_in_ready high in transmit reset", first - 1));
    wait_cycle_end(first, on_time);
    if (!on_time) return;
    ready = vif.mon.tx_in_ready;
    if (!ready) env.fail($sformatf("cycle %0d: tx_in_ready low in the first cycle after the transmit reset", first));
  endtask

  // Offer word 0 in the first cycle after a transmit reset and follow it into the coded stream
  task first_access_tx();
    bit [159:0] offered;
    bit ready;
    int first;
    int checked;
    int bit_errors;

    env.reset_pulse(2, 5);
    env.wait_cycles(1);
    first = env.first_run_cycle(2);
    env.src.restart_cycle = first;
    check_first_tx_slot(first, ready);
    if (!ready) return;
    if (!(vif.mon.tx_in_valid && vif.mon.tx_in_sob)) begin
      env.fail($sformatf("cycle %0d: word 0 was not presented", first));
      return;
    end
    offered = vif.mon.tx_in_data;
    checked = env.tx.checked_blocks;
    bit_errors = env.tx.bit_errors;

    // Wait for block 0 to be compared with the line
    while (env.tx.checked_blocks == checked && env.cycle < first + 600) env.wait_cycles(1);
    progress($sformatf("transmit domain runs from cycle %0d, block 0 compared with the line", first));
    if (env.tx.checked_blocks == checked || !env.tx.by_index.exists(0)) begin
      env.fail($sformatf("block 0 after the transmit reset ending for cycle %0d was never compared", first));
      return;
    end
    if (!env.tx.by_index[0].whole || env.tx.by_index[0].payload[159:0] != offered)
      env.fail($sformatf("block 0 after the transmit reset does not start with the word taken in cycle %0d", first));
    else if (env.tx.bit_errors != bit_errors)
      env.fail($sformatf("block 0 after the transmit reset differs on the line from its word 0 taken in cycle %0d",
                         first));
    else imt_cover::hit("first_access_tx");
  endtask

  task resets();
    imt_apb_request align_write;
    bit ready;
    bit dropped;
    int holds;
    int blocks;
    int first;
    int checked;
    int bit_errors;
    // Each domain reset alone while the others carry traffic, with an access in the first cycle after it
    env.src.enabled = 1;
    env.rxd.loopback = 1;
    while (env.blocks_out < 3) env.wait_cycles(64);
    for (int d = 0; d < 3; d++) begin
      env.wait_cycles($urandom_range(0, 101));
      progress($sformatf("reset of domain %0d alone", d));
      case (d)
        0: first_access_apb();
        1: first_access_rx();
        default: first_access_tx();
      endcase
      while (env.blocks_out < 3 * (d + 2) + 3) env.wait_cycles(64);
    end

    // Reset the transmitter at source word 60, so that word 0 is held for about 60 slots
    while (env.src.word != 60) env.wait_cycles(1);
    progress("transmit reset with a held word and an alignment write");
    env.reset_pulse(2, 3);
    holds = env.tx.held;

    // Check the first word after the reset, which has no tx_in_sob, is taken and dropped
    env.wait_cycles(1);
    first = env.first_run_cycle(2);
    check_first_tx_slot(first, ready);
    dropped = ready && vif.mon.tx_in_valid && !vif.mon.tx_in_sob;
    if (ready && !dropped) env.fail($sformatf("cycle %0d: a word without tx_in_sob was not presented", first));
    checked = env.tx.checked_blocks;
    bit_errors = env.tx.bit_errors;
    while (env.tx.held == holds) env.wait_cycles(1);

    // Change the alignment word while the word is held, and wait for the receiver to relock on it
    align_write = env.apb.post(1, 12'h008, ~env.regs.align[31:0]);
    wait (align_write.done);
    progress($sformatf("word 0 held in cycle %0d, ALIGN_LO write completed in cycle %0d", env.tx.hold_cycle,
                       align_write.done_cycle));
    if (env.tx.held_word_waiting()) imt_cover::hit("align_write_in_hold");
    else env.fail("the alignment write did not land while the transmitter held a word");
    blocks = env.blocks_out;
    while (env.blocks_out < blocks + 14) env.wait_cycles(64);
    env.src.enabled = 0;
    env.wait_cycles(600);

    // Block 0 after that reset carries zeros in place of the dropped words
    if (dropped) begin
      if (env.tx.checked_blocks == checked) env.fail("no block was compared after the transmit reset");
      else if (env.tx.bit_errors == bit_errors) imt_cover::hit("first_access_tx_discard");
      else env.fail("the line differs from the model after the transmit reset that dropped its first word");
    end
    require("reset_apb_in_traffic");
    require("reset_rx_in_traffic");
    require("reset_tx_in_traffic");
    require("align_write_in_hold");
    require("first_access_apb");
    require("first_access_rx");
    require("first_access_tx");
    require("first_access_tx_discard");
    env.check_counters();
  endtask

  // Time a snapshot two cycles after a word with erase flags, which is one cycle after the next such word
  task erase_flags_delay();
    localparam int SNAPSHOT_DELAY = 2;
    imt_apb_request snapshot;
    bit [11:0] counter_address;
    bit [31:0] count_before;
    bit [31:0] count_held;
    bit [31:0] count_after;
    bit [7:0] first_flags;
    bit [7:0] second_flags;
    bit on_time;
    int percent;
    int at;

    // Stop the random flags and let those already sent reach the counter
    percent = env.rxd.erase_percent;
    env.rxd.erase_percent = 0;
    env.wait_cycles(40);
    counter_address = IMT_REG_CNT_BASE + 12'(4 * IMT_CNT_ERASE_FLAGS);
    env.apb.write(IMT_REG_CNT_CTRL, 32'h1);
    env.apb.read(counter_address, count_before);

    // Use 3 and 5 flags, so the count tells which of the two words the snapshot holds
    at = env.cycle + 8;
    first_flags = 8'h07 << $urandom_range(0, 5);
    second_flags = 8'h1F << $urandom_range(0, 3);
    env.rxd.erase_at[at] = first_flags;
    env.rxd.erase_at[at + 1] = second_flags;
    snapshot = env.apb.post(1, IMT_REG_CNT_CTRL, 32'h1, at + SNAPSHOT_DELAY);

    // Check both words reached the port
    wait_cycle_end(at, on_time);
    if (on_time && !(vif.mon.rx_in_valid && vif.mon.rx_in_erase == first_flags))
      env.fail($sformatf("cycle %0d: the word with erase flags 0x%02h was not presented", at, first_flags));
    wait_cycle_end(at + 1, on_time);
    if (on_time && !(vif.mon.rx_in_valid && vif.mon.rx_in_erase == second_flags))
      env.fail($sformatf("cycle %0d: the word with erase flags 0x%02h was not presented", at + 1, second_flags));
    env.rxd.erase_at.delete();
    wait (snapshot.done);
    if (snapshot.done_cycle != at + SNAPSHOT_DELAY)
      env.fail($sformatf("the snapshot timed for cycle %0d completed in cycle %0d", at + SNAPSHOT_DELAY,
                         snapshot.done_cycle));
    env.apb.read(counter_address, count_held);

    // Take a later snapshot, which holds both words
    env.wait_cycles(20);
    env.apb.write(IMT_REG_CNT_CTRL, 32'h1);
    env.apb.read(counter_address, count_after);
    progress($sformatf("erase flags in cycles %0d and %0d, ERASE_FLAGS rose by %0d in the snapshot of cycle %0d and by %0d later",
                       at, at + 1, count_held - count_before, snapshot.done_cycle, count_after - count_before));
    if (count_held - count_before != $countones(first_flags))
      env.fail($sformatf("the snapshot of cycle %0d holds %0d erase flags, expected the %0d of cycle %0d and none of cycle %0d",
                         snapshot.done_cycle, count_held - count_before, $countones(first_flags), at, at + 1));
    else if (count_after - count_before != $countones(first_flags) + $countones(second_flags))
      env.fail($sformatf("the later snapshot holds %0d erase flags, expected %0d", count_after - count_before,
                         $countones(first_flags) + $countones(second_flags)));
    else imt_cover::hit("erase_flags_snapshot_delay");
    env.rxd.erase_percent = percent;
  endtask

  task regs_test();
    bit [31:0] value;
    bit [11:0] addresses [$];
    // Reset values and access rules of every address, then a sweep of unmapped ones
    for (int a = 0; a < 12'h180; a += 4) addresses.push_back(a);
    for (int i = 0; i < 20; i++) addresses.push_back({$urandom_range(12'h18, 12'hFFF), 2'b00} & 12'hFFC);
    progress("reset values");
    foreach (addresses[i]) env.apb.read(addresses[i], value);
    progress("write then read back");
    foreach (addresses[i]) begin
      bit [31:0] data;
      if (addresses[i] == 12'h01C || addresses[i] == 12'h024) continue;
      data = $urandom;
      write(addresses[i], data);
      env.apb.read(addresses[i] | 12'($urandom_range(0, 3)), value);
    end
    progress("restore defaults with presetn");
    env.reset_pulse(0, 3);
    env.wait_cycles(3);

    // Traffic with events, masks and counter snapshots
    write(12'h020, 6'h3f);
    env.src.enabled = 1;
    env.src.underrun_cycles[env.cycle + 1500] = 1;
    env.rxd.loopback = 1;
    env.rxd.erase_percent = 3;
    while (env.blocks_out < 6) env.wait_cycles(64);
    env.check_counters();
    erase_flags_delay();
    write(12'h01C, 32'h3f);
    env.apb.read(12'h01C, value);
    write(12'h024, 32'h3);
    env.wait_cycles(12);
    env.check_counters();
    while (env.blocks_out < 10) env.wait_cycles(64);
    write(12'h020, 6'h05);
    env.check_counters();
    env.src.enabled = 0;
    env.wait_cycles(700);
    env.check_counters();
    require("counter_checked", 40);
    require("erase_flags_snapshot_delay");
  endtask

  task erase_cols_run();
    imt_erase_test erase_test;
    erase_test = new(this);
    erase_test.erase_cols();
  endtask

  task tables_run();
    imt_erase_test erase_test;
    erase_test = new(this);
    erase_test.tables();
  endtask

  task drop_test_run();
    imt_drop_test drop_test;
    drop_test = new(this);
    case (name)
      "top_copy_acquire": drop_test.copy_acquire();
      "top_copy_relock":  drop_test.copy_relock();
      default:            drop_test.noisy_hold();
    endcase
  endtask

  task random_run();
    imt_random_test random;
    int blocks;
    bit long_run;
    long_run = name == "top_random_long";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = long_run ? 300 : 40;
    random = new(this);
    random.run(blocks, long_run);
  endtask
endclass
