// Receiver functional coverage

typedef enum int {
  CRX_WORD_EV_NONE,
  CRX_WORD_EV_PHASE_JUMP,
  CRX_WORD_EV_FORCED_SLIP,
  CRX_WORD_EV_SAMPLE_SLIP,
  CRX_WORD_EV_LOS,
  CRX_WORD_EV_SATURATION,
  CRX_WORD_EV_LOCK_LOSS
} crx_word_event_e;

typedef enum int {
  CRX_WRITE_NONE,
  CRX_WRITE_SETTING,
  CRX_WRITE_COMMAND,
  CRX_WRITE_TAP,
  CRX_WRITE_ERROR
} crx_write_kind_e;

class imt_crx_cov;
  // Register events that are crossed with pilot events and lock losses
  localparam int REG_SETTING = 0;
  localparam int REG_RESTART = 1;
  localparam int REG_HOLD = 2;
  localparam int REG_FREEZE = 3;
  localparam int REG_TAP_LOAD = 4;
  localparam int REG_REFUSED = 5;
  localparam int REG_KINDS = 6;

  // Words on either side of a register event in which a slip and a lock loss count as crossed
  localparam int CROSS_SPAN = 16;

  // Sampled per accepted word
  int lock_state;
  int word_event;
  int write_kind;

  // Sampled per status read
  int snr_band;
  int mode;

  // Named cover points, printed at the end because one simulator reports no covergroup figures
  int hits[string];

  // Reference model whose releases are sampled, or null in a testbench without one
  imt_crx_model model;
  int words_in_seen;
  int acq_before;
  crx_cfg_t committed_before;
  bit committed_valid;

  // Word numbers of recent events, in the model's release numbering
  int slip_words[$];
  int disagree_words[$];
  int loss_words[$];
  int register_words[REG_KINDS][$];

  covergroup word_cg;
    lock_cp: coverpoint lock_state {
      bins unlocked = {0};
      bins locked = {1};
    }
    event_cp: coverpoint word_event {
      bins none = {CRX_WORD_EV_NONE};
      bins phase_jump = {CRX_WORD_EV_PHASE_JUMP};
      bins forced_slip = {CRX_WORD_EV_FORCED_SLIP};
      bins sample_slip = {CRX_WORD_EV_SAMPLE_SLIP};
      bins los = {CRX_WORD_EV_LOS};
      bins saturation = {CRX_WORD_EV_SATURATION};
      bins lock_loss = {CRX_WORD_EV_LOCK_LOSS};
    }
    write_cp: coverpoint write_kind {
      bins none = {CRX_WRITE_NONE};
      bins setting = {CRX_WRITE_SETTING};
      bins command = {CRX_WRITE_COMMAND};
      bins tap = {CRX_WRITE_TAP};
      bins error = {CRX_WRITE_ERROR};
    }
    lock_event_write: cross lock_cp, event_cp, write_cp;
  endgroup

  covergroup mode_cg;
    band_cp: coverpoint snr_band {
      bins low = {0};
      bins mid = {1};
      bins high = {2};
      bins clean = {3};
    }
    mode_cp: coverpoint mode {
      bins cma = {0};
      bins lane = {1};
      bins sync = {2};
      bins locked = {3};
    }
    band_mode: cross band_cp, mode_cp;
  endgroup

  function new(imt_crx_model model = null);
    this.model = model;
    word_cg = new();
    mode_cg = new();
    words_in_seen = -1;
    acq_before = CRX_ST_CMA;
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function void sample_word(bit lock, crx_word_event_e word_event_value, crx_write_kind_e write_value);
    lock_state = lock;
    word_event = word_event_value;
    write_kind = write_value;
    word_cg.sample();
    hit($sformatf("word_%s_%s_%s", lock ? "locked" : "unlocked", word_event_value.name(), write_value.name()));
  endfunction

  static function int band_of(real esn0_db, bit noise_on);
    if (!noise_on || esn0_db >= 24.0) return 3;
    if (esn0_db >= 18.0) return 2;
    if (esn0_db >= 14.0) return 1;
    return 0;
  endfunction

  function void sample_mode(real esn0_db, bit noise_on, int mode_value);
    snr_band = band_of(esn0_db, noise_on);
    mode = mode_value;
    mode_cg.sample();
    hit($sformatf("band%0d_mode%0d", snr_band, mode));
  endfunction

  static function string state_name(int state);
    case (state)
      CRX_ST_CMA: return "cma";
      CRX_ST_LANE: return "lane";
      CRX_ST_SYNC: return "sync";
      default: return "locked";
    endcase
  endfunction

  static function string register_name(int kind);
    case (kind)
      REG_SETTING: return "setting";
      REG_RESTART: return "restart";
      REG_HOLD: return "hold";
      REG_FREEZE: return "freeze";
      REG_TAP_LOAD: return "tap_load";
      default: return "refused";
    endcase
  endfunction

  // Completed APB access, with the response the model expects
  function void sample_access(bit write, bit [11:0] address, bit error);
    bit [11:0] word_address;
    word_address = {address[11:2], 2'b00};

    // Note a setting write at the word where it commits
    if (write && !error && model != null && word_address != CRX_REG_CMD &&
        word_address != CRX_REG_TAP_INDEX && word_address < CRX_REG_STATUS)
      note_register(REG_SETTING, CRX_COMMIT_WORDS * ((model.words_pushed + CRX_COMMIT_WORDS - 1) / CRX_COMMIT_WORDS));
    if (!error) return;
    if (!write) hit("pslverr.read_unmapped");
    else if (model != null && !model.regs_unit.address_known(address)) hit("pslverr.write_unmapped");
    else if (word_address == CRX_REG_CMD) hit("pslverr.tap_load_unfrozen");
    else if (word_address == CRX_REG_TAP_INDEX) hit("pslverr.tap_index_range");
    else hit("pslverr.write_read_only");
    if (write && model != null) note_register(REG_REFUSED, model.words_pushed);
  endfunction

  function void note_register(int kind, int word);
    register_words[kind].push_back(word);
  endfunction

  // Called after every word pushed into the model
  function void sample_push();
    int w;
    if (model == null) return;
    sample_commit();

    // Start again after a datapath reset of the model
    if (model.pilot_unit.words_in < words_in_seen) begin
      acq_before = CRX_ST_CMA;
      slip_words.delete();
      disagree_words.delete();
      loss_words.delete();
      foreach (register_words[kind]) register_words[kind].delete();
    end
    if (model.pilot_unit.words_in == words_in_seen) return;
    words_in_seen = model.pilot_unit.words_in;
    if (words_in_seen <= CRX_PILOT_DELAY) return;
    w = words_in_seen - 1 - CRX_PILOT_DELAY;
    sample_release(w);
    acq_before = model.acq_unit.state;
  endfunction

  // Commands and modes by the committed settings, which change only at a commit word
  function void sample_commit();
    crx_cfg_t now;
    now = model.regs_unit.committed;
    if (committed_valid) begin
      if (now.restart && !committed_before.restart) note_register(REG_RESTART, model.words_pushed);
      if (now.hold_cma != committed_before.hold_cma) note_register(REG_HOLD, model.words_pushed);
      if (now.freeze != committed_before.freeze) note_register(REG_FREEZE, model.words_pushed);
      if (now.tap_load && !committed_before.tap_load) begin
        note_register(REG_TAP_LOAD, model.words_pushed);
        hit("tap_load.applied");
      end
    end
    committed_before = now;
    committed_valid = 1;
  endfunction

  // One release of the pilot unit and the acquisition decisions on it
  function void sample_release(int w);
    int state;
    int confirm;
    int slot;
    bit locked;
    bit partial;
    bit any_erased;
    bit all_erased;
    crx_cfg_t cfg;
    state = model.acq_unit.state;
    confirm = model.pilot_unit.confirm;
    cfg = model.regs_unit.committed;
    locked = acq_before == CRX_ST_LOCKED;
    slot = w & (imt_crx_pilot_model::RING - 1);

    // States and transitions
    hit({"acq_state.", state_name(acq_before)});
    if (state != acq_before) hit({"acq_transition.", state_name(acq_before), "_", state_name(state)});
    if (model.acq_unit.restart) hit("acq_rule.restart");
    else if (model.acq_unit.reinit_all) hit("acq_rule.acq_timeout");
    if (model.acq_unit.reinit_y) hit("acq_rule.singularity");
    if (acq_before == CRX_ST_SYNC && state == CRX_ST_LANE) hit("acq_rule.sync_timeout");
    if (model.pilot_unit.ev_lane_fail) hit("acq_rule.lane_fail");
    if (model.acq_unit.freq_reload) hit("acq_rule.freq_reload");

    // Lock loss by its reason, in the order of the rules
    if (model.acq_unit.lock_loss) begin
      if (model.acq_unit.restart) hit("lock_loss.restart");
      else if (model.acq_unit.copy.hold_cma) hit("lock_loss.hold");
      else if (model.pilot_unit.ev_flags[CRX_WFLAG_LOS]) hit("lock_loss.los");
      else hit("lock_loss.limit");
      loss_words.push_back(w);
    end
    if (model.acq_unit.lock_gain) hit("lock_gain");

    // Slips and disagreements at the SLIP_CONFIRM in use
    if (model.pilot_unit.ev_slip) begin
      hit($sformatf("slip_confirmed.c%0d", confirm));
      slip_words.push_back(w);
    end
    if (model.pilot_unit.ev_disagree) begin
      hit($sformatf("slip_unconfirmed.c%0d", confirm));
      disagree_words.push_back(w);
    end

    // Polarization order and output alignment at sync
    if (model.pilot_unit.ev_singular) hit("pol.singularity");
    if (model.pilot_unit.ev_sync_ok) begin
      hit(model.pilot_unit.swap ? "pol.swapped" : "pol.straight");
      for (int p = 0; p < 2; p++) begin
        hit($sformatf("pilot_lane.%s.delay%0d", p == 0 ? "x" : "y", model.pilot_unit.delay[p]));
        if (model.pilot_unit.lane[p] + model.pilot_unit.delay[p] >= CRX_SYMS)
          hit($sformatf("pilot_lane.%s.next_word", p == 0 ? "x" : "y"));
      end
      hit(model.pilot_unit.lane[0] == model.pilot_unit.lane[1] ? "pilot_lane.same" : "pilot_lane.differ");
    end

    // Loss of signal by the state it meets
    if (model.pilot_unit.ev_flags[CRX_WFLAG_LOS]) hit({"los.", state_name(acq_before)});

    // Forced modes
    if (model.acq_unit.copy.hold_cma) hit(acq_before == CRX_ST_CMA ? "mode.hold_cma" : "mode.hold_cma_entered");
    if (cfg.freeze) hit(locked ? "mode.freeze_locked" : "mode.freeze_unlocked");

    // Erasures of the released word by their cause
    any_erased = |model.pilot_unit.rel_erase;
    all_erased = &model.pilot_unit.rel_erase;
    partial = any_erased && !all_erased;
    if (!locked) hit("erase.unlocked");
    else begin
      if (model.pilot_unit.line_flags[slot][CRX_WFLAG_LOS]) hit("erase.los");
      if (model.pilot_unit.line_flags[slot][CRX_WFLAG_SAT]) hit("erase.saturation");
      if (model.pilot_unit.line_outlier[slot]) hit("erase.outlier");
      if (model.pilot_unit.skew != 0 && model.pilot_unit.word_bad(w - 1) && !model.pilot_unit.word_bad(w))
        hit("erase.previous_word");
      if (partial) begin
        for (int p = 0; p < 2; p++)
          for (int k = w; k <= w + 1; k++) begin
            if (model.pilot_unit.decision_at[p][k&(imt_crx_pilot_model::RING-1)] == imt_crx_pilot_model::SLIP)
              hit("erase.region_slip");
            if (model.pilot_unit.decision_at[p][k&(imt_crx_pilot_model::RING-1)] == imt_crx_pilot_model::DISAGREE)
              hit("erase.region_disagree");
          end
      end
      if (!any_erased) hit("erase.none_locked");
    end

    cross_registers(w);
  endfunction

  // Count a register event once its span has passed, by the pilot events and lock losses around it
  function void cross_registers(int w);
    bit slip;
    bit disagree;
    bit loss;
    int word;
    string event_text;
    for (int kind = 0; kind < REG_KINDS; kind++)
      while (register_words[kind].size() > 0 && register_words[kind][0] + CROSS_SPAN <= w) begin
        word = register_words[kind].pop_front();
        slip = 0;
        disagree = 0;
        loss = 0;
        foreach (slip_words[i]) if (slip_words[i] >= word - CROSS_SPAN && slip_words[i] <= word + CROSS_SPAN) slip = 1;
        foreach (disagree_words[i])
          if (disagree_words[i] >= word - CROSS_SPAN && disagree_words[i] <= word + CROSS_SPAN) disagree = 1;
        foreach (loss_words[i]) if (loss_words[i] >= word - CROSS_SPAN && loss_words[i] <= word + CROSS_SPAN) loss = 1;
        event_text = slip ? "slip" : (disagree ? "disagree" : "quiet");
        hit({"reg_cross.", register_name(kind), ".", event_text, loss ? ".loss" : ".held"});
      end

    // Keep the event words that a later register event can still meet
    while (slip_words.size() > 0 && slip_words[0] < w - 4 * CROSS_SPAN) void'(slip_words.pop_front());
    while (disagree_words.size() > 0 && disagree_words[0] < w - 4 * CROSS_SPAN) void'(disagree_words.pop_front());
    while (loss_words.size() > 0 && loss_words[0] < w - 4 * CROSS_SPAN) void'(loss_words.pop_front());
  endfunction

  function void report();
    $display("cover points:");
    foreach (hits[name]) $display("cover %s: %0d", name, hits[name]);
  endfunction
endclass
