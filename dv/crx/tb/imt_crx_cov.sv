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
  // Sampled per accepted word
  int lock_state;
  int word_event;
  int write_kind;

  // Sampled per status read
  int snr_band;
  int mode;

  // Named cover points, printed at the end because one simulator reports no covergroup figures
  int hits[string];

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

  function new();
    word_cg = new();
    mode_cg = new();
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

  function void report();
    $display("cover points:");
    foreach (hits[name]) $display("  cover %s %0d", name, hits[name]);
  endfunction
endclass
