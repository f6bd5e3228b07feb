// Reference model self-test

module tb_crx_model_selftest;
  import imt_crx_model_pkg::*;

  `include "imt_crx_phase_tables.vh"
  `include "imt_crx_adapt_cos.vh"
  `include "imt_crx_recip.vh"

  localparam int PILOT_LANE = 7;
  localparam int AMP = 16;
  localparam int BIT_RING = 1 << 16;
  localparam int OFFSET_RANGE = 100;

  // Simple DP-16QAM source with PRBS pilots at two samples per symbol
  class selftest_source;
    imt_crx_prbs prbs_x;
    imt_crx_prbs prbs_y;
    real         angle;
    real         freq;
    real         sigma;
    int          rand_state;
    longint      symbol_count;
    longint      data_count;
    bit [7:0]    data_bits[BIT_RING];
    real         sym_i[2][6];
    real         sym_q[2][6];
    real         phase;
    int          skew;
    longint      step_symbol;
    real         late_i[4];
    real         late_q[4];

    function new(real angle_value, real freq_value, real sigma_value, int seed);
      prbs_x = new(0, 7'h5b);
      prbs_y = new(1, 7'h2e);
      angle = angle_value;
      freq = freq_value;
      sigma = sigma_value;
      rand_state = seed;
      symbol_count = 0;
      data_count = 0;
      skew = 0;
      step_symbol = -1;
      for (int k = 0; k < 4; k++) begin
        late_i[k] = 0.0;
        late_q[k] = 0.0;
      end
      phase = 0.0;
      for (int p = 0; p < 2; p++)
        for (int k = 0; k < 6; k++) begin
          sym_i[p][k] = 0.0;
          sym_q[p][k] = 0.0;
        end
    endfunction

    function int next_random();
      rand_state = rand_state * 1103515245 + 12345;
      return (rand_state >>> 8) & 32'h7fffff;
    endfunction

    function real uniform();
      return (real'(next_random()) + 0.5) / 8388608.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
    endfunction

    // Append the next symbol time to the lookahead of both polarizations
    function void next_symbol();
      int lane;
      int level_i;
      int level_q;
      bit [7:0] bits;
      bit [1:0] pilot;
      lane = int'(symbol_count % CRX_SYMS);
      for (int p = 0; p < 2; p++)
        for (int k = 0; k < 5; k++) begin
          sym_i[p][k] = sym_i[p][k+1];
          sym_q[p][k] = sym_q[p][k+1];
        end
      if (lane == PILOT_LANE) begin
        pilot = prbs_x.next_pilot();
        sym_i[0][5] = pilot[0] ? -3.0 : 3.0;
        sym_q[0][5] = pilot[1] ? -3.0 : 3.0;
        pilot = prbs_y.next_pilot();
        sym_i[1][5] = pilot[0] ? -3.0 : 3.0;
        sym_q[1][5] = pilot[1] ? -3.0 : 3.0;
      end else begin
        bits = 8'(next_random());
        data_bits[data_count % BIT_RING] = bits;
        data_count++;
        crx_map_16qam(bits[3:0], level_i, level_q);
        sym_i[0][5] = level_i;
        sym_q[0][5] = level_q;
        crx_map_16qam(bits[7:4], level_i, level_q);
        sym_i[1][5] = level_i;
        sym_q[1][5] = level_q;
      end

      // Delay polarization Y by whole symbols
      for (int k = 3; k > 0; k--) begin
        late_i[k] = late_i[k-1];
        late_q[k] = late_q[k-1];
      end
      late_i[0] = sym_i[1][5];
      late_q[0] = sym_q[1][5];
      sym_i[1][5] = late_i[skew];
      sym_q[1][5] = late_q[skew];
      symbol_count++;
    endfunction

    // Quantize one component to the input format
    function bit [7:0] quantize(real value);
      int code;
      code = $rtoi(value + sigma * gauss() + 1000.5) - 1000;
      if (code > 127) code = 127;
      if (code < -128) code = -128;
      return 8'(code);
    endfunction

    // Produce one input word of 42 samples per polarization
    function void next_word(output bit [671:0] word_x, output bit [671:0] word_y);
      real si[2];
      real sq[2];
      real ri[2];
      real rq[2];
      real c;
      real s;
      for (int j = 0; j < CRX_SYMS; j++) begin
        next_symbol();
        for (int half = 0; half < 2; half++) begin
          // Pulse of a windowed half-sample interpolator, exact at the symbol instants
          for (int p = 0; p < 2; p++) begin
            if (half == 0) begin
              si[p] = sym_i[p][2];
              sq[p] = sym_q[p][2];
            end else begin
              si[p] = 0.6 * (sym_i[p][2] + sym_i[p][3]) - 0.13 * (sym_i[p][1] + sym_i[p][4])
                      + 0.03 * (sym_i[p][0] + sym_i[p][5]);
              sq[p] = 0.6 * (sym_q[p][2] + sym_q[p][3]) - 0.13 * (sym_q[p][1] + sym_q[p][4])
                      + 0.03 * (sym_q[p][0] + sym_q[p][5]);
            end
          end

          // Turn the carrier a quarter at the step's symbol instant
          if (half == 0 && symbol_count - 3 == step_symbol) phase = phase + 1.5707963267948966;

          // Rotate the polarization, then offset the carrier
          c = $cos(angle);
          s = $sin(angle);
          ri[0] = c * si[0] - s * si[1];
          rq[0] = c * sq[0] - s * sq[1];
          ri[1] = s * si[0] + c * si[1];
          rq[1] = s * sq[0] + c * sq[1];
          c = $cos(phase);
          s = $sin(phase);
          word_x[32*j+16*half+:8] = quantize(AMP * (c * ri[0] - s * rq[0]));
          word_x[32*j+16*half+8+:8] = quantize(AMP * (s * ri[0] + c * rq[0]));
          word_y[32*j+16*half+:8] = quantize(AMP * (c * ri[1] - s * rq[1]));
          word_y[32*j+16*half+8+:8] = quantize(AMP * (s * ri[1] + c * rq[1]));
          phase = phase + 3.141592653589793 * freq;
          if (phase > 3.141592653589793) phase = phase - 6.283185307179586;
        end
      end
    endfunction
  endclass

  imt_crx_model   model;
  selftest_source source;
  int             failures;
  int             words;
  int             lock_bound;
  int             settle;
  int             lock_word;
  int             checked_words;
  int             offset;
  bit [799:0]     llr;
  bit [7:0]       erase;
  int unsigned    out_word;
  int unsigned    expected_word;
  bit [671:0]     word_x;
  bit [671:0]     word_y;
  longint         bit_errors;
  int             erased_words;
  int             erased_flags;

  // Hard decisions of one output word's 160 lanes, bit 1 for a negative LLR
  function automatic bit [159:0] hard_bits(bit [799:0] value);
    bit [159:0] bits;
    for (int i = 0; i < CRX_LANES; i++) bits[i] = value[5*i+4];
    return bits;
  endfunction

  // Transmitted bits of 20 data symbols starting at data symbol first
  function automatic bit [159:0] sent_bits(longint first);
    bit [159:0] bits;
    for (int s = 0; s < CRX_DATA_SYMS; s++)
      bits[8*s+:8] = source.data_bits[(first + s) % BIT_RING];
    return bits;
  endfunction

  // Find the data-symbol offset of an output word within the search range
  function automatic int find_offset(bit [159:0] bits, longint word_index);
    longint first;
    for (int d = -OFFSET_RANGE; d <= OFFSET_RANGE; d++) begin
      first = word_index * CRX_DATA_SYMS + d;
      if (first >= 0 && first + CRX_DATA_SYMS <= source.data_count && sent_bits(first) == bits)
        return d;
    end
    return OFFSET_RANGE + 1;
  endfunction

  // Check the lanes of a partly erased word outside its erased flags
  function automatic void check_unerased(bit [799:0] value, bit [7:0] flags, int unsigned word_index);
    bit [159:0] diff;
    if (offset > OFFSET_RANGE) return;
    diff = hard_bits(value) ^ sent_bits(longint'(word_index) * CRX_DATA_SYMS + offset);
    for (int g = 0; g < CRX_ERASE_GROUPS; g++)
      if (!flags[g] && diff[CRX_ERASE_SPAN*g+:CRX_ERASE_SPAN] != 0) begin
        $error("output word %0d carries wrong bits in unerased group %0d", word_index, g);
        failures++;
      end
  endfunction

  // Compare the model's tables, built from the chapters' formulas, with the generated ones
  function automatic int check_tables();
    int errors;
    errors = 0;
    for (int k = 0; k <= 256; k++) begin
      if (imt_crx_tables::sine[k] != int'(CRX_SIN_TABLE[12*k+:12])) errors++;
      if (model.adapt_unit.cosine[k] != int'(CRX_ADAPT_COS[11*k+:11])) errors++;
    end
    for (int b = 0; b < CRX_BPS_PHASES; b++) begin
      if (model.bps_unit.rot_c[b] != int'(CRX_BPS_COS_TABLE[8*b+:8])) errors++;
      if (model.bps_unit.rot_s[b] != int'($signed(CRX_BPS_SIN_TABLE[8*b+:8]))) errors++;
    end
    for (int n = 0; n < 20; n++)
      if (imt_crx_nco_model::atan_step(n) != int'(CRX_ATAN_TABLE[20*n+:20])) errors++;
    for (int j = 0; j < 64; j++)
      if (model.demap_unit.recip[j] != int'(CRX_DEM_RECIP_TABLE[CRX_DEM_RECIP_W*j+:CRX_DEM_RECIP_W])) errors++;
    return errors;
  endfunction

  // Pass words 'first' to 'last' through the register model's commit rules
  function automatic void pass_words(imt_crx_regs_model regs, int first, int last);
    for (int w = first; w <= last; w++) begin
      regs.word_seen();
      regs.word_done(w & 16'hffff);
    end
  endfunction

  function automatic int expect_value(string what, int seen, int want);
    if (seen == want) return 0;
    $error("register rules: %s is %0d, %0d expected", what, seen, want);
    return 1;
  endfunction

  // Register rules of the chapter "Receiver registers": the stored-as rule of SLOPE_GAIN, the committed
  // copy across presetn and crx_rst_n, and a committed tap load that a register reset meets
  function automatic int check_register_rules();
    imt_crx_regs_model regs;
    int errors;
    bit [31:0] data;
    errors = 0;
    regs = new();

    // Store a SLOPE_GAIN below the minimum as the minimum
    for (int gain = 0; gain < 16; gain++) begin
      regs.write(CRX_REG_FREQ_LOOP, 32'h0040_0003 | (gain << CRX_FLOOP_SLOPE_GAIN_LO));
      data = regs.read(CRX_REG_FREQ_LOOP);
      errors += expect_value($sformatf("SLOPE_GAIN written as %0d", gain), data[7:4], gain < 2 ? 2 : gain);
      errors += expect_value("FREQ_GAIN beside it", data[3:0], 3);
    end
    regs.reset();

    // Commit LLR_GAIN 32 before word 0, then reset the registers in mid-interval
    regs.reset_datapath(1);
    regs.write(CRX_REG_DEMAP, 32);
    errors += expect_value("LLR_GAIN committed in datapath reset", regs.committed.llr_gain, 16);
    regs.release_datapath();
    errors += expect_value("LLR_GAIN committed after the release", regs.committed.llr_gain, 32);
    pass_words(regs, 0, 84);
    regs.reset();
    errors += expect_value("pending LLR_GAIN after presetn", regs.read(CRX_REG_DEMAP), 16);
    errors += expect_value("committed LLR_GAIN after presetn", regs.committed.llr_gain, 32);
    pass_words(regs, 85, 126);
    errors += expect_value("committed LLR_GAIN before word 128", regs.committed.llr_gain, 32);
    pass_words(regs, 127, 127);
    errors += expect_value("committed LLR_GAIN from word 128", regs.committed.llr_gain, 16);

    // Commit a tap load for words 192 on, then reset the registers before its load word
    regs.write(CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    pass_words(regs, 128, 191);
    regs.write(CRX_REG_TAP_STAGE_BASE, 32'h0005_0007);
    regs.write(CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    pass_words(regs, 192, 255);
    errors += expect_value("committed TAP_LOAD", regs.committed.tap_load, 1);
    pass_words(regs, 256, 270);
    regs.reset();
    errors += expect_value("CMD after presetn", regs.read(CRX_REG_CMD), 0);
    errors += expect_value("TAP_STAGE[0] after presetn", regs.read(CRX_REG_TAP_STAGE_BASE), 0);
    errors += expect_value("committed TAP_LOAD after presetn", regs.committed.tap_load, 1);
    errors += expect_value("committed staged tap 0 after presetn", regs.committed.tap_i[0], 7);
    errors += expect_value("TAP_LOAD while the committed FREEZE holds", regs.write_is_error(CRX_REG_CMD, 2), 0);
    pass_words(regs, 271, 318);
    errors += expect_value("committed TAP_LOAD at the end of its interval", regs.committed.tap_load, 1);
    pass_words(regs, 319, 319);
    errors += expect_value("committed TAP_LOAD from word 320", regs.committed.tap_load, 0);
    errors += expect_value("committed FREEZE from word 320", regs.committed.freeze, 0);
    errors += expect_value("committed staged tap 0 from word 320", regs.committed.tap_i[0], 0);

    // A datapath reset holds the reset values until its release and keeps the pending copy
    regs.write(CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    regs.write(CRX_REG_DEMAP, 40);
    pass_words(regs, 321, 383);
    regs.reset_datapath(1);
    errors += expect_value("committed FREEZE in datapath reset", regs.committed.freeze, 0);
    errors += expect_value("TAP_LOAD in datapath reset", regs.write_is_error(CRX_REG_CMD, 2), 1);
    regs.release_datapath();
    errors += expect_value("TAP_LOAD after the release", regs.write_is_error(CRX_REG_CMD, 2), 0);
    errors += expect_value("committed LLR_GAIN after the release", regs.committed.llr_gain, 40);

    // Without a reported release the committed copy is that of the released datapath at once
    regs.reset_datapath(0);
    errors += expect_value("TAP_LOAD after an unreported release", regs.write_is_error(CRX_REG_CMD, 2), 0);
    return errors;
  endfunction

  localparam int NO_PILOT = -1;

  // Run one step case on the pilot model alone and compare its decisions with the expected ones
  function automatic int run_pilot_case(string name, int confirm, int weak_pilots[$], int turned_pilot,
                                        int slips[$], int disagreements[$]);
    imt_crx_pilot_model pilot;
    imt_crx_step_source source;
    crx_cfg_t cfg;
    crx_sym_word_t word;
    int state;
    int errors;
    int lock_release;
    int slips_seen;
    int disagreements_seen;
    int erased_seen;
    bit erased_end;
    bit erased_start;
    bit [CRX_SYMS-1:0] expected_erase;

    pilot = new();
    source = new(weak_pilots, turned_pilot);
    cfg.lane_margin = 32;
    cfg.slip_confirm = confirm;
    state = CRX_ST_LANE;
    errors = 0;
    lock_release = -1;
    slips_seen = 0;
    disagreements_seen = 0;
    erased_seen = 0;

    for (int k = 0; k < source.WORDS; k++) begin
      source.next_word(k, word);
      if (!pilot.push(word, 0, 0, state, cfg)) continue;

      // Compare the decisions at pilot w+1 and the erasures of word w
      if (state == CRX_ST_LOCKED) begin
        int w;
        w = k - CRX_PILOT_DELAY;
        if (pilot.ev_slip != (w + 1 inside {slips}) || pilot.ev_disagree != (w + 1 inside {disagreements})) begin
          $error("pilot case %s: pilot %0d gives slip %0b disagreement %0b", name, w + 1, pilot.ev_slip,
                 pilot.ev_disagree);
          errors++;
        end
        slips_seen += pilot.ev_slip;
        disagreements_seen += pilot.ev_disagree;
        if (w > lock_release + 1) begin
          erased_end = w inside {slips} || w inside {disagreements} || w - 1 inside {disagreements};
          erased_start = w + 1 inside {slips} || w + 1 inside {disagreements} || w inside {disagreements};
          for (int j = 0; j < CRX_SYMS; j++)
            expected_erase[j] = j < source.LANE ? erased_end : (j > source.LANE ? erased_start : erased_end || erased_start);
          if (pilot.rel_erase != expected_erase) begin
            $error("pilot case %s: word %0d erase bits %b, %b expected", name, w, pilot.rel_erase, expected_erase);
            errors++;
          end
          for (int j = 0; j < CRX_SYMS; j++) begin
            if (j != source.LANE) erased_seen += pilot.rel_erase[j];
            if (!pilot.rel_erase[j] && (pilot.rel_word.xi[j] != source.sent_i[0][w][j] ||
                pilot.rel_word.xq[j] != source.sent_q[0][w][j] || pilot.rel_word.yi[j] != source.sent_i[1][w][j] ||
                pilot.rel_word.yq[j] != source.sent_q[1][w][j])) begin
              $error("pilot case %s: word %0d lane %0d leaves unerased in a wrong quadrant", name, w, j);
              errors++;
            end
          end
        end
      end

      // Step the acquisition state as the acquisition unit would without losses
      if (pilot.ev_lane_fail) begin
        $error("pilot case %s: lane search failed at word %0d", name, k - CRX_PILOT_DELAY);
        errors++;
      end
      if (pilot.ev_lane_ok) state = CRX_ST_SYNC;
      if (pilot.ev_sync_ok) begin
        state = CRX_ST_LOCKED;
        lock_release = k - CRX_PILOT_DELAY;
      end
    end

    if (lock_release < 0 || lock_release > source.STEP_PILOT - 20) begin
      $error("pilot case %s: sync at release %0d", name, lock_release);
      errors++;
    end
    $display("selftest: pilot case %s: %0d slips, %0d disagreements, %0d data symbols erased per polarization",
             name, slips_seen, disagreements_seen, erased_seen);
    return errors;
  endfunction

  // Check the weak-pilot rules on the review's step cases
  function automatic int check_pilot_cases();
    int errors;
    errors = 0;
    errors += run_pilot_case("C3", 3, {}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C2", 2, {}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C1", 1, {}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C2 turned 430", 2, {}, 430, {400}, {430});
    errors += run_pilot_case("C2 weak 420", 2, {420}, NO_PILOT, {400}, {});

    // Confirm a slip through a guarded weak pilot
    errors += run_pilot_case("C3 weak 402", 3, {402}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C3 weak 401", 3, {401}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C2 weak 401", 2, {401}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C2 weak 401 turned 430", 2, {401}, 430, {400}, {430});

    // Reject a weak confirming pilot without its guard
    errors += run_pilot_case("C3 weak 402 403", 3, {402, 403}, NO_PILOT, {404}, {400, 401, 402, 403});
    errors += run_pilot_case("C3 weak 402 turned 403", 3, {402}, 403, {404}, {400, 401, 402, 403});
    errors += run_pilot_case("C2 weak 401 turned 402", 2, {401}, 402, {403}, {400, 401, 402});

    // Accept a weak pilot after a slip, and never take a weak pilot as a slip
    errors += run_pilot_case("C1 weak 401", 1, {401}, NO_PILOT, {400}, {});
    errors += run_pilot_case("C1 weak 401 402", 1, {401, 402}, NO_PILOT, {400}, {401, 402});
    errors += run_pilot_case("C1 weak 400", 1, {400}, NO_PILOT, {401}, {400});
    errors += run_pilot_case("C1 weak 399", 1, {399}, NO_PILOT, {400}, {399});
    errors += run_pilot_case("C2 weak 399", 2, {399}, NO_PILOT, {400}, {399});
    errors += run_pilot_case("C3 weak 399", 3, {399}, NO_PILOT, {400}, {399});
    return errors;
  endfunction

  initial begin
    real    angle;
    real    freq;
    real    sigma;
    int     seed;
    bit [31:0] status;

    if (!$value$plusargs("words=%d", words)) words = 16000;
    if (!$value$plusargs("lock_bound=%d", lock_bound)) lock_bound = 12000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("settle=%d", settle)) settle = 8;
    angle = 0.2;
    freq = 2.0e-4;
    sigma = 1.5;
    void'($value$plusargs("sigma=%f", sigma));
    void'($value$plusargs("freq=%f", freq));
    void'($value$plusargs("angle=%f", angle));
    failures = 0;
    lock_word = -1;
    checked_words = 0;
    offset = OFFSET_RANGE + 1;
    bit_errors = 0;
    erased_words = 0;
    erased_flags = 0;
    expected_word = 0;

    $display("selftest: %0d words, rotation %0.2f rad, offset %0.1e cycles per sample, sigma %0.1f",
             words, angle, freq / 2.0, sigma);
    model = new();
    source = new(angle, freq, sigma, seed);
    if ($value$plusargs("step=%d", source.step_symbol))
      $display("selftest: quarter-turn carrier step at symbol %0d", source.step_symbol);
    if ($value$plusargs("skew=%d", source.skew)) $display("selftest: Y delayed by %0d symbols", source.skew);
    if (check_tables() != 0) begin
      $error("%0d constant table entries differ from the generated tables", check_tables());
      failures++;
    end else $display("selftest: constant tables agree with the generated ones");
    if (check_register_rules() != 0) failures++;
    else $display("selftest: register commit and stored-as rules hold");
    if (check_pilot_cases() != 0) failures++;
    else $display("selftest: pilot decisions and erasures of the step cases hold");
    model.reset_registers();
    model.reset_datapath();

    for (int w = 0; w < words; w++) begin
      source.next_word(word_x, word_y);
      model.push_word(word_x, word_y);
      if (model.locked() && lock_word < 0) begin
        lock_word = w;
        $display("selftest: locked after word %0d", w);
      end
      while (model.outputs_ready() > 0) begin
        model.pop_output(llr, erase, out_word);
        if (out_word != expected_word) begin
          $error("output word %0d where %0d was expected", out_word, expected_word);
          failures++;
        end
        expected_word = out_word + 1;

        // Check every word released once the decision-directed taps have settled after lock
        if (lock_word >= 0 && int'(out_word) > lock_word + settle) begin
          if (erase != 0 && source.step_symbol >= 0) begin
            erased_words++;
            erased_flags += $countones(erase);
            check_unerased(llr, erase, out_word);
          end else if (erase != 0) begin
            erased_words++;
            if (erased_words <= 5) $error("output word %0d erased (flags %b) while locked", out_word, erase);
            failures++;
          end else if (offset > OFFSET_RANGE) begin
            offset = find_offset(hard_bits(llr), out_word);
            if (offset > OFFSET_RANGE) begin
              $error("output word %0d matches no transmitted data near its index", out_word);
              failures++;
            end else $display("selftest: output data symbol offset %0d", offset);
          end else begin
            bit [159:0] diff;
            diff = hard_bits(llr) ^ sent_bits(longint'(out_word) * CRX_DATA_SYMS + offset);
            if (diff != 0) begin
              bit_errors += $countones(diff);
              if (bit_errors < 20) $error("output word %0d has %0d bit errors", out_word, $countones(diff));
              failures++;
            end
            checked_words++;
          end
        end
      end
      if (w % 2000 == 1999) $display("selftest: word %0d, locked %0d, checked %0d", w + 1, model.locked(), checked_words);
    end

    // Final checks
    if (lock_word < 0 || lock_word > lock_bound) begin
      $error("lock at word %0d, bound %0d", lock_word, lock_bound);
      failures++;
    end
    if (expected_word != words - 5) begin
      $error("%0d output words for %0d input words", expected_word, words);
      failures++;
    end
    if (checked_words < (words - lock_bound) / 2) begin
      $error("only %0d words checked", checked_words);
      failures++;
    end
    // Counters and status against what the test saw
    model.write_register(CRX_REG_CNT_CTRL, 32'h1);
    if (model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_WORDS_OUT) != expected_word) begin
      $error("WORDS_OUT reads %0d, %0d words were popped", model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_WORDS_OUT),
             expected_word);
      failures++;
    end
    if (model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_LOCK_LOSS) != 0 ||
        model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_SLIPS) != (source.step_symbol >= 0 ? 1 : 0)) begin
      $error("%0d lock losses and %0d slips counted, none and %0d expected",
             model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_LOCK_LOSS),
             model.read_register(CRX_REG_CNT_BASE + 4 * CRX_CNT_SLIPS), source.step_symbol >= 0 ? 1 : 0);
      failures++;
    end
    if (source.step_symbol >= 0) begin
      $display("selftest: the step erased %0d flags in %0d words", erased_flags, erased_words);
      if (erased_flags > 9) begin
        $error("the step erased %0d flags, at most 9 (180 lanes) expected", erased_flags);
        failures++;
      end
    end
    status = 32'h7;
    status[3] = $cos(angle) * $cos(angle) < 0.5;
    status[5:4] = 2'(source.skew);
    if (model.read_register(CRX_REG_STATUS) != status) begin
      $error("STATUS reads %h, %h expected", model.read_register(CRX_REG_STATUS), status);
      failures++;
    end
    $display("selftest: lock word %0d, %0d words checked, %0d bit errors, %0d erased words",
             lock_word, checked_words, bit_errors, erased_words);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  end
endmodule
