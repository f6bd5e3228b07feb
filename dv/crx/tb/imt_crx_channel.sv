// Receiver channel generator

typedef enum int {
  CRX_EV_PHASE_JUMP,
  CRX_EV_SAMPLE_DROP,
  CRX_EV_SAMPLE_REPEAT,
  CRX_EV_LOS,
  CRX_EV_SATURATION
} crx_event_kind_e;

typedef enum int {
  CRX_POL_IDENTITY,
  CRX_POL_SWAP,
  CRX_POL_RANDOM,
  CRX_POL_CANCEL,
  CRX_POL_ANGLES
} crx_pol_mode_e;

// One channel event, placed at a sample of an output word
class imt_crx_channel_event;
  rand crx_event_kind_e kind;
  rand int              word;
  rand int              sample;
  rand int              length;
  rand int              angle_mdeg;
  rand int              gain_pct;

  constraint c_place {
    word >= 0;
    sample inside {[0 : 41]};
    length inside {[1 : 400]};
    gain_pct inside {[150 : 400]};
    angle_mdeg inside {[-180000 : 180000]};
  }

  function string describe();
    case (kind)
      CRX_EV_PHASE_JUMP: return $sformatf("phase jump of %0d mdeg at word %0d sample %0d", angle_mdeg, word, sample);
      CRX_EV_SAMPLE_DROP: return $sformatf("sample dropped at word %0d sample %0d", word, sample);
      CRX_EV_SAMPLE_REPEAT: return $sformatf("sample repeated at word %0d sample %0d", word, sample);
      CRX_EV_LOS: return $sformatf("loss of signal for %0d words from word %0d", length, word);
      default: return $sformatf("saturation at gain %0d%% for %0d words from word %0d", gain_pct, length, word);
    endcase
  endfunction
endclass

// Channel settings, drawn once per run
class imt_crx_channel_cfg;
  rand int            esn0_cdb;
  rand crx_pol_mode_e pol_mode;
  rand int            pol_kappa_mdeg;
  rand int            pol_eta_mdeg;
  rand int            pol_zeta_mdeg;
  rand int            rotation_krad_s;
  rand int            dgd_dps;
  rand int            pmd_angle_mdeg;
  rand int            linewidth_khz;
  rand int            freq_khz;
  rand int            phase_msym;
  rand int            pilot_lane;
  rand bit [6:0]      prbs_seed_x;
  rand bit [6:0]      prbs_seed_y;
  rand int            carrier_mdeg;

  // Raised-cosine pulse and the receiver front end's root-raised-cosine noise filter
  bit                 noise_on = 1;
  real                rolloff = 0.2;
  int                 pulse_span = 6;
  int                 noise_span = 4;

  constraint c_snr {esn0_cdb inside {[1200 : 3000]};}
  constraint c_pol {
    pol_kappa_mdeg inside {[0 : 90000]};
    pol_eta_mdeg inside {[-180000 : 180000]};
    pol_zeta_mdeg inside {[-180000 : 180000]};
  }
  constraint c_rotation {rotation_krad_s inside {[0 : 100]};}
  constraint c_dgd {
    dgd_dps inside {[0 : 400]};
    pmd_angle_mdeg inside {[0 : 90000]};
  }
  constraint c_linewidth {linewidth_khz inside {[0 : 300]};}
  constraint c_freq {freq_khz inside {[-600000 : 600000]};}
  constraint c_sampling {phase_msym inside {[0 : 999]};}
  constraint c_frame {
    pilot_lane inside {[0 : 20]};
    prbs_seed_x != 0;
    prbs_seed_y != 0;
    carrier_mdeg inside {[-180000 : 180000]};
  }

  function string describe();
    return $sformatf(
        "Es/N0 %0.2f dB%s, pol %s (%0d, %0d, %0d mdeg), rotation %0d krad/s, DGD %0.1f ps at %0d mdeg, linewidth %0d kHz, offset %0d kHz, sampling phase %0d/1000, pilot lane %0d",
        esn0_cdb / 100.0, noise_on ? "" : " (noise off)", pol_mode.name(), pol_kappa_mdeg, pol_eta_mdeg, pol_zeta_mdeg,
        rotation_krad_s, dgd_dps / 10.0, pmd_angle_mdeg, linewidth_khz, freq_khz, phase_msym, pilot_lane);
  endfunction
endclass

