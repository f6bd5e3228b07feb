// Product code and SISO lane model

class imt_code;
  static bit [6:0] column [127];
  static int       position_of [128];
  static bit       built;

  // Build syndrome columns from g(x) = x^7 + x^3 + 1
  static function void build();
    bit [7:0] power;
    if (built) return;
    power = 8'h01;
    for (int k = 0; k < 127; k++) begin
      column[126-k] = power[6:0];
      power = power << 1;
      if (power[7]) power = power ^ 8'h89;
    end
    position_of[0] = -1;
    for (int j = 0; j < 127; j++) position_of[column[j]] = j;
    built = 1;
  endfunction

  static function bit [6:0] h(int j);
    build();
    return (j < 127) ? column[j] : 7'd0;
  endfunction

  // Return {q, s} of a 128-bit word
  static function bit [7:0] syndrome(bit [127:0] word);
    bit [6:0] s;
    build();
    s = 0;
    for (int j = 0; j < 127; j++) if (word[j]) s = s ^ column[j];
    return {^word, s};
  endfunction

  static function bit [127:0] encode(bit [119:0] message);
    bit [127:0] word;
    bit [6:0] s;
    word = {8'd0, message};
    s = syndrome(word) & 8'h7f;
    for (int i = 0; i < 7; i++) word[120+i] = s[6-i];
    word[127] = ^word[126:0];
    return word;
  endfunction

  // Encode rows, then every column, into rows[r][c]
  static function void encode_block(bit [14399:0] info, output bit [127:0] rows [128]);
    bit [119:0] message;
    for (int r = 0; r < 120; r++) rows[r] = encode(info[120*r +: 120]);
    for (int r = 120; r < 128; r++) rows[r] = 0;
    for (int c = 0; c < 128; c++) begin
      bit [127:0] word;
      for (int r = 0; r < 120; r++) message[r] = rows[r][c];
      word = encode(message);
      for (int r = 120; r < 128; r++) rows[r][c] = word[r];
    end
  endfunction

  static function int scale_beta(int beta_m, int scale);
    int value;
    value = (beta_m * scale + 8) >>> 4;
    return (value > 31) ? 31 : value;
  endfunction

  // Condition one 5-bit input LLR
  static function void condition(bit [4:0] llr, bit [4:0] gain, bit erase,
                                 output bit sign, output bit [3:0] mag);
    int value;
    int scaled;
    value = $signed(llr);
    if (value < -15) value = -15;
    if (value < 0) value = -value;
    scaled = (value * gain + 4) >>> 3;
    if (scaled > 15) scaled = 15;
    sign = llr[4];
    mag  = erase ? 4'd0 : scaled[3:0];
  endfunction
endclass

class imt_lane_model;
  // Lane inputs
  bit [127:0] r_sign;
  bit [4:0]   r_mag [128];
  bit [127:0] c_sign;
  bit [3:0]   c_mag [128];
  int         pass;
  int         alpha;
  int         beta;
  int         clip;

  // Lane outputs
  bit [127:0] next_sign;
  bit [4:0]   next_mag [128];
  bit [127:0] dec;
  bit [127:0] h;

  // Intermediate values, kept for checks
  bit [127:0] y;
  int         rel [128];
  int         least [4];
  bit         valid [16];
  int         metric [16];
  bit [127:0] differs [16];
  int         correction [16];
  int         decision;
  bit         has_competitor [128];
  int         competitor [128];
  int         w [128];
  int         a [128];
  int         x [128];
  int         z [128];

  // Pick the four least reliable positions, ties to the lower position
  function void find_least();
    for (int k = 0; k < 4; k++) least[k] = 128 + k;
    for (int j = 0; j < 128; j++) begin
      int slot;
      slot = 4;
      for (int k = 3; k >= 0; k--) if (rel[j] < rel_of(least[k])) slot = k;
      if (slot < 4) begin
        for (int k = 3; k > slot; k--) least[k] = least[k-1];
        least[slot] = j;
      end
    end
  endfunction

  function int rel_of(int j);
    return (j < 128) ? rel[j] : 1000;
  endfunction

  // Decode the 16 test patterns
  function void decode_patterns();
    bit [7:0] base;
    base = imt_code::syndrome(y);
    for (int t = 0; t < 16; t++) begin
      bit [6:0]   s;
      bit         q;
      bit [127:0] mask;
      s = base[6:0];
      q = base[7];
      mask = 0;
      for (int k = 0; k < 4; k++) if (t[k]) begin
        s = s ^ imt_code::h(least[k]);
        q = ~q;
        mask[least[k]] = 1'b1;
      end
      valid[t] = q || s == 0;
      correction[t] = !q ? -1 : (s == 0) ? 127 : imt_code::position_of[s];
      if (correction[t] >= 0) mask[correction[t]] = ~mask[correction[t]];
      differs[t] = mask;
      metric[t] = 0;
      for (int k = 0; k < 4; k++) if (mask[least[k]]) metric[t] += rel[least[k]];
      if (correction[t] >= 0 && correction[t] != least[0] && correction[t] != least[1]
          && correction[t] != least[2] && correction[t] != least[3])
        metric[t] += rel[correction[t]];
    end
  endfunction

  function int competitor_at(int j);
    int best;
    best = -1;
    for (int t = 0; t < 16; t++)
      if (valid[t] && differs[t][j] != differs[decision][j])
        if (best < 0 || metric[t] < best) best = metric[t];
    return best;
  endfunction

  // Scale, clip and add to C
  function void finish_position(int j);
    int magnitude;
    int cv;
    magnitude = (w[j] < 0) ? -w[j] : w[j];
    magnitude = (magnitude * alpha + 8) >>> 4;
    a[j] = (w[j] < 0) ? -magnitude : magnitude;
    if (magnitude > clip) magnitude = clip;
    x[j] = (w[j] < 0) ? -magnitude : magnitude;
    cv = c_sign[j] ? -int'(c_mag[j]) : int'(c_mag[j]);
    z[j] = cv + x[j];
    next_mag[j] = (z[j] > 31 || z[j] < -31) ? 5'd31 : ((z[j] < 0) ? -z[j] : z[j]);
    next_sign[j] = (z[j] < 0) ? 1'b1 : (z[j] > 0) ? 1'b0 : c_sign[j];
  endfunction

  function void decode();
    bit [127:0] reach;
    int rv;

    // Form hard decisions and reliabilities
    for (int j = 0; j < 128; j++) begin
      y[j]   = (pass == 1) ? c_sign[j] : r_sign[j];
      rel[j] = (pass == 1) ? int'(c_mag[j]) : int'(r_mag[j]);
    end
    find_least();
    decode_patterns();

    // Choose the decision
    decision = -1;
    for (int t = 0; t < 16; t++)
      if (valid[t] && (decision < 0 || metric[t] < metric[decision])) decision = t;
    dec = y ^ differs[decision];
    h = c_sign;

    // Search competitors only where some candidate differs from the decision
    reach = 0;
    for (int t = 0; t < 16; t++) if (valid[t]) reach |= differs[t] ^ differs[decision];
    for (int j = 0; j < 128; j++) begin
      int delta;
      delta = dec[j] ? -1 : 1;
      has_competitor[j] = reach[j];
      competitor[j] = reach[j] ? competitor_at(j) : -1;
      rv = y[j] ? -rel[j] : rel[j];
      if (reach[j]) w[j] = delta * (competitor[j] - metric[decision]) - rv;
      else if (rel[j] == 0) w[j] = 0;
      else w[j] = delta * beta;
      finish_position(j);
    end
  endfunction

  function void set_line(bit [127:0] rs, bit [4:0] rm [128], bit [127:0] cs, bit [3:0] cm [128]);
    r_sign = rs;
    c_sign = cs;
    r_mag = rm;
    c_mag = cm;
  endfunction
endclass

class imt_block_result;
  bit [7:0]      row_syndrome [128];
  bit [7:0]      column_syndrome [128];
  bit            syndromes_zero;
  int            corrected;
  bit            align_match;
  int            align_distance;
  bit [14335:0]  payload;
  int            passes;

  function bit clean(bit lock_lost, bit low_confidence);
    return syndromes_zero && align_match && !lock_lost && !low_confidence;
  endfunction
endclass

class imt_block_model;
  // Working block, indexed [row][column]
  bit       c_sign [128][128];
  bit [3:0] c_mag  [128][128];
  bit       r_sign [128][128];
  bit [4:0] r_mag  [128][128];
  bit       dec    [128][128];
  bit       h      [128][128];

  int       magnitude_sum;
  int       erased_count;
  int       column_erased [128];
  imt_lane_model lane;

  function new();
    lane = new();
  endfunction

  // Condition a block of raw LLRs, block bit 128 r + c at index 128 r + c
  function void load(bit [4:0] llr [16384], bit erase [16384], bit [4:0] gain);
    magnitude_sum = 0;
    erased_count = 0;
    foreach (column_erased[c]) column_erased[c] = 0;
    for (int i = 0; i < 16384; i++) begin
      imt_code::condition(llr[i], gain, erase[i], c_sign[i/128][i%128], c_mag[i/128][i%128]);
      magnitude_sum += c_mag[i/128][i%128];
      if (erase[i]) begin
        erased_count++;
        column_erased[i%128]++;
      end
    end
  endfunction

  // Count the columns that hold at least depth erased positions
  function int full_columns(int depth);
    int count;
    count = 0;
    foreach (column_erased[c]) if (column_erased[c] >= depth) count++;
    return count;
  endfunction

  function int mean();
    return magnitude_sum >> 14;
  endfunction

  // Run one pass over every line, rows when columns is 0
  function void run_pass(int pass, bit columns, int alpha, int beta, int clip);
    bit       next_r_sign [128][128];
    bit [4:0] next_r_mag  [128][128];
    lane.pass = pass;
    lane.alpha = alpha;
    lane.beta = beta;
    lane.clip = clip;
    for (int line = 0; line < 128; line++) begin
      for (int j = 0; j < 128; j++) begin
        int r;
        int c;
        r = columns ? j : line;
        c = columns ? line : j;
        lane.r_sign[j] = r_sign[r][c];
        lane.r_mag[j]  = r_mag[r][c];
        lane.c_sign[j] = c_sign[r][c];
        lane.c_mag[j]  = c_mag[r][c];
      end
      lane.decode();
      for (int j = 0; j < 128; j++) begin
        int r;
        int c;
        r = columns ? j : line;
        c = columns ? line : j;
        next_r_sign[r][c] = lane.next_sign[j];
        next_r_mag[r][c]  = lane.next_mag[j];
        if (pass >= 3) dec[r][c] = lane.dec[j];
        if (pass >= 3 && pass <= 5) h[r][c] = lane.h[j];
      end
    end
    if (pass <= 5) begin
      r_sign = next_r_sign;
      r_mag = next_r_mag;
    end
  endfunction

  function bit [7:0] row_syndrome(int r);
    bit [127:0] word;
    for (int c = 0; c < 128; c++) word[c] = dec[r][c];
    return imt_code::syndrome(word);
  endfunction

  function bit [7:0] column_syndrome(int c);
    bit [127:0] word;
    for (int r = 0; r < 128; r++) word[r] = dec[r][c];
    return imt_code::syndrome(word);
  endfunction

  // Check the other orientation after a pass
  function bit terminates(bit columns);
    for (int i = 0; i < 128; i++)
      if ((columns ? row_syndrome(i) : column_syndrome(i)) != 0) return 0;
    return 1;
  endfunction

  // Decode the loaded block and return the number of passes run
  function int decode(bit early_stop, int alpha [5], int beta [5], int clip);
    for (int pass = 1; pass <= 6; pass++) begin
      bit columns;
      columns = (pass % 2) == 0;
      if (pass <= 5) run_pass(pass, columns, alpha[pass-1], beta[pass-1], clip);
      else run_pass(pass, columns, 0, 0, 0);
      if (early_stop && pass >= 3 && pass <= 5 && terminates(columns)) return pass;
    end
    return 6;
  endfunction

  function imt_block_result result(bit [63:0] align_word, int passes);
    imt_block_result res;
    res = new();
    res.passes = passes;
    res.syndromes_zero = 1;
    for (int i = 0; i < 128; i++) begin
      res.row_syndrome[i] = row_syndrome(i);
      res.column_syndrome[i] = column_syndrome(i);
      if (res.row_syndrome[i] != 0 || res.column_syndrome[i] != 0) res.syndromes_zero = 0;
    end
    res.corrected = 0;
    for (int r = 0; r < 128; r++)
      for (int c = 0; c < 128; c++) if (dec[r][c] != h[r][c]) res.corrected++;
    res.align_distance = 0;
    for (int k = 0; k < 64; k++) if (dec[0][k] != align_word[k]) res.align_distance++;
    res.align_match = res.align_distance == 0;
    for (int i = 0; i < 14336; i++) res.payload[i] = dec[(64+i)/120][(64+i)%120];
    return res;
  endfunction
endclass
