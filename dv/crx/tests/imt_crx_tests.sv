// Receiver top-level tests

`include "imt_crx_test_accuracy.sv"
`include "imt_crx_test_regs.sv"

// Clean static channel
class imt_crx_test_static extends imt_crx_test;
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
  endfunction
endclass

// Identity channel sampled on time, the receiver's initialized taps already right
class imt_crx_test_clean extends imt_crx_test;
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
          carrier_mdeg inside {[-40000 : 40000]};
        })
      $fatal(1, "channel settings did not randomize");
  endfunction
endclass

// Pre-FEC BER after lock near BER 1e-2, against theory less the implementation penalty target of 0.5 dB
class imt_crx_test_ber extends imt_crx_test;
  int measure_cdb = 1450;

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
    span = 4000;
    ber_bound_db = 0.5;
    require_check("ber_bound");
  endfunction

  // Acquire at 20 dB, then measure at the lower Es/N0 after the receiver has settled
  virtual function void after_lock(int next_word);
    env.ch.set_esn0(measure_cdb);
    env.sb.set_noise(measure_cdb / 100.0, 1);
    env.sb.ber_from_word = next_word + 300;
    $display("%s: Es/N0 %0.2f dB from word %0d, BER counted from word %0d", name, measure_cdb / 100.0, next_word,
             next_word + 300);
  endfunction
endclass

// Rotating polarization with DGD, which the adaptation must follow
class imt_crx_test_adapt extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1800;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 50;
          dgd_dps == 300;
          linewidth_khz == 100;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    span = 2000;
  endfunction
endclass

// Frequency offset that the frequency loop must remove
class imt_crx_test_freq extends imt_crx_test;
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
    span = 1500;
    acquire_limit = 20000;
  endfunction
endclass

// Forced quadrant slip: a 50 degree step at a word boundary, once gap-free and once with a pause after it
class imt_crx_test_slip extends imt_crx_test;
  int slip_word = 1200;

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
    span = 800;
    twin_gap_percent = 0;
    required_slips = 2;
  endfunction

  virtual function void place();
    if (env.twin_drv == null) $fatal(1, "%s needs the twin receiver of the CRX_TWIN build", name);
  endfunction

  virtual function void after_lock(int next_word);
    imt_crx_channel_event ev;
    slip_word = 64 * ((next_word + 300) / 64) + 20;
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = slip_word;
    ev.sample = 0;
    ev.angle_mdeg = ($urandom_range(0, 1) ? 50000 : -50000);
    void'($value$plusargs("slip_mdeg=%d", ev.angle_mdeg));
    env.add_event(ev);
    env.twin_drv.pause_after[slip_word+1] = 40;
    $display("%s: forced slip of %0d mdeg at word %0d, the gapped receiver pauses 40 cycles after it", name,
             ev.angle_mdeg, slip_word);

    // A quarter-turn channel step inside a later word, with the same pause after it
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = slip_word + 200;
    ev.sample = $urandom_range(0, 41);
    ev.angle_mdeg = 90000;
    env.add_event(ev);
    env.twin_drv.pause_after[ev.word+1] = 40;
    $display("%s: %s, the gapped receiver pauses 40 cycles after it", name, ev.describe());
  endfunction
endclass

// Quarter-turn channel steps inside words at symbol positions across the word
class imt_crx_test_step extends imt_crx_test;
  int first_step = 200;
  int spacing = 100;
  int steps = 12;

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
    span = first_step + spacing * steps + 200;
    required_slips = steps;
    require_check("step_symbols");
  endfunction

  virtual function void place();
    env.sb.check_step_erasure = 1;
    env.sb.verbose_steps = 1;
  endfunction

  virtual function void after_lock(int next_word);
    imt_crx_channel_event ev;
    for (int i = 0; i < steps; i++) begin
      ev = new();
      ev.kind = CRX_EV_PHASE_JUMP;
      ev.word = next_word + first_step + spacing * i;
      ev.sample = (2 * ((chan.pilot_lane + 1 + (i * 7) % 20) % 21)) + (i % 2);
      ev.angle_mdeg = (i % 3 == 2) ? -90000 : 90000;
      env.add_event(ev);
      $display("%s: quarter-turn step %0d at word %0d sample %0d", name, i, ev.word, ev.sample);
    end
  endfunction

  // Every step must have met aligned locked words, so that its symbols and erasures were judged
  virtual function void finish();
    int covered;
    foreach (env.sb.step_words[i]) if (env.sb.step_words[i] > 0) covered++;
    $display("%s: %0d of %0d steps judged on aligned locked words", name, covered, steps);
    if (covered == steps) check_ran("step_symbols");
  endfunction
endclass