// Complex 2x2 matrix helpers
class imt_crx_jones;
  real re[2][2];
  real im[2][2];

  function void set_identity();
    for (int r = 0; r < 2; r++)
      for (int c = 0; c < 2; c++) begin
        re[r][c] = (r == c) ? 1.0 : 0.0;
        im[r][c] = 0.0;
      end
  endfunction

  // Unitary of Stokes-sphere angles: cos k e^ie, -sin k e^-iz / sin k e^iz, cos k e^-ie
  function void set_angles(real kappa, real eta, real zeta);
    re[0][0] = $cos(kappa) * $cos(eta);
    im[0][0] = $cos(kappa) * $sin(eta);
    re[0][1] = -$sin(kappa) * $cos(zeta);
    im[0][1] = $sin(kappa) * $sin(zeta);
    re[1][0] = $sin(kappa) * $cos(zeta);
    im[1][0] = $sin(kappa) * $sin(zeta);
    re[1][1] = $cos(kappa) * $cos(eta);
    im[1][1] = -$cos(kappa) * $sin(eta);
  endfunction

  // Rotation by angle about the Stokes axis a: cos(angle/2) I - i sin(angle/2) (a1 s1 + a2 s2 + a3 s3)
  function void set_rotation(real a1, real a2, real a3, real angle);
    real c;
    real s;
    c = $cos(angle / 2.0);
    s = $sin(angle / 2.0);
    re[0][0] = c;
    im[0][0] = -s * a1;
    re[1][1] = c;
    im[1][1] = s * a1;
    re[0][1] = -s * a3;
    im[0][1] = -s * a2;
    re[1][0] = s * a3;
    im[1][0] = -s * a2;
  endfunction

  function void product(imt_crx_jones a, imt_crx_jones b);
    for (int r = 0; r < 2; r++)
      for (int c = 0; c < 2; c++) begin
        re[r][c] = a.re[r][0] * b.re[0][c] - a.im[r][0] * b.im[0][c] + a.re[r][1] * b.re[1][c] - a.im[r][1] * b.im[1][c];
        im[r][c] = a.re[r][0] * b.im[0][c] + a.im[r][0] * b.re[0][c] + a.re[r][1] * b.im[1][c] + a.im[r][1] * b.re[1][c];
      end
  endfunction

  function void adjoint(imt_crx_jones a);
    for (int r = 0; r < 2; r++)
      for (int c = 0; c < 2; c++) begin
        re[r][c] = a.re[c][r];
        im[r][c] = -a.im[c][r];
      end
  endfunction

  function void copy(imt_crx_jones a);
    re = a.re;
    im = a.im;
  endfunction
endclass

