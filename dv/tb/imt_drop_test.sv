// Quality drop tests with alignment-word copies and noise

typedef class imt_test;

// Place of the payload copy and the block bit where the stream starts
class imt_copy_txn;
  rand int row;
  rand int column;
  rand int first_bit;
  rand int prefix;
  rand int spoiled_from;

  constraint place_c {
    row inside {[1:119]};
    column inside {[0:56]};
  }
  constraint start_c {
    first_bit inside {[1:15287]};
    first_bit < 128 * row + column;
  }
  constraint prefix_c { prefix inside {[0:159]}; }
  constraint spoil_c { spoiled_from inside {[4:6]}; }
endclass

class imt_drop_test;
  localparam int BLOCK = 16384;
  localparam int FAIL_LIMIT_RESET = 4;
  localparam int SPOILED = 5;
  localparam int SPOIL_FLIPS = 20;
  localparam int TRUE_BLOCKS_MIN = 5;

  imt_test test;
  imt_env  env;

  function new(imt_test test);
    this.test = test;
    env = test.env;
  endfunction

  // Random payload with the alignment word copied to row, column
  function imt_block_spec copy_spec(int row, int column, real sigma = 0.0);
    imt_block_spec s;
    s = test.spec(sigma);
    s.add_false_marker(row, column);
    return s;
  endfunction

  // Copy blocks at input magnitudes 4 to 15
  function void add_copy_blocks(imt_stream st, imt_copy_txn place, int count);
    for (int i = 0; i < count; i++) begin
      imt_block_spec s;
      s = copy_spec(place.row, place.column);
      s.scale_max = 15;
      void'(st.add_block(s));
    end
  endfunction

  function imt_copy_txn draw();
    imt_copy_txn place;
    place = new();
    if (!place.randomize()) env.fail("cannot draw a copy place");
    return place;
  endfunction

  task restart();
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    env.seen.delete();
  endtask

  // Check the blocks of one case: the copies' phase is left by one drop and the true phase gives the sent payloads
  task check_case(string label, imt_stream st, int copy_bit, int drops, int losses, int falls, int expected_falls);
    int true_phase;
    int copy_phase;
    int on_copy;
    int on_true;
    int last_copy;
    int sent_of [int];
    true_phase = st.block_start[1] % BLOCK;
    copy_phase = (st.block_start[1] + copy_bit) % BLOCK;
    foreach (st.block_start[i]) sent_of[st.block_start[i]] = i;
    drops = imt_cover::count("quality_drop") - drops;
    losses = imt_cover::count("lock_lost_by_misses") - losses;
    falls = env.lock_falls - falls;

    // Find the last block framed at the copies' phase
    last_copy = -1;
    foreach (env.seen[i]) if (env.seen[i].block.start % BLOCK == copy_phase) last_copy = i;
    foreach (env.seen[i]) begin
      imt_seen_block released;
      int start;
      released = env.seen[i];
      start = released.block.start;
      if (start % BLOCK == copy_phase) begin
        on_copy++;
        continue;
      end
      if (i < last_copy) continue;
      if (start % BLOCK != true_phase) begin
        env.fail($sformatf("%0s: block %0d framed at %0d, on neither phase after the copies", label,
                           released.block.seq, start));
        continue;
      end
      if (!released.status[IMT_ST_CLEAN] || released.status[IMT_ST_LOCK_LOST])
        env.fail($sformatf("%0s: block %0d at %0d on the true phase, status 0x%08h", label, released.block.seq, start,
                           released.status));
      else if (!sent_of.exists(start) || released.payload != st.blocks[sent_of[start]].payload)
        env.fail($sformatf("%0s: block %0d at %0d does not carry its sent payload", label, released.block.seq, start));
      else on_true++;
    end
    $display("%0s: %0d blocks on the copies' phase, %0d drops, %0d losses by misses, %0d falls of rx_lock, then %0d clean blocks on the true phase",
             label, on_copy, drops, losses, falls, on_true);
    if (on_copy == 0) env.fail($sformatf("%0s: no block framed at the copies' phase", label));
    if (drops != 1) env.fail($sformatf("%0s: %0d quality drops, expected 1", label, drops));
    if (!test.model_only && falls != expected_falls)
      env.fail($sformatf("%0s: rx_lock fell %0d times, expected %0d", label, falls, expected_falls));
    if (on_true < TRUE_BLOCKS_MIN)
      env.fail($sformatf("%0s: %0d clean blocks on the true phase after the copies, needs %0d", label, on_true,
                         TRUE_BLOCKS_MIN));
    if (env.rx.state != imt_rx_model::LOCKED || env.rx.next_start % BLOCK != true_phase)
      env.fail($sformatf("%0s: the model is not locked on the true phase at the end", label));
    if (!test.model_only && !env.vif.rx_lock) env.fail($sformatf("%0s: rx_lock low at the end", label));
  endtask

  // A copy of the alignment word in every block, met first during acquisition
  task copy_acquire_case(int index);
    imt_copy_txn place;
    imt_stream st;
    int drops;
    int losses;
    int falls;
    string label;
    place = draw();
    restart();
    st = new();
    add_copy_blocks(st, place, 24);
    st.slip(0, -place.first_bit);
    label = $sformatf("copy %0d at row %0d column %0d", index, place.row, place.column);
    test.progress($sformatf("%0s, stream from block bit %0d", label, place.first_bit));
    drops = imt_cover::count("quality_drop");
    losses = imt_cover::count("lock_lost_by_misses");
    falls = env.lock_falls;
    test.play(st);
    test.drain();
    check_case(label, st, 128 * place.row + place.column, drops, losses, falls, 1);
    if (imt_cover::count("lock_lost_by_misses") != losses) env.fail($sformatf("%0s: lock lost by misses", label));
  endtask

  // The same after a loss of lock by five spoiled markers, so that the hunt meets a copy first
  task copy_relock_case(int index);
    imt_copy_txn place;
    imt_stream st;
    int drops;
    int losses;
    int falls;
    string label;
    place = draw();
    restart();
    st = new();
    st.add_noise(place.prefix);
    add_copy_blocks(st, place, place.spoiled_from);
    for (int i = 0; i < SPOILED; i++) begin
      imt_block_spec s;
      s = copy_spec(place.row, place.column);
      s.scale_max = 15;
      s.marker_flips = SPOIL_FLIPS;
      void'(st.add_block(s));
    end
    add_copy_blocks(st, place, 22);
    label = $sformatf("relock %0d at row %0d column %0d", index, place.row, place.column);
    test.progress($sformatf("%0s, markers %0d to %0d spoiled", label, place.spoiled_from,
                            place.spoiled_from + SPOILED - 1));
    drops = imt_cover::count("quality_drop");
    losses = imt_cover::count("lock_lost_by_misses");
    falls = env.lock_falls;
    test.play(st);
    test.drain();

    // The true phase before the loss must give the sent payloads too
    foreach (env.seen[i]) begin
      int start;
      start = env.seen[i].block.start;
      if (start >= st.block_start[place.spoiled_from]) break;
      if (!env.seen[i].status[IMT_ST_CLEAN] || env.seen[i].payload != st.blocks[(start - place.prefix) / BLOCK].payload)
        env.fail($sformatf("%0s: block %0d at %0d before the loss, status 0x%08h", label, env.seen[i].block.seq,
                           start, env.seen[i].status));
    end
    if (imt_cover::count("lock_lost_by_misses") != losses + 1)
      env.fail($sformatf("%0s: %0d losses by misses, expected 1", label, imt_cover::count("lock_lost_by_misses") - losses));
    check_case(label, st, 128 * place.row + place.column, drops, losses, falls, 2);
  endtask

  task copy_acquire();
    int cases;
    if (!$value$plusargs("cases=%d", cases)) cases = 10;
    env.keep_seen = 1;
    for (int i = 0; i < cases; i++) copy_acquire_case(i);
    test.require("quality_rival", 4 * cases);
    test.require("quality_count_uncorrectable");
    test.require("quality_drop", cases);
    test.require_latency();
    env.check_counters();
  endtask

  task copy_relock();
    int cases;
    if (!$value$plusargs("cases=%d", cases)) cases = 6;
    env.keep_seen = 1;
    for (int i = 0; i < cases; i++) copy_relock_case(i);
    test.require("lock_lost_by_misses", cases);
    test.require("quality_rival", 4 * cases);
    test.require("quality_count_uncorrectable");
    test.require("quality_drop", cases);
    test.require_latency();
    env.check_counters();
  endtask

  // Noisy blocks of a random payload at the reset settings: uncorrectable blocks without a rival keep the lock
  task noisy_hold();
    imt_stream st;
    int run;
    int longest;
    int uncorrectable;
    real ebn0;
    if (!$value$plusargs("ebn0=%f", ebn0)) ebn0 = 3.5;
    env.keep_seen = 1;
    st = new();
    st.add_noise($urandom_range(0, 159));
    test.add_blocks(st, 3);
    test.add_blocks(st, 20, imt_channel::sigma_of(ebn0));
    test.progress($sformatf("3 clean blocks, then 20 at Eb/N0 %0.2f dB", ebn0));
    test.play(st);
    test.drain();

    // Every block from the third, where the lock completes, out in order, with uncorrectable runs past FAIL_LIMIT
    run = 0;
    longest = 0;
    foreach (env.seen[i]) begin
      if (i + 2 >= st.block_start.size() || env.seen[i].block.start != st.block_start[i + 2]) begin
        env.fail($sformatf("block %0d framed at %0d, not at sent block %0d", env.seen[i].block.seq,
                           env.seen[i].block.start, i + 2));
        continue;
      end
      if (env.seen[i].status[IMT_ST_UNCORR]) begin
        uncorrectable++;
        run++;
        if (run > longest) longest = run;
      end else run = 0;
    end
    $display("noisy hold: %0d blocks out, %0d uncorrectable, longest run %0d", env.seen.size(), uncorrectable, longest);
    if (env.seen.size() != 21) env.fail($sformatf("%0d blocks out, expected 21", env.seen.size()));
    if (longest < 2 * FAIL_LIMIT_RESET)
      env.fail($sformatf("longest run of uncorrectable blocks %0d, needs %0d", longest, 2 * FAIL_LIMIT_RESET));
    test.expect_steady_lock();
    test.require("quality_uncorrectable_no_rival", 2 * FAIL_LIMIT_RESET);
    test.require_latency();
  endtask
endclass
