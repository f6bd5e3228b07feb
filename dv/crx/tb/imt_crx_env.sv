// Receiver testbench environment

// The model's acquisition and pilot state after the release of one word. A struct, not a class, because
// creating an object in the environment's thread would move the channel's random draws
typedef struct {
  int state;
  bit lock_gain;
  bit lock_loss;
  bit slip;
  bit disagree;
  bit singular;
  bit reinit_y;
  bit out_locked[2];
} crx_release_t;

class imt_crx_env;
  localparam int PRESET = 0;
  localparam int DATAPATH = 1;

  virtual imt_crx_if  vif;
  virtual imt_crx_if  twin_vif;
  imt_crx_model       model;
  imt_crx_channel_cfg chan_cfg;
  imt_crx_channel     ch;
  imt_crx_apb_agent   apb;
  imt_crx_driver      drv;
  imt_crx_driver      twin_drv;
  imt_crx_scoreboard  sb;
  imt_crx_cov         cov;

  int                 cycle;
  int                 errors;
  int                 messages;
  int                 words_to_send;
  int                 watchdog = 2000000;

  // Words reach the model in the cycle they are on the input unit's output, where register commits see them
  int                 in_unit_delay = 3;
  imt_crx_word        to_push[$];
  int                 push_cycle[$];
  int                 pushed;

  // Cycles from a word's acceptance to the pilot unit's release of the word five before it
  int                 release_delay = 24;

  // Model state after each release since the datapath reset, by released word
  crx_release_t       release_log[$];

  // STATUS reads checked against the release whose acquisition state the access cycle shows
  bit                 track_status;
  int                 status_checks;
  int                 status_mismatches;

  // crx_lock as it was when each output word was released by the pilot unit
  int                 lock_lead = 6;
  bit                 lock_history[$];

  // Reset pins and the two-flop view of each domain
  bit                 pin_low[2];
  bit                 sampled[2][3];
  bit                 running[2];
  int                 run_start[2];
  int                 resets_in_traffic[2];
  bit                 outputs_uncounted;
  int                 first_cycle_accesses[2];

  // Words per accepted input, for coverage
  int                 accepted_words;
  int                 dropped_in_reset;
  int                 last_accept_cycle;
  crx_write_kind_e    write_since_word;
  bit                 lock_before;
  int                 lock_fall_words[$];
  crx_word_event_e    channel_event_of[int];

  // Register writes placed before input words, by words presented
  imt_crx_reg_write   writes_before[int][$];
  int                 writes_posted;

  // Quiet points
  bit                 quiet;
  int                 lock_checks;
  int                 lock_mismatches;
  int                 register_checks;
  int                 register_mismatches;

  // Twin receiver fed the same words with other gaps
  bit [799:0]         main_llr[$];
  bit [7:0]           main_erase[$];
  int                 main_base;
  int                 twin_outputs;
  int                 twin_compared;
  int                 twin_mismatches;

  function new(virtual imt_crx_if vif, virtual imt_crx_if twin_vif, imt_crx_channel_cfg chan_cfg);
    this.vif = vif;
    this.twin_vif = twin_vif;
    this.chan_cfg = chan_cfg;
    model = new();
    ch = new(chan_cfg);
    apb = new(vif);
    drv = new(vif);
    if (twin_vif != null) twin_drv = new(twin_vif);
    sb = new("scoreboard", model, ch);
    cov = new(model);
    pin_low[PRESET] = 1;
    pin_low[DATAPATH] = 1;
    sb.set_noise(chan_cfg.esn0_cdb / 100.0, chan_cfg.noise_on);
  endfunction

  function void fail(string text);
    errors++;
    if (messages < 30) $error("%s", text);
    messages++;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(vif.mon);
  endtask

  task wait_words(int n);
    int target;
    target = accepted_words + n;
    while (accepted_words < target) @(vif.mon);
  endtask

  // Hold a reset pin low for a number of cycles
  task reset_pulse(int domain, int length);
    pin_low[domain] = 1;
    repeat (length) @(vif.mon);
    pin_low[domain] = 0;
  endtask

  function void place_write(imt_crx_reg_write wr);
    writes_before[wr.word].push_back(wr);
  endfunction

  task run();
    forever begin
      @(vif.mon);
      cycle++;
      step();
      @(negedge vif.clk);
      drive();
      if (cycle > watchdog) begin
        fail($sformatf("watchdog: %0d cycles", cycle));
        $finish;
      end
    end
  endtask

  // Make channel words as the drivers need them
  function void supply();
    imt_crx_word word;
    while (drv.words.size() < 4 && ch.words_made < words_to_send) begin
      word = new();
      word.channel_word = ch.words_made;
      ch.next_word(word.x, word.y);
      mark_steps(ch.words_made - 3);
      drv.words.push_back(word);
      if (twin_drv != null) twin_drv.words.push_back(word);
    end
  endfunction

  function void drive();
    vif.presetn = !pin_low[PRESET];
    vif.crx_rst_n = !pin_low[DATAPATH];
    if (twin_vif != null) begin
      twin_vif.presetn = vif.presetn;
      twin_vif.crx_rst_n = vif.crx_rst_n;
    end
    supply();

    // Post the writes placed before the next word
    if (writes_before.exists(drv.presented) && writes_posted <= drv.presented) begin
      imt_crx_reg_write placed[$];
      placed = writes_before[drv.presented];
      foreach (placed[i]) void'(apb.post(1, placed[i].address, placed[i].data));
      writes_posted = drv.presented + 1;
    end
    apb.drive();
    drv.drive();
    if (twin_drv != null) twin_drv.drive();
  endfunction

  function void step();
    imt_crx_apb_request r;
    bit [1:0] pins;
    bit entered_reset[2];

    // Output words of the cycles in which presetn makes the counters lose events are not counted
    begin
      bit lost;
      lost = sampled[PRESET][0] !== 1'b1 || sampled[PRESET][1] !== 1'b1;
      if (lost != outputs_uncounted) begin
        model.count_outputs(!lost);
        outputs_uncounted = lost;
      end
    end

    // Follow the reset synchronizers: a domain runs two cycles after its pin is sampled high
    pins = {vif.mon.crx_rst_n, vif.mon.presetn};
    for (int d = 0; d < 2; d++) begin
      bit was_running;
      was_running = running[d];
      running[d] = sampled[d][1] === 1'b1;
      sampled[d][1] = sampled[d][0];
      sampled[d][0] = pins[d];
      entered_reset[d] = was_running && !running[d];
      if (!was_running && running[d]) run_start[d] = cycle;
      if (entered_reset[d] && accepted_words > 0) begin
        resets_in_traffic[d]++;
        cov.hit(d == PRESET ? "reset_presetn_in_traffic" : "reset_crx_rst_n_in_traffic");
      end
    end
    if (cycle < 3) return;

    // Resets reach the model as the domain enters them
    if (entered_reset[PRESET]) model.reset_registers();
    if (entered_reset[DATAPATH]) begin
      // Words not yet at the input unit's output never reach the model. The releases of pushed words
      // whose pilot-unit release cycle (acceptance + release_delay) is not before this cycle never happen.
      int releases;
      releases = 0;
      for (int i = 0; i < pushed && i < sb.accept_cycle.size(); i++)
        if (sb.accept_cycle[i] + release_delay >= cycle) releases++;
      model.cancel_in_flight(0, releases);
      to_push.delete();
      push_cycle.delete();
      pushed = 0;
      model.reset_datapath(1);
      release_log.delete();
      sb.datapath_reset();
      main_llr.delete();
      main_erase.delete();
      main_base = 0;
      twin_outputs = 0;
    end
    if (!running[PRESET] && vif.mon.pready === 1'b1) fail($sformatf("cycle %0d: pready high in register reset", cycle));

    // Words on the input unit's output by this cycle go to the model before a write of this cycle
    push_words(cycle);
    lock_history.push_front(vif.mon.crx_lock === 1'b1);
    if (lock_history.size() > lock_lead + 1) void'(lock_history.pop_back());

    // Note the accepted input word
    if (vif.mon.crx_in_valid === 1'b1) begin
      if (running[DATAPATH]) begin
        crx_word_event_e word_event;
        sb.accepted(drv.on_bus, cycle);
        to_push.push_back(drv.on_bus);
        push_cycle.push_back(cycle + in_unit_delay);
        if (cycle == run_start[DATAPATH]) cov.hit("word_first_cycle_after_crx_rst_n");
        word_event = channel_event_of.exists(drv.on_bus.channel_word) ? channel_event_of[drv.on_bus.channel_word] :
            CRX_WORD_EV_NONE;
        if (lock_before && !vif.mon.crx_lock) begin
          word_event = CRX_WORD_EV_LOCK_LOSS;
          lock_fall_words.push_back(drv.on_bus.channel_word);
        end
        cov.sample_word(vif.mon.crx_lock, word_event, write_since_word);
        lock_before = vif.mon.crx_lock;
        write_since_word = CRX_WRITE_NONE;
        accepted_words++;
        last_accept_cycle = cycle;
      end else dropped_in_reset++;
    end

    r = apb.observe(cycle);
    if (r != null) begin
      cov.sample_access(r.write, r.address, r.error);
      if (cycle == run_start[PRESET]) begin
        first_cycle_accesses[PRESET]++;
        cov.hit("access_first_cycle_after_presetn");
      end
      if (cycle == run_start[DATAPATH]) cov.hit("access_first_cycle_after_crx_rst_n");
      if (r.write) begin
        bit want_error;
        want_error = model.write_is_error_data(r.address, r.data);
        if (r.error != want_error)
          fail($sformatf("cycle %0d: write of %03h got pslverr %0d, the model expects %0d", cycle, r.address, r.error,
                         want_error));
        model.write_register(r.address, r.data);
        write_since_word = classify(r.address, r.data, r.error);
      end else if (r.check_read) begin
        bit [31:0] want;
        want = model.read_register(r.address);
        register_checks++;
        if (r.read_data !== want || r.error !== model.read_is_error(r.address)) begin
          register_mismatches++;
          fail($sformatf("cycle %0d: read of %03h gave %08h (pslverr %0d), the model expects %08h", cycle, r.address,
                         r.read_data, r.error, want));
        end
      end
      if (!r.write && r.address == CRX_REG_STATUS && track_status && running[DATAPATH]) check_status(r);
      if (!r.write && r.address == CRX_REG_STATUS)
        cov.sample_mode(chan_cfg.esn0_cdb / 100.0, chan_cfg.noise_on, r.read_data[1:0]);
    end

    // Let the model's committed copy follow the pending one again once the datapath leaves reset
    if (running[DATAPATH] && cycle == run_start[DATAPATH]) model.release_datapath();

    // Output words
    if (vif.mon.crx_out_valid === 1'b1) begin
      if (!running[DATAPATH]) fail($sformatf("cycle %0d: output word during datapath reset", cycle));
      else begin
        sb.output_word(vif.mon.crx_out_llr, vif.mon.crx_out_erase, lock_history[lock_history.size()-1], cycle);
        if (twin_vif != null) begin
          main_llr.push_back(vif.mon.crx_out_llr);
          main_erase.push_back(vif.mon.crx_out_erase);
        end
      end
    end
    if (twin_vif != null) twin_step();

    // Quiet point: no input for longer than the latency and every released word seen
    if (cycle - last_accept_cycle > (sb.latency > 0 ? sb.latency : 200) + 4 && model.outputs_ready() == 0 &&
        running[DATAPATH] && accepted_words > 0) begin
      if (!quiet) begin
        lock_checks++;
        if (vif.mon.crx_lock !== model.locked()) begin
          lock_mismatches++;
          fail($sformatf("cycle %0d: crx_lock %0b at a quiet point, the model expects %0b", cycle, vif.mon.crx_lock,
                         model.locked()));
        end
      end
      quiet = 1;
    end else quiet = 0;
  endfunction

  // The twin's output word o must equal the main receiver's word o
  function void twin_step();
    if (twin_vif.mon.crx_out_valid !== 1'b1) return;
    if (twin_outputs - main_base >= main_llr.size()) begin
      fail($sformatf("cycle %0d: twin output word %0d before the main receiver's", cycle, twin_outputs));
      twin_outputs++;
      return;
    end
    twin_compared++;
    if (twin_vif.mon.crx_out_llr != main_llr[twin_outputs-main_base] ||
        twin_vif.mon.crx_out_erase != main_erase[twin_outputs-main_base]) begin
      twin_mismatches++;
      fail($sformatf("cycle %0d: output word %0d differs between the gap-free and the gapped input", cycle,
                     twin_outputs));
    end
    twin_outputs++;
    while (twin_outputs - main_base > 64) begin
      void'(main_llr.pop_front());
      void'(main_erase.pop_front());
      main_base++;
    end
  endfunction

  // Push the words whose input-unit cycle has come; word 0 goes one cycle early, because a write in the cycle
  // before word 0 reaches the input unit's output commits only at word 64
  function void push_words(int now);
    while (to_push.size() > 0 && (push_cycle[0] <= now || (pushed == 0 && push_cycle[0] <= now + 1))) begin
      imt_crx_word word;
      word = to_push.pop_front();
      void'(push_cycle.pop_front());
      model.push_word(word.x, word.y);
      cov.sample_push();
      if (pushed >= CRX_PILOT_DELAY + 1) note_release();
      pushed++;
    end
  endfunction

  // Keep the model's state after the release that the last push made
  function void note_release();
    crx_release_t rel;
    rel.state = model.acq_unit.state;
    rel.lock_gain = model.acq_unit.lock_gain;
    rel.lock_loss = model.acq_unit.lock_loss;
    rel.slip = model.pilot_unit.ev_slip;
    rel.disagree = model.pilot_unit.ev_disagree;
    rel.singular = model.pilot_unit.ev_singular;
    rel.reinit_y = model.acq_unit.reinit_y;
    rel.out_locked = model.pilot_unit.out_locked;
    release_log.push_back(rel);
  endfunction

  // Last word released early enough for its acquisition state to show in the access cycle of a read that
  // completes in this cycle: release of word w one cycle after the phase search presents word w + 4, state
  // one cycle later
  function int released_before(int done_cycle);
    int k;
    k = sb.accept_cycle.size() - 1;
    while (k >= 0 && sb.accept_cycle[k] + release_delay + 1 > done_cycle) k--;
    return k - (CRX_PILOT_DELAY + 1);
  endfunction

  function void check_status(imt_crx_apb_request r);
    int w;
    int want;
    w = released_before(r.done_cycle);
    if (w >= release_log.size()) return;
    want = (w < 0) ? CRX_ST_CMA : release_log[w].state;
    status_checks++;
    if (r.read_data[1:0] != 2'(want) || r.read_data[2] != (want == CRX_ST_LOCKED)) begin
      status_mismatches++;
      fail($sformatf("cycle %0d: STATUS reads state %0d, the model's state after the release of word %0d is %0d",
                     cycle, r.read_data[1:0], w, want));
    end
  endfunction

  function crx_write_kind_e classify(bit [11:0] address, bit [31:0] data, bit error);
    if (error) return CRX_WRITE_ERROR;
    if (address == CRX_REG_CMD) return CRX_WRITE_COMMAND;
    if (address >= CRX_REG_TAP_STAGE_BASE) return CRX_WRITE_TAP;
    return CRX_WRITE_SETTING;
  endfunction

  // Note the coverage class of every channel event by its word
  function void add_event(imt_crx_channel_event ev);
    crx_word_event_e kind;
    ch.add_event(ev);
    case (ev.kind)
      CRX_EV_PHASE_JUMP:
      kind = (ev.angle_mdeg % 90000 != 0 && ev.sample == 0) ? CRX_WORD_EV_FORCED_SLIP : CRX_WORD_EV_PHASE_JUMP;
      CRX_EV_SAMPLE_DROP, CRX_EV_SAMPLE_REPEAT: kind = CRX_WORD_EV_SAMPLE_SLIP;
      CRX_EV_LOS: kind = CRX_WORD_EV_LOS;
      default: kind = CRX_WORD_EV_SATURATION;
    endcase
    channel_event_of[ev.word] = kind;
  endfunction

  // Mark the symbols of the quarter-turn steps of a word once the words after it exist
  function void mark_steps(int word);
    foreach (ch.events[i])
      if (ch.events[i].kind == CRX_EV_PHASE_JUMP && ch.events[i].angle_mdeg % 90000 == 0 &&
          ch.events[i].angle_mdeg != 0 && ch.events[i].word == word)
        sb.mark_step(ch.events[i]);
    foreach (ch.pol_events[i])
      if (ch.pol_events[i].angle_mdeg % 90000 == 0 && ch.pol_events[i].angle_mdeg != 0 && ch.pol_events[i].word == word)
        sb.mark_step(ch.pol_events[i], 2'b01 << ch.pol_event_pol[i]);
  endfunction
endclass
