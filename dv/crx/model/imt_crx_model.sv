// Receiver model

class imt_crx_model;
  localparam int OUT_RING = 256;
  localparam int RING = 8;

  imt_crx_in_model    in_unit;
  imt_crx_fir_model   fir_unit;
  imt_crx_nco_model   nco_unit;
  imt_crx_bps_model   bps_unit;
  imt_crx_pilot_model pilot_unit;
  imt_crx_acq_model   acq_unit;
  imt_crx_adapt_model adapt_unit;
  imt_crx_demap_model demap_unit;
  imt_crx_regs_model  regs_unit;

  // Word records, and the data a release needs, index word mod RING
  crx_ext_word_t      ext_word;
  crx_sym_word_t      nco_word;
  crx_sym_word_t      bps_word;
  crx_sym_word_t      fir_ring[RING];
  crx_sym_word_t      bps_ring[RING];
  int                 phase_ring[RING][CRX_GRAD_LANES];
  int                 u_ring[RING][2];
  int                 grad_phase[CRX_GRAD_LANES];

  // Output ring
  bit [CRX_LLR_BUS_W-1:0] out_llr[OUT_RING];
  bit [CRX_ERASE_GROUPS-1:0] out_erase[OUT_RING];
  int unsigned        out_index[OUT_RING];
  int                 out_head;
  int                 out_count;

  int                 words_pushed;
  bit                 output_counting;

  // Counter increments and newly set interrupt bits of each push, kept so that a datapath
  // reset can take back the effects the hardware never reached; index word mod EFFECT_RING
  localparam int EFFECT_RING = 64;
  int                 in_count_delta[EFFECT_RING][2];
  bit [4:0]           in_irq_new[EFFECT_RING];
  bit [4:0]           in_irq_set[EFFECT_RING];
  int                 rel_count_delta[EFFECT_RING][3];
  bit [4:0]           rel_irq_new[EFFECT_RING];
  bit [4:0]           rel_irq_set[EFFECT_RING];

  function new();
    in_unit = new();
    fir_unit = new();
    nco_unit = new();
    bps_unit = new();
    pilot_unit = new();
    acq_unit = new();
    adapt_unit = new();
    demap_unit = new();
    regs_unit = new();
    output_counting = 1;
    reset_registers();
    reset_datapath();
  endfunction

  // crx_rst_n taking effect; output words not yet popped are lost with the pipeline. With held set the
  // committed settings stay at their reset values until release_datapath().
  function void reset_datapath(bit held = 0);
    in_unit.reset();
    fir_unit.init_taps();
    nco_unit.reset();
    bps_unit.reset();
    pilot_unit.reset();
    acq_unit.reset();
    adapt_unit.reset();
    demap_unit.reset();
    regs_unit.reset_datapath(held);
    copy_taps();
    out_head = 0;
    out_count = 0;
    words_pushed = 0;
  endfunction

  // Output words popped while the register domain is in reset are not counted
  function void count_outputs(bit enable);
    output_counting = enable;
  endfunction

  // presetn taking effect between the words already pushed and the next one
  function void reset_registers();
    regs_unit.reset();
    if (regs_unit.following()) regs_unit.follow_pending();
  endfunction

  // crx_rst_n released, in the first cycle in which the datapath runs
  function void release_datapath();
    regs_unit.release_datapath();
  endfunction

  // APB write between the words already pushed and the next one
  function void write_register(bit [11:0] addr, bit [31:0] data);
    regs_unit.write(addr, data);
    if (regs_unit.following()) regs_unit.follow_pending();
  endfunction

  // pslverr of a write: TAP_LOAD assumed set for CMD, an index in range for TAP_INDEX
  function bit write_is_error(bit [11:0] addr);
    bit [31:0] data;
    data = {addr[11:2], 2'b00} == CRX_REG_CMD ? 32'h2 : 32'h0;
    return regs_unit.write_is_error(addr, data);
  endfunction

  function bit write_is_error_data(bit [11:0] addr, bit [31:0] data);
    return regs_unit.write_is_error(addr, data);
  endfunction

  function bit read_is_error(bit [11:0] addr);
    return regs_unit.read_is_error(addr);
  endfunction

  // Expected read value at a quiet point of the stream
  function bit [31:0] read_register(bit [11:0] addr);
    bit [31:0] data;
    int index;
    data = 0;
    if (regs_unit.read_is_error(addr)) return 0;
    case ({addr[11:2], 2'b00})
      CRX_REG_TAP_DATA: begin
        index = regs_unit.tap_index;
        data = imt_crx_regs_model::tap_word(adapt_unit.tap_i[index], adapt_unit.tap_q[index]);
      end
      CRX_REG_STATUS: begin
        data[1:0] = 2'(acq_unit.state);
        data[2] = acq_unit.locked();
        data[3] = pilot_unit.swap;
        data[5:4] = 2'(pilot_unit.skew);
      end
      CRX_REG_PILOT_STATUS: begin
        data[4:0] = 5'(pilot_unit.lane[0]);
        data[12:8] = 5'(pilot_unit.lane[1]);
        data[17:16] = 2'(pilot_unit.rot_status[0]);
        data[19:18] = 2'(pilot_unit.rot_status[1]);
        data[20] = pilot_unit.poly_status[0][0];
        data[21] = pilot_unit.poly_status[1][0];
      end
      CRX_REG_FREQ: data = 32'(nco_unit.freq);
      CRX_REG_NOISE: data = {16'(demap_unit.noise_y), 16'(demap_unit.noise_x)};
      default: data = regs_unit.read(addr);
    endcase
    return data;
  endfunction

  function bit irq();
    return regs_unit.irq();
  endfunction

  function bit locked();
    return acq_unit.locked();
  endfunction

  function int outputs_ready();
    return out_count;
  endfunction

  function void pop_output(output bit [799:0] llr, output bit [7:0] erase, output int unsigned word);
    if (out_count == 0) begin
      $error("model: pop_output with no output word ready");
      llr = '0;
      erase = '0;
      word = 0;
      return;
    end
    llr = out_llr[out_head];
    erase = out_erase[out_head];
    word = out_index[out_head];

    // Output words count when they leave the port, so words dropped by a datapath reset never count
    if (output_counting) begin
      regs_unit.count(imt_crx_regs_model::CNT_WORDS_OUT, 1);
      if (erase != 0) regs_unit.count(imt_crx_regs_model::CNT_ERASED_WORDS, 1);
    end
    out_head = (out_head + 1) % OUT_RING;
    out_count--;
  endfunction

  function void copy_taps();
    fir_unit.tap_i = adapt_unit.tap_i;
    fir_unit.tap_q = adapt_unit.tap_q;
  endfunction

  // Accept one input word and run every stage it reaches
  function void push_word(bit [671:0] x, bit [671:0] y);
    int n;
    int slot;
    n = words_pushed;
    regs_unit.word_seen();

    // Input unit and equalizer
    in_unit.process(x, y, regs_unit.committed, ext_word);
    input_events(n);
    adapt_unit.store_samples(n, ext_word);
    slot = n & (RING - 1);
    fir_unit.process(ext_word, fir_ring[slot]);

    // Frequency and phase search
    nco_unit.process(fir_ring[slot], n, regs_unit.committed, nco_word, grad_phase);
    phase_ring[slot] = grad_phase;
    if (bps_unit.push(nco_word, n, regs_unit.committed, bps_word)) begin
      slot = (n - 1) & (RING - 1);
      bps_ring[slot] = bps_word;
      u_ring[slot][0] = bps_unit.u_x;
      u_ring[slot][1] = bps_unit.u_y;
      if (pilot_unit.push(bps_word, bps_unit.outlier_x, bps_unit.outlier_y, acq_unit.state, regs_unit.committed))
        release_word(n - 1 - CRX_PILOT_DELAY);
    end

    // Taps for the next word, then the commit at a tag-63 word
    adapt_unit.update(n + 1, regs_unit.committed);
    copy_taps();
    regs_unit.word_done(n & 16'hffff);
    words_pushed++;
  endfunction

  // Counters and interrupt bits of the input unit's word flags
  function void input_events(int n);
    int slot;
    bit [4:0] before_irq;
    slot = n % EFFECT_RING;
    before_irq = regs_unit.irq_status;
    in_count_delta[slot][0] = ext_word.sat_count;
    in_count_delta[slot][1] = ext_word.flags[CRX_WFLAG_LOS] ? 1 : 0;
    regs_unit.count(imt_crx_regs_model::CNT_SAT_SAMPLES, in_count_delta[slot][0]);
    regs_unit.count(imt_crx_regs_model::CNT_LOS_WORDS, in_count_delta[slot][1]);
    in_irq_set[slot] = 0;
    in_irq_set[slot][imt_crx_regs_model::IRQ_LOS] = ext_word.flags[CRX_WFLAG_LOS];
    in_irq_set[slot][imt_crx_regs_model::IRQ_SAT] = ext_word.flags[CRX_WFLAG_SAT];
    regs_unit.irq_status |= in_irq_set[slot];
    in_irq_new[slot] = regs_unit.irq_status & ~before_irq;
    rel_count_delta[slot] = '{0, 0, 0};
    rel_irq_new[slot] = 0;
    rel_irq_set[slot] = 0;
  endfunction

  // Counters and interrupt bits of the pilot unit's and acquisition's events, kept with the push
  function void release_events();
    int slot;
    bit [4:0] before_irq;
    slot = words_pushed % EFFECT_RING;
    before_irq = regs_unit.irq_status;
    rel_count_delta[slot][0] = pilot_unit.ev_slip ? 1 : 0;
    rel_count_delta[slot][1] = pilot_unit.ev_disagree ? 1 : 0;
    rel_count_delta[slot][2] = acq_unit.lock_loss ? 1 : 0;
    regs_unit.count(imt_crx_regs_model::CNT_SLIPS, rel_count_delta[slot][0]);
    regs_unit.count(imt_crx_regs_model::CNT_DISAGREE, rel_count_delta[slot][1]);
    regs_unit.count(imt_crx_regs_model::CNT_LOCK_LOSS, rel_count_delta[slot][2]);
    rel_irq_set[slot] = 0;
    rel_irq_set[slot][imt_crx_regs_model::IRQ_SLIP] = pilot_unit.ev_slip;
    rel_irq_set[slot][imt_crx_regs_model::IRQ_LOCK_GAIN] = acq_unit.lock_gain;
    rel_irq_set[slot][imt_crx_regs_model::IRQ_LOCK_LOSS] = acq_unit.lock_loss;
    regs_unit.irq_status |= rel_irq_set[slot];
    rel_irq_new[slot] = regs_unit.irq_status & ~before_irq;
  endfunction

  // Before reset_datapath: the last input_words pushed words never reached the input unit's
  // output, and the releases of the last releases pushes never happened
  function void cancel_in_flight(int input_words, int releases);
    int slot;
    for (int k = 1; k <= releases && k <= words_pushed && k <= EFFECT_RING; k++) begin
      slot = (words_pushed - k) % EFFECT_RING;
      regs_unit.count(imt_crx_regs_model::CNT_SLIPS, -rel_count_delta[slot][0]);
      regs_unit.count(imt_crx_regs_model::CNT_DISAGREE, -rel_count_delta[slot][1]);
      regs_unit.count(imt_crx_regs_model::CNT_LOCK_LOSS, -rel_count_delta[slot][2]);
      regs_unit.irq_status &= ~rel_irq_new[slot];
    end
    for (int k = 1; k <= input_words && k <= words_pushed && k <= EFFECT_RING; k++) begin
      slot = (words_pushed - k) % EFFECT_RING;
      regs_unit.count(imt_crx_regs_model::CNT_SAT_SAMPLES, -in_count_delta[slot][0]);
      regs_unit.count(imt_crx_regs_model::CNT_LOS_WORDS, -in_count_delta[slot][1]);
      regs_unit.irq_status &= ~in_irq_new[slot];
    end
  endfunction

  // After reset_registers: the last input_words pushed words reach the input unit's output,
  // and the releases of the last releases pushes happen, after the register reset has ended
  function void replay_in_flight(int input_words, int releases);
    int slot;
    for (int k = 1; k <= releases && k <= words_pushed && k <= EFFECT_RING; k++) begin
      slot = (words_pushed - k) % EFFECT_RING;
      regs_unit.count(imt_crx_regs_model::CNT_SLIPS, rel_count_delta[slot][0]);
      regs_unit.count(imt_crx_regs_model::CNT_DISAGREE, rel_count_delta[slot][1]);
      regs_unit.count(imt_crx_regs_model::CNT_LOCK_LOSS, rel_count_delta[slot][2]);
      regs_unit.irq_status |= rel_irq_set[slot];
    end
    for (int k = 1; k <= input_words && k <= words_pushed && k <= EFFECT_RING; k++) begin
      slot = (words_pushed - k) % EFFECT_RING;
      regs_unit.count(imt_crx_regs_model::CNT_SAT_SAMPLES, in_count_delta[slot][0]);
      regs_unit.count(imt_crx_regs_model::CNT_LOS_WORDS, in_count_delta[slot][1]);
      regs_unit.irq_status |= in_irq_set[slot];
    end
  endfunction

  // Release of word w by the pilot unit and everything that hangs on it
  function void release_word(int w);
    int slot;
    int state;
    int index;
    slot = w & (RING - 1);
    state = acq_unit.state;
    adapt_unit.release_word(w, state, fir_ring[slot], phase_ring[slot], bps_ring[slot], u_ring[slot][0],
                            u_ring[slot][1], pilot_unit.fb_quad, pilot_unit.fb_dd, pilot_unit.fb_lane,
                            pilot_unit.fb_pilot, regs_unit.committed);
    nco_unit.release_word(w, u_ring[slot][0], u_ring[slot][1], pilot_unit.fb_quad[0], pilot_unit.fb_quad[1],
                          state == CRX_ST_LOCKED);

    // Acquisition decisions of word w
    acq_unit.release_word(w, pilot_unit.ev_flags, pilot_unit.ev_lane_ok, pilot_unit.ev_sync_ok, pilot_unit.ev_singular,
                          pilot_unit.ev_disagree, pilot_unit.ev_slip, regs_unit.committed);
    adapt_unit.request(w, acq_unit.reinit_all, acq_unit.reinit_y);
    if (acq_unit.freq_reload) nco_unit.reload(w);
    if (acq_unit.restart) pilot_unit.request_restart();

    release_events();

    // Demapper and output
    demap_unit.process(pilot_unit.rel_word, pilot_unit.rel_lane, pilot_unit.rel_erase, regs_unit.committed);
    if (out_count == OUT_RING) $error("model: more than %0d output words waiting", OUT_RING);
    index = (out_head + out_count) % OUT_RING;
    out_llr[index] = demap_unit.llr;
    out_erase[index] = demap_unit.erase;
    out_index[index] = w;
    out_count++;
  endfunction
endclass
