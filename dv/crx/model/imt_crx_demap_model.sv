// Demapper model

class imt_crx_demap_model;
  localparam int NOISE_INIT = CRX_DEM_NOISE_INIT;
  localparam int NOISE_DELAY = CRX_DEM_NOISE_DELAY;

  int  recip[64];

  // Noise window and estimates
  int  window_count;
  longint window_x;
  longint window_y;
  int  noise_x;
  int  noise_y;
  int  next_x;
  int  next_y;
  int  next_word;
  bit  next_pending;
  int  words_in;

  // Local settings
  int  gain;
  int  prior;

  // Output word
  bit [CRX_LLR_BUS_W-1:0] llr;
  bit [CRX_ERASE_GROUPS-1:0] erase;

  function new();
    for (int j = 0; j < 64; j++) recip[j] = crx_round(65536.0 / real'(129 + 2 * j));
    reset();
  endfunction

  function void reset();
    window_count = 0;
    window_x = 0;
    window_y = 0;
    noise_x = NOISE_INIT;
    noise_y = NOISE_INIT;
    next_pending = 0;
    words_in = 0;
    gain = 16;
    prior = 0;
  endfunction

  // Table scale and shift of a noise estimate
  function void scale_of(int noise, output int scale, output int shift);
    int value;
    int lead;
    int index;
    value = noise < 1 ? 1 : noise;
    lead = 0;
    for (int b = 0; b < 16; b++) if (value[b]) lead = b;
    index = lead >= 6 ? ((value >> (lead - 6)) & 63) : ((value << (6 - lead)) & 63);
    scale = gain * recip[index];
    shift = lead + 5;
  endfunction

  // Two LLRs of one dimension value
  function void dimension(int r, int scale, int shift, output int llr_sign, output int llr_amp);
    int a;
    int f_sign;
    int f_amp;
    int value;
    a = r < 0 ? -r : r;
    f_sign = a <= 2 * CRX_LVL ? r : (r < 0 ? 2 * r + 2 * CRX_LVL : 2 * r - 2 * CRX_LVL);
    f_amp = 2 * CRX_LVL - a;
    value = magnitude(f_sign, scale, shift);
    llr_sign = crx_sat(value, CRX_LLR_MAX);
    value = magnitude(f_amp, scale, shift);
    llr_amp = crx_sat(value + prior, CRX_LLR_MAX);
  endfunction

  static function int magnitude(int f, int scale, int shift);
    longint q;
    int m;
    q = (longint'(f < 0 ? -f : f) * scale) >>> shift;
    m = int'((q + 1) >>> 1);
    if (m > 31) m = 31;
    return f < 0 ? -m : m;
  endfunction

  // One released word: symbols in aligned, turned and swapped order
  function void process(const ref crx_sym_word_t in_word, input int pilot_lane, input bit [CRX_SYMS-1:0] lane_erase,
                        const ref crx_cfg_t cfg);
    int w;
    int s;
    int scale_x, shift_x, scale_y, shift_y;
    int llr_value[8];
    int counted;
    int need;
    int error_x;
    int error_y;
    w = words_in;
    if ((w & (CRX_COMMIT_WORDS - 1)) == 0) begin
      gain = cfg.llr_gain;
      prior = cfg.prior;
    end

    // Estimate waiting for its word
    if (next_pending && w == next_word) begin
      noise_x = next_x;
      noise_y = next_y;
      next_pending = 0;
    end
    scale_of(noise_x, scale_x, shift_x);
    scale_of(noise_y, scale_y, shift_y);

    // LLRs and erase flags
    llr = '0;
    erase = '0;
    for (int j = 0; j < CRX_SYMS; j++) begin
      if (j == pilot_lane) continue;
      s = j < pilot_lane ? j : j - 1;
      if (lane_erase[j]) begin
        erase[(8*s)/CRX_ERASE_SPAN] = 1;
        erase[(8*s+7)/CRX_ERASE_SPAN] = 1;
        continue;
      end
      dimension(in_word.xi[j], scale_x, shift_x, llr_value[0], llr_value[1]);
      dimension(in_word.xq[j], scale_x, shift_x, llr_value[2], llr_value[3]);
      dimension(in_word.yi[j], scale_y, shift_y, llr_value[4], llr_value[5]);
      dimension(in_word.yq[j], scale_y, shift_y, llr_value[6], llr_value[7]);
      for (int b = 0; b < 8; b++) llr[5*(8*s+b)+:5] = 5'(llr_value[b]);
    end

    // Noise window over the counted symbols in lane order
    counted = 0;
    need = CRX_NOISE_SYMS - window_count;
    for (int j = 0; j < CRX_SYMS; j++) begin
      if (j == pilot_lane || lane_erase[j] || counted == need) continue;
      error_x = sq_error(in_word.xi[j]) + sq_error(in_word.xq[j]);
      error_y = sq_error(in_word.yi[j]) + sq_error(in_word.yq[j]);
      window_x += error_x;
      window_y += error_y;
      counted++;
    end
    if (counted == need) begin
      next_x = window_x >>> 10 > 65535 ? 65535 : int'(window_x >>> 10);
      next_y = window_y >>> 10 > 65535 ? 65535 : int'(window_y >>> 10);
      next_word = w + NOISE_DELAY;
      next_pending = 1;
      window_x = 0;
      window_y = 0;
      window_count = 0;
    end else window_count += counted;
    words_in++;
  endfunction

  static function int sq_error(int r);
    int d;
    d = crx_decide(r);
    return (r - d) * (r - d);
  endfunction
endclass