// The same words with and without random valid gaps give the same output words
class imt_crx_test_gaps extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb inside {[1800 : 2200]};
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps inside {[0 : 100]};
          linewidth_khz inside {[0 : 100]};
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    span = 800;
    twin_gap_percent = 25;
    min_twin_words = 1000;
  endfunction

  virtual function void place();
    if (env.twin_drv == null) $fatal(1, "%s needs the twin receiver of the CRX_TWIN build", name);
  endfunction

  virtual function void after_lock(int next_word);
    imt_crx_channel_event ev;
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = next_word + 300;
    ev.sample = 0;
    ev.angle_mdeg = 50000;
    env.add_event(ev);
  endfunction
endclass

// Constrained-random run
class imt_crx_test_random extends imt_crx_test;
  imt_crx_scenario scenario;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
    scenario = new();
  endfunction

  virtual function void configure();
    if ($test$plusargs("zero_offset")) scenario.c_zero_offset.constraint_mode(1);
    if (!scenario.randomize()) $fatal(1, "scenario did not randomize");
    chan = scenario.chan;
    words = scenario.words;
    gap_percent = scenario.gap_percent;
    gap_max = scenario.gap_max;
    expect_lock = 0;
    expect_hold = 0;
    scenario.describe();
  endfunction

  virtual function void place();
    foreach (scenario.events[i]) env.add_event(scenario.events[i]);
    foreach (scenario.reg_writes[i]) env.place_write(scenario.reg_writes[i]);
  endfunction
endclass

