// Receive path model

class imt_cover;
  static int hits [string];

  static function void hit(string name, int amount = 1);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name] += amount;
  endfunction

  static function int count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction
endclass

class imt_rx_settings;
  bit [4:0]  gain;
  bit [3:0]  floor_value;
  bit [14:0] erase_limit;
  bit        early;
  bit [63:0] align;
  bit [6:0]  fail_dist;
  bit [4:0]  clip [16];
  bit [4:0]  scale [16];
  bit [4:0]  alpha [5];
  bit [4:0]  beta [5];
endclass

class imt_framer_settings;
  bit [63:0] align;
  int        threshold;
  int        lock_count;
  int        unlock_count;
  int        fail_limit;

  function void load(imt_reg_model regs);
    align = regs.align;
    threshold = regs.threshold;
    lock_count = regs.lock_count;
    unlock_count = regs.unlock_count;
    fail_limit = regs.fail_limit;
  endfunction
endclass

class imt_rx_block;
  int              seq;
  int              start;
  int              first_cycle;
  int              sample_cycle;
  int              last_cycle;
  int              release_cycle;
  int              epoch;
  bit              marker_checked;
  bit              marker_miss;
  bit              rival;
  bit              lock_lost;
  bit              sampled;
  imt_rx_settings  settings;
  int              mean_entry;
  int              mean;
  int              erased;
  int              full_columns;
  bit              low_confidence;
  bit              uncorrectable;
  bit              clean;
  int              align_distance;
  int              passes;
  int              corrected;
  bit [31:0]       status;
  bit [14335:0]    payload;
  bit [159:0]      words [90];
  imt_reg_event    events [$];
endclass