// Transmitter, fiber, laser, front end and converter of one subcarrier
class imt_crx_channel;
  localparam int SPS = 2;
  localparam int RING = 64;
  localparam int TAPS_MAX = 32;
  localparam real PI = 3.14159265358979323846;
  localparam real SYMBOL_RATE = 8.4e9;
  localparam real CODES_PER_LEVEL = 16.0;

  imt_crx_channel_cfg   cfg;
  imt_crx_channel_event events[$];

  // Pulse taps per principal component and sample phase, and the noise filter
  real                  pulse[2][2][TAPS_MAX];
  int                   pulse_base[2][2];
  int                   pulse_taps;
  real                  noise_tap[TAPS_MAX];
  int                   noise_taps;

  // Fixed fiber matrices and the rotating state
  imt_crx_jones         pmd;
  imt_crx_jones         pmd_inverse;
  imt_crx_jones         launch;
  imt_crx_jones         rotation;
  imt_crx_jones         state;
  imt_crx_jones         mix;
  real                  axis[3];

  // Transmitted symbols: principal components in a ring, labels for the scoreboard
  real                  comp_re[2][RING];
  real                  comp_im[2][RING];
  longint               symbols_made;
  imt_crx_prbs          prbs_x;
  imt_crx_prbs          prbs_y;
  bit [7:0]             tx_label[$];
  bit                   tx_pilot[$];
  longint               tx_data_index[$];
  bit [7:0]             tx_data[$];
  bit [31:0]            data_bits;
  int                   data_bits_left;

  // Data bits from an outside stream in stream order, eight a data symbol, instead of the random source
  bit                   external_bits;
  bit                   stream_bits[$];
  int                   stream_underruns;

  // White noise history of the noise filter
  real                  white_re[2][TAPS_MAX];
  real                  white_im[2][TAPS_MAX];
  int                   white_head;

  // Carrier
  real                  noise_sigma;
  real                  phase_step;
  real                  wander_sigma;
  real                  phase_wander;
  real                  phase_jumps;
  longint               sample_index;

  // Output stream and its record per output word
  int                   words_made;
  bit [15:0]            last_x;
  bit [15:0]            last_y;
  longint               word_first_sample[$];
  int                   word_slip_sample[$];
  int                   word_slip_delta[$];
  bit                   word_los[$];
  bit                   word_saturated[$];
  int                   word_clipped[$];
  longint               clipped_total;

  // Optional record of the carrier and mixing for the ideal receiver
  bit                   record_channel;
  real                  record_phase[$];
  int                   record_word[$];
  imt_crx_jones         record_mix[$];

  // Phase jumps of one polarization and pilots turned by a quarter on one polarization, set by a test; they
  // draw no random numbers
  imt_crx_channel_event pol_events[$];
  int                   pol_event_pol[$];
  real                  pol_jumps[2];
  int                   turn_from[2];
  int                   turn_until[2];

  // Events in progress
  int                   los_until;
  int                   saturate_until;
  real                  saturate_gain;

  function new(imt_crx_channel_cfg cfg);
    this.cfg = cfg;
    pmd = new();
    pmd_inverse = new();
    launch = new();
    rotation = new();
    state = new();
    mix = new();
    prbs_x = new(0, 7'h7f);
    prbs_y = new(1, 7'h7f);
    saturate_until = -1;
    los_until = -1;
    turn_from = '{-1, -1};
    turn_until = '{-1, -1};
  endfunction

  static function real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  static function real magnitude(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  static function real sinc(real t);
    if (t == 0.0) return 1.0;
    return $sin(PI * t) / (PI * t);
  endfunction

  // Raised cosine of time in symbols, one at zero
  function real raised_cosine(real t);
    real b;
    b = cfg.rolloff;
    if (magnitude(magnitude(2.0 * b * t) - 1.0) < 1e-9) return (PI / 4.0) * sinc(1.0 / (2.0 * b));
    return sinc(t) * $cos(PI * b * t) / (1.0 - 4.0 * b * b * t * t);
  endfunction

  // Root raised cosine of time in symbols
  function real root_raised_cosine(real t);
    real b;
    b = cfg.rolloff;
    if (t == 0.0) return 1.0 - b + 4.0 * b / PI;
    if (magnitude(magnitude(4.0 * b * t) - 1.0) < 1e-9)
      return (b / $sqrt(2.0)) * ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * b)) + (1.0 - 2.0 / PI) * $cos(PI / (4.0 * b)));
    return ($sin(PI * t * (1.0 - b)) + 4.0 * b * t * $cos(PI * t * (1.0 + b))) / (PI * t * (1.0 - 16.0 * b * b * t * t));
  endfunction

  // Build the taps and matrices of the drawn settings
  function void configure();
    real dgd_symbols;
    real delay;
    real offset;
    real frac;
    int whole;
    real energy;
    real kappa;
    real eta;
    real zeta;
    real length;
    imt_crx_jones swap;

    // Pulse per principal component, each delayed by half the DGD the other way
    dgd_symbols = (cfg.dgd_dps * 0.1e-12) * SYMBOL_RATE;
    pulse_taps = 2 * cfg.pulse_span + 2;
    for (int a = 0; a < 2; a++) begin
      delay = (a == 0) ? dgd_symbols / 2.0 : -dgd_symbols / 2.0;
      for (int e = 0; e < SPS; e++) begin
        offset = e / 2.0 + cfg.phase_msym / 1000.0 - delay;
        whole = $rtoi($floor(offset));
        frac = offset - whole;
        pulse_base[a][e] = whole + cfg.pulse_span;
        for (int i = 0; i < pulse_taps; i++) pulse[a][e][i] = raised_cosine(frac - cfg.pulse_span + i);
      end
    end

    // Noise filter at two samples per symbol with unit power gain
    noise_taps = 4 * cfg.noise_span + 1;
    energy = 0.0;
    for (int i = 0; i < noise_taps; i++) begin
      noise_tap[i] = root_raised_cosine((i - 2 * cfg.noise_span) / 2.0);
      energy += noise_tap[i] * noise_tap[i];
    end
    for (int i = 0; i < noise_taps; i++) noise_tap[i] /= $sqrt(energy);

    // Principal states of the DGD
    pmd.set_angles(cfg.pmd_angle_mdeg * PI / 180000.0, 0.0, 0.0);
    pmd_inverse.adjoint(pmd);

    // Launch state
    case (cfg.pol_mode)
      CRX_POL_IDENTITY: launch.set_identity();
      CRX_POL_SWAP: launch.set_angles(PI / 2.0, 0.0, 0.0);
      CRX_POL_CANCEL: launch.set_angles(PI / 4.0, PI / 8.0, PI / 8.0);
      default: begin
        kappa = cfg.pol_kappa_mdeg * PI / 180000.0;
        eta = cfg.pol_eta_mdeg * PI / 180000.0;
        zeta = cfg.pol_zeta_mdeg * PI / 180000.0;
        launch.set_angles(kappa, eta, zeta);
      end
    endcase

    // Rotation axis on the Stokes sphere
    axis[0] = gaussian();
    axis[1] = gaussian();
    axis[2] = gaussian();
    length = $sqrt(axis[0] * axis[0] + axis[1] * axis[1] + axis[2] * axis[2]);
    for (int i = 0; i < 3; i++) axis[i] /= length;

    // Carrier
    noise_sigma = cfg.noise_on ? $sqrt(10.0 / (10.0 ** (cfg.esn0_cdb / 1000.0))) : 0.0;
    phase_step = 2.0 * PI * (cfg.freq_khz * 1.0e3) / (SPS * SYMBOL_RATE);
    wander_sigma = $sqrt(2.0 * PI * (cfg.linewidth_khz * 1.0e3) / (SPS * SYMBOL_RATE));
    phase_wander = cfg.carrier_mdeg * PI / 180000.0;
    phase_jumps = 0.0;

    prbs_x.load(0, cfg.prbs_seed_x);
    prbs_y.load(1, cfg.prbs_seed_y);
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < TAPS_MAX; i++) begin
        white_re[p][i] = 0.0;
        white_im[p][i] = 0.0;
      end
  endfunction

  // Change the noise level from the next word on
  function void set_esn0(int esn0_cdb);
    cfg.esn0_cdb = esn0_cdb;
    noise_sigma = cfg.noise_on ? $sqrt(10.0 / (10.0 ** (cfg.esn0_cdb / 1000.0))) : 0.0;
  endfunction

  function void add_event(imt_crx_channel_event event_item);
    events.push_back(event_item);
  endfunction

  // A carrier phase jump on polarization pol (0 for X) of the channel's output only
  function void add_pol_jump(imt_crx_channel_event event_item, int pol);
    pol_events.push_back(event_item);
    pol_event_pol.push_back(pol);
  endfunction

  // Send the pilots of transmit words first to first + count - 1 of polarization pol turned by a quarter
  function void turn_pilots(int pol, int first, int count);
    turn_from[pol] = first;
    turn_until[pol] = first + count;
  endfunction

  function void add_stream_word(bit [159:0] word);
    for (int i = 0; i < 160; i++) stream_bits.push_back(word[i]);
  endfunction

  function bit [3:0] next_data_bits();
    bit [3:0] bits;
    if (external_bits) begin
      if (stream_bits.size() < 4) begin
        stream_underruns++;
        return $urandom;
      end
      for (int b = 0; b < 4; b++) bits[b] = stream_bits.pop_front();
      return bits;
    end
    if (data_bits_left == 0) begin
      data_bits = $urandom;
      data_bits_left = 8;
    end
    bits = data_bits[3:0];
    data_bits = data_bits >> 4;
    data_bits_left--;
    return bits;
  endfunction

  // Pilot bits (I in bit 0) times i when the symbol's transmit word is in the turned span
  function bit [1:0] turned(int pol, bit [1:0] pilot);
    longint word;
    word = symbols_made / 21;
    if (word < turn_from[pol] || word >= turn_until[pol]) return pilot;
    return {pilot[0], ~pilot[1]};
  endfunction

  // Draw symbol n: a pilot in the pilot lane of its transmit word, data elsewhere
  function void make_symbol();
    bit [3:0] bits[2];
    bit [1:0] pilot;
    int level_i[2];
    int level_q[2];
    int slot;
    bit is_pilot;

    is_pilot = (symbols_made % 21) == cfg.pilot_lane;
    if (is_pilot) begin
      pilot = turned(0, prbs_x.next_pilot());
      bits[0] = {1'b1, pilot[1], 1'b1, pilot[0]};
      pilot = turned(1, prbs_y.next_pilot());
      bits[1] = {1'b1, pilot[1], 1'b1, pilot[0]};
    end else begin
      bits[0] = next_data_bits();
      bits[1] = next_data_bits();
      tx_data.push_back({bits[1], bits[0]});
    end
    tx_label.push_back({bits[1], bits[0]});
    tx_pilot.push_back(is_pilot);
    tx_data_index.push_back(tx_data.size() - (is_pilot ? 0 : 1));
    for (int p = 0; p < 2; p++) crx_map_16qam(bits[p], level_i[p], level_q[p]);

    // Project onto the principal states
    slot = symbols_made % RING;
    for (int a = 0; a < 2; a++) begin
      comp_re[a][slot] = pmd.re[a][0] * level_i[0] - pmd.im[a][0] * level_q[0] + pmd.re[a][1] * level_i[1] -
          pmd.im[a][1] * level_q[1];
      comp_im[a][slot] = pmd.re[a][0] * level_q[0] + pmd.im[a][0] * level_i[0] + pmd.re[a][1] * level_q[1] +
          pmd.im[a][1] * level_i[1];
    end
    symbols_made++;
  endfunction

  // Set the mixing matrix for a word from the rotating state at its time
  function void update_mix();
    real angle;
    angle = (cfg.rotation_krad_s * 1.0e3) * (sample_index / (SPS * SYMBOL_RATE));
    rotation.set_rotation(axis[0], axis[1], axis[2], angle);
    state.product(rotation, launch);
    mix.product(state, pmd_inverse);
  endfunction

  // One converter sample of both polarizations, before the output stream's slips
  function void make_sample(real signal_gain, real clip_gain, output bit [15:0] x, output bit [15:0] y,
                            output int clipped);
    longint center;
    int e;
    int slot;
    real comp_out_re[2];
    real comp_out_im[2];
    real field_re[2];
    real field_im[2];
    real c;
    real s;
    real theta;
    real n_re;
    real n_im;
    int code;
    bit [7:0] byte_i;
    bit [7:0] byte_q;

    center = sample_index / SPS;
    e = sample_index % SPS;
    while (symbols_made <= center + pulse_taps + 4) make_symbol();

    // Pulse shaping of each principal component
    for (int a = 0; a < 2; a++) begin
      comp_out_re[a] = 0.0;
      comp_out_im[a] = 0.0;
      for (int i = 0; i < pulse_taps; i++) begin
        longint n;
        n = center + pulse_base[a][e] - i;
        if (n < 0) continue;
        slot = n % RING;
        comp_out_re[a] += pulse[a][e][i] * comp_re[a][slot];
        comp_out_im[a] += pulse[a][e][i] * comp_im[a][slot];
      end
    end

    // Fiber mixing and carrier
    theta = phase_wander + phase_jumps + phase_step * sample_index;
    if (record_channel) begin
      record_phase.push_back(theta - phase_jumps);
      record_word.push_back(words_made);
    end
    for (int p = 0; p < 2; p++) begin
      real m_re;
      real m_im;
      if (pol_jumps[p] != 0.0) begin
        c = $cos(theta + pol_jumps[p]);
        s = $sin(theta + pol_jumps[p]);
      end else begin
        c = $cos(theta);
        s = $sin(theta);
      end
      m_re = mix.re[p][0] * comp_out_re[0] - mix.im[p][0] * comp_out_im[0] + mix.re[p][1] * comp_out_re[1] -
          mix.im[p][1] * comp_out_im[1];
      m_im = mix.re[p][0] * comp_out_im[0] + mix.im[p][0] * comp_out_re[0] + mix.re[p][1] * comp_out_im[1] +
          mix.im[p][1] * comp_out_re[1];
      field_re[p] = signal_gain * (m_re * c - m_im * s);
      field_im[p] = signal_gain * (m_re * s + m_im * c);
    end

    // Front-end noise, white noise through the root-raised-cosine filter
    white_head = (white_head + 1) % noise_taps;
    for (int p = 0; p < 2; p++) begin
      white_re[p][white_head] = gaussian() * $sqrt(0.5);
      white_im[p][white_head] = gaussian() * $sqrt(0.5);
      n_re = 0.0;
      n_im = 0.0;
      if (noise_sigma > 0.0)
        for (int i = 0; i < noise_taps; i++) begin
          slot = (white_head + noise_taps - i) % noise_taps;
          n_re += noise_tap[i] * white_re[p][slot];
          n_im += noise_tap[i] * white_im[p][slot];
        end
      field_re[p] += noise_sigma * n_re;
      field_im[p] += noise_sigma * n_im;
    end

    // Converter: 16 codes per level, rounded, saturating at -128 and 127
    clipped = 0;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < 2; d++) begin
        real v;
        v = CODES_PER_LEVEL * clip_gain * (d == 0 ? field_re[p] : field_im[p]);
        code = $rtoi($floor(v + 0.5));
        if (code > 127) begin
          code = 127;
          clipped++;
        end else if (code < -128) begin
          code = -128;
          clipped++;
        end
        if (d == 0) byte_i = code[7:0];
        else byte_q = code[7:0];
      end
      if (p == 0) x = {byte_q, byte_i};
      else y = {byte_q, byte_i};
    end

    // Laser phase noise for the next sample
    if (wander_sigma > 0.0) phase_wander += wander_sigma * gaussian();
    sample_index++;
  endfunction

  // Next output word of 42 samples per polarization
  function void next_word(output bit [671:0] x, output bit [671:0] y);
    int w;
    int clipped;
    int clipped_word;
    real signal_gain;
    real clip_gain;
    bit [15:0] sx;
    bit [15:0] sy;
    int slip_sample;
    int slip_delta;
    bit [41:0] drop;
    bit [41:0] repeat_sample;

    w = words_made;
    drop = 0;
    repeat_sample = 0;
    slip_sample = -1;
    slip_delta = 0;
    foreach (events[i]) begin
      if (events[i].word != w) continue;
      case (events[i].kind)
        CRX_EV_SAMPLE_DROP: drop[events[i].sample] = 1;
        CRX_EV_SAMPLE_REPEAT: repeat_sample[events[i].sample] = 1;
        CRX_EV_LOS: los_until = w + events[i].length;
        CRX_EV_SATURATION: begin
          saturate_until = w + events[i].length;
          saturate_gain = events[i].gain_pct / 100.0;
        end
        default: ;
      endcase
    end

    update_mix();
    if (record_channel) begin
      imt_crx_jones copy_mix;
      copy_mix = new();
      copy_mix.copy(mix);
      record_mix.push_back(copy_mix);
    end
    signal_gain = (w < los_until) ? 0.0 : 1.0;
    clip_gain = (w < saturate_until) ? saturate_gain : 1.0;
    word_first_sample.push_back(sample_index);
    clipped_word = 0;

    for (int k = 0; k < 42; k++) begin
      // Apply phase jumps from this sample on
      foreach (events[i])
        if (events[i].word == w && events[i].sample == k && events[i].kind == CRX_EV_PHASE_JUMP)
          phase_jumps += events[i].angle_mdeg * PI / 180000.0;
      foreach (pol_events[i])
        if (pol_events[i].word == w && pol_events[i].sample == k)
          pol_jumps[pol_event_pol[i]] += pol_events[i].angle_mdeg * PI / 180000.0;

      // Drop a converter sample, or present the last one again
      if (drop[k]) begin
        make_sample(signal_gain, clip_gain, sx, sy, clipped);
        slip_sample = k;
        slip_delta = 1;
      end
      if (repeat_sample[k] && (k > 0 || w > 0)) begin
        slip_sample = k;
        slip_delta = -1;
        sx = last_x;
        sy = last_y;
      end else begin
        make_sample(signal_gain, clip_gain, sx, sy, clipped);
        clipped_word += clipped;
      end
      x[16*k+:16] = sx;
      y[16*k+:16] = sy;
      last_x = sx;
      last_y = sy;
    end

    word_slip_sample.push_back(slip_sample);
    word_slip_delta.push_back(slip_delta);
    word_los.push_back(w < los_until);
    word_saturated.push_back(w < saturate_until);
    word_clipped.push_back(clipped_word);
    clipped_total += clipped_word;
    words_made++;
  endfunction

  // Converter sample index of sample k of output word w
  function longint sample_of(int w, int k);
    longint index;
    index = word_first_sample[w] + k;
    if (word_slip_sample[w] >= 0 && k >= word_slip_sample[w]) index += word_slip_delta[w];
    return index;
  endfunction

  // Data index of the first data symbol at or after converter sample index m
  function longint data_index_at(longint m);
    longint n;
    n = m / SPS;
    if (n >= tx_data_index.size()) return tx_data.size();
    return tx_data_index[n];
  endfunction
endclass
