// Receiver register and reset tests

// Common steps: the twin receiver kept level with the main one, pauses and quiet points
class imt_crx_test_regs_base extends imt_crx_test;
  bit main_hold;
  int main_outputs;
  real llr_sum[int];
  int llr_lanes[int];

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
    status_every = 1 << 30;
  endfunction

  // Run the main input unless held, and never let the twin present a word the main one has not, so
  // that the twin's outputs never lead; one thread sets both enables, so both see the same cycle
  task pace_inputs();
    forever begin
      @(vif.mon);
      env.drv.enabled = !main_hold;
      if (env.twin_drv != null)
        env.twin_drv.enabled = env.twin_drv.presented < env.drv.presented + (env.drv.enabled ? 1 : 0);
    end
  endtask

  // Mean LLR magnitude of the unerased lanes of each main output word, by word
  task watch_outputs();
    forever begin
      @(vif.mon);
      if (vif.mon.crx_out_valid === 1'b1) begin
        llr_sum[main_outputs] = 0.0;
        llr_lanes[main_outputs] = 0;
        for (int i = 0; i < CRX_LANES; i++)
          if (!vif.mon.crx_out_erase[i/CRX_ERASE_SPAN]) begin
            int value;
            value = $signed(vif.mon.crx_out_llr[5*i+:5]);
            llr_sum[main_outputs] += value < 0 ? -value : value;
            llr_lanes[main_outputs]++;
          end
        main_outputs++;
      end
    end
  endtask

  function real mean_llr(int first, int last);
    real sum;
    int lanes;
    for (int w = first; w <= last; w++)
      if (llr_lanes.exists(w)) begin
        sum += llr_sum[w];
        lanes += llr_lanes[w];
      end
    return lanes > 0 ? sum / lanes : 0.0;
  endfunction

  task wait_main(int presented);
    while (env.drv.presented < presented) env.wait_cycles(1);
  endtask

  // Stop both inputs and wait until every released word has left both receivers
  task pause_quiet();
    if (env.twin_drv != null) env.twin_drv.gap_percent = 0;
    main_hold = 1;
    env.wait_cycles(2);
    while (!env.quiet || !env.apb.idle() || (env.twin_drv != null && env.twin_drv.presented < env.drv.presented) ||
           (env.twin_vif != null && env.twin_outputs < env.sb.outputs_seen))
      env.wait_cycles(1);
  endtask

  // Clear the counters and interrupt bits at a quiet point, because events in the cycles in which presetn
  // takes effect are lost at a cycle that a word-level model does not see
  task restart_counters();
    env.apb.write(CRX_REG_CNT_CTRL, 32'h1 << CRX_CNT_CTRL_CLEAR);
    env.apb.write(CRX_REG_IRQ_STATUS, (32'h1 << CRX_IRQ_BITS) - 1);
  endtask

  // presetn alone under traffic, a read waiting in its access phase, and the main input running through
  // the first cycle after it
  task preset_in_traffic(string check_access, string check_word);
    imt_crx_apb_request r;
    bit found;
    fork
      env.reset_pulse(0, 5);
    join_none
    env.wait_cycles(2);
    r = env.apb.post(0, CRX_REG_ID, 0, 1);
    wait (r.done);
    if (r.done_cycle == env.run_start[0]) check_ran(check_access);
    else
      $error("%s: the read waiting in reset completed in cycle %0d, the register domain runs from %0d", name,
             r.done_cycle, env.run_start[0]);
    env.wait_cycles(2);
    for (int i = env.sb.accept_cycle.size() - 1; i >= 0 && env.sb.accept_cycle[i] >= env.run_start[0]; i--)
      if (env.sb.accept_cycle[i] == env.run_start[0]) found = 1;
    if (found) check_ran(check_word);
    else $error("%s: no input word accepted in the first cycle %0d after presetn", name, env.run_start[0]);
  endtask

  // End the run a few hundred words from now
  function void finish_soon(int more);
    env.words_to_send = env.ch.words_made + more;
    words = env.words_to_send;
  endfunction
endclass

// presetn in mid-interval after an LLR_GAIN change, and between the adaptation's copy and the load word of a
// committed tap load, each on a gap-free receiver and a twin with random valid gaps
class imt_crx_test_preset extends imt_crx_test_regs_base;
  localparam int LOW_GAIN = 2;
  int offsets[3] = '{4, 22, 44};
  bit [31:0] staged[CRX_TAP_COUNT];
  bit late;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 2000;
          pol_mode == CRX_POL_IDENTITY;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
          phase_msym == 0;
        })
      $fatal(1, "channel settings did not randomize");
    span = 100000;
    twin_gap_percent = 0;
    min_twin_words = 1000;
    foreach (offsets[i]) begin
      require_check($sformatf("gain_round_%0d", i));
      require_check($sformatf("presetn_first_cycle_access_%0d", i));
      require_check($sformatf("presetn_first_cycle_word_%0d", i));
    end
    require_check("load_read_back");
    require_check("presetn_first_cycle_access_load");
    require_check("presetn_first_cycle_word_load");
  endfunction

  virtual function void place();
    if (env.twin_drv == null) $fatal(1, "%s needs the twin receiver of the CRX_TWIN build", name);
  endfunction

  // Next boundary at least 'ahead' words past the main input, with the input in mid-interval first
  task automatic mid_interval(output int boundary);
    while (env.drv.presented % CRX_COMMIT_WORDS < 8 || env.drv.presented % CRX_COMMIT_WORDS > 40)
      env.wait_cycles(1);
    boundary = CRX_COMMIT_WORDS * (env.drv.presented / CRX_COMMIT_WORDS + 1);
  endtask

  // Random twin gaps from a few words before the boundary, and presetn once the main input has passed
  // boundary + offset and the twin boundary + 2, so both receivers have committed the boundary
  task automatic preset_after(int boundary, int offset, string suffix);
    wait_main(boundary - 40);
    env.twin_drv.gap_percent = 30;
    wait_main(boundary + offset);
    main_hold = 1;
    while (env.twin_drv.presented < boundary + 2) env.wait_cycles(1);
    main_hold = 0;
    $display("%s: presetn with the main input at word %0d and the twin at word %0d, boundary %0d", name,
             env.drv.presented, env.twin_drv.presented, boundary);
    late = env.drv.presented >= boundary + CRX_COMMIT_WORDS - 8;
    if (late) $error("%s: presetn came too late in the interval from word %0d", name, boundary);
    preset_in_traffic({"presetn_first_cycle_access_", suffix}, {"presetn_first_cycle_word_", suffix});
  endtask

  // LLR_GAIN low for one whole interval, presetn inside the next one: the reset value must hold from the
  // following boundary on, in both receivers
  task automatic gain_round(int round);
    int start;
    int boundary;
    int offset;
    real low_mean;
    real reset_mean;
    offset = offsets[round];
    mid_interval(start);
    env.apb.write(CRX_REG_DEMAP, LOW_GAIN);
    boundary = start + CRX_COMMIT_WORDS;
    $display("%s: round %0d, LLR_GAIN %0d from word %0d, presetn after word %0d", name, round, LOW_GAIN, start,
             boundary + offset);

    // The review's case: a 20-cycle gap after word 10 of the interval and presetn near word 20
    if (round == 1) env.twin_drv.pause_after[boundary+11] = 20;
    preset_after(boundary, offset, $sformatf("%0d", round));
    wait_main(boundary + 2 * CRX_COMMIT_WORDS);
    pause_quiet();
    restart_counters();
    main_hold = 0;

    // Words of the reset interval after presetn keep the low gain, words of the next interval have the reset gain
    low_mean = mean_llr(boundary + offset + 16, boundary + CRX_COMMIT_WORDS - 1);
    reset_mean = mean_llr(boundary + CRX_COMMIT_WORDS, boundary + 2 * CRX_COMMIT_WORDS - 1);
    $display("%s: round %0d, mean unerased LLR magnitude %0.2f before word %0d and %0.2f after it", name, round,
             low_mean, boundary + CRX_COMMIT_WORDS, reset_mean);
    if (!late && low_mean > 0.0 && reset_mean > 1.5 * low_mean) check_ran($sformatf("gain_round_%0d", round));
    else
      $error("%s: round %0d, the LLR magnitude did not rise at the boundary after presetn (%0.2f, %0.2f)", name,
             round, low_mean, reset_mean);
  endtask

  // Taps loaded at boundary + 48 with presetn between the adaptation's copy and the load word
  task automatic load_round();
    int boundary;
    int offset;
    int mismatches;
    bit [31:0] value;
    env.apb.write(CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    mid_interval(boundary);
    wait_main(boundary + 4);
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      int tap_i;
      int tap_q;
      tap_i = (i == 4 || i == 31) ? CRX_TAP_ONE : $urandom_range(0, 16) - 8;
      tap_q = $urandom_range(0, 16) - 8;
      staged[i] = {4'd0, 12'(tap_q), 4'd0, 12'(tap_i)};
      env.apb.write(CRX_REG_TAP_STAGE_BASE + 12'(4 * i), staged[i]);
    end
    mid_interval(boundary);
    env.apb.write(CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    offset = 34 + $urandom_range(0, 8);
    $display("%s: tap load committed at word %0d, presetn after word %0d", name, boundary, boundary + offset);
    preset_after(boundary, offset, "load");

    // Read the applied taps back before the reset's FREEZE = 0 reaches the adaptation
    wait_main(boundary + 52);
    pause_quiet();
    mismatches = 0;
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      env.apb.write(CRX_REG_TAP_INDEX, i);
      env.apb.read(CRX_REG_TAP_DATA, value, 1);
      if ((value & 32'h0fff_0fff) != staged[i]) begin
        mismatches++;
        $error("%s: tap %0d reads %08h after the load of %08h", name, i, value, staged[i]);
      end
    end
    if (!late && mismatches == 0) check_ran("load_read_back");
    restart_counters();
    main_hold = 0;
  endtask

  virtual task traffic();
    fork
      pace_inputs();
      watch_outputs();
    join_none
    wait (lock_word >= 0);
    env.wait_words(100);
    foreach (offsets[i]) gain_round(i);
    load_round();
    env.wait_words(300);
    finish_soon(100);
  endtask
endclass

// SLOPE_GAIN written as 0 and 1 reads back as 2, and the locked frequency loop holds
class imt_crx_test_slope_min extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1800;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 200;
          freq_khz inside {-200000, 200000};
        })
      $fatal(1, "channel settings did not randomize");
    span = 2400;
    require_check("slope_0_read_back");
    require_check("slope_1_read_back");
  endfunction

  task automatic write_slope(int gain);
    bit [31:0] value;
    bit [31:0] setting;
    setting = {16'(CRX_FD_THRESH_DEFAULT), 8'd0, 4'(gain), 4'(CRX_FREQ_GAIN_DEFAULT)};
    env.apb.write(CRX_REG_FREQ_LOOP, setting);
    env.apb.read(CRX_REG_FREQ_LOOP, value, 1);
    $display("%s: FREQ_LOOP written %08h, reads %08h at word %0d", name, setting, value, env.accepted_words);
    if (value[7:4] == CRX_SLOPE_GAIN_MIN && value[3:0] == setting[3:0] && value[31:16] == setting[31:16])
      check_ran($sformatf("slope_%0d_read_back", gain));
    else $error("%s: SLOPE_GAIN written as %0d reads %0d", name, gain, value[7:4]);
  endtask

  // SLOPE_GAIN 0 from the start, 1 once locked; the base test fails on any lock loss after the first lock
  virtual task traffic();
    write_slope(0);
    wait (lock_word >= 0);
    env.wait_words(600);
    write_slope(1);
  endtask
endclass

// Register writes in the cycles around the acceptance of word 0 and word 63, after a datapath reset under
// traffic, with LOS_THRESH as the setting whose commit word the LOS_WORDS counter shows
class imt_crx_test_commit_edges extends imt_crx_test_regs_base;
  localparam bit [31:0] LOS_ALL = {9'd0, 7'(CRX_SAT_LIMIT_DEFAULT), 16'hffff};
  localparam bit [31:0] LOS_NONE = {9'd0, 7'(CRX_SAT_LIMIT_DEFAULT), 16'(CRX_LOS_THRESH_DEFAULT)};
  localparam bit [31:0] FREQ_START = 3000;
  localparam int ROUND_WORDS = 200;
  localparam int PRESENT_DELAY = 3;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 2000;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    words = 100000;
    expect_lock = 0;
    expect_hold = 0;
    for (int d = -1; d <= 3; d++) require_check($sformatf("round_%0d", d));
    require_check("crx_rst_n_first_cycle_access");
    require_check("crx_rst_n_first_cycle_word");
  endfunction

  // Commit word of a write whose access cycle is 'cycle' cycles after the acceptance of word 0, with gap-free
  // input: the chapter "Receiver registers", section "Commit rule", with word w on the input unit's output
  // PRESENT_DELAY cycles after its acceptance
  static function int commit_word(int cycle);
    int last_tag;
    if (cycle <= PRESENT_DELAY - 2) return 0;
    last_tag = cycle - PRESENT_DELAY >= 0 ? cycle - PRESENT_DELAY : -1;
    return CRX_COMMIT_WORDS * ((last_tag + 1) / CRX_COMMIT_WORDS + 1);
  endfunction

  // Words of the round that carry loss of signal, from the writes in their order
  static function int los_words(int cycles[4], bit [31:0] values[4], int total);
    int count;
    for (int w = 0; w < total; w++) begin
      bit [31:0] value;
      value = LOS_NONE;
      for (int i = 0; i < 4; i++) if (commit_word(cycles[i]) <= w) value = values[i];
      if (value == LOS_ALL) count++;
    end
    return count;
  endfunction

  // Datapath reset under gap-free traffic; its release is timed so that word 0 is accepted in the first running
  // cycle, and the writes land in the cycles a + d around word 0 and word 63
  task automatic round(int d);
    imt_crx_apb_request r[4];
    int cycles[4];
    bit [31:0] values[4];
    int post_at[4];
    int next;
    int wake;
    int first;
    int expected;
    bit placed;
    bit [31:0] count;
    cycles = '{d, 30, 63 + d, 93};
    values = '{LOS_ALL, LOS_NONE, LOS_ALL, LOS_NONE};

    // An access posted at a wake is in its access phase two cycles later, and the pin released at wake 0 lets
    // the datapath run from wake 3
    foreach (cycles[i]) post_at[i] = cycles[i] + 1;
    main_hold = 0;
    env.wait_words(20);
    if (!env.apb.idle()) $error("%s: the APB is busy at the datapath reset", name);
    $display("%s: round %0d, crx_rst_n low from cycle %0d", name, d, env.cycle);
    env.pin_low[1] = 1;
    env.wait_cycles(5);
    env.pin_low[1] = 0;
    next = 0;
    wake = 0;
    while (next < 4) begin
      while (next < 4 && post_at[next] == wake) begin
        r[next] = env.apb.post(1, CRX_REG_INPUT, values[next]);
        next++;
      end
      @(vif.mon);
      wake++;
    end
    wait (r[3].done);

    // The writes must have landed where the round places them
    first = env.sb.accept_cycle.size() > 0 ? env.sb.accept_cycle[0] : -1;
    $display("%s: round %0d, word 0 accepted in cycle %0d, writes in cycles %0d, %0d, %0d, %0d", name, d, first,
             r[0].done_cycle, r[1].done_cycle, r[2].done_cycle, r[3].done_cycle);
    placed = first == env.run_start[1];
    if (!placed)
      $error("%s: word 0 accepted in cycle %0d, the datapath runs from %0d", name, first, env.run_start[1]);
    foreach (r[i])
      if (r[i].done_cycle - first != cycles[i] || r[i].error) begin
        placed = 0;
        $error("%s: write %0d in cycle %0d, %0d after word 0, planned %0d", name, i, r[i].done_cycle,
               r[i].done_cycle - first, cycles[i]);
      end
    if (d == 0 && r[0].done_cycle == env.run_start[1] && first == env.run_start[1]) begin
      check_ran("crx_rst_n_first_cycle_access");
      check_ran("crx_rst_n_first_cycle_word");
    end

    // Count the loss-of-signal words of the round at a quiet point, against the model and the rule above
    wait_main(env.drv.presented + ROUND_WORDS - 100);
    pause_quiet();
    env.apb.write(CRX_REG_CNT_CTRL, (32'h1 << CRX_CNT_CTRL_SNAP) | (32'h1 << CRX_CNT_CTRL_CLEAR));
    env.apb.read(CRX_REG_CNT_BASE + 12'(4 * CRX_CNT_LOS_WORDS), count, 1);
    expected = los_words(cycles, values, env.sb.accept_cycle.size());
    $display("%s: writes at word 0 + %0d and word 63 + %0d commit at words %0d and %0d", name, d, d,
             commit_word(cycles[0]), commit_word(cycles[2]));
    $display("%s: %0d loss-of-signal words, %0d by the rule", name, count, expected);
    if (placed && count == expected) check_ran($sformatf("round_%0d", d));
    else $error("%s: LOS_WORDS %0d after the writes at cycle offset %0d, the commit rule gives %0d", name, count, d,
                expected);
    env.apb.read(CRX_REG_FREQ, count, 1);
    env.apb.write(CRX_REG_IRQ_STATUS, (32'h1 << CRX_IRQ_BITS) - 1);
  endtask

  // A pending FREQ_INIT other than its reset value stays pending through every datapath reset and
  // starts the frequency unit from word 0 of each round
  virtual task traffic();
    fork
      pace_inputs();
    join_none
    env.apb.write(CRX_REG_FREQ_INIT, FREQ_START);
    env.wait_words(100);
    for (int d = -1; d <= 3; d++) round(d);
    main_hold = 0;
    finish_soon(100);
  endtask
endclass

// Register and reset tests by name, null for any other name
function automatic imt_crx_test imt_crx_make_regs_test(string name, virtual imt_crx_if vif,
                                                        virtual imt_crx_if twin_vif);
  imt_crx_test_preset preset_test;
  imt_crx_test_slope_min slope_test;
  imt_crx_test_commit_edges edges_test;
  case (name)
    "preset": begin
      preset_test = new(name, vif, twin_vif);
      return preset_test;
    end
    "slope_min": begin
      slope_test = new(name, vif, twin_vif);
      return slope_test;
    end
    "commit_edges": begin
      edges_test = new(name, vif, twin_vif);
      return edges_test;
    end
    default: return null;
  endcase
endfunction
