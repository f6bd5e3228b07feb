// Erasure column and pass table tests

typedef class imt_test;

// Reset value of ERASE_LIMIT as the interface specification gives it
localparam int ERASE_LIMIT_RESET = 99;

// One built block and the flags that the specification gives it
class imt_erase_case;
  string         kind;
  int            start;
  imt_block_spec spec;
  int            rows [4];
  int            columns [4];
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
  localparam int LONG_RUN_MAX = 380;
  localparam int EDGE_RUN_SHORT = 131;
  localparam int EDGE_RUN_LONG = 132;
  localparam int STATUS_CLEAN = 0;
  localparam int STATUS_LOW_CONFIDENCE = 4;

  // ERASE_LIMIT above every count that the column-rule kinds and table bursts draw, so that only the column rule
  // flags them
  localparam int COLUMN_RULE_LIMIT = 280;

  imt_test        test;
  imt_env         env;
  bit [6:0]       column_of [127];
  int             position_of [128];
  imt_erase_case  cases [$];
  imt_erase_case  case_at [int];
  int             gain = 8;
  int             floor_value = 1;
  int             erase_limit = ERASE_LIMIT_RESET;
  bit             lane_seen [160];
  int             spill_until;
  int             long_runs_built;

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

  function void sort_four(ref int positions [4]);
    for (int i = 1; i < 4; i++)
      for (int k = i; k > 0 && positions[k] < positions[k-1]; k--) begin
        int swap;
        swap = positions[k];
        positions[k] = positions[k-1];
        positions[k-1] = swap;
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
    sort_four(positions);
  endfunction

  // Draw a weight-4 codeword through position 127, the other three in 1..126
  function void weight_four_through_last(output int positions [4]);
    forever begin
      int a;
      int b;
      int c;
      a = $urandom_range(1, 126);
      b = $urandom_range(1, 126);
      if (a == b) continue;
      c = position_of[column_of[a] ^ column_of[b]];
      if (c == 0 || c == a || c == b) continue;
      positions = '{a, b, c, 127};
      break;
    end
    sort_four(positions);
  endfunction

  // Position 127 has no syndrome column, only the overall parity
  function bit is_codeword(int positions [4]);
    bit [6:0] syndrome;
    syndrome = 0;
    foreach (positions[i]) if (positions[i] < 127) syndrome ^= column_of[positions[i]];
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
    imt_erase_count counted;
    counted = count_erasures(erased);
    c.erased = counted.erased;
    c.full_columns = counted.full_columns;
    c.deepest = counted.deepest;
    c.column_rule = counted.column_rule;
  endfunction

  // Whether a kind must set the column rule (1), must not (0), or either (-1)
  static function int rule_of(string kind);
    case (kind)
      "four_rows", "three_rows", "exact_four", "edge_run_132", "long_run": return 1;
      "three_cols", "edge_run_131": return 0;
      default: return -1;
    endcase
  endfunction

  // Kinds whose last erase group runs into the next block
  static function bit spills(string kind);
    return kind == "three_cols" || kind == "edge_run_131" || kind == "edge_run_132";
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
      "exact_four": begin
        int column;
        // Put one group in each of two rows, which share exactly 4 columns when their grids lie 16 lanes apart
        column = $urandom_range(24, 100);
        c.rows[0] = $urandom_range(1, 126);
        do c.rows[1] = $urandom_range(1, 126); while (c.rows[1] == c.rows[0]);
        add_burst(c, 128 * c.rows[0] + column, 1);
        add_burst(c, 128 * c.rows[1] + column + $urandom_range(0, 38) - 19, 1);
        add_random_bursts(c, $urandom_range(0, 1), 40);
      end
      "three_cols": begin
        // Groups of two rows share a multiple of 4 columns unless both end at column 127, and only row 127 does so
        // without wrapping into the next row. So erase the last group of row 127 and of one other row of a weight-4
        // row word through row 127. At block starts of 3 modulo 4 the later of the two groups can start at
        // column 125, leaving exactly 3 columns with 2 erased positions.
        weight_four_through_last(c.rows);
        c.columns = '{position_of[column_of[125] ^ column_of[126]], 125, 126, 127};
        sort_four(c.columns);
        add_burst(c, 128 * c.rows[$urandom_range(0, 2)] + 127, 1);
        add_burst(c, 128 * 127 + 127, 1);
        add_random_bursts(c, $urandom_range(0, 1), 40);
      end
      "edge_run_131": add_burst(c, 16384 - EDGE_RUN_SHORT, EDGE_RUN_SHORT);
      "edge_run_132": add_burst(c, 16384 - EDGE_RUN_LONG, EDGE_RUN_LONG);
      "long_run": begin
        int groups;
        int first_group;
        groups = (long_runs_built == 0) ? LONG_RUN_MAX / 20 : $urandom_range(7, LONG_RUN_MAX / 20);
        first_group = $urandom_range((c.start + 64) / 20 + 1, (c.start + 16364) / 20 - groups);
        add_burst(c, 20 * first_group + $urandom_range(0, 19) - c.start, 20 * (groups - 1) + 1);
      end
      default: add_random_bursts(c, $urandom_range(2, 4), 120);
    endcase
    widen(c, erased);
    count_columns(c, erased);

    // Keep the draw only when it makes the intended case
    if (c.erased > erase_limit) return 0;
    case (c.kind)
      "four_rows": begin
        bit payload_hit;
        payload_hit = 0;
        foreach (c.rows[i]) foreach (c.columns[k]) if (c.rows[i] < 120 && c.columns[k] < 120) payload_hit = 1;
        return c.column_rule && payload_hit;
      end
      "three_rows", "long_run": return c.column_rule;
      "exact_four": return c.full_columns == IMT_ERASE_COL_COUNT && c.deepest == IMT_ERASE_COL_DEPTH;
      "three_cols": return c.full_columns == IMT_ERASE_COL_COUNT - 1;
      "edge_run_131": return c.erased == EDGE_RUN_SHORT && c.full_columns == EDGE_RUN_SHORT - 128;
      "edge_run_132": return c.erased == EDGE_RUN_LONG && c.full_columns == EDGE_RUN_LONG - 128;
      default: return 1;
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

    // Check the block start that the kind needs
    if ((kind == "three_cols" && c.start % 4 != 3) ||
        (kind == "edge_run_131" && (c.start + 16384 - EDGE_RUN_SHORT) % 20 != 0) ||
        (kind == "edge_run_132" && (c.start + 16384 - EDGE_RUN_LONG) % 20 != 0)) begin
      env.fail($sformatf("a %0s block cannot start at %0d", kind, c.start));
      return c;
    end
    tries = 0;
    while (!draw(c, erased)) begin
      tries++;
      if (tries == 2000) begin
        env.fail($sformatf("no %0s block could be drawn at %0d (spill %0d, erased %0d, columns %0d)", kind, c.start, c.spill, c.erased, c.full_columns));
        break;
      end
    end
    if (kind == "long_run") long_runs_built++;
    if (st.add_block(c.spec) != c.start) env.fail("block start moved while building");
    foreach (c.spec.erase_first[i])
      if ((c.start + c.spec.erase_first[i] + c.spec.erase_length[i] - 1) / 20 * 20 + 20 > spill_until)
        spill_until = (c.start + c.spec.erase_first[i] + c.spec.erase_length[i] - 1) / 20 * 20 + 20;
    if ((kind == "four_rows" || kind == "three_rows" || kind == "three_cols") &&
        !(is_codeword(c.rows) && is_codeword(c.columns)))
      env.fail($sformatf("a drawn weight-4 word of a %0s block is not a codeword", kind));
    if (kind == "four_rows" || kind == "three_rows" || kind == "three_cols") cover_product(st, c, erased);
    cases.push_back(c);
    case_at[c.start] = c;
    return c;
  endfunction

  // Derive each block's flag from the packed input: erased groups, conditioned magnitudes and columns
  function void expect_flags(imt_stream st, imt_erase_case c);
    bit erased [16384];
    int total;
    int rule;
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
    rule = rule_of(c.kind);
    if (rule >= 0 && rule != c.column_rule)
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
    long_runs_built = 0;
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
      if (rule_of(c.kind) == 1 && clean)
        env.fail($sformatf("%0s block at %0d: reported clean under the column rule", c.kind, c.start));

      // One burst of up to 256 bits on a clean channel must leave the payload intact
      if ((c.kind == "edge_run_131" || c.kind == "edge_run_132") && s.payload != c.spec.payload)
        env.fail($sformatf("%0s block at %0d: %0d payload bits wrong after one burst", c.kind, c.start,
                           $countones(s.payload ^ c.spec.payload)));
      if (c.kind == "four_rows" && low_confidence && !clean) imt_cover::hit("low_conf_cols");
      if (c.kind == "three_rows" && low_confidence && !clean) imt_cover::hit("low_conf_three_rows");
      if (c.kind == "exact_four" && low_confidence && !clean) imt_cover::hit("low_conf_exact_four");
      if (c.kind == "three_cols" && !low_confidence) imt_cover::hit("not_low_conf_three_cols");
      if (c.kind == "edge_run_131" && !low_confidence) imt_cover::hit("not_low_conf_run_131");
      if (c.kind == "edge_run_132" && low_confidence && !clean) imt_cover::hit("low_conf_run_132");
      if (c.kind == "long_run" && low_confidence && !clean) imt_cover::hit("low_conf_long_run");
      if (c.kind == "long_run" && c.erased >= LONG_RUN_MAX) imt_cover::hit("long_run_380");
    end
    foreach (cases[i]) if (!cases[i].released) env.fail($sformatf("%0s block at %0d never came out", cases[i].kind, cases[i].start));
  endfunction

  // Blocks of a stream that start at a given lane modulo 20
  static function int slots_at(int prefix, int residue, int blocks);
    int count;
    count = 0;
    for (int i = 0; i < blocks; i++) count += ((prefix + 16384 * i) % 20 == residue);
    return count;
  endfunction

  // Start lane modulo 20 of the blocks whose last groups make an edge run
  static function int run_residue(string run_kind);
    int length;
    length = (run_kind == "edge_run_131") ? EDGE_RUN_SHORT : EDGE_RUN_LONG;
    return (length - 16384 % 20 + 20) % 20;
  endfunction

  // Place the edge runs on the blocks whose start suits them and shuffle the other kinds around them, so that no
  // block whose group spills into the next block precedes another such block
  function bit arrange(int prefix, string run_kind, string others [$], ref string kinds [$]);
    int residue;
    int blocks;
    residue = run_residue(run_kind);
    blocks = others.size() + 2;
    if (slots_at(prefix, residue, blocks) != 2) return 0;
    for (int tries = 0; tries < 1000; tries++) begin
      string pool [$];
      bit adjacent;
      pool = others;
      for (int i = pool.size() - 1; i > 0; i--) begin
        int k;
        string swap;
        k = $urandom_range(0, i);
        swap = pool[i];
        pool[i] = pool[k];
        pool[k] = swap;
      end
      kinds.delete();
      for (int i = 0; i < blocks; i++)
        if ((prefix + 16384 * i) % 20 == residue) kinds.push_back(run_kind);
        else kinds.push_back(pool.pop_front());
      adjacent = 0;
      for (int i = 1; i < blocks; i++) if (spills(kinds[i]) && spills(kinds[i-1])) adjacent = 1;
      if (!adjacent) return 1;
    end
    return 0;
  endfunction

  // Lanes of the given classes modulo 32
  static function void lanes_of(int classes [$], ref int lanes [$]);
    lanes.delete();
    for (int p = 0; p < 160; p++) foreach (classes[i]) if (p % 32 == classes[i]) lanes.push_back(p);
  endfunction

  // Take one of the start lanes, in random order, on which the kinds can be arranged
  function int choose_start(int lanes [$], string run_kind, string others [$], ref string kinds [$]);
    for (int i = lanes.size() - 1; i > 0; i--) begin
      int k;
      int swap;
      k = $urandom_range(0, i);
      swap = lanes[i];
      lanes[i] = lanes[k];
      lanes[k] = swap;
    end
    foreach (lanes[i]) if (arrange(lanes[i], run_kind, others, kinds)) return lanes[i];
    env.fail($sformatf("no start lane fits %0d blocks with two %0s blocks", others.size() + 2, run_kind));
    return 0;
  endfunction

  task erase_cols();
    int prefix;
    int lanes [$];
    int distinct;
    string kinds [$];
    env.keep_seen = 1;
    test.write(12'h010, test.framer_value(8, 1, 5, 4));
    erase_limit = COLUMN_RULE_LIMIT;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));

    // Start the streams at lanes 0 and 159 and at two random lanes, each from its own class modulo 32, so that
    // their blocks start at 20 distinct lanes. Runs that end at the block end need blocks that start at 7 (131
    // positions) or 8 (132) modulo 20, and a stream with three_cols blocks needs room for them between the runs.
    prefix = choose_start('{0}, "edge_run_132", '{"four_rows", "four_rows", "four_rows", "three_rows", "exact_four",
                                                   "random"}, kinds);
    run_stream(prefix, kinds);
    prefix = choose_start('{159}, "edge_run_131", '{"three_cols", "three_cols", "four_rows", "four_rows", "three_rows",
                                                     "exact_four"}, kinds);
    run_stream(prefix, kinds);
    lanes_of('{3, 7, 11, 15}, lanes);
    prefix = choose_start(lanes, "edge_run_131", '{"three_cols", "three_cols", "four_rows", "four_rows", "exact_four",
                                                  "random"}, kinds);
    run_stream(prefix, kinds);

    // Long runs with ERASE_LIMIT above their count, so that only the column rule flags them
    erase_limit = 400;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));
    lanes_of('{20, 24}, lanes);
    prefix = choose_start(lanes, "edge_run_132", '{"long_run", "long_run", "long_run", "long_run", "long_run",
                                                  "long_run"}, kinds);
    run_stream(prefix, kinds);
    erase_limit = ERASE_LIMIT_RESET;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));

    distinct = 0;
    foreach (lane_seen[i]) distinct += lane_seen[i];
    imt_cover::hit("erase_cols_start_lanes", distinct);
    test.require("low_conf_cols", 7);
    test.require("low_conf_three_rows", 2);
    test.require("low_conf_exact_four", 3);
    test.require("not_low_conf_three_cols", 4);
    test.require("not_low_conf_run_131", 4);
    test.require("low_conf_run_132", 4);
    test.require("low_conf_long_run", 6);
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
    erase_limit = COLUMN_RULE_LIMIT;
    test.write(12'h014, test.cond_value(gain, floor_value, erase_limit));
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