// Each reset alone in mid-traffic, with an access in the first cycle after it
class imt_crx_test_resets extends imt_crx_test;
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
    span = 1800;
    expect_hold = 0;
    require_check("presetn_first_cycle_access");
    require_check("crx_rst_n_first_cycle_word");
  endfunction

  virtual task traffic();
    bit [31:0] value;
    bit [31:0] loop;
    imt_crx_apb_request r;
    int start;

    // Register reset alone with a read waiting in its access phase
    wait (lock_word >= 0);
    env.wait_words(300);
    $display("%s: presetn alone at word %0d", name, env.accepted_words);
    env.apb.write(CRX_REG_DEMAP, 32'h0000_0014);
    fork
      env.reset_pulse(0, 5);
    join_none
    env.wait_cycles(2);
    r = env.apb.post(0, CRX_REG_ID, 0, 1);
    wait (r.done);
    if (r.done_cycle == env.run_start[0]) check_ran("presetn_first_cycle_access");
    else $error("%s: the read waiting in reset completed in cycle %0d, the register domain runs from %0d", name,
                r.done_cycle, env.run_start[0]);
    if ($value$plusargs("freq_loop=%h", loop)) env.apb.write(CRX_REG_FREQ_LOOP, loop);

    // Restart the counters at a quiet point, because events in the cycles that presetn takes effect are lost
    // at a cycle that a word-level model does not see
    env.wait_words(200);
    env.drv.enabled = 0;
    while (!env.quiet) env.wait_cycles(1);
    env.apb.write(CRX_REG_CNT_CTRL, 32'h1 << CRX_CNT_CTRL_CLEAR);
    env.drv.enabled = 1;

    // Datapath reset alone under traffic; the word on the bus in its first running cycle must be accepted
    env.wait_words(400);
    $display("%s: crx_rst_n alone at word %0d", name, env.accepted_words);
    start = env.cycle;
    env.reset_pulse(1, 5);
    while (env.run_start[1] <= start || env.cycle < env.run_start[1] + 2) env.wait_cycles(1);
    if (env.cov.hits.exists("word_first_cycle_after_crx_rst_n")) check_ran("crx_rst_n_first_cycle_word");
    else $error("%s: no word accepted in the first running cycle %0d after crx_rst_n", name, env.run_start[1]);
  endtask
endclass

// Tap load refused outside freeze, accepted inside it and read back exactly
class imt_crx_test_tap_load extends imt_crx_test;
  bit [31:0] staged[CRX_TAP_COUNT];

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
    span = 900;
    require_check("load_refused");
    require_check("load_read_back");
  endfunction

  virtual task traffic();
    imt_crx_apb_request r;
    bit [31:0] value;
    int mismatches;

    // Outside freeze the load is refused
    wait (lock_word >= 0);
    env.wait_words(50);
    r = env.apb.post(1, CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    wait (r.done);
    if (r.error) check_ran("load_refused");
    else $error("%s: TAP_LOAD outside freeze was accepted", name);

    // Freeze, wait for its commit, stage identity taps with small random side taps, load
    env.apb.write(CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    env.wait_words(140);
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      int tap_i;
      int tap_q;
      tap_i = (i == 4 || i == 31) ? CRX_TAP_ONE : $urandom_range(0, 16) - 8;
      tap_q = $urandom_range(0, 16) - 8;
      staged[i] = {4'd0, 12'(tap_q), 4'd0, 12'(tap_i)};
      env.apb.write(CRX_REG_TAP_STAGE_BASE + 12'(4 * i), staged[i]);
    end
    env.apb.write(CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    env.wait_words(200);

    // Read every applied tap back while frozen
    mismatches = 0;
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      env.apb.write(CRX_REG_TAP_INDEX, i);
      env.apb.read(CRX_REG_TAP_DATA, value, 1);
      if ((value & 32'h0fff_0fff) != staged[i]) begin
        mismatches++;
        $error("%s: tap %0d reads %08h after the load of %08h", name, i, value, staged[i]);
      end
    end
    if (mismatches == 0) check_ran("load_read_back");
    env.apb.write(CRX_REG_CTRL, 0);
  endtask
endclass

// Polarization swap and the state whose fourth powers cancel
class imt_crx_test_pol extends imt_crx_test;
  crx_pol_mode_e mode;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif, crx_pol_mode_e mode);
    super.new(name, vif, twin_vif);
    this.mode = mode;
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1800;
          pol_mode == mode;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 100;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    span = 1500;
    acquire_limit = 40000;
  endfunction
endclass

// Sample slip in mid-traffic, which moves the pilot lane
class imt_crx_test_sample_slip extends imt_crx_test;
  int slip_word = -1;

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
    span = 1500;
    expect_hold = 0;
    require_check("lock_lost");
  endfunction

  virtual function void after_lock(int next_word);
    imt_crx_channel_event ev;
    ev = new();
    ev.kind = $urandom_range(0, 1) ? CRX_EV_SAMPLE_DROP : CRX_EV_SAMPLE_REPEAT;
    ev.word = next_word + 200;
    ev.sample = $urandom_range(0, 41);
    env.add_event(ev);
    slip_word = ev.word;
    $display("%s: %s", name, ev.describe());
  endfunction

  // Lock must fall within the loss window after the slip, plus the words in the pilot delay line
  virtual function void finish();
    foreach (env.lock_fall_words[i])
      if (env.lock_fall_words[i] > slip_word) begin
        $display("%s: lock lost at word %0d, %0d words after the slip", name, env.lock_fall_words[i],
                 env.lock_fall_words[i] - slip_word);
        if (env.lock_fall_words[i] - slip_word <= CRX_LOSS_WINDOW + CRX_PILOT_DELAY + 2) check_ran("lock_lost");
        break;
      end
  endfunction
endclass

// A setting write, a forced slip and a loss of signal on one commit boundary word
class imt_crx_test_cross extends imt_crx_test;
  int boundary = 1024;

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
    span = 1400;
    expect_hold = 0;
  endfunction

  virtual function void after_lock(int next_word);
    imt_crx_channel_event ev;
    imt_crx_reg_write wr;
    boundary = 64 * ((next_word + 200) / 64);
    for (int lag = 0; lag < 3; lag++) begin
      int at;
      at = boundary + 384 * lag;
      $display("%s: write, forced slip and loss of signal at word %0d with lag %0d", name, at, lag);
      ev = new();
      ev.kind = CRX_EV_PHASE_JUMP;
      ev.word = at;
      ev.sample = 0;
      ev.angle_mdeg = 50000;
      env.add_event(ev);
      ev = new();
      ev.kind = CRX_EV_LOS;
      ev.word = at + lag;
      ev.length = 3;
      env.add_event(ev);
      wr = new();
      if (!wr.randomize() with {
            kind == CRX_REG_KIND_SETTING;
            word == at - 1 + lag;
          })
        $fatal(1, "crossing write did not randomize");
      env.place_write(wr);
    end
  endfunction
endclass

// Loss of signal for a long stretch, then the signal back at -500 MHz
class imt_crx_test_los_return extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1600;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 300;
          linewidth_khz == 200;
          freq_khz == -500000;
        })
      $fatal(1, "channel settings did not randomize");
    cma_words = CRX_CMA_WORDS_DEFAULT;
    acquire_limit = 48000;
    span = 2000;
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    ev = new();
    ev.kind = CRX_EV_LOS;
    ev.word = 0;
    ev.length = 8000;
    env.add_event(ev);
  endfunction
endclass

// Acquisition at the target conditions: DGD on the principal states at a sampling phase
class imt_crx_test_acquire extends imt_crx_test;
  bit principal;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif, bit principal);
    super.new(name, vif, twin_vif);
    this.principal = principal;
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1600;
          principal -> pol_mode == CRX_POL_IDENTITY;
          !principal -> pol_mode == CRX_POL_RANDOM;
          principal -> pmd_angle_mdeg == 0;
          rotation_krad_s == 0;
          dgd_dps == 300;
          linewidth_khz == 200;
          freq_khz inside {[-500000 : 500000]};
        })
      $fatal(1, "channel settings did not randomize");
    void'($value$plusargs("phase_msym=%d", chan.phase_msym));
    cma_words = CRX_CMA_WORDS_DEFAULT;
    acquire_limit = 40000;
    span = 2000;
  endfunction
endclass

// Acquisition from reset at one end of the offset range, with a random polarization state
class imt_crx_test_acquire_offset extends imt_crx_test;
  int offset_khz;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif, int offset_khz);
    super.new(name, vif, twin_vif);
    this.offset_khz = offset_khz;
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1600;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 300;
          linewidth_khz == 200;
          freq_khz == offset_khz;
        })
      $fatal(1, "channel settings did not randomize");
    cma_words = CRX_CMA_WORDS_DEFAULT;
    acquire_limit = 40000;
    span = 2000;
    track_status = 1;
    require_check("frequency");
  endfunction

  // The locked frequency, read back against the model at the end, must be the channel's offset and not a
  // neighbour that the phase search could also follow
  virtual function void finish();
    real freq_khz;
    freq_khz = env.model.nco_unit.freq * (8.4e6 / 16777216.0);
    $display("%s: NCO at %0.1f MHz at the end for an offset of %0.1f MHz", name, freq_khz / 1000.0,
             offset_khz / 1000.0);
    if (freq_khz - offset_khz < 10000.0 && offset_khz - freq_khz < 10000.0) check_ran("frequency");
    else $error("%s: NCO %0.1f MHz from the offset, more than 10 MHz", name, (freq_khz - offset_khz) / 1000.0);
  endfunction
