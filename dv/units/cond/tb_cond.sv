// Conditioner unit testbench

module tb_cond;
  `include "imt_params.vh"

  localparam int LANES = 160;
  localparam int BLOCK = 16384;
  localparam int DELAY = 3;
  localparam int COLUMNS = 128;
  localparam int GROUP = 20;
  localparam longint WATCHDOG = 1_000_000;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         frm_valid;
  logic [799:0] frm_llr;
  logic [7:0]   frm_erase;
  logic         frm_sob;
  logic [7:0]   frm_sob_lane;
  logic         frm_eob;
  logic [7:0]   frm_eob_lane;
  logic         frm_lock_lost;
  logic         frm_marker_miss;
  logic [2:0]   frm_epoch;
  logic [4:0]   cfg_gain;
  logic [3:0]   cfg_floor;
  logic [14:0]  cfg_erase_limit;
  logic [159:0] cfg_mean_table;
  logic         cnd_valid;
  logic [159:0] cnd_c_sign;
  logic [639:0] cnd_c_mag;
  logic         cnd_sob;
  logic [7:0]   cnd_sob_lane;
  logic         cnd_eob;
  logic [7:0]   cnd_eob_lane;
  logic         cnd_blk_low_conf;
  logic [4:0]   cnd_blk_clip;
  logic [4:0]   cnd_blk_scale;
  logic         cnd_blk_lock_lost;
  logic         cnd_blk_marker_miss;
  logic [2:0]   cnd_blk_epoch;

  imt_llr_cond dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frm_valid           (frm_valid),
    .frm_llr             (frm_llr),
    .frm_erase           (frm_erase),
    .frm_sob             (frm_sob),
    .frm_sob_lane        (frm_sob_lane),
    .frm_eob             (frm_eob),
    .frm_eob_lane        (frm_eob_lane),
    .frm_lock_lost       (frm_lock_lost),
    .frm_marker_miss     (frm_marker_miss),
    .frm_epoch           (frm_epoch),
    .cfg_gain            (cfg_gain),
    .cfg_floor           (cfg_floor),
    .cfg_erase_limit     (cfg_erase_limit),
    .cfg_mean_table      (cfg_mean_table),
    .cnd_valid           (cnd_valid),
    .cnd_c_sign          (cnd_c_sign),
    .cnd_c_mag           (cnd_c_mag),
    .cnd_sob             (cnd_sob),
    .cnd_sob_lane        (cnd_sob_lane),
    .cnd_eob             (cnd_eob),
    .cnd_eob_lane        (cnd_eob_lane),
    .cnd_blk_low_conf    (cnd_blk_low_conf),
    .cnd_blk_clip        (cnd_blk_clip),
    .cnd_blk_scale       (cnd_blk_scale),
    .cnd_blk_lock_lost   (cnd_blk_lock_lost),
    .cnd_blk_marker_miss (cnd_blk_marker_miss),
    .cnd_blk_epoch       (cnd_blk_epoch)
  );

  always #1 clk = ~clk;

  // Expected output of one cycle
  typedef struct {
    bit         valid;
    bit [159:0] sign;
    bit [639:0] mag;
    bit [159:0] check_mag;
    bit         sob;
    int         sob_lane;
    bit         eob;
    int         eob_lane;
    bit         low_conf;
    int         clip;
    int         scale;
    bit         lost;
    bit         miss;
    int         epoch;
  } expect_t;

  expect_t expected[longint];
  longint  cycle = 0;
  int      errors = 0;
  int      blocks_checked = 0;
  int      low_conf_seen = 0;
  int      words_checked = 0;

  // Model state
  bit          m_open;
  int          m_gain;
  int          m_floor;
  int          m_limit;
  bit [159:0]  m_table;
  int          m_prev_mean;
  longint      m_sum;
  longint      m_erased;
  int          m_column [COLUMNS];
  longint      m_next;
  int          m_full_log [$];
  bit          m_cut_start;
  int          quad_blocks = 0;
  bit          m_flag_log [$];

  // Stimulus controls
  int          llr_mode;
  int          erase_pct;
  int          gap_pct;
  int          cfg_change_pct;
  int          force_magnitude;
  int          low_lane_budget;
  bit          erase_all;
  longint      word_pos;
  bit          erase_planned;
  bit          erase_plan [longint];
  int          start_lanes [] = '{0, 37, 90, 159};
  int          run_starts [] = '{0, 40, 100, 140};
  int          split_runs [][2] = '{'{131, 129}, '{132, 128}, '{128, 132}, '{129, 131}, '{132, 148}};

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endfunction

  // Conditioning of one LLR as the decoding algorithm defines it
  function automatic int condition(logic [4:0] llr, int gain, bit erased);
    int value = $signed(llr);
    int magnitude;
    if (value < -15) value = -15;
    magnitude = value < 0 ? -value : value;
    magnitude = (magnitude * gain + 4) >> 3;
    if (magnitude > 15) magnitude = 15;
    if (erased) magnitude = 0;
    return magnitude;
  endfunction

  function automatic logic [4:0] pick_llr();
    case (llr_mode)
      1: return 5'b10000;
      2: return 5'($urandom_range(0, 6)) ^ ($urandom_range(0, 1) ? 5'b11111 : 5'b00000);
      3: return force_magnitude[4:0];
      default: return $urandom_range(0, 3) == 0 ? 5'b10000 : 5'($urandom);
    endcase
  endfunction

  // Present one word and predict the output three cycles later
  function automatic void present(bit valid, bit sob, int sob_lane, bit eob, int eob_lane,
                                  bit lost, bit miss, int epoch);
    expect_t e;
    longint sum_end = 0;
    longint erased_end = 0;
    longint sum_start = 0;
    longint erased_start = 0;
    int gain_start = cfg_gain;
    int column_end [COLUMNS] = '{default: 0};
    int column_start [COLUMNS] = '{default: 0};

    frm_valid = valid;
    frm_sob = sob;
    frm_sob_lane = sob ? sob_lane : $urandom_range(0, 159);
    frm_eob = eob;
    frm_eob_lane = eob ? eob_lane : $urandom_range(0, 159);
    frm_lock_lost = lost;
    frm_marker_miss = miss;
    frm_epoch = epoch;
    frm_erase = ($urandom_range(0, 99) < erase_pct) ? 8'($urandom) : 8'h00;
    if (erase_all) frm_erase = 8'hFF;
    if (erase_planned)
      for (int g = 0; g < LANES / GROUP; g++) frm_erase[g] = erase_plan.exists(word_pos / GROUP + g);
    for (int i = 0; i < LANES; i++) frm_llr[i*5 +: 5] = pick_llr();
    if (llr_mode == 3 && low_lane_budget > 0 && valid) begin
      frm_llr[159*5 +: 5] = 5'(force_magnitude - 1);
      low_lane_budget--;
    end

    e = '{default: 0};
    e.valid = valid;
    if (!valid) begin
      expected[cycle + DELAY] = e;
      return;
    end
    for (int i = 0; i < LANES; i++) begin
      bit in_end = m_open && (!eob || i <= eob_lane);
      bit in_start = sob && i >= sob_lane;
      bit erased = frm_erase[i / 20];
      int g = in_start ? gain_start : m_gain;
      int cm = condition(frm_llr[i*5 +: 5], g, erased);
      e.sign[i] = frm_llr[i*5 + 4];
      e.mag[i*4 +: 4] = cm;
      e.check_mag[i] = in_end || in_start;
      if (in_end) begin
        sum_end += cm;
        erased_end += erased;
        if (erased) column_end[(m_next + i) % COLUMNS]++;
      end
      if (in_start) begin
        sum_start += cm;
        erased_start += erased;
        if (erased) column_start[(i - sob_lane) % COLUMNS]++;
      end
    end
    e.sob = sob;
    e.sob_lane = sob ? sob_lane : 0;
    e.eob = eob;
    e.eob_lane = eob ? eob_lane : 0;
    if (eob) begin
      longint total = m_sum + sum_end;
      longint erased_total = m_erased + erased_end;
      int mean = total >> 14;
      int full = 0;
      bit cut_end = frm_erase[eob_lane / GROUP] && eob_lane % GROUP != GROUP - 1;
      if (m_next + eob_lane != BLOCK - 1) fail($sformatf("model places the block end at %0d", m_next + eob_lane));
      for (int c = 0; c < COLUMNS; c++) if (m_column[c] + column_end[c] >= IMT_ERASE_COL_DEPTH) full++;
      // Erased groups that no block boundary cuts fill whole sets of 4 columns
      if (!m_cut_start && !cut_end) begin
        quad_blocks += full > 0;
        if (full % 4 != 0) fail($sformatf("%0d erasure-full columns without a cut group", full));
      end
      e.low_conf = mean < m_floor || erased_total > m_limit || full >= IMT_ERASE_COL_COUNT;
      m_full_log.push_back(full);
      m_flag_log.push_back(e.low_conf);
      e.clip = m_table[m_prev_mean*10 +: 5];
      e.scale = m_table[m_prev_mean*10 + 5 +: 5];
      e.lost = lost;
      e.miss = miss;
      e.epoch = epoch;
      m_prev_mean = mean;
      m_open = 0;
    end else if (m_open) begin
      m_sum += sum_end;
      m_erased += erased_end;
      for (int c = 0; c < COLUMNS; c++) m_column[c] += column_end[c];
      m_next += LANES;
    end
    if (sob) begin
      m_open = 1;
      m_sum = sum_start;
      m_erased = erased_start;
      m_column = column_start;
      m_next = LANES - sob_lane;
      m_cut_start = frm_erase[sob_lane / GROUP] && sob_lane % GROUP != 0;
      m_gain = cfg_gain;
      m_floor = cfg_floor;
      m_limit = cfg_erase_limit;
      m_table = cfg_mean_table;
    end
    expected[cycle + DELAY] = e;
  endfunction

  function automatic void check_cycle();
    expect_t e;
    if (!expected.exists(cycle)) begin
      if (cnd_valid !== 1'b0 || cnd_sob !== 1'b0 || cnd_eob !== 1'b0) fail("output active without an input word");
      return;
    end
    e = expected[cycle];
    expected.delete(cycle);
    if (cnd_valid !== e.valid) begin
      fail($sformatf("cnd_valid %b, model %b", cnd_valid, e.valid));
      return;
    end
    if (cnd_sob !== e.sob || cnd_eob !== e.eob) fail("block marks differ");
    if (!e.valid) return;
    words_checked++;
    if (cnd_c_sign !== e.sign) fail("sign differs from the input sign");
    for (int i = 0; i < LANES; i++) begin
      if (e.check_mag[i] && cnd_c_mag[i*4 +: 4] !== 4'(e.mag[i*4 +: 4]))
        fail($sformatf("lane %0d magnitude %0d, model %0d", i, cnd_c_mag[i*4 +: 4], e.mag[i*4 +: 4]));
    end
    if (e.sob && cnd_sob_lane !== 8'(e.sob_lane)) fail("sob lane differs");
    if (e.eob) begin
      blocks_checked++;
      low_conf_seen += e.low_conf;
      if (cnd_eob_lane !== 8'(e.eob_lane)) fail("eob lane differs");
      if (cnd_blk_low_conf !== e.low_conf || cnd_blk_clip !== 5'(e.clip) || cnd_blk_scale !== 5'(e.scale)
          || cnd_blk_lock_lost !== e.lost || cnd_blk_marker_miss !== e.miss || cnd_blk_epoch !== 3'(e.epoch))
        fail($sformatf("block fields low %b clip %0d scale %0d lost %b miss %b epoch %0d, model %b %0d %0d %b %b %0d",
                       cnd_blk_low_conf, cnd_blk_clip, cnd_blk_scale, cnd_blk_lock_lost, cnd_blk_marker_miss,
                       cnd_blk_epoch, e.low_conf, e.clip, e.scale, e.lost, e.miss, e.epoch));
    end
  endfunction

  // Settings change on random cycles, so the block-start sample is exercised
  function automatic void random_settings();
    if ($urandom_range(0, 99) >= cfg_change_pct) return;
    case ($urandom_range(0, 3))
      0: cfg_gain = $urandom;
      1: cfg_floor = $urandom;
      2: cfg_erase_limit = $urandom_range(0, 3) == 0 ? 15'($urandom_range(0, 16384)) : 15'($urandom);
      default: cfg_mean_table[$urandom_range(0, 15)*10 +: 10] = $urandom;
    endcase
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    check_cycle();
  endtask

  task automatic start_run(string name);
    $display("[%0t] run: %s", $time, name);
    rst_n = 1'b0;
    frm_valid = 1'b0;
    frm_sob = 1'b0;
    frm_eob = 1'b0;
    expected.delete();
    repeat (3) step();
    // The first word comes in the first cycle after the reset ends
    rst_n = 1'b1;
    m_open = 0;
    m_gain = 8;
    m_prev_mean = 15;
    m_sum = 0;
    m_erased = 0;
  endtask

  // Send blocks of 16,384 lanes separated by a number of unframed lanes
  task automatic send_blocks(int count, int first_gap, int max_gap);
    longint pos = 0;
    longint next_start = first_gap;
    longint block_end = -1;
    int epoch = $urandom_range(0, 7);
    bit lost = 0;
    bit miss = 0;
    int sent = 0;
    while (sent < count || m_open) begin
      longint lo = pos;
      longint hi = pos + LANES - 1;
      bit sob = 0;
      bit eob = 0;
      int sob_lane = 0;
      int eob_lane = 0;
      random_settings();
      if ($urandom_range(0, 99) < gap_pct) begin
        present(0, 0, 0, 0, 0, 0, 0, 0);
        step();
        continue;
      end
      if (block_end >= lo && block_end <= hi) begin
        eob = 1;
        eob_lane = block_end - lo;
      end
      if (sent < count && next_start >= lo && next_start <= hi) begin
        sob = 1;
        sob_lane = next_start - lo;
        block_end = next_start + BLOCK - 1;
        next_start = block_end + 1 + $urandom_range(0, max_gap);
        sent++;
      end
      word_pos = pos;
      present(1, sob, sob_lane, eob, eob_lane, lost, miss, epoch);
      if (eob) begin
        lost = $urandom_range(0, 1);
        miss = $urandom_range(0, 1);
        epoch = $urandom_range(0, 7);
      end
      step();
      pos += LANES;
    end
    present(0, 0, 0, 0, 0, 0, 0, 0);
    repeat (DELAY + 2) step();
  endtask

  // Erase the 20-lane group that holds block bit 128 row + column of the block starting at start
  function automatic void erase_at(longint start, int row, int column);
    erase_plan[(start + COLUMNS * row + column) / GROUP] = 1;
  endfunction

  // Count the erased positions of each column that the plan gives the block starting at start
  function automatic void plan_profile(longint start, output int full, output int deepest, output int erased);
    int depth [COLUMNS] = '{default: 0};
    full = 0;
    deepest = 0;
    erased = 0;
    foreach (erase_plan[g])
      for (longint p = g * GROUP; p < g * GROUP + GROUP; p++)
        if (p >= start && p < start + BLOCK) begin
          depth[(p - start) % COLUMNS]++;
          erased++;
        end
    foreach (depth[c])
      if (depth[c] >= IMT_ERASE_COL_DEPTH) full++;
      else if (depth[c] > deepest) deepest = depth[c];
  endfunction

  // Add one group for each erased position of a full column, in other rows and near one column, until
  // the block has wanted_full erasure-full columns. Rows 5 apart would keep the groups 20 columns
  // apart, so the row step is random.
  function automatic bit plan_stacked(longint start, int wanted_full);
    bit saved [longint] = erase_plan;
    for (int attempt = 0; attempt < 5000; attempt++) begin
      int row = $urandom_range(1, 100);
      int column = $urandom_range(20, 100);
      int full;
      int deepest;
      int erased;
      erase_plan = saved;
      erase_at(start, row, column);
      for (int k = 1; k < IMT_ERASE_COL_DEPTH; k++)
        erase_at(start, row + k * $urandom_range(1, 9), column + $urandom_range(0, 32) - 16);
      plan_profile(start, full, deepest, erased);
      if (full == wanted_full) return 1;
    end
    erase_plan = saved;
    return 0;
  endfunction

  // Add groups at an edge column of the edge row and near it in other rows, so that as many columns
  // as possible up to most are erasure-full and another column holds one erasure less. The block
  // start fixes which counts the 20-lane groups can reach, so fewer are tried in turn.
  function automatic int plan_edge_column(longint start, bit last, int most);
    bit saved [longint] = erase_plan;
    for (int wanted = most; wanted >= 0; wanted--)
      for (int attempt = 0; attempt < 2000; attempt++) begin
        int full;
        int deepest;
        int erased;
        erase_plan = saved;
        erase_at(start, last ? 127 : 0, last ? 127 : 0);
        for (int k = 1; k < IMT_ERASE_COL_DEPTH; k++)
          erase_at(start, $urandom_range(1, 120), last ? 127 - $urandom_range(0, 19) : $urandom_range(0, 19));
        plan_profile(start, full, deepest, erased);
        if (full == wanted && deepest == IMT_ERASE_COL_DEPTH - 1) return full;
      end
    erase_plan = saved;
    return -1;
  endfunction

  // Add a run of groups that covers block bits first..last, and check that the groups erase exactly
  // those bits of the block
  function automatic void plan_run(longint start, int first, int last);
    int full;
    int deepest;
    int erased;
    int wanted = (last < BLOCK - 1 ? last : BLOCK - 1) - (first > 0 ? first : 0) + 1;
    for (longint p = start + first; p <= start + last; p++) erase_plan[p / GROUP] = 1;
    plan_profile(start, full, deepest, erased);
    if (erased != wanted) fail($sformatf("run %0d..%0d of the block at %0d erases %0d bits", first, last, start, erased));
  endfunction

  // Send the planned blocks and check that the model saw the planned columns and flags
  task automatic send_planned(string name, int count, int first_gap, bit flagged [$]);
    int full [$];
    int erased [$];
    m_full_log.delete();
    m_flag_log.delete();
    for (int b = 0; b < count; b++) begin
      int f;
      int deepest;
      int e;
      plan_profile(first_gap + longint'(b) * BLOCK, f, deepest, e);
      full.push_back(f);
      erased.push_back(e);
      $display("[%0t] case %s: block %0d at lane %0d, %0d erased, %0d erasure-full columns, deepest other column %0d",
               $time, name, b, (first_gap + b * BLOCK) % LANES, e, f, deepest);
    end
    erase_planned = 1;
    send_blocks(count, first_gap, 0);
    erase_planned = 0;
    erase_plan.delete();
    if (m_full_log.size() != count) fail($sformatf("case %s: %0d blocks ended, %0d sent", name, m_full_log.size(), count));
    else
      for (int b = 0; b < count; b++) begin
        if (m_full_log[b] != full[b])
          fail($sformatf("case %s: model counts %0d erasure-full columns in block %0d, plan %0d", name, m_full_log[b], b, full[b]));
        if (m_flag_log[b] != flagged[b])
          fail($sformatf("case %s: model flag %0d in block %0d, case wants %0d", name, m_flag_log[b], b, flagged[b]));
      end
  endtask

  initial begin
    rst_n = 1'b0;
    frm_valid = 1'b0;
    frm_llr = '0;
    frm_erase = '0;
    frm_sob = 1'b0;
    frm_sob_lane = '0;
    frm_eob = 1'b0;
    frm_eob_lane = '0;
    frm_lock_lost = 1'b0;
    frm_marker_miss = 1'b0;
    frm_epoch = '0;
    cfg_gain = 5'd8;
    cfg_floor = 4'd1;
    cfg_erase_limit = 15'd2048;
    for (int i = 0; i < 16; i++) cfg_mean_table[i*10 +: 10] = {5'd16, 5'(i < 12 ? 8 + 2 * i : 31)};
    llr_mode = 0;
    erase_pct = 5;
    gap_pct = 0;
    cfg_change_pct = 0;
    low_lane_budget = 0;
    erase_all = 0;
    erase_planned = 0;

    // Most negative code, default settings, first block uses entry 15
    start_run("most negative code, back-to-back blocks");
    llr_mode = 1;
    send_blocks(3, 40, 0);

    // Reset in the middle of a block, words still arriving
    start_run("reset in mid-block");
    llr_mode = 0;
    fork
      send_blocks(2, 5, 0);
      begin
        repeat (150) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    start_run("random codes, valid gaps, erasures, settings changing every few cycles");
    llr_mode = 0;
    erase_pct = 30;
    gap_pct = 15;
    cfg_change_pct = 20;
    send_blocks(12, 7, 400);

    start_run("small codes with gains that round to zero");
    llr_mode = 2;
    erase_pct = 10;
    gap_pct = 5;
    cfg_change_pct = 0;
    for (int gain = 0; gain < 4; gain++) begin
      cfg_gain = gain;
      send_blocks(2, 0, 200);
    end

    start_run("erase flags on every group, blocks meeting inside a word");
    llr_mode = 0;
    erase_pct = 60;
    gap_pct = 0;
    cfg_gain = 8;
    cfg_erase_limit = 15'd5000;
    send_blocks(10, 131, 3);

    // Block mean exactly on each table boundary and one below it
    start_run("block mean at the table boundaries");
    llr_mode = 3;
    erase_pct = 0;
    gap_pct = 5;
    cfg_gain = 8;
    cfg_erase_limit = 15'd16384;
    for (int magnitude = 1; magnitude <= 15; magnitude++) begin
      force_magnitude = magnitude;
      cfg_floor = magnitude;
      low_lane_budget = 0;
      send_blocks(1, 17, 0);
      low_lane_budget = 1;
      send_blocks(1, 17, 0);
    end

    // Erased count at the limit and one over it
    start_run("erased positions against the limit");
    llr_mode = 0;
    erase_pct = 100;
    cfg_floor = 0;
    for (int limit = 0; limit < 4; limit++) begin
      cfg_erase_limit = $urandom_range(1, 16384);
      send_blocks(2, 59, 50);
    end
    erase_all = 1;
    cfg_erase_limit = 15'd16384;
    send_blocks(1, 3, 0);
    cfg_erase_limit = 15'd16383;
    send_blocks(1, 3, 0);


    // Erasure-full columns against the column rule, with the other two rules out of reach
    start_run("erasure-full columns at several block starts");
    llr_mode = 0;
    erase_pct = 0;
    erase_all = 0;
    gap_pct = 5;
    cfg_gain = 8;
    cfg_floor = 0;
    cfg_erase_limit = 15'd16384;
    foreach (start_lanes[i]) begin
      int first_gap;
      longint next;
      first_gap = start_lanes[i];
      next = first_gap + BLOCK;
      // Four full columns in the first block and fewer in the second, which starts inside an
      // erased group, so the word between them is erased on both sides of the boundary
      erase_at(next, 0, 0);
      if (!plan_stacked(first_gap, IMT_ERASE_COL_COUNT)) fail("no plan with four erasure-full columns");
      if (plan_edge_column(next, 0, IMT_ERASE_COL_COUNT - 1) < 0) fail("no plan below the column count");
      send_planned($sformatf("four then fewer full columns, first block at lane %0d", first_gap), 2, first_gap,
                   '{1'b1, 1'b0});
    end

    // One column short of the count, with erasures in the first and last word. Three full columns
    // need a block start of 3 modulo 4 that does not put a group boundary at column 127.
    start_run("three erasure-full columns beside columns of one");
    cfg_floor = 0;
    cfg_erase_limit = 15'd16384;
    erase_at(35, 0, 60);
    if (plan_edge_column(35, 1, IMT_ERASE_COL_COUNT - 1) != IMT_ERASE_COL_COUNT - 1)
      fail("no plan with three erasure-full columns");
    send_planned("three full columns, block at lane 35", 1, 35, '{1'b0});

    // A run of n erased bits fills n - 128 columns, so runs of 131 and 132 bits sit on either side of
    // the count. Whole groups make such runs only where the block start or end cuts a group, which
    // fixes the block start modulo 20.
    start_run("single erasure runs against the column rule");
    cfg_floor = 0;
    cfg_erase_limit = 15'd1000;
    foreach (run_starts[i]) begin
      int lane;
      lane = run_starts[i];
      plan_run(lane + 9, 0, 130);
      send_planned($sformatf("run of 131 at the block start, block at lane %0d", lane + 9), 1, lane + 9, '{1'b0});
      plan_run(lane + 8, 0, 131);
      send_planned($sformatf("run of 132 at the block start, block at lane %0d", lane + 8), 1, lane + 8, '{1'b1});
      plan_run(lane + 7, BLOCK - 131, BLOCK + 40);
      send_planned($sformatf("run of 131 at the block end, block at lane %0d", lane + 7), 1, lane + 7, '{1'b0});
      plan_run(lane + 8, BLOCK - 132, BLOCK + 40);
      send_planned($sformatf("run of 132 at the block end, block at lane %0d", lane + 8), 1, lane + 8, '{1'b1});
    end

    // One run across the boundary of two blocks in a row. The two parts add up to whole groups, so
    // the boundary lies at the length of the first part modulo 20.
    foreach (split_runs[i]) begin
      int head;
      int tail;
      int first_gap;
      int full;
      int deepest;
      int erased;
      head = split_runs[i][0];
      tail = split_runs[i][1];
      first_gap = (head + 16 * GROUP - BLOCK % GROUP) % GROUP + GROUP;
      plan_run(first_gap, BLOCK - head, BLOCK + tail - 1);
      plan_profile(first_gap + BLOCK, full, deepest, erased);
      if (erased != tail) fail($sformatf("split run leaves %0d bits in the second block, %0d planned", erased, tail));
      send_planned($sformatf("run of %0d then %0d across a block boundary", head, tail), 2, first_gap,
                   '{head > 131, tail > 131});
    end

    // Runs of whole groups inside the block and runs longer than a row at each end
    plan_run(20, 6000, 6119);
    send_planned("run of 120 inside the block", 1, 20, '{1'b0});
    plan_run(20, 6000, 6139);
    send_planned("run of 140 inside the block", 1, 20, '{1'b1});
    plan_run(40, BLOCK - 384, BLOCK - 1);
    send_planned("run of 384 at the block end", 1, 40, '{1'b1});
    plan_run(76, 0, 383);
    send_planned("run of 384 at the block start", 1, 76, '{1'b1});
    plan_run(20, 6000, 6399);
    send_planned("run of 400 inside the block", 1, 20, '{1'b1});

    // Erased count at the limit with the column rule silent
    start_run("single run against the limit");
    cfg_floor = 0;
    cfg_erase_limit = 15'd131;
    plan_run(47, BLOCK - 131, BLOCK + 40);
    send_planned("run of 131 at a limit of 131", 1, 47, '{1'b0});
    cfg_erase_limit = 15'd130;
    plan_run(47, BLOCK - 131, BLOCK + 40);
    send_planned("run of 131 at a limit of 130", 1, 47, '{1'b1});

    $display("checked %0d words, %0d blocks, %0d low-confidence, %0d with uncut erased groups, %0d errors",
             words_checked, blocks_checked, low_conf_seen, quad_blocks, errors);
    if (errors == 0 && blocks_checked > 0 && low_conf_seen > 0) $display("TEST PASSED");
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