class imt_rx_model;
  localparam int RING = 1024;
  localparam int HUNT = 0;
  localparam int VERIFY = 1;
  localparam int LOCKED = 2;

  imt_reg_model        regs;
  imt_block_model      decoder;
  string               errors [$];
  bit                  decode_enable;

  // Accepted words since the receive reset
  bit [799:0]          ring_llr [RING];
  bit [7:0]            ring_erase [RING];
  bit [159:0]          ring_sign [RING];
  int                  ring_cycle [RING];
  int                  words_in;
  bit                  running;

  // Framer
  int                  state;
  int                  candidate;
  int                  hunt_floor;
  int                  match_count;
  int                  miss_count;
  int                  marker_pos;
  int                  next_start;
  int                  last_end;
  int                  epoch;
  int                  fail_count;
  bit                  rival_seen;
  int                  drop_words;
  imt_framer_settings  locked;

  // Blocks
  imt_rx_block         filling [$];
  imt_rx_block         releases [$];
  imt_rx_block         outputs [$];
  imt_rx_block         finished [$];
  int                  seq;
  int                  last_mean;
  int                  framed;

  // Lock pin timeline
  int                  lock_cycles [$];
  bit                  lock_values [$];
  bit                  lock_pin;

  function new(imt_reg_model regs);
    this.regs = regs;
    decoder = new();
    locked = new();
    decode_enable = 1;
    epoch = 0;
    reset(0);
  endfunction

  function void error(string text);
    errors.push_back(text);
  endfunction

  // Hold the receive domain in reset
  function void reset(int cycle);
    words_in = 0;
    state = HUNT;
    candidate = -1;
    hunt_floor = -1;
    match_count = 0;
    miss_count = 0;
    last_end = -1;
    epoch++;
    fail_count = 0;
    rival_seen = 0;
    seq = 0;
    last_mean = 15;
    filling.delete();
    releases.delete();
    finished.delete();
    lock_cycles.delete();
    lock_values.delete();
    lock_pin = 0;

    // Drop blocks that have not finished streaming out
    while (outputs.size() > 0 && outputs[outputs.size()-1].release_cycle + 89 >= cycle) begin
      imt_rx_block b;
      b = outputs.pop_back();
      foreach (b.events[i]) b.events[i].maybe = 1;
      if (b.release_cycle < cycle) imt_cover::hit("rx_reset_cuts_burst");
    end
  endfunction

  // Lock pin
  function void lock_event(int cycle, bit value);
    int i;
    i = lock_cycles.size();
    while (i > 0 && lock_cycles[i-1] > cycle) i--;
    lock_cycles.insert(i, cycle);
    lock_values.insert(i, value);
  endfunction

  function int expected_lock(int cycle);
    while (lock_cycles.size() > 0 && lock_cycles[0] <= cycle) begin
      lock_pin = lock_values[0];
      void'(lock_cycles.pop_front());
      void'(lock_values.pop_front());
    end
    return lock_pin;
  endfunction

  // Sign bits p..p+63 of the accepted stream
  function bit [63:0] window(int p);
    bit [319:0] pair;
    int w;
    w = p / 160;
    pair = {ring_sign[(w + 1) % RING], ring_sign[w % RING]};
    return pair[p % 160 +: 64];
  endfunction

  function bit marker_match(int p, bit [63:0] align, int threshold);
    return $countones(window(p) ^ align) <= threshold;
  endfunction

  function int word_cycle(int p);
    return ring_cycle[(p / 160) % RING];
  endfunction

  // Start of cycle: releases seen by the quality drop, then settings sampled at S
  function void begin_cycle(int cycle, bit domain_running);
    if (!domain_running) begin
      if (running || cycle == 0) reset(cycle);
      running = 0;
      return;
    end
    running = 1;

    while (releases.size() > 0 && releases[0].release_cycle < cycle) begin
      imt_rx_block b;
      b = releases.pop_front();
      if ($test$plusargs("verbose"))
        $display("model: release %0d start %0d epoch %0d/%0d state %0d distance %0d fail_dist %0d miss %0d", b.seq, b.start,
                 b.epoch, epoch, state, b.align_distance, b.settings.fail_dist, b.marker_miss);
      if (state == LOCKED && b.epoch == epoch) begin
        count_quality(b);
        if (locked.fail_limit != 0 && fail_count >= locked.fail_limit) quality_drop(b.release_cycle);
      end
    end

    foreach (filling[i]) if (!filling[i].sampled && filling[i].sample_cycle == cycle) sample(filling[i]);
  endfunction

  // Quality count of one released block of the current lock
  function void count_quality(imt_rx_block b);
    bit far;
    far = b.align_distance > b.settings.fail_dist;
    if (!b.marker_miss && b.rival && (b.uncorrectable || far)) begin
      fail_count++;
      imt_cover::hit("quality_count");
      if (!far) imt_cover::hit("quality_count_uncorrectable");
      if (!b.uncorrectable) imt_cover::hit("quality_count_far");
      return;
    end
    fail_count = 0;
    if (b.marker_miss) return;
    if (b.rival && b.align_distance > 0) imt_cover::hit("quality_within_dist");
    if (!b.rival && b.uncorrectable) imt_cover::hit("quality_uncorrectable_no_rival");
  endfunction

  function void sample(imt_rx_block b);
    imt_rx_settings s;
    s = new();
    s.gain = regs.gain;
    s.floor_value = regs.floor_value;
    s.erase_limit = regs.erase_limit;
    s.early = regs.ctrl[0];
    s.align = regs.align;
    s.fail_dist = regs.fail_dist;
    s.clip = regs.mean_clip;
    s.scale = regs.mean_scale;
    s.alpha = regs.alpha;
    s.beta = regs.beta;
    b.settings = s;
    b.sampled = 1;
  endfunction

  // A write to the framer settings while not locked restarts the hunt
  function void framer_write(bit [11:0] address);
    bit [11:0] a;
    a = {address[11:2], 2'b00};
    if (!running || state == LOCKED) return;
    if (a == 12'h008 || a == 12'h00C || a == 12'h010) begin
      if (state == VERIFY) imt_cover::hit("framer_write_drops_candidate");
      state = HUNT;
      candidate = -1;
      hunt_floor = -1;
    end
  endfunction

  function imt_rx_block open_block(int start, int first_cycle);
    imt_rx_block b;
    b = new();
    b.seq = seq;
    seq = (seq + 1) % 256;
    b.start = start;
    b.first_cycle = first_cycle;
    b.sample_cycle = first_cycle + IMT_FRM_DELAY;
    b.epoch = epoch;
    filling.push_back(b);
    last_end = start + 16383;
    framed++;
    imt_cover::hit($sformatf("frame_offset_%0s", offset_class(start % 160)));
    return b;
  endfunction

  static function string offset_class(int lane);
    if (lane == 0) return "0";
    if (lane <= 96) return "one_word";
    return "two_words";
  endfunction

  function void lock(int p, int cycle, bit from_history);
    state = LOCKED;
    epoch++;
    fail_count = 0;
    miss_count = 0;
    rival_seen = 0;
    locked.load(regs);
    marker_pos = p + 16384;
    next_start = p + 16384;
    lock_event(cycle + (from_history ? 5 : 4), 1);
    void'(regs.irq_event(IMT_IRQ_LOCK_ACQ, cycle + 2, cycle + 10));
    imt_cover::hit("lock");
    if (p <= last_end) begin
      imt_cover::hit("lock_inside_previous_block");
      return;
    end
    if (!from_history && cycle - word_cycle(p) > 4) begin
      imt_cover::hit("lock_split_too_wide");
      return;
    end
    begin
      imt_rx_block b;
      b = open_block(p, word_cycle(p));
      b.marker_checked = 1;
    end
  endfunction

  function void lose_lock(int fall_cycle);
    state = HUNT;
    candidate = -1;
    lock_event(fall_cycle, 0);
    void'(regs.count(IMT_CNT_LOCK_LOSS, 1, fall_cycle - 3, fall_cycle + 6));
    void'(regs.irq_event(IMT_IRQ_LOCK_LOST, fall_cycle - 3, fall_cycle + 6));
  endfunction

  // Quality drop between the words of cycles r and r + 1
  function void quality_drop(int r);
    int from;
    int last;
    imt_cover::hit("quality_drop");
    drop_words = words_in;
    from = next_start - 16384;
    foreach (filling[i]) begin
      filling[i].lock_lost = 1;
      from = filling[i].start;
    end
    lose_lock(r + 2);

    // Hunt only above the start of that block, in history first
    hunt_floor = from;
    last = 160 * words_in - 64;
    for (int p = from + 1; p <= last; p++)
      if (marker_match(p, locked.align, locked.threshold)) begin
        imt_cover::hit("quality_drop_candidate_in_history");
        if (regs.lock_count == 1) lock(p, r, 1);
        else begin
          state = VERIFY;
          candidate = p + 16384;
          match_count = 1;
        end
        return;
      end
  endfunction

  // Framer evaluation of one accepted word
  function void accept_word(int cycle, bit [799:0] llr, bit [7:0] erase);
    int index;
    int base;
    int p;
    int high;
    index = words_in % RING;
    ring_llr[index] = llr;
    ring_erase[index] = erase;
    ring_cycle[index] = cycle;
    for (int i = 0; i < 160; i++) ring_sign[index][i] = llr[5*i+4];
    base = 160 * words_in;
    words_in++;
    void'(regs.count(IMT_CNT_ERASE_FLAGS, $countones(erase), cycle, cycle + IMT_FRM_DELAY + IMT_COND_DELAY));
    for (int i = 0; i < 160; i++) if (llr[5*i +: 5] == 5'b10000) begin
      imt_cover::hit("llr_most_negative");
      break;
    end
    if (erase != 0) imt_cover::hit("erase_flags");

    if (state == LOCKED && next_start >= base && next_start < base + 160) begin
      void'(open_block(next_start, cycle));
      next_start += 16384;
    end

    p = (base >= 63) ? base - 63 : 0;
    high = base + 96;
    while (p <= high) begin
      case (state)
        HUNT: begin
          if (p > hunt_floor && marker_match(p, regs.align, regs.threshold)) begin
            if (regs.lock_count <= 1) lock(p, cycle, 0);
            else begin
              state = VERIFY;
              candidate = p + 16384;
              match_count = 1;
            end
          end
          p++;
        end
        VERIFY: begin
          if (p < candidate) p = candidate;
          else begin
            if (marker_match(p, regs.align, regs.threshold)) begin
              match_count++;
              if (match_count >= regs.lock_count) lock(p, cycle, 0);
              else candidate += 16384;
            end else begin
              imt_cover::hit("verify_miss");
              state = HUNT;
            end
            p++;
          end
        end
        default: begin
          if (p >= marker_pos) begin
            check_marker(p, cycle);
            p++;
          end else if (rival_seen) begin
            // Skip to the marker once a rival is known, since further matches change nothing
            p = marker_pos;
          end else begin
            if (marker_match(p, regs.align, regs.threshold)) rival_seen = 1;
            p++;
          end
        end
      endcase
    end

    // Complete blocks whose last bit is in this word
    while (filling.size() > 0 && filling[0].start + 16383 < base + 160) begin
      imt_rx_block b;
      b = filling.pop_front();
      b.last_cycle = cycle;
      b.release_cycle = cycle + 316;
      finish(b);
    end
  endfunction

  // Marker check of a grid block while locked
  function void check_marker(int p, int cycle);
    imt_rx_block b;
    bit hit;
    locked.load(regs);
    hit = marker_match(p, locked.align, locked.threshold);
    foreach (filling[i]) if (filling[i].start == p) b = filling[i];
    marker_pos += 16384;
    if (b != null) begin
      b.marker_checked = 1;
      b.marker_miss = !hit;
      b.rival = rival_seen;
      if (rival_seen) imt_cover::hit("quality_rival");
    end
    rival_seen = 0;
    if (hit) begin
      miss_count = 0;
      return;
    end
    miss_count++;
    imt_cover::hit("marker_miss");
    if (miss_count >= locked.unlock_count) begin
      if (b != null) b.lock_lost = 1;
      imt_cover::hit("lock_lost_by_misses");
      lose_lock(cycle + 4);
    end
  endfunction

  // Condition, decode and schedule the release of a complete block
  function void finish(imt_rx_block b);
    bit [4:0] llr [16384];
    bit       erase [16384];
    int       alpha [5];
    int       beta [5];
    int       clip;
    imt_block_result result;

    if (!b.sampled) sample(b);
    for (int k = 0; k < 16384; k++) begin
      int position;
      int w;
      position = b.start + k;
      w = (position / 160) % RING;
      llr[k] = ring_llr[w][5 * (position % 160) +: 5];
      erase[k] = ring_erase[w][(position % 160) / 20];
    end

    b.mean_entry = last_mean;
    decoder.load(llr, erase, b.settings.gain);
    b.mean = decoder.mean();
    b.erased = decoder.erased_count;
    b.full_columns = decoder.full_columns(IMT_ERASE_COL_DEPTH);
    last_mean = b.mean;
    b.low_confidence = b.mean < b.settings.floor_value || b.erased > b.settings.erase_limit
                       || b.full_columns >= IMT_ERASE_COL_COUNT;
    if (b.full_columns >= IMT_ERASE_COL_COUNT && b.erased <= b.settings.erase_limit
        && b.mean >= b.settings.floor_value)
      imt_cover::hit("low_confidence_by_columns");
    count_ties();

    clip = b.settings.clip[b.mean_entry];
    for (int m = 0; m < 5; m++) begin
      alpha[m] = b.settings.alpha[m];
      beta[m] = imt_code::scale_beta(b.settings.beta[m], b.settings.scale[b.mean_entry]);
    end
    if (decode_enable) begin
      b.passes = decoder.decode(b.settings.early, alpha, beta, clip);
      result = decoder.result(b.settings.align, b.passes);
      b.uncorrectable = !result.syndromes_zero;
      b.corrected = result.corrected;
      b.align_distance = result.align_distance;
      b.payload = result.payload;
      b.clean = result.clean(b.lock_lost, b.low_confidence);
      make_status(b, !result.align_match);
    end else hard_result(b);
    cover_block(b);
    log_events(b);
    releases.push_back(b);
    outputs.push_back(b);
    finished.push_back(b);
  endfunction

  function void make_status(imt_rx_block b, bit align_error);
    b.status[0] = b.clean;
    b.status[1] = b.uncorrectable;
    b.status[2] = b.lock_lost;
    b.status[3] = b.marker_miss;
    b.status[4] = b.low_confidence;
    b.status[5] = align_error;
    b.status[8:6] = b.passes;
    b.status[23:9] = b.corrected;
    b.status[31:24] = b.seq;
    for (int w = 0; w < 90; w++) begin
      if (w < 89) b.words[w] = b.payload[160*w +: 160];
      else b.words[w] = {64'd0, b.payload[160*89 +: 96]};
    end
  endfunction

  // Take the input hard decisions as the result, which is exact only on an error-free channel.
  // A codeword input decides itself in every pass, so early termination stops after pass 3.
  function void hard_result(imt_rx_block b);
    bit [63:0] field;
    for (int k = 0; k < 14400; k++) begin
      int position;
      bit value;
      position = b.start + 128 * (k / 120) + k % 120;
      value = ring_sign[(position / 160) % RING][position % 160];
      if (k < 64) field[k] = value;
      else b.payload[k - 64] = value;
    end
    b.passes = b.settings.early ? 3 : 6;
    b.uncorrectable = 0;
    b.corrected = 0;
    b.align_distance = $countones(field ^ b.settings.align);
    b.clean = !b.lock_lost && !b.low_confidence && field == b.settings.align;
    make_status(b, field != b.settings.align);
  endfunction

  // Rows of pass 1 whose fourth and fifth least reliable magnitudes tie
  function void count_ties();
    int ties;
    ties = 0;
    for (int r = 0; r < 128; r++) begin
      int histogram [16];
      int below;
      int top;
      foreach (histogram[v]) histogram[v] = 0;
      for (int c = 0; c < 128; c++) histogram[decoder.c_mag[r][c]]++;
      below = 0;
      top = 0;
      for (int v = 0; v < 16; v++) if (histogram[v] != 0) top = v;
      for (int v = 0; v < 16; v++) begin
        if (below + histogram[v] >= 5) begin
          if (below < 4 && v < top) ties++;
          break;
        end
        below += histogram[v];
      end
    end
    if (ties != 0) imt_cover::hit("tie_least_reliable", ties);
  endfunction

  function void cover_block(imt_rx_block b);
    imt_cover::hit("block");
    if (b.clean) imt_cover::hit("clean");
    if (b.uncorrectable) imt_cover::hit("uncorrectable");
    if (b.low_confidence) imt_cover::hit("low_confidence");
    if (b.status[5]) imt_cover::hit("align_error");
    if (b.lock_lost) imt_cover::hit("lock_lost_block");
    if (b.corrected != 0) imt_cover::hit("corrected");
    imt_cover::hit($sformatf("passes_%0d", b.passes));
  endfunction

  function void log_events(imt_rx_block b);
    int word89;
    word89 = b.release_cycle + 89;
    b.events.delete();
    log_count(b, IMT_CNT_BLOCKS_OUT, 1);
    log_count(b, IMT_CNT_CLEAN, b.clean);
    log_count(b, IMT_CNT_UNCORR, b.uncorrectable);
    log_count(b, IMT_CNT_CORR_BITS, b.corrected);
    log_count(b, IMT_CNT_MARK_MISS, b.marker_miss);
    log_count(b, IMT_CNT_LOW_CONF, b.low_confidence);
    if (b.uncorrectable) b.events.push_back(regs.irq_event(IMT_IRQ_UNCORR, b.release_cycle, word89 + 4));
    if (b.low_confidence) b.events.push_back(regs.irq_event(IMT_IRQ_LOW_CONF, b.release_cycle, word89 + 4));
  endfunction

  function void log_count(imt_rx_block b, int index, longint amount);
    imt_reg_event e;
    e = regs.count(index, amount, b.release_cycle + 84, b.release_cycle + 94);
    if (e != null) b.events.push_back(e);
  endfunction

  // Expected rx_out word in a cycle, null outside bursts
  function imt_rx_block output_at(int cycle, output int word);
    while (outputs.size() > 0 && outputs[0].release_cycle + 89 < cycle) void'(outputs.pop_front());
    word = -1;
    if (outputs.size() == 0 || outputs[0].release_cycle > cycle) return null;
    word = cycle - outputs[0].release_cycle;
    return outputs[0];
  endfunction
endclass
