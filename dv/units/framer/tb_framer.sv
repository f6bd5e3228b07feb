// Framer unit testbench

module tb_framer;

  localparam int LANES = 160;
  localparam int BLOCK = 16384;
  localparam int DELAY = 9;
  localparam int SPLIT_MAX = 4;
  localparam longint WATCHDOG = 2_000_000;
  localparam logic [63:0] ALIGN_DEFAULT = 64'hB5D3_8A1E_6C47_F902;
  localparam int FAIL_DIST = 4;
  localparam int WRONG_PHASE_DIST = 6;

  localparam int HUNT = 0;
  localparam int VERIFY = 1;
  localparam int LOCKED = 2;

  // Feedback models of the output unit
  localparam int FAIL_NONE = 0;
  localparam int FAIL_DISTANCE = 1;
  localparam int FAIL_ALL = 2;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         rx_in_valid;
  logic [799:0] rx_in_llr;
  logic [  7:0] rx_in_erase;
  logic [ 63:0] cfg_align;
  logic [  5:0] cfg_threshold;
  logic [  3:0] cfg_lock_count;
  logic [  3:0] cfg_unlock_count;
  logic [  3:0] cfg_fail_limit;
  logic         cfg_framer_write;
  logic         fb_valid;
  logic         fb_fail;
  logic [  2:0] fb_epoch;
  logic         frm_valid;
  logic [799:0] frm_llr;
  logic [  7:0] frm_erase;
  logic         frm_sob;
  logic [  7:0] frm_sob_lane;
  logic         frm_eob;
  logic [  7:0] frm_eob_lane;
  logic         frm_lock_lost;
  logic         frm_marker_miss;
  logic [  2:0] frm_epoch;
  logic         rx_lock;
  logic         ev_lock_acq;
  logic         ev_lock_lost;
  logic [  3:0] ev_erase_count;

  imt_rx_framer dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_in_valid     (rx_in_valid),
      .rx_in_llr       (rx_in_llr),
      .rx_in_erase     (rx_in_erase),
      .cfg_align       (cfg_align),
      .cfg_threshold   (cfg_threshold),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_fail_limit  (cfg_fail_limit),
      .cfg_framer_write(cfg_framer_write),
      .fb_valid        (fb_valid),
      .fb_fail         (fb_fail),
      .fb_epoch        (fb_epoch),
      .frm_valid       (frm_valid),
      .frm_llr         (frm_llr),
      .frm_erase       (frm_erase),
      .frm_sob         (frm_sob),
      .frm_sob_lane    (frm_sob_lane),
      .frm_eob         (frm_eob),
      .frm_eob_lane    (frm_eob_lane),
      .frm_lock_lost   (frm_lock_lost),
      .frm_marker_miss (frm_marker_miss),
      .frm_epoch       (frm_epoch),
      .rx_lock         (rx_lock),
      .ev_lock_acq     (ev_lock_acq),
      .ev_lock_lost    (ev_lock_lost),
      .ev_erase_count  (ev_erase_count)
  );

  always #1 clk = ~clk;

  // Checking state
  longint        cycle = 0;
  int            errors = 0;
  int            checked_words = 0;
  int            checked_blocks = 0;
  int            total_acq = 0;
  int            total_lost = 0;

  // Register values as software wrote them
  logic   [63:0] reg_align;
  logic   [ 5:0] reg_threshold;
  logic   [ 3:0] reg_lock_count;
  logic   [ 3:0] reg_unlock_count;
  logic   [ 3:0] reg_fail_limit;
  bit            reg_write_now;

  // Stimulus stream
  bit            tx_bits            [$];
  int            gap_before         [int];
  int            gap_pct = 0;
  int            fb_latency = 316;
  int            stop_word = -1;

  // Reference model state
  typedef struct {
    longint start;
    bit     lost;
    bit     miss;
    bit     rival;
    int     epoch;
    bit     fb_sent;
    longint end_cycle;
  } block_t;

  bit     [159:0] m_words               [$];
  longint         m_word_cycle          [$];
  logic   [799:0] m_word_llr            [$];
  logic   [  7:0] m_word_erase          [$];
  block_t         m_blocks              [$];
  int             m_state;
  longint         m_expect;
  int             m_match;
  int             m_miss;
  longint         m_hunt_after;
  longint         m_grid;
  bit             m_grid_decided;
  int             m_grid_block;
  longint         m_lock_pos;
  longint         m_last_end;
  int             m_epoch;
  int             m_qd_count;
  bit             m_write_pend;
  longint         m_true_phase;
  int             m_fail_mode;
  bit             m_rival;

  // Directed quality-drop cases
  bit             m_write_on_drop;
  bit             m_drop_write_due;
  int             relock_last_word = 0;
  longint         m_drop_starts         [$];
  int             stale_ignored = 0;
  int             stale_far = 0;

  // Grid blocks left unframed because they start inside the previous framed block
  int             grid_overlap = 0;
  int             overlap_miss = 0;
  int             overlap_lost = 0;

  // Candidates found above a verify miss in the same word
  int             verify_rehunt = 0;

  // Expected events by cycle
  bit             exp_lock_at           [longint];
  int             exp_acq               [longint];
  int             exp_lost              [longint];
  bit             exp_lock;
  int             exp_erase             [longint];
  int             sched_write_word = -1;
  logic   [ 63:0] sched_align;

  // Expected output per cycle, from the word accepted eight cycles earlier
  longint         out_word_at           [longint];

  function automatic bit sign_at(longint p);
    return m_words[p/LANES][p%LANES];
  endfunction

  // Marker evaluation at position p, bit k of the word against position p+k
  function automatic bit marker_match(longint p);
    int distance = 0;
    for (int k = 0; k < 64; k++) begin
      distance += (sign_at(p + k) != reg_align[k]);
    end
    return distance <= reg_threshold;
  endfunction

  function automatic void lock_event(longint t, bit value);
    exp_lock_at[t+4] = value;
  endfunction

  function automatic void model_lock(longint p, longint t);
    longint first_word = p / LANES;
    m_state = LOCKED;
    m_epoch = (m_epoch + 1) % 8;
    m_miss = 0;
    m_qd_count = 0;
    m_rival = 0;
    m_lock_pos = p;
    m_grid = p + BLOCK;
    m_grid_decided = 0;
    exp_acq[t+4]++;
    lock_event(t, 1);
    if (p > m_last_end && t - m_word_cycle[first_word] <= SPLIT_MAX) begin
      block_t b;
      b.start = p;
      b.lost = 0;
      b.miss = 0;
      b.rival = 0;
      b.epoch = m_epoch;
      b.fb_sent = 0;
      b.end_cycle = -1;
      m_blocks.push_back(b);
      m_last_end = p + BLOCK - 1;
    end
  endfunction

  function automatic int block_at(longint start);
    for (int i = m_blocks.size() - 1; i >= 0 && i >= m_blocks.size() - 4; i--) begin
      if (m_blocks[i].start == start) return i;
    end
    return -1;
  endfunction

  // Evaluate one accepted word in detection order
  function automatic void model_word(int m, longint t);
    longint first_pos = longint'(m) * LANES;
    longint lo = first_pos - 63;
    bit verify_missed = 0;
    if (lo < 0) lo = 0;

    // Frame the grid block that starts in this word
    if (m_state == LOCKED && !m_grid_decided && m_grid >= first_pos && m_grid < first_pos + LANES) begin
      m_grid_decided = 1;
      if (m_grid > m_last_end) begin
        block_t b;
        b.start = m_grid;
        b.lost = 0;
        b.miss = 0;
        b.rival = 0;
        b.epoch = m_epoch;
        b.fb_sent = 0;
        b.end_cycle = -1;
        m_blocks.push_back(b);
        m_last_end = m_grid + BLOCK - 1;
      end else begin
        grid_overlap++;
      end
    end

    // A settings write while not locked restarts the hunt
    if (m_write_pend && m_state != LOCKED) begin
      m_state = HUNT;
      m_hunt_after = -1;
    end
    m_write_pend = 0;

    for (longint p = lo; p <= first_pos + 96; p++) begin
      case (m_state)
        HUNT: begin
          if (p > m_hunt_after && marker_match(p)) begin
            if (verify_missed) verify_rehunt++;
            if (reg_lock_count <= 1) begin
              model_lock(p, t);
            end else begin
              m_state  = VERIFY;
              m_expect = p + BLOCK;
              m_match  = 1;
            end
          end
        end
        VERIFY: begin
          if (p == m_expect) begin
            if (marker_match(p)) begin
              m_match++;
              if (m_match >= reg_lock_count) begin
                model_lock(p, t);
              end else begin
                m_expect += BLOCK;
              end
            end else begin
              m_state = HUNT;
              m_hunt_after = p;
              verify_missed = 1;
            end
          end
        end
        default: begin
          // Any other match while locked is a rival of the next marker check
          if (p != m_grid && marker_match(p)) m_rival = 1;
          if (p == m_grid) begin
            int bi = block_at(p);
            if (bi >= 0) m_blocks[bi].rival = m_rival;
            m_rival = 0;
            if (marker_match(p)) begin
              m_miss = 0;
            end else begin
              m_miss++;
              if (bi >= 0) m_blocks[bi].miss = 1;
              else overlap_miss++;
              if (m_miss >= reg_unlock_count) begin
                if (bi >= 0) m_blocks[bi].lost = 1;
                else overlap_lost++;
                m_state = HUNT;
                m_hunt_after = p;
                exp_lost[t+4]++;
                lock_event(t, 0);
              end
            end
            if (m_state == LOCKED) begin
              m_grid += BLOCK;
              m_grid_decided = 0;
            end
          end
        end
      endcase
    end
  endfunction

  // Quality feedback between the words of cycles R and R + 1
  function automatic void model_feedback(longint r, bit fail, int epoch, longint start);
    longint last_pos;
    longint bound;
    longint cand;
    if (m_state == LOCKED && epoch != m_epoch && fail) begin
      stale_ignored++;
      if ((m_epoch - epoch + 8) % 8 == 4) stale_far++;
    end
    if (m_state != LOCKED || epoch != m_epoch) return;
    if (!fail) begin
      m_qd_count = 0;
      return;
    end
    m_qd_count++;
    if (reg_fail_limit == 0 || m_qd_count < reg_fail_limit) return;
    m_qd_count = 0;
    m_drop_starts.push_back(start);
    last_pos   = longint'(m_words.size()) * LANES - 1;
    if (m_write_on_drop) m_drop_write_due = 1;
    exp_lost[r+2]++;
    exp_lock_at[r+2] = 0;

    // Flag the framed block still arriving
    foreach (m_blocks[i]) begin
      if (m_blocks[i].start <= last_pos && m_blocks[i].start + BLOCK - 1 > last_pos) begin
        m_blocks[i].lost = 1;
      end
    end

    // Hunt after the start of the current grid block
    bound = m_lock_pos + BLOCK * ((last_pos - m_lock_pos) / BLOCK);
    m_state = HUNT;
    m_hunt_after = bound;
    cand = -1;
    for (longint p = bound + 1; p + 63 <= last_pos; p++) begin
      if (marker_match(p)) begin
        cand = p;
        break;
      end
    end
    if (cand >= 0) begin
      if (reg_lock_count <= 1) begin
        if (cand / LANES == last_pos / LANES) relock_last_word++;
        // The drop reaches the word pipeline with the word of R + 1
        model_lock(cand, r + 1);
      end else begin
        m_state  = VERIFY;
        m_expect = cand + BLOCK;
        m_match  = 1;
      end
    end
  endfunction

  // Reset the model and the stream
  task automatic start_run(input string name);
    $display("[%0t] run: %s", $time, name);
    rst_n = 1'b0;
    rx_in_valid = 1'b0;
    fb_valid = 1'b0;
    cfg_align = reg_align;
    cfg_threshold = reg_threshold;
    cfg_lock_count = reg_lock_count;
    cfg_unlock_count = reg_unlock_count;
    cfg_fail_limit = reg_fail_limit;
    cfg_framer_write = 1'b0;
    reg_write_now = 0;
    repeat (3) idle_cycle();
    m_words.delete();
    m_word_cycle.delete();
    m_word_llr.delete();
    m_word_erase.delete();
    m_blocks.delete();
    m_state = HUNT;
    m_hunt_after = -1;
    m_match = 0;
    m_miss = 0;
    m_last_end = -1;
    m_epoch = 0;
    m_qd_count = 0;
    m_write_pend = 0;
    m_grid_decided = 1;
    m_lock_pos = 0;
    m_rival = 0;
    m_true_phase = -1;
    m_fail_mode = FAIL_NONE;
    m_write_on_drop = 0;
    m_drop_write_due = 0;
    m_drop_starts.delete();
    exp_lock_at.delete();
    exp_acq.delete();
    exp_lost.delete();
    out_word_at.delete();
    exp_lock = 0;
    tx_bits.delete();
    gap_before.delete();
    gap_pct = 0;
    exp_erase.delete();
    sched_write_word = -1;
    idle_cycle();
    // The first word comes in the first cycle after the reset ends
    rst_n = 1'b1;
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    cycle++;
  endtask

  // Register writes complete in the current cycle and show on cfg one cycle later
  function automatic void write_framer(logic [63:0] align, int threshold, int lock_count,
                                       int unlock_count, int fail_limit);
    reg_align = align;
    reg_threshold = threshold;
    reg_lock_count = (lock_count == 0) ? 1 : lock_count;
    reg_unlock_count = (unlock_count == 0) ? 1 : unlock_count;
    reg_fail_limit = fail_limit;
    reg_write_now = 1;
    m_write_pend = 1;
  endfunction

  // Stream builders
  function automatic void push_random(int count);
    repeat (count) tx_bits.push_back($urandom_range(0, 1));
  endfunction

  function automatic void push_block(logic [63:0] marker, int errors_in_marker, bit zero_payload);
    int flip[$];
    logic [63:0] m = marker;
    while (flip.size() < errors_in_marker) begin
      int k = $urandom_range(0, 63);
      if (!(k inside {flip})) flip.push_back(k);
    end
    foreach (flip[i]) m[flip[i]] = ~m[flip[i]];
    for (int row = 0; row < 128; row++) begin
      for (int col = 0; col < 128; col++) begin
        bit b;
        if (zero_payload) begin
          b = (col < 64 && (row == 0 || row == 120 || row == 124 || row == 127)) ? marker[col] : 1'b0;
          if (row == 0 && col < 64) b = m[col];
        end else begin
          b = (row == 0 && col < 64) ? m[col] : $urandom_range(0, 1);
        end
        tx_bits.push_back(b);
      end
    end
  endfunction

  // Drive the stream, checking every cycle
  task automatic drive(input int min_tail_cycles);
    int w = 0;
    int words = tx_bits.size() / LANES;
    int idle;
    while (w < words && w != stop_word) begin
      idle = gap_before.exists(w) ? gap_before[w] : 0;
      if (gap_pct > 0 && $urandom_range(0, 99) < gap_pct) idle += $urandom_range(1, 3);
      repeat (idle) begin
        rx_in_valid = 1'b0;
        rx_in_llr   = {25{$urandom}};
        rx_in_erase = $urandom;
        step();
      end
      if (w == sched_write_word) write_framer(sched_align, 8, 3, 5, 4);
      // Write the framer settings unchanged in the word after a drop
      if (m_drop_write_due) begin
        write_framer(reg_align, reg_threshold, reg_lock_count, reg_unlock_count, reg_fail_limit);
        m_drop_write_due = 0;
      end
      drive_word(w);
      step();
      w++;
    end
    rx_in_valid = 1'b0;
    repeat (min_tail_cycles) step();
  endtask

  task automatic drive_word(int w);
    bit [159:0] signs;
    for (int i = 0; i < LANES; i++) begin
      logic [4:0] llr;
      signs[i] = tx_bits[w*LANES+i];
      llr = signs[i] ? 5'(-$urandom_range(1, 16)) : 5'($urandom_range(0, 15));
      rx_in_llr[i*5+:5] = llr;
    end
    rx_in_erase = $urandom_range(0, 3) == 0 ? 8'($urandom) : 8'h00;
    rx_in_valid = 1'b1;
    m_words.push_back(signs);
    m_word_cycle.push_back(cycle);
    m_word_llr.push_back(rx_in_llr);
    m_word_erase.push_back(rx_in_erase);
    exp_erase[cycle+1] = $countones(rx_in_erase);
    out_word_at[cycle+DELAY] = m_words.size() - 1;
    model_word(m_words.size() - 1, cycle);
  endtask

  // Distance of the decoded alignment field from the alignment word. A block
  // at the true phase keeps its field. An all-zero block framed at a wrong
  // phase is given the least distance measured for the default word, to test
  // at the smallest margin.
  function automatic int decoded_distance(int i);
    return (m_blocks[i].start % BLOCK) == m_true_phase ? 0 : WRONG_PHASE_DIST;
  endfunction

  // Feedback pulse of every framed block, once and in framing order, as the
  // output unit sends it. It fails when the block had no marker miss and is
  // uncorrectable or decodes its alignment field more than FAIL_DIST bits off.
  // The framer counts it only when the block had a rival.
  task automatic drive_feedback();
    fb_valid = 1'b0;
    fb_fail  = 1'b0;
    fb_epoch = 3'd0;
    foreach (m_blocks[i]) begin
      longint end_pos = m_blocks[i].start + BLOCK - 1;
      longint end_word = end_pos / LANES;
      if (!m_blocks[i].fb_sent && end_word < m_words.size()
          && m_word_cycle[end_word] + fb_latency == cycle) begin
        bit bad;
        case (m_fail_mode)
          FAIL_DISTANCE: bad = decoded_distance(i) > FAIL_DIST;
          FAIL_ALL: bad = 1;
          default: bad = 0;
        endcase
        m_blocks[i].fb_sent = 1;
        fb_valid = 1'b1;
        fb_fail = !m_blocks[i].miss && bad;
        fb_epoch = 3'(m_blocks[i].epoch);
        model_feedback(cycle, fb_fail && m_blocks[i].rival, m_blocks[i].epoch, m_blocks[i].start);
      end
    end
  endtask

  // One cycle: check outputs of this cycle, then present next inputs
  task automatic step();
    drive_feedback();
    @(negedge clk);
    cycle++;
    cfg_framer_write = reg_write_now;
    if (reg_write_now) begin
      cfg_align = reg_align;
      cfg_threshold = reg_threshold;
      cfg_lock_count = reg_lock_count;
      cfg_unlock_count = reg_unlock_count;
      cfg_fail_limit = reg_fail_limit;
    end
    reg_write_now = 0;
    check_cycle();
  endtask

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_cycle();
    bit e_sob = 0;
    bit e_eob = 0;
    int e_sob_lane = 0;
    int e_eob_lane = 0;
    bit e_lost = 0;
    bit e_miss = 0;
    int e_epoch = 0;
    int e_erase = 0;

    if (exp_lock_at.exists(cycle)) exp_lock = exp_lock_at[cycle];
    if (rx_lock !== exp_lock) fail($sformatf("rx_lock %b, model %b", rx_lock, exp_lock));
    if (ev_lock_acq !== (exp_acq.exists(cycle) && exp_acq[cycle] > 0))
      fail($sformatf("ev_lock_acq %b unexpected", ev_lock_acq));
    if (ev_lock_lost !== (exp_lost.exists(cycle) && exp_lost[cycle] > 0))
      fail($sformatf("ev_lock_lost %b unexpected", ev_lock_lost));
    total_acq += ev_lock_acq;
    total_lost += ev_lock_lost;

    if (exp_erase.exists(cycle)) e_erase = exp_erase[cycle];
    if (ev_erase_count !== 4'(e_erase))
      fail($sformatf("ev_erase_count %0d, model %0d", ev_erase_count, e_erase));

    if (!out_word_at.exists(cycle)) begin
      if (frm_valid !== 1'b0 || frm_sob !== 1'b0 || frm_eob !== 1'b0)
        fail("framer output active without an accepted word");
      return;
    end
    begin
      int w = out_word_at[cycle];
      longint first_pos = longint'(w) * LANES;
      foreach (m_blocks[i]) begin
        longint s = m_blocks[i].start;
        longint e = s + BLOCK - 1;
        if (s >= first_pos && s < first_pos + LANES) begin
          e_sob = 1;
          e_sob_lane = s - first_pos;
        end
        if (e >= first_pos && e < first_pos + LANES) begin
          e_eob = 1;
          e_eob_lane = e - first_pos;
          e_lost = m_blocks[i].lost;
          e_miss = m_blocks[i].miss;
          e_epoch = m_blocks[i].epoch;
          checked_blocks++;
        end
      end
      checked_words++;
      if (frm_valid !== 1'b1) fail("frm_valid low for an accepted word");
      if (frm_llr !== m_word_llr[w] || frm_erase !== m_word_erase[w])
        fail("frm data differs from the input word");
      if (frm_sob !== e_sob || (e_sob && frm_sob_lane !== 8'(e_sob_lane)))
        fail($sformatf(
             "word %0d sob %b lane %0d, model %b lane %0d",
             w,
             frm_sob,
             frm_sob_lane,
             e_sob,
             e_sob_lane
             ));
      if (frm_eob !== e_eob || (e_eob && frm_eob_lane !== 8'(e_eob_lane)))
        fail($sformatf(
             "word %0d eob %b lane %0d, model %b lane %0d",
             w,
             frm_eob,
             frm_eob_lane,
             e_eob,
             e_eob_lane
             ));
      if (e_eob && (frm_lock_lost !== e_lost || frm_marker_miss !== e_miss || frm_epoch !== 3'(e_epoch)))
        fail($sformatf(
             "word %0d flags lost %b miss %b epoch %0d, model %b %b %0d",
             w,
             frm_lock_lost,
             frm_marker_miss,
             frm_epoch,
             e_lost,
             e_miss,
             e_epoch
             ));
    end
  endfunction

  // Count framed blocks of the model
  function automatic int framed_count();
    return m_blocks.size();
  endfunction

  function automatic void expect_blocks(string what, int minimum);
    if (m_blocks.size() < minimum)
      fail($sformatf(
           "%s: model framed %0d blocks, scenario needs %0d", what, m_blocks.size(), minimum));
  endfunction

  // Scenarios
  task automatic test_offsets();
    for (int phase = 0; phase < 32; phase++) begin
      start_run($sformatf("offset sweep, phase %0d", phase));
      push_random(phase + 160 * $urandom_range(0, 2));
      repeat (6) push_block(reg_align, $urandom_range(0, 4), 0);
      drive(40);
      expect_blocks("offset sweep", 3);
    end
  endtask

  task automatic test_lock_count_one();
    write_framer(ALIGN_DEFAULT, 8, 1, 5, 4);
    for (int phase = 0; phase < 160; phase += 7) begin
      start_run($sformatf("lock count 1, phase %0d", phase));
      push_random(phase);
      repeat (3) push_block(reg_align, 0, 0);
      gap_pct = (phase % 2) ? 20 : 0;
      drive(40);
      expect_blocks("lock count 1", 2);
    end
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  task automatic test_split_marker();
    // Marker starting at lane 120 of a word, gaps of 3 to 6 cycles inside it
    write_framer(ALIGN_DEFAULT, 8, 1, 5, 4);
    for (int gap = 0; gap <= 6; gap++) begin
      start_run($sformatf("split marker, %0d idle cycles inside", gap));
      push_random(120);
      repeat (3) push_block(reg_align, 0, 0);
      gap_before[1]   = gap;
      gap_before[50]  = gap;
      gap_before[103] = gap;
      drive(40);
    end
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  task automatic test_false_copy();
    start_run("alignment word copied into the payload during acquisition");
    push_random(37);
    push_block(reg_align, 0, 0);
    // Place a copy of the marker 900 bits into the first block
    for (int k = 0; k < 64; k++) tx_bits[37+900+k] = reg_align[k];
    repeat (5) push_block(reg_align, 0, 0);
    drive(40);
    expect_blocks("false copy", 3);
  endtask

  // A false candidate whose verify misses in the word that holds a true marker
  // above it, so the hunt resumes above the missed position in that word
  task automatic test_verify_rehunt();
    int verify_before = verify_rehunt;
    start_run("verify miss with a true marker above it in the same word");
    push_random(140);
    repeat (5) push_block(reg_align, 0, 0);
    for (int k = 0; k < 64; k++) tx_bits[40+k] = reg_align[k];
    drive(40);
    if (verify_rehunt == verify_before) fail("verify rehunt: no candidate above a verify miss");
    expect_blocks("verify rehunt", 2);
  endtask

  task automatic test_threshold();
    for (int errs = 7; errs <= 10; errs++) begin
      start_run($sformatf("markers at distance %0d, threshold 8", errs));
      push_random(61);
      repeat (2) push_block(reg_align, 0, 0);
      repeat (3) push_block(reg_align, errs, 0);
      repeat (6) push_block(reg_align, 0, 0);
      drive(40);
    end
  endtask

  task automatic test_slip(int lock_count, int unlock_count, int slip_bits, int gaps);
    write_framer(ALIGN_DEFAULT, 8, lock_count, unlock_count, 4);
    start_run(
        $sformatf(
        "slip of %0d bits, lock count %0d, unlock count %0d", slip_bits, lock_count, unlock_count));
    gap_pct = gaps;
    push_random(83);
    repeat (lock_count + 2) push_block(reg_align, 0, 0);
    // Slip mid-block: the last bits of this block are lost
    push_block(reg_align, 0, 0);
    for (int i = 0; i < slip_bits; i++) void'(tx_bits.pop_back());
    repeat (unlock_count + lock_count + 3) push_block(reg_align, 0, 0);
    drive(60);
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  task automatic test_settings_write();
    logic [63:0] other = 64'h0123_4567_89AB_CDEF;
    start_run("alignment word written while hunting");
    push_random(11);
    push_block(ALIGN_DEFAULT, 0, 0);
    repeat (5) push_block(other, 0, 0);
    // Let the default word form a candidate, then program the new word
    sched_write_word = 40;
    sched_align = other;
    drive(40);
    expect_blocks("settings write", 2);
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  task automatic test_quality(int start_row, int lock_count, int fail_limit);
    write_framer(ALIGN_DEFAULT, 8, lock_count, 5, fail_limit);
    start_run($sformatf(
              "all-zero payload from row %0d, lock count %0d, fail limit %0d",
              start_row,
              lock_count,
              fail_limit
              ));
    push_block(reg_align, 0, 1);
    repeat (start_row * 128) void'(tx_bits.pop_front());
    m_true_phase = (BLOCK - start_row * 128) % BLOCK;
    m_fail_mode  = FAIL_DISTANCE;
    repeat (4 * (lock_count + fail_limit + 3) + 4) push_block(reg_align, 0, 1);
    drive(fb_latency + 40);
    if (m_state != LOCKED || m_blocks.size() == 0 || (m_blocks[$].start % BLOCK) != m_true_phase)
      fail($sformatf("quality drop from row %0d did not end on the true phase", start_row));
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  // A settings write in the word that a quality drop lands on
  task automatic test_drop_write(int start_row, int lock_count);
    write_framer(ALIGN_DEFAULT, 8, lock_count, 5, 1);
    start_run($sformatf(
              "settings write with a quality drop, row %0d, lock count %0d, latency %0d",
              start_row,
              lock_count,
              fb_latency
              ));
    push_block(reg_align, 0, 1);
    repeat (start_row * 128) void'(tx_bits.pop_front());
    m_true_phase = (BLOCK - start_row * 128) % BLOCK;
    m_fail_mode = FAIL_DISTANCE;
    m_write_on_drop = 1;
    repeat (4 * (lock_count + 4) + 4) push_block(reg_align, 0, 1);
    drive(fb_latency + 40);
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  // Place a copy of the alignment word at stream position p
  function automatic void put_copy(longint p);
    for (int k = 0; k < 64; k++) tx_bits[p+k] = reg_align[k];
  endfunction

  // Check that the model dropped on the feedback of the blocks given
  function automatic void expect_drops(string what, longint starts[$]);
    if (m_drop_starts.size() < starts.size()) begin
      fail($sformatf("%s: model dropped %0d times, scenario needs %0d", what, m_drop_starts.size(),
                     starts.size()));
      return;
    end
    foreach (starts[i]) begin
      if (m_drop_starts[i] != starts[i])
        fail($sformatf("%s: drop %0d on the block at %0d, scenario needs %0d", what, i,
                       m_drop_starts[i], starts[i]));
    end
  endfunction

  // A drop in the word that marks a block start, one word before its marker,
  // with a settings write on the next word. The write restarts the hunt at that
  // word, which relocks on a copy placed just before the start, so the next
  // grid block starts inside the block still arriving and is not framed.
  task automatic test_drop_at_start(int unlock_count);
    longint start;
    longint fail_end;
    int overlap_before = grid_overlap;
    int miss_before = overlap_miss;
    int lost_before = overlap_lost;
    write_framer(ALIGN_DEFAULT, 8, 1, unlock_count, 1);
    start_run($sformatf("drop at a marked start, relock before it, unlock count %0d", unlock_count));
    push_random(120);
    repeat (7) push_block(reg_align, 0, 0);

    // Block 3 starts at lane 152, so its marker ends in the next word
    start = 120 + 3 * BLOCK;
    put_copy(start - 20);

    // Release block 1, the first with a rival, in the word that marks that start
    fail_end = start - BLOCK - 1;
    put_copy(120 + 5000);
    fb_latency = int'(start / LANES - fail_end / LANES);
    m_fail_mode = FAIL_ALL;
    m_write_on_drop = 1;
    drive(40);
    fb_latency = 316;

    // Check that the scenario took place in the model
    expect_drops("drop at a marked start", '{120 + BLOCK});
    if (grid_overlap == overlap_before) fail("drop at a marked start: no grid block overlapped");
    if (overlap_miss == miss_before) fail("drop at a marked start: no miss on an unframed block");
    if (unlock_count == 1 && overlap_lost == lost_before)
      fail("drop at a marked start: no loss on an unframed block");
    expect_blocks("drop at a marked start", 4);
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  // Failing feedback of a block framed four locks before the current one. Each
  // lock after the first loses its first grid marker and relocks on a copy
  // further on, and the fifth lock holds while the second block of the first
  // is released. Its epoch differs from the current one in the top bit only.
  task automatic test_stale_feedback();
    longint base = 29;
    int far_before = stale_far;
    int lost_before;
    write_framer(ALIGN_DEFAULT, 8, 1, 1, 1);
    start_run("failing feedback of a block framed four locks earlier");
    push_random(base);
    repeat (12) push_block(reg_align, 0, 0);

    // Give block 1 a rival, spoil the marker of block 2, relock on a chain of copies
    put_copy(base + 5000);
    for (int k = 0; k < 64; k += 4) tx_bits[base+2*BLOCK+k] = ~reg_align[k];
    for (int lock = 1; lock <= 4; lock++) put_copy(base + (lock + 1) * BLOCK + 300 * lock);
    for (int b = 6; b < 12; b++) put_copy(base + b * BLOCK + 1200);
    fb_latency = 419;
    m_fail_mode = FAIL_ALL;
    lost_before = total_lost;
    drive(fb_latency + 40);
    fb_latency = 316;
    if (stale_far == far_before) fail("stale feedback: no failing block four locks old");
    if (total_lost - lost_before < 5) fail("stale feedback: the current lock was not dropped");
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  // Rival rule of the quality drop on a true phase whose blocks all fail, as
  // they do in noise. Only blocks with another match in their window count.
  task automatic test_rival(string name, int lock_count, longint base, longint copies[$],
                            longint drops[$]);
    write_framer(ALIGN_DEFAULT, 8, lock_count, 5, 1);
    start_run($sformatf("rival %s", name));
    push_random(base);
    repeat (6) push_block(reg_align, 0, 0);
    foreach (copies[i]) put_copy(copies[i]);
    m_fail_mode = FAIL_ALL;
    drive(fb_latency + 40);
    expect_drops({"rival ", name}, drops);
    if (m_drop_starts.size() != drops.size())
      fail($sformatf("rival %s: model dropped %0d times, scenario needs %0d", name,
                     m_drop_starts.size(), drops.size()));
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
  endtask

  task automatic test_rivals();
    longint below;
    longint above;
    longint none[$];

    // No rival, and matches before the lock, below its lane in its own word
    test_rival("none", 3, 40, none, none);
    below = 110 + 2 * BLOCK;
    below = below - (below + 63) % LANES + 50;
    test_rival("before the lock", 3, 110, '{110 + BLOCK + 3000, below}, none);

    // Above the lock lane in its own word, for the next block
    above = 40 + 2 * BLOCK + 70;
    test_rival("above the lock lane", 3, 40, '{above}, '{40 + 3 * BLOCK});

    // Below and above the grid lane of block 1, whose marker ends in lane 150 or 20
    test_rival("below the grid lane", 1, 23, '{23 + BLOCK - 100}, '{23 + BLOCK});
    test_rival("above the grid lane", 1, 53, '{53 + BLOCK + 70}, '{53 + 2 * BLOCK});

    // Anywhere inside the block before the marker
    test_rival("inside the block", 1, 90, '{90 + BLOCK + 8000}, '{90 + 2 * BLOCK});
  endtask

  // Reset in mid-block with words still arriving, then a new stream
  task automatic test_reset_mid();
    start_run("receive reset in mid-block");
    push_random(70);
    repeat (5) push_block(reg_align, 0, 0);
    stop_word = 380;
    gap_pct   = 10;
    drive(0);
    stop_word = -1;
    rst_n = 1'b0;
    repeat (4) begin
      rx_in_valid = 1'b1;
      rx_in_llr   = {25{$urandom}};
      idle_cycle();
    end
    start_run("new stream after the mid-block reset");
    push_random(131);
    repeat (5) push_block(reg_align, 0, 0);
    drive(40);
    expect_blocks("after reset", 3);
  endtask

  initial begin
    rst_n = 1'b0;
    rx_in_valid = 1'b0;
    rx_in_llr = '0;
    rx_in_erase = '0;
    fb_valid = 1'b0;
    fb_fail = 1'b0;
    fb_epoch = '0;
    reg_write_now = 0;
    write_framer(ALIGN_DEFAULT, 8, 3, 5, 4);
    cfg_align = reg_align;
    cfg_threshold = reg_threshold;
    cfg_lock_count = reg_lock_count;
    cfg_unlock_count = reg_unlock_count;
    cfg_fail_limit = reg_fail_limit;
    cfg_framer_write = 1'b0;
    reg_write_now = 0;

    test_offsets();
    test_lock_count_one();
    test_split_marker();
    test_false_copy();
    test_verify_rehunt();
    test_threshold();
    test_slip(3, 5, 23, 0);
    test_slip(1, 1, 50, 10);
    test_slip(15, 15, 7, 0);
    test_slip(1, 5, 100, 0);
    test_settings_write();
    test_reset_mid();
    for (int row = 0; row < 128; row += 1) test_quality(row, 2, 1);
    test_quality(5, 3, 4);
    test_quality(121, 1, 2);

    // Release at every point of a block, so drops land between a block start and its marker
    for (int latency = 300; latency < 420; latency++) begin
      fb_latency = latency;
      test_quality(40, 2, 1);
      test_quality(3, 1, 1);
    end
    fb_latency = 316;

    // Quality drops with a settings write in the same word, and stale feedback
    for (int latency = 300; latency < 420; latency += 7) begin
      fb_latency = latency;
      test_drop_write(40, 2);
      test_drop_write(3, 1);
    end
    fb_latency = 316;
    test_stale_feedback();
    test_rivals();
    test_drop_at_start(1);
    test_drop_at_start(2);

    // A drop that relocks on a candidate in the last accepted word frames nothing new
    if (relock_last_word == 0) fail("no drop relocked on a candidate in the last accepted word");
    $display("drops relocking on a candidate in the last accepted word: %0d", relock_last_word);
    $display("grid blocks inside the previous framed block: %0d, their misses %0d, losses %0d",
             grid_overlap, overlap_miss, overlap_lost);
    $display("candidates above a verify miss in the same word: %0d", verify_rehunt);
    $display("failing feedback of earlier locks ignored: %0d, four locks old %0d", stale_ignored,
             stale_far);

    $display("checked %0d words, %0d block ends, %0d lock acquisitions, %0d losses", checked_words,
             checked_blocks, total_acq, total_lost);
    if (errors == 0 && checked_blocks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
