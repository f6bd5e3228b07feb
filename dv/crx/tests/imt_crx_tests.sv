// Receiver top-level tests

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
    ber_bound_db = 1.0;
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
    words = 2500;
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
    words = 4000;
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
    words = 1800;
    twin_gap_percent = 0;
    required_slips = 1;
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    if (env.twin_drv == null) $fatal(1, "%s needs the twin receiver of the CRX_TWIN build", name);
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = slip_word;
    ev.sample = 0;
    ev.angle_mdeg = ($urandom_range(0, 1) ? 50000 : -50000);
    env.add_event(ev);
    env.twin_drv.pause_after[slip_word+1] = 40;
  endfunction
endclass

// Quarter-turn channel steps inside words at symbol positions across the word
class imt_crx_test_step extends imt_crx_test;
  int first_step = 1000;
  int spacing = 40;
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
    words = first_step + spacing * steps + 200;
    required_slips = steps;
    require_check("step_symbols");
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    env.sb.check_step_erasure = 1;
    for (int i = 0; i < steps; i++) begin
      ev = new();
      ev.kind = CRX_EV_PHASE_JUMP;
      ev.word = first_step + spacing * i;
      ev.sample = (2 * ((chan.pilot_lane + 1 + (i * 7) % 20) % 21)) + (i % 2);
      ev.angle_mdeg = (i % 3 == 2) ? -90000 : 90000;
      env.add_event(ev);
    end
  endfunction

  virtual function void finish();
    if (env.sb.step_total > 0) check_ran("step_symbols");
  endfunction
endclass

// The same words with and without random valid gaps give the same output words
class imt_crx_test_gaps extends imt_crx_test;
  function new(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
    super.new(name, vif, twin_vif);
  endfunction

  virtual function void configure();
    if (!chan.randomize() with {
          esn0_cdb inside {[1600 : 2200]};
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s inside {[0 : 50]};
          dgd_dps inside {[0 : 300]};
          linewidth_khz inside {[0 : 200]};
          freq_khz inside {[-50000 : 50000]};
        })
      $fatal(1, "channel settings did not randomize");
    words = 1200;
    twin_gap_percent = 25;
    min_twin_words = 1000;
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    if (env.twin_drv == null) $fatal(1, "%s needs the twin receiver of the CRX_TWIN build", name);
    ev = new();
    ev.kind = CRX_EV_PHASE_JUMP;
    ev.word = 800;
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
    if (!scenario.randomize()) $fatal(1, "scenario did not randomize");
    chan = scenario.chan;
    words = scenario.words;
    gap_percent = scenario.gap_percent;
    gap_max = scenario.gap_max;
    expect_lock = 0;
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
    words = 2600;
    require_check("presetn_first_cycle_access");
    require_check("crx_rst_n_first_cycle_word");
  endfunction

  virtual task traffic();
    bit [31:0] value;
    imt_crx_apb_request r;

    // Register reset alone with a read waiting in its access phase
    env.wait_words(700);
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
    env.apb.write(CRX_REG_ACQ_WORDS, {CRX_SYNC_TIMEOUT_DEFAULT, 16'(cma_words)});

    // Datapath reset alone under traffic; the word on the bus in its first running cycle must be accepted
    env.wait_words(700);
    $display("%s: crx_rst_n alone at word %0d", name, env.accepted_words);
    env.reset_pulse(1, 5);
    while (env.cycle < env.run_start[1] + 1) env.wait_cycles(1);
    if (env.last_accept_cycle == env.run_start[1]) check_ran("crx_rst_n_first_cycle_word");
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
        })
      $fatal(1, "channel settings did not randomize");
    words = 1400;
    require_check("load_refused");
    require_check("load_read_back");
  endfunction

  virtual task traffic();
    imt_crx_apb_request r;
    bit [31:0] value;
    int mismatches;

    // Outside freeze the load is refused
    env.wait_words(300);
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
          freq_khz == 100000;
        })
      $fatal(1, "channel settings did not randomize");
    words = 4000;
  endfunction
endclass

// Sample slip in mid-traffic, which moves the pilot lane
class imt_crx_test_sample_slip extends imt_crx_test;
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
    words = 2800;
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    ev = new();
    ev.kind = $urandom_range(0, 1) ? CRX_EV_SAMPLE_DROP : CRX_EV_SAMPLE_REPEAT;
    ev.word = 1000;
    ev.sample = $urandom_range(0, 41);
    env.add_event(ev);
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
    words = 2400;
  endfunction

  virtual function void place();
    imt_crx_channel_event ev;
    imt_crx_reg_write wr;
    for (int lag = 0; lag < 3; lag++) begin
      int at;
      at = boundary + 384 * lag;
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
    words = 50000;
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
    cma_words = CRX_CMA_WORDS_DEFAULT;
    words = 40000;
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
    words = 50000;
  endfunction
endclass

// Test by name
function automatic imt_crx_test imt_crx_make_test(string name, virtual imt_crx_if vif, virtual imt_crx_if twin_vif);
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
  imt_crx_test_long long_test;
  case (name)
    "static": begin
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
    "long": begin
      long_test = new(name, vif, twin_vif);
      return long_test;
    end
    default: return null;
  endcase
endfunction
