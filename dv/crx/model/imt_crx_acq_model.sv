// Acquisition control model

class imt_crx_acq_model;
  localparam int COUNT_MAX = 65535;

  int       state;
  int       state_count;
  int       acq_count;
  bit [63:0] loss_window;
  crx_cfg_t copy;

  // Decisions and events of the last release
  bit       restart;
  bit       reinit_all;
  bit       reinit_y;
  bit       freq_reload;
  bit       lock_gain;
  bit       lock_loss;

  function new();
    reset();
  endfunction

  function void reset();
    state = CRX_ST_CMA;
    state_count = 0;
    acq_count = 0;
    loss_window = 0;
    copy.cma_words = 0;
    copy.sync_timeout = 0;
    copy.acq_timeout = 0;
    copy.loss_limit = 0;
    copy.hold_cma = 0;
    copy.restart = 0;
    clear_outputs();
  endfunction

  function void clear_outputs();
    restart = 0;
    reinit_all = 0;
    reinit_y = 0;
    freq_reload = 0;
    lock_gain = 0;
    lock_loss = 0;
  endfunction

  function bit locked();
    return state == CRX_ST_LOCKED;
  endfunction

  static function int bump(int value);
    return value >= COUNT_MAX ? COUNT_MAX : value + 1;
  endfunction

  // Events of released word w
  function void release_word(int w, bit [CRX_WFLAG_W-1:0] flags, bit lane_ok, bit sync_ok, bit singular,
                             bit disagree, bit slip, const ref crx_cfg_t cfg);
    int next;
    int cma_words;
    bit took_copy;
    bit timeout;
    clear_outputs();
    timeout = 0;
    took_copy = 0;
    if ((w & (CRX_COMMIT_WORDS - 1)) == 0) begin
      copy = cfg;
      took_copy = 1;
    end

    // Counts including this release
    if (!(state == CRX_ST_CMA && flags[CRX_WFLAG_LOS])) state_count = bump(state_count);
    if (state != CRX_ST_LOCKED && !flags[CRX_WFLAG_LOS]) acq_count = bump(acq_count);
    if (state == CRX_ST_LOCKED) loss_window = {loss_window[62:0], disagree || slip};
    cma_words = copy.cma_words == 0 ? 1 : copy.cma_words;

    // First rule that applies
    next = state;
    if (took_copy && copy.restart) begin
      next = CRX_ST_CMA;
      restart = 1;
      reinit_all = 1;
      freq_reload = 1;
    end else if (copy.hold_cma) begin
      next = CRX_ST_CMA;
    end else if (state != CRX_ST_LOCKED && !flags[CRX_WFLAG_LOS] && copy.acq_timeout != 0 &&
                 acq_count >= copy.acq_timeout) begin
      next = CRX_ST_CMA;
      reinit_all = 1;
      freq_reload = 1;
      acq_count = 0;
      timeout = 1;
    end else if (state == CRX_ST_LOCKED && flags[CRX_WFLAG_LOS]) begin
      next = CRX_ST_CMA;
    end else if (state == CRX_ST_LOCKED && copy.loss_limit != 0 && $countones(loss_window) >= copy.loss_limit) begin
      next = CRX_ST_CMA;
    end else if (state == CRX_ST_CMA && !flags[CRX_WFLAG_LOS] && state_count >= cma_words) begin
      next = CRX_ST_LANE;
    end else if (state == CRX_ST_LANE && lane_ok) begin
      next = CRX_ST_SYNC;
    end else if (state == CRX_ST_SYNC && sync_ok) begin
      next = CRX_ST_LOCKED;
    end else if (state == CRX_ST_SYNC && singular) begin
      next = CRX_ST_CMA;
      reinit_y = 1;
    end else if (state == CRX_ST_SYNC && copy.sync_timeout != 0 && state_count >= copy.sync_timeout) begin
      next = CRX_ST_LANE;
    end

    // Counters on a change of state, a restart or a hold
    if (restart) begin
      state_count = 0;
      acq_count = 0;
    end
    if (timeout) state_count = 0;
    if (next != state) state_count = 0;
    if (next == CRX_ST_LOCKED && state != CRX_ST_LOCKED) begin
      acq_count = 0;
      loss_window = 0;
      lock_gain = 1;
    end
    if (state == CRX_ST_LOCKED && next != CRX_ST_LOCKED) lock_loss = 1;
    if (copy.hold_cma && !restart) begin
      state_count = 0;
      acq_count = 0;
    end
    state = next;
  endfunction
endclass
