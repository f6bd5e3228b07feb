// Erasure column and pass table tests

typedef class imt_test;

// One built block and the flags that the specification gives it
class imt_erase_case;
  string         kind;
  int            start;
  imt_block_spec spec;
  int            rows [4];
  int            columns [4];
  int            omitted;
  int            spill;
  int            erased;
  int            mean;
  int            full_columns;
  int            deepest;
  bit            column_rule;
  bit            low_confidence;
  bit            released;
endclass

class imt_erase_test;
  localparam int COLUMN_DEPTH = 4;
  localparam int COLUMN_COUNT = 4;
  localparam int LONG_RUN_MAX = 384;
  localparam int STATUS_CLEAN = 0;
  localparam int STATUS_LOW_CONFIDENCE = 4;

  imt_test        test;
  imt_env         env;
  bit [6:0]       column_of [127];
  int             position_of [128];
  imt_erase_case  cases [$];
  imt_erase_case  case_at [int];
  int             gain = 8;
  int             floor_value = 1;
  int             erase_limit = 280;
  bit             lane_seen [160];
  int             spill_until;

  function new(imt_test test);
    this.test = test;
    env = test.env;
    build_code();
  endfunction

  // Build the syndrome columns h_j = x^(126-j) mod x^7 + x^3 + 1
  function void build_code();
    bit [7:0] value;
    value = 1;
    for (int j = 126; j >= 0; j--) begin
      column_of[j] = value[6:0];
      position_of[value[6:0]] = j;
      value = value << 1;
      if (value[7]) value ^= 8'h89;
    end
  endfunction

  // Draw a weight-4 codeword of the component code with its positions in low..high, ascending
  function void weight_four(int low, int high, output int positions [4]);
    forever begin
      int a;
      int b;
      int c;
      bit [6:0] rest;
      a = $urandom_range(low, high);
      b = $urandom_range(low, high);
      c = $urandom_range(low, high);
      if (a == b || b == c || a == c) continue;
      rest = column_of[a] ^ column_of[b] ^ column_of[c];
      if (rest == 0 || position_of[rest] < low || position_of[rest] > high) continue;
      positions = '{a, b, c, position_of[rest]};
      break;
    end
    for (int i = 1; i < 4; i++)
      for (int k = i; k > 0 && positions[k] < positions[k-1]; k--) begin
        int swap;
        swap = positions[k];
        positions[k] = positions[k-1];
        positions[k-1] = swap;
      end
  endfunction

  function bit is_codeword(int positions [4]);
    bit [6:0] syndrome;
    syndrome = 0;
    foreach (positions[i]) syndrome ^= column_of[positions[i]];
    return syndrome == 0;
  endfunction

  // Erased positions of a block from its bursts, each widened to whole 20-lane groups
  function void widen(imt_erase_case c, ref bit erased [16384]);
    foreach (erased[k]) erased[k] = (k < c.spill);
    foreach (c.spec.erase_first[i]) begin
      int first;
      int last;
      first = (c.start + c.spec.erase_first[i]) / 20 * 20 - c.start;
      last = (c.start + c.spec.erase_first[i] + c.spec.erase_length[i] - 1) / 20 * 20 + 19 - c.start;
      for (int k = first; k <= last; k++) if (k >= 0 && k < 16384) erased[k] = 1;
    end
  endfunction

  // Count erased positions per column and apply the column rule
  function void count_columns(imt_erase_case c, ref bit erased [16384]);
    int depth [128];
    foreach (depth[i]) depth[i] = 0;
    c.erased = 0;
    foreach (erased[k]) if (erased[k]) begin
      c.erased++;
      depth[k % 128]++;
    end
    c.full_columns = 0;
    c.deepest = 0;
    foreach (depth[i]) begin
      if (depth[i] >= COLUMN_DEPTH) c.full_columns++;
      if (depth[i] > c.deepest) c.deepest = depth[i];
    end
    c.column_rule = c.full_columns >= COLUMN_COUNT;
  endfunction

  function int column_depth(ref bit erased [16384], input int column);
    int depth;
    depth = 0;
    for (int r = 0; r < 128; r++) depth += erased[128 * r + column];
    return depth;
  endfunction

  // First column of the 20-lane group that holds column 127 of a row
  function int group_start(imt_erase_case c, int row);
    return 127 - (c.start + 128 * row + 127) % 20;
  endfunction

  function void add_burst(imt_erase_case c, int first, int length);
    c.spec.erase_first.push_back(first);
    c.spec.erase_length.push_back(length);
  endfunction

  // Short bursts elsewhere in the block, clear of the marker and of the block's last group
  function void add_random_bursts(imt_erase_case c, int count, int longest);
    for (int i = 0; i < count; i++) begin
      int length;
      length = $urandom_range(1, longest);
      add_burst(c, $urandom_range(64, 16364 - length), length);
    end
  endfunction

  // Draw bursts for one block kind until its erasures fit the kind
  function bit draw(imt_erase_case c, ref bit erased [16384]);
    c.spec.erase_first.delete();
    c.spec.erase_length.delete();
    c.omitted = -1;
    case (c.kind)
      "four_rows", "three_rows": begin
        int base;
        weight_four(1, 126, c.rows);
        base = $urandom_range(0, 110);
        weight_four(base, base + 16, c.columns);
        for (int i = 0; i < ((c.kind == "three_rows") ? 3 : 4); i++)
          add_burst(c, 128 * c.rows[i] + c.columns[0], c.columns[3] - c.columns[0] + 1);
        add_random_bursts(c, $urandom_range(1, 2), 40);
      end
      "short_column": begin
        int short_rows;
        // Full columns inside a row come in runs of 4, because row starts shift the 20-lane groups by 8 lanes. So
        // end the 4 rows' groups at column 127, where a block start of 3 modulo 4 lets exactly one row start its
        // group at column 125. Row 127 spills into the next block, so the other rows' spills stay below depth 4.
        c.rows[0] = 127;
        do begin
          for (int i = 1; i < 4; i++) c.rows[i] = $urandom_range(1, 126);
          short_rows = 0;
          foreach (c.rows[i]) short_rows += (group_start(c, c.rows[i]) == 125);
        end while (c.rows[1] == c.rows[2] || c.rows[2] == c.rows[3] || c.rows[1] == c.rows[3] || short_rows != 1);
        c.columns = '{124, 125, 126, 127};
        c.omitted = 0;
        foreach (c.rows[i]) add_burst(c, 128 * c.rows[i] + 127, 1);
        add_random_bursts(c, $urandom_range(1, 2), 40);
      end
      "exact_four": begin
        int column;
        int lowest;
        int highest;
        bit repeated;
        // Rows whose groups around the column start 16 lanes apart share exactly 4 erased columns
        column = $urandom_range(24, 100);
        do begin
          for (int i = 0; i < 4; i++) c.rows[i] = $urandom_range(1, 126);
          lowest = 20;
          highest = -1;
          repeated = 0;
          foreach (c.rows[i]) begin
            int offset;
            offset = (c.start + 128 * c.rows[i] + column) % 20;
            if (offset < lowest) lowest = offset;
            if (offset > highest) highest = offset;
            for (int k = 0; k < i; k++) if (c.rows[k] == c.rows[i]) repeated = 1;
          end
        end while (repeated || highest - lowest != 16);
        foreach (c.rows[i]) add_burst(c, 128 * c.rows[i] + column, 1);
      end
      "long_run": begin
        int groups;
        int first_group;
        int head;
        int tail;
        groups = (cases.size() % 6 == 0) ? LONG_RUN_MAX / 20 : $urandom_range(12, LONG_RUN_MAX / 20);
        first_group = $urandom_range((c.start + 64) / 20 + 1, (c.start + 16364) / 20 - groups);
        head = $urandom_range(0, 19);
        tail = $urandom_range(0, 19);
        add_burst(c, 20 * first_group + head - c.start, 20 * (groups - 1) + tail - head + 1);
      end
      default: add_random_bursts(c, $urandom_range(2, 4), 120);
    endcase
    widen(c, erased);
    count_columns(c, erased);

    // Keep the draw only when it makes the intended case
    case (c.kind)
      "four_rows": begin
        bit payload_hit;
        payload_hit = 0;
        foreach (c.rows[i]) foreach (c.columns[k]) if (c.rows[i] < 120 && c.columns[k] < 120) payload_hit = 1;
        return c.column_rule && c.erased <= erase_limit && payload_hit;
      end
      "three_rows": return !c.column_rule && c.erased <= erase_limit;
      "exact_four": return c.full_columns == COLUMN_COUNT && c.deepest == COLUMN_DEPTH && c.erased <= erase_limit;
      "short_column": begin
        foreach (c.columns[k])
          if (column_depth(erased, c.columns[k]) != ((k == c.omitted) ? COLUMN_DEPTH - 1 : COLUMN_DEPTH)) return 0;
        return !c.column_rule && c.erased <= erase_limit;
      end
      "long_run": return c.erased <= LONG_RUN_MAX && c.deepest < COLUMN_DEPTH && c.erased <= erase_limit;
      default: return c.erased <= erase_limit;
    endcase
  endfunction

  // Set every erased sign to the sent bit XOR the product of the row and column codewords
  function void cover_product(imt_stream st, imt_erase_case c, ref bit erased [16384]);
    bit [14399:0] info;
    bit [127:0] sent [128];
    bit [127:0] row_word;
    bit [127:0] column_word;
    info[63:0] = c.spec.align;
    info[14399:64] = c.spec.payload;
    imt_code::encode_block(info, sent);
    row_word = 0;
    column_word = 0;
    foreach (c.rows[i]) row_word[c.rows[i]] = 1;
    foreach (c.columns[k]) column_word[c.columns[k]] = 1;
    for (int k = 0; k < 16384; k++) if (erased[k]) begin
      bit value;
      int magnitude;
      value = sent[k / 128][k % 128] ^ (row_word[k / 128] & column_word[k % 128]);
      magnitude = $urandom_range(0, 15);
      st.llr[c.start + k] = value ? 5'(-1 - magnitude) : 5'(magnitude);
    end
  endfunction

  function imt_erase_case build_case(imt_stream st, string kind);
    imt_erase_case c;
    bit erased [16384];
    int tries;
    c = new();
    c.kind = kind;
    c.spec = test.spec();
    c.start = st.llr.size();
    c.spill = (spill_until > c.start) ? spill_until - c.start : 0;
    if (kind == "short_column" && c.start % 4 != 3) begin
      env.fail($sformatf("a short_column block needs a start of 3 modulo 4, not %0d", c.start));
      return c;
    end
    tries = 0;
    while (!draw(c, erased)) begin
      tries++;
      if (tries == 2000) begin
        env.fail($sformatf("no %0s block could be drawn", kind));
        break;
      end
    end
    if (st.add_block(c.spec) != c.start) env.fail("block start moved while building");
    foreach (c.spec.erase_first[i])
      if ((c.start + c.spec.erase_first[i] + c.spec.erase_length[i] - 1) / 20 * 20 + 20 > spill_until)
        spill_until = (c.start + c.spec.erase_first[i] + c.spec.erase_length[i] - 1) / 20 * 20 + 20;
    if ((kind == "four_rows" || kind == "three_rows") && !(is_codeword(c.rows) && is_codeword(c.columns)))
      env.fail("a drawn weight-4 word is not a codeword");
    if (kind == "four_rows" || kind == "three_rows" || kind == "short_column") cover_product(st, c, erased);
    cases.push_back(c);
    case_at[c.start] = c;
    return c;
  endfunction

  // Derive each block's flag from the packed input: erased groups, conditioned magnitudes and columns
  function void expect_flags(imt_stream st, imt_erase_case c);
    bit erased [16384];
    int total;
    total = 0;
    for (int k = 0; k < 16384; k++) begin
      int p;
      int code;
      int magnitude;
      p = c.start + k;
      erased[k] = st.entry_erase[st.word_entry[p / 160]][(p % 160) / 20];
      code = $signed(st.llr[p]);
      if (code < -15) code = -15;
      magnitude = (((code < 0) ? -code : code) * gain + 4) >> 3;
      if (magnitude > 15) magnitude = 15;
      if (!erased[k]) total += magnitude;
    end
    count_columns(c, erased);
    c.mean = total >> 14;
    if ((c.kind == "four_rows" || c.kind == "exact_four") != c.column_rule && c.kind != "random")
      env.fail($sformatf("%0s block at %0d: the packed stream %0s the column rule", c.kind, c.start,
                         c.column_rule ? "sets" : "does not set"));
    c.low_confidence = c.mean < floor_value || c.erased > erase_limit || c.column_rule;
    $display("block at %0d (lane %0d): %0s, %0d erased, %0d erasure-full columns, deepest %0d, mean %0d, %0s",
             c.start, c.start % 160, c.kind, c.erased, c.full_columns, c.deepest, c.mean,
             c.low_confidence ? "low-confidence" : "confident");
  endfunction

  // Play one stream of the given kinds from a receive reset, and check every block against its flags
  task run_stream(int prefix, string kinds [$]);
    imt_stream st;
    env.reset_pulse(1, 3);
    env.wait_cycles(4);
    cases.delete();
    case_at.delete();
    env.seen.delete();
    spill_until = 0;
    st = new();
    st.add_noise(prefix);
    foreach (kinds[i]) void'(build_case(st, kinds[i]));
    st.pack();
    foreach (cases[i]) expect_flags(st, cases[i]);
    test.progress($sformatf("%0d blocks from lane %0d, ERASE_LIMIT %0d", cases.size(), prefix, erase_limit));
    test.play(st);
    test.drain();
    check_seen();
  endtask

  function void check_seen();
    foreach (env.seen[i]) begin
      imt_seen_block s;
      imt_erase_case c;
      bit low_confidence;
      bit clean;
      s = env.seen[i];
      if (!case_at.exists(s.block.start)) begin
        env.fail($sformatf("block %0d framed at %0d, where no block was sent", s.block.seq, s.block.start));
        continue;
      end
      c = case_at[s.block.start];
      c.released = 1;
      lane_seen[c.start % 160] = 1;
      clean = s.status[STATUS_CLEAN];
      low_confidence = s.status[STATUS_LOW_CONFIDENCE];
      $display("released %0s block at %0d: status 0x%08h, model 0x%08h, %0d payload bits off the sent block", c.kind,
               c.start, s.status, s.block.status, $countones(s.payload ^ c.spec.payload));
      if (low_confidence != c.low_confidence)
        env.fail($sformatf("%0s block at %0d: low_confidence %0d, expected %0d (%0d erased, %0d erasure-full columns)",
                           c.kind, c.start, low_confidence, c.low_confidence, c.erased, c.full_columns));
      if (clean && low_confidence) env.fail($sformatf("%0s block at %0d: clean and low-confidence", c.kind, c.start));
      if (clean && s.payload != c.spec.payload)
        env.fail($sformatf("%0s block at %0d: clean with %0d payload bits wrong", c.kind, c.start,
                           $countones(s.payload ^ c.spec.payload)));
      if (c.kind == "four_rows" && clean)
        env.fail($sformatf("block at %0d: erasures over a weight-16 codeword reported clean", c.start));
      if (c.kind == "four_rows" && low_confidence && !clean) imt_cover::hit("low_conf_cols");
      if (c.kind == "exact_four" && low_confidence && !clean) imt_cover::hit("low_conf_exact_four");
      if (c.kind == "three_rows" && !low_confidence) imt_cover::hit("not_low_conf_three_cols");
      if (c.kind == "short_column" && !low_confidence) imt_cover::hit("not_low_conf_short_column");
      if (c.kind == "long_run" && !low_confidence) imt_cover::hit("not_low_conf_long_run");
      if (c.kind == "long_run" && c.erased >= 380) imt_cover::hit("long_run_380");
    end
    foreach (cases[i]) if (!cases[i].released) env.fail($sformatf("%0s block at %0d never came out", cases[i].kind, cases[i].start));
  endfunction

  // Shuffle the kinds so that no short_column block follows another, whose row 127 group spills into it
  function void shuffle(ref string kinds [$]);
    bit adjacent;
    do begin
      for (int i = kinds.size() - 1; i > 0; i--) begin
        int k;
        string swap;
        k = $urandom_range(0, i);
        swap = kinds[i];
        kinds[i] = kinds[k];
        kinds[k] = swap;
      end
      adjacent = 0;
      for (int i = 1; i < kinds.size(); i++) if (kinds[i] == "short_column" && kinds[i-1] == "short_column") adjacent = 1;
    end while (adjacent);
  endfunction

  task erase_cols();
    int prefixes [4];
    int lanes;
    env.keep_seen = 1;
    test.write(12'h010, test.framer_value(8, 1, 5, 4));

    // Start the streams at lanes 0 and 159 and two random lanes, each from its own lane class modulo 32
    prefixes[0] = 0;
    prefixes[1] = 159;
    prefixes[2] = 32 * $urandom_range(0, 4) + 4 * $urandom_range(0, 3) + 3;
    prefixes[3] = 32 * $urandom_range(0, 4) + $urandom_range(17, 27);
    for (int s = 0; s < 3; s++) begin
      string kinds [$];
      if (s == 0) kinds = '{"four_rows", "four_rows", "four_rows", "three_rows", "three_rows", "exact_four", "random",
                            "random"};
      else kinds = '{"four_rows", "four_rows", "four_rows", "three_rows", "short_column", "short_column",
                     "short_column", "exact_four"};
      shuffle(kinds);
      run_stream(prefixes[s], kinds);
    end

    // One long run per block, with ERASE_LIMIT above its count
    erase_limit = 400;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));
    run_stream(prefixes[3], '{"long_run", "long_run", "long_run", "long_run", "long_run", "long_run"});
    erase_limit = 280;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));

    lanes = 0;
    foreach (lane_seen[i]) lanes += lane_seen[i];
    imt_cover::hit("erase_cols_start_lanes", lanes);
    test.require("low_conf_cols", 9);
    test.require("low_conf_exact_four", 3);
    test.require("not_low_conf_three_cols", 4);
    test.require("not_low_conf_short_column", 6);
    test.require("not_low_conf_long_run", 6);
    test.require("long_run_380");
    test.require("erase_cols_start_lanes", 20);
    test.require_latency();
    env.check_counters();
  endtask

  // Pass tables far above reset, one burst of 100 to 256 bits per block on a clean channel at magnitude 4
  task tables();
    int alpha [5];
    int beta [5];
    int flat [5][2];
    int exact;
    env.keep_seen = 1;
    test.write(12'h010, test.framer_value(8, 1, 5, 4));
    flat = '{'{16, 24}, '{16, 16}, '{12, 20}, '{24, 31}, '{0, 0}};
    exact = 0;
    for (int setting = 0; setting < 5; setting++) begin
      imt_stream st;
      string name;
      for (int m = 0; m < 5; m++) begin
        alpha[m] = flat[setting][0];
        beta[m] = flat[setting][1];
        if (setting == 4) begin
          alpha[m] = $urandom_range(12, 24);
          beta[m] = $urandom_range(16, 31);
        end
        test.write(12'h140 + 4 * m, alpha[m]);
        test.write(12'h160 + 4 * m, beta[m]);
      end
      name = $sformatf("alpha %0d %0d %0d %0d %0d, beta %0d %0d %0d %0d %0d", alpha[0], alpha[1], alpha[2], alpha[3],
                       alpha[4], beta[0], beta[1], beta[2], beta[3], beta[4]);

      env.reset_pulse(1, 3);
      env.wait_cycles(4);
      cases.delete();
      case_at.delete();
      env.seen.delete();
      st = new();
      st.add_noise($urandom_range(0, 159));
      for (int i = 0; i < 6; i++) begin
        imt_erase_case c;
        int length;
        c = new();
        c.kind = "table_burst";
        c.spec = test.spec();
        c.start = st.llr.size();
        length = $urandom_range(100, 256);

        // Put every third burst in the parity rows
        if (i % 3 == 2) add_burst(c, $urandom_range(120 * 128, 16364 - length), length);
        else add_burst(c, $urandom_range(64, 16364 - length), length);
        void'(st.add_block(c.spec));
        cases.push_back(c);
        case_at[c.start] = c;
      end
      st.pack();
      foreach (cases[i]) expect_flags(st, cases[i]);
      test.progress($sformatf("6 blocks with one burst each, %0s", name));
      test.play(st);
      test.drain();
      check_seen();
      foreach (env.seen[i]) begin
        imt_seen_block s;
        s = env.seen[i];
        if (!case_at.exists(s.block.start)) continue;
        if (s.payload == case_at[s.block.start].spec.payload) begin
          exact++;
          imt_cover::hit("table_burst_exact");
          if (s.status[STATUS_CLEAN]) imt_cover::hit("table_burst_clean");
        end else
          env.fail($sformatf("block at %0d with %0s: %0d payload bits wrong, status 0x%08h", s.block.start, name,
                             $countones(s.payload ^ case_at[s.block.start].spec.payload), s.status));
      end
    end
    $display("tables: %0d of 30 blocks with their exact payload", exact);
    test.require("table_burst_exact", 30);
    test.require_latency();
    env.check_counters();
  endtask
endclass