endclass

// Singular taps loaded while frozen, so both outputs stay one polarization until the pilot unit finds the
// singularity and the Y taps are set from the X taps
class imt_crx_test_singular extends imt_crx_test;
  localparam int LOAD_CHECK_WORD = 120;
  localparam int UNFREEZE_WORD = 70;

  bit [31:0] staged[CRX_TAP_COUNT];
  int        singular_word = -1;
  int        singular_count;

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
    acquire_limit = 40000;
    span = 800;
    track_status = 1;
    require_check("taps_loaded");
    require_check("singularity");
    require_check("y_from_x");
    require_check("polarizations_differ");
  endfunction

  // hyx equal to hxx and hyy equal to hxy make both outputs the same; their CMA updates are then equal too
  virtual task setup();
    imt_crx_apb_request r;
    imt_crx_reg_write wr;
    for (int i = 0; i < CRX_TAP_COUNT; i++) staged[i] = 0;
    staged[CRX_F_XX*CRX_TAPS+CRX_TAP_CENTER] = tap_word(CRX_TAP_ONE, 0);
    staged[CRX_F_YX*CRX_TAPS+CRX_TAP_CENTER] = tap_word(CRX_TAP_ONE, 0);

    // Freeze before word 0, so that the load is accepted and commits at word 64
    env.apb.write(CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    for (int i = 0; i < CRX_TAP_COUNT; i++) env.apb.write(CRX_REG_TAP_STAGE_BASE + 12'(4 * i), staged[i]);
    r = env.apb.post(1, CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    wait (r.done);
    if (r.error) $error("%s: TAP_LOAD refused with FREEZE committed", name);
    $display("%s: singular taps staged and loaded for word 64, hyx = hxx and hyy = hxy", name);

    // Release the freeze from word 128, after the load has taken the copy of word 64
    wr = new();
    wr.kind = CRX_REG_KIND_FREEZE;
    wr.word = UNFREEZE_WORD;
    wr.address = CRX_REG_CTRL;
    wr.data = 0;
    env.place_write(wr);
  endtask

  virtual task traffic();
    bit [31:0] taps[CRX_TAP_COUNT];
    bit [31:0] value;
    int window_end;
    int boundary;
    int wrong;
    int scanned;
    int unit;

    // The loaded taps apply from word 112 until the first update after the freeze, at word 176
    hold_at(LOAD_CHECK_WORD);
    snapshot_counts();
    read_taps(taps, 1);
    wrong = 0;
    foreach (taps[i]) if ((taps[i] & 32'h0fff_0fff) != staged[i]) wrong++;
    if (wrong == 0) check_ran("taps_loaded");
    else $error("%s: %0d applied taps differ from the staged singular taps at word %0d", name, wrong,
                LOAD_CHECK_WORD);
    resume();

    // The singularity in the model, then the update that carries the Y-from-X copy
    scanned = 0;
    while (singular_word < 0) begin
      env.wait_cycles(1);
      for (; scanned < env.release_log.size() && singular_word < 0; scanned++)
        if (env.release_log[scanned].reinit_y) singular_word = scanned;
    end
    unit = 1 << CRX_U_LOG2_DEFAULT;
    window_end = unit * ((singular_word + unit - 1) / unit);
    boundary = window_end + CRX_D_A;
    $display("%s: singularity at the release of word %0d, the Y taps change for word %0d", name, singular_word,
             boundary);

    // Stop between that update and the next one, eight words later
    hold_at(boundary + 2);
    snapshot_counts();
    env.apb.read(CRX_REG_STATUS, value, 1);
    env.apb.read(CRX_REG_PILOT_STATUS, value, 1);
    read_taps(taps, 1);
    wrong = 0;
    for (int k = 0; k < CRX_TAPS; k++) begin
      bit [31:0] xx;
      bit [31:0] xy;
      bit [31:0] yx;
      bit [31:0] yy;
      xx = taps[CRX_F_XX*CRX_TAPS+CRX_TAPS-1-k];
      xy = taps[CRX_F_XY*CRX_TAPS+CRX_TAPS-1-k];
      yx = taps[CRX_F_YX*CRX_TAPS+k];
      yy = taps[CRX_F_YY*CRX_TAPS+k];
      if (tap_i(yy) != tap_i(xx) || tap_q(yy) != -tap_q(xx) || tap_i(yx) != -tap_i(xy) || tap_q(yx) != tap_q(xy))
      begin
        wrong++;
        $error("%s: tap %0d after the singularity: hyy (%0d, %0d), hyx (%0d, %0d), from hxx[%0d] (%0d, %0d), hxy (%0d, %0d)",
               name, k, tap_i(yy), tap_q(yy), tap_i(yx), tap_q(yx), CRX_TAPS - 1 - k, tap_i(xx), tap_q(xx),
               tap_i(xy), tap_q(xy));
      end
    end
    if (wrong == 0) check_ran("y_from_x");
    resume();

    // Lock with the two outputs on the two polynomials
    wait (lock_word >= 0);
    env.wait_words(100);
    env.apb.read(CRX_REG_PILOT_STATUS, value, 0);
    $display("%s: PILOT_STATUS %08h after lock: output X on polynomial %0d, Y on %0d", name, value, value[20],
             value[21]);
    if (value[20] != value[21]) check_ran("polarizations_differ");
    else $error("%s: both outputs locked on polynomial %0d", name, value[20]);
  endtask

  virtual function void finish();
    foreach (env.release_log[w]) if (env.release_log[w].singular) singular_count++;
    $display("%s: %0d singularities in the model, the first at word %0d", name, singular_count, singular_word);
    if (singular_count == 1) check_ran("singularity");
    else $error("%s: %0d singularities, the scenario makes exactly one", name, singular_count);
  endfunction
endclass

// Each kind of register write in the word in which a forced slip is confirmed and lock is lost
class imt_crx_test_cross_writes extends imt_crx_test;
  typedef enum int {
    CROSS_SETTING,
    CROSS_FREEZE,
    CROSS_TAP_LOAD,
    CROSS_HOLD,
    CROSS_RESTART
  } cross_kind_e;

  localparam bit [31:0] PILOT_LOSS_ONE = {16'd0, 4'd1, 2'd0, CRX_SLIP_CONFIRM_DEFAULT, CRX_LANE_MARGIN_DEFAULT};
  localparam int RELOCK_CMA_WORDS = 128;

  int crossing_words[$];
  int crossings_met;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 2200;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    expect_hold = 0;
    track_status = 1;
    span = 100000;
    require_check("crossings");
    require_check("irq_pin");
  endfunction

  function void write_at(int word, bit [11:0] address, bit [31:0] data);
    imt_crx_reg_write wr;
    wr = new();
    wr.kind = CRX_REG_KIND_SETTING;
    wr.word = word;
    wr.address = address;
    wr.data = data;
    env.place_write(wr);
  endfunction

  // A 50 degree step at the start of word x + 1 makes the phase search slip there, and the pilots of words
  // x + 1 and x + 2 confirm it at the release of word x, which with LOSS_LIMIT 1 also drops lock
  function void forced_slip(int x, int sign);
    imt_crx_channel_event ev;
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = x + 1;
    ev.sample = 0;
    ev.angle_mdeg = sign * 50000;
    env.add_event(ev);
  endfunction

  // The model's interrupt line against the port, once the interrupt flop has followed the last write
  task check_irq();
    env.wait_cycles(3);
    if (vif.irq !== env.model.irq()) $error("%s: irq %b at a quiet point, the model expects %b", name, vif.irq,
                                             env.model.irq());
    else check_ran("irq_pin");
  endtask

  task read_counts();
    bit [31:0] value;
    string text;
    text = "";
    for (int n = 0; n < CRX_COUNTERS; n++) begin
      env.apb.read(CRX_REG_CNT_BASE + 12'(4 * n), value, 1);
      text = {text, $sformatf(" %0d", value)};
    end
    env.apb.read(CRX_REG_IRQ_STATUS, value, 1);
    $display("%s: cycle %0d: snapshot%s, IRQ_STATUS %02h, irq %b", name, env.cycle, text, value, vif.irq);
  endtask

  // Snapshot, interrupt clear and mask just before the events of word x and just after them
  task status_writes(int x);
    bit [31:0] value;
    hold_at(x + CRX_PILOT_DELAY + 1);
    $display("%s: word %0d: snapshot, IRQ_STATUS clear and IRQ_MASK before its events", name, x);
    env.apb.write(CRX_REG_CNT_CTRL, 32'h1 << CRX_CNT_CTRL_SNAP);
    env.apb.write(CRX_REG_IRQ_STATUS, 32'h1f);
    env.apb.write(CRX_REG_IRQ_MASK, (32'h1 << CRX_IRQ_SLIP) | (32'h1 << CRX_IRQ_LOCK_LOSS));
    read_counts();
    check_irq();
    resume();

    hold_at(x + CRX_PILOT_DELAY + 2);
    $display("%s: word %0d: snapshot with clear, IRQ_STATUS clear and IRQ_MASK after its events", name, x);
    env.apb.read(CRX_REG_IRQ_STATUS, value, 1);
    $display("%s: cycle %0d: IRQ_STATUS %02h, irq %b", name, env.cycle, value, vif.irq);
    check_irq();
    env.apb.write(CRX_REG_CNT_CTRL, (32'h1 << CRX_CNT_CTRL_SNAP) | (32'h1 << CRX_CNT_CTRL_CLEAR));
    env.apb.write(CRX_REG_IRQ_STATUS, 32'h1 << CRX_IRQ_SLIP);
    env.apb.write(CRX_REG_IRQ_MASK, 32'h1 << CRX_IRQ_LOCK_GAIN);
    read_counts();
    check_irq();
    resume();
  endtask

  // Freeze from x - 128, read the frozen taps at a quiet point, and load them changed by one step from x
  task tap_load_at(int x);
    bit [31:0] taps[CRX_TAP_COUNT];
    imt_crx_apb_request r;
    write_at(x - 160, CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
    hold_at(x - 60);
    read_taps(taps, 1);
    for (int i = 0; i < CRX_TAP_COUNT; i++) begin
      int value_i;
      value_i = tap_i(taps[i]) + (tap_i(taps[i]) < 0 ? -1 : 1);
      if (value_i > 2047) value_i = 2047;
      if (value_i < -2047) value_i = -2047;
      env.apb.write(CRX_REG_TAP_STAGE_BASE + 12'(4 * i), tap_word(value_i, tap_q(taps[i])));
    end
    r = env.apb.post(1, CRX_REG_CMD, 32'h1 << CRX_CMD_TAP_LOAD);
    wait (r.done);
    if (r.error) $error("%s: TAP_LOAD refused while frozen", name);
    resume();
    write_at(x + 20, CRX_REG_CTRL, 0);
  endtask

  virtual task traffic();
    cross_kind_e kind;
    int x;
    int lead;
    wait (lock_word >= 0);

    // A lock loss on every slip, and a short CMA phase for the relocks
    env.apb.write(CRX_REG_PILOT, PILOT_LOSS_ONE);
    env.apb.write(CRX_REG_ACQ_WORDS, {CRX_SYNC_TIMEOUT_DEFAULT, 16'(RELOCK_CMA_WORDS)});

    for (int k = 0; k <= int'(CROSS_RESTART); k++) begin
      kind = cross_kind_e'(k);

      // Wait for the relock of the last crossing, then pick a commit word far enough ahead
      while (env.release_log.size() == 0 || env.release_log[env.release_log.size()-1].state != CRX_ST_LOCKED)
        env.wait_cycles(1);
      lead = (kind == CROSS_TAP_LOAD) ? 260 : 140;
      x = CRX_COMMIT_WORDS * ((env.drv.presented + lead) / CRX_COMMIT_WORDS + 1);
      crossing_words.push_back(x);
      forced_slip(x, (k % 2 == 0) ? 1 : -1);
      $display("%s: crossing %0d (%s) at word %0d", name, k, kind.name(), x);
      case (kind)
        CROSS_SETTING: begin
          write_at(x - 40, CRX_REG_DEMAP, {24'd0, 8'd24});
          status_writes(x);
        end
        CROSS_FREEZE: begin
          write_at(x - 40, CRX_REG_CTRL, 32'h1 << CRX_CTRL_FREEZE);
          write_at(x + 100, CRX_REG_CTRL, 0);
        end
        CROSS_TAP_LOAD: tap_load_at(x);
        CROSS_HOLD: begin
          write_at(x - 40, CRX_REG_CTRL, 32'h1 << CRX_CTRL_HOLD_CMA);
          write_at(x + 20, CRX_REG_CTRL, 0);
        end
        default: write_at(x - 40, CRX_REG_CMD, 32'h1 << CRX_CMD_RESTART);
      endcase
      wait_release(x + 8);
    end

    // Run on after the restart; the receiver need not lock again within the test
    env.words_to_send = env.drv.presented + 600;
    words = env.words_to_send;
  endtask

  // The slip and the lock loss of every crossing fall on its commit word in the model
  virtual function void finish();
    foreach (crossing_words[i]) begin
      int x;
      x = crossing_words[i];
      if (x < env.release_log.size() && env.release_log[x].slip && env.release_log[x].lock_loss) crossings_met++;
      else
        for (int w = x - 3; w <= x + 3 && w < env.release_log.size(); w++)
          if (env.release_log[w].slip || env.release_log[w].lock_loss)
            $display("%s: crossing %0d: word %0d has slip %0b and lock loss %0b", name, i, w, env.release_log[w].slip,
                     env.release_log[w].lock_loss);
    end
    $display("%s: %0d of %0d crossings with the slip and the lock loss on the write's word", name, crossings_met,
             crossing_words.size());
    if (crossings_met == crossing_words.size() && crossings_met == int'(CROSS_RESTART) + 1) check_ran("crossings");
  endfunction
endclass

// A quarter-turn step on output X, or a carrier step on both, while X waits locked for Y in SYNC, Y held back
// by eight pilots sent turned
class imt_crx_test_wait_step extends imt_crx_test;
  localparam int TURN_DELAY = 16;
  localparam int TURN_WORDS = 8;

  bit both;
  int sync_word = -1;
  int x_lock_word = -1;
  int step_pilot = -1;

  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif, bit both);
    super.new(name, vif, twin_vif);
    this.both = both;
  endfunction

  // At 30 dB on an identity channel sampled on time no symbol decides in a wrong quadrant from noise, so a
  // single rotated symbol after the sync is seen
  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 3000;
          pol_mode == CRX_POL_IDENTITY;
          rotation_krad_s == 0;
          dgd_dps == 0;
          linewidth_khz == 0;
          freq_khz == 0;
          phase_msym == 0;
        })
      $fatal(1, "channel settings did not randomize");
    cma_words = 256;
    span = 600;
    track_status = 1;
    required_slips = 0;
    require_check("step_in_wait");
    require_check("no_rotated_symbol");
  endfunction

  virtual task traffic();
    imt_crx_channel_event ev;
    int scanned;
    int first;

    // Turn Y's pilots soon after SYNC is entered, so that its checkers restart
    scanned = 0;
    while (sync_word < 0) begin
      env.wait_cycles(1);
      for (; scanned < env.release_log.size() && sync_word < 0; scanned++)
        if (env.release_log[scanned].state == CRX_ST_SYNC) sync_word = scanned;
    end
    first = sync_word + TURN_DELAY;
    if (first <= env.ch.words_made) first = env.ch.words_made + 1;
    env.ch.turn_pilots(1, first, TURN_WORDS);
    $display("%s: SYNC from the release of word %0d, pilots of Y turned in words %0d to %0d", name, sync_word, first,
             first + TURN_WORDS - 1);

    // Step output X once it has locked alone
    while (x_lock_word < 0) begin
      env.wait_cycles(1);
      for (; scanned < env.release_log.size() && x_lock_word < 0; scanned++)
        if (env.release_log[scanned].out_locked[1]) begin
          $error("%s: output Y locked at the release of word %0d before output X waited", name, scanned);
          return;
        end else if (env.release_log[scanned].out_locked[0]) x_lock_word = scanned;
    end
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = env.ch.words_made + 1;
    ev.sample = 2 * ((chan.pilot_lane + 10) % CRX_SYMS);
    ev.angle_mdeg = 90000;
    if (both) env.add_event(ev);
    else env.ch.add_pol_jump(ev, 0);
    step_pilot = ev.sample <= 2 * chan.pilot_lane ? ev.word : ev.word + 1;
    $display("%s: output X locked alone at the release of word %0d; %s on %s, first at pilot %0d", name,
             x_lock_word, ev.describe(), both ? "both polarizations" : "X only", step_pilot);
  endtask

  // The model's X must still wait, unlocked by the step's first pilot, with Y not locked yet
  virtual function void finish();
    int miss;
    miss = step_pilot - 1;
    if (step_pilot > 0 && miss < env.release_log.size()) begin
      $display("%s: releases %0d and %0d: X locked %0b then %0b, Y locked %0b then %0b", name, miss - 1, miss,
               env.release_log[miss-1].out_locked[0], env.release_log[miss].out_locked[0],
               env.release_log[miss-1].out_locked[1], env.release_log[miss].out_locked[1]);
      if (env.release_log[miss-1].out_locked[0] && !env.release_log[miss-1].out_locked[1] &&
          !env.release_log[miss].out_locked[0] && !env.release_log[miss].out_locked[1] &&
          env.release_log[miss].state == CRX_ST_SYNC)
        check_ran("step_in_wait");
    end
    if (env.sb.symbols_checked > 0 && env.sb.symbols_wrong == 0) check_ran("no_rotated_symbol");
    else $error("%s: %0d of %0d unerased locked symbols in a wrong quadrant", name, env.sb.symbols_wrong,
                env.sb.symbols_checked);
  endfunction
endclass

// Gap-free throughput
class imt_crx_test_long extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb == 1600;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 50;
          dgd_dps == 300;
          linewidth_khz == 200;
          freq_khz == 200000;
        })
      $fatal(1, "channel settings did not randomize");
    cma_words = CRX_CMA_WORDS_DEFAULT;
    acquire_limit = 40000;
    span = 50000;
  endfunction
endclass

// Test by name
function automatic imt_crx_test imt_crx_make_test(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
  imt_crx_test_clean clean_test;
  imt_crx_test_ber ber_test;
  imt_crx_test_static static_test;
  imt_crx_test_adapt adapt_test;
  imt_crx_test_freq freq_test;
  imt_crx_test_slip slip_test;
  imt_crx_test_step step_test;
  imt_crx_test_gaps gaps_test;
  imt_crx_test_random random_test;
  imt_crx_test_resets resets_test;
  imt_crx_test_tap_load tap_test;
  imt_crx_test_pol pol_test;
  imt_crx_test_sample_slip sample_test;
  imt_crx_test_cross cross_test;
  imt_crx_test_los_return los_test;
  imt_crx_test_acquire acquire_test;
  imt_crx_test_acquire_offset offset_test;
  imt_crx_test_singular singular_test;
  imt_crx_test_cross_writes cross_writes_test;
  imt_crx_test_wait_step wait_step_test;
  imt_crx_test_long long_test;
  imt_crx_test_accuracy accuracy_test;
  case (name)
    "clean": begin
      clean_test = new(name, vif, twin_vif);
      return clean_test;
    end
    "ber": begin
      ber_test = new(name, vif, twin_vif);
      return ber_test;
    end
    "static", "static_loop": begin
      static_test = new(name, vif, twin_vif);
      return static_test;
    end
    "adapt": begin
      adapt_test = new(name, vif, twin_vif);
      return adapt_test;
    end
    "freq": begin
      freq_test = new(name, vif, twin_vif);
      return freq_test;
    end
    "slip": begin
      slip_test = new(name, vif, twin_vif);
      return slip_test;
    end
    "step": begin
      step_test = new(name, vif, twin_vif);
      return step_test;
    end
    "gaps": begin
      gaps_test = new(name, vif, twin_vif);
      return gaps_test;
    end
    "random": begin
      random_test = new(name, vif, twin_vif);
      return random_test;
    end
    "resets": begin
      resets_test = new(name, vif, twin_vif);
      return resets_test;
    end
    "tap_load": begin
      tap_test = new(name, vif, twin_vif);
      return tap_test;
    end
    "pol_swap": begin
      pol_test = new(name, vif, twin_vif, CRX_POL_SWAP);
      return pol_test;
    end
    "pol_cancel": begin
      pol_test = new(name, vif, twin_vif, CRX_POL_CANCEL);
      return pol_test;
    end
    "sample_slip": begin
      sample_test = new(name, vif, twin_vif);
      return sample_test;
    end
    "cross": begin
      cross_test = new(name, vif, twin_vif);
      return cross_test;
    end
    "los_return": begin
      los_test = new(name, vif, twin_vif);
      return los_test;
    end
    "acquire": begin
      acquire_test = new(name, vif, twin_vif, 0);
      return acquire_test;
    end
    "acquire_principal": begin
      acquire_test = new(name, vif, twin_vif, 1);
      return acquire_test;
    end
    "acquire_plus500": begin
      offset_test = new(name, vif, twin_vif, 500000);
      return offset_test;
    end
    "acquire_minus500": begin
      offset_test = new(name, vif, twin_vif, -500000);
      return offset_test;
    end
    "singular": begin
      singular_test = new(name, vif, twin_vif);
      return singular_test;
    end
    "cross_writes": begin
      cross_writes_test = new(name, vif, twin_vif);
      return cross_writes_test;
    end
    "wait_step": begin
      wait_step_test = new(name, vif, twin_vif, 0);
      return wait_step_test;
    end
    "wait_step_both": begin
      wait_step_test = new(name, vif, twin_vif, 1);
      return wait_step_test;
    end
    "long": begin
      long_test = new(name, vif, twin_vif);
      return long_test;
    end
    "accuracy": begin
      accuracy_test = new(name, vif, twin_vif);
      return accuracy_test;
    end
    default: return imt_crx_make_regs_test(name, vif, twin_vif);
  endcase
endfunction
