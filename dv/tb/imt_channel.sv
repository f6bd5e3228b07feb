// Channel model and direct stream builder

class imt_channel;
  static real spare;
  static bit  has_spare;

  static function real gaussian();
    real u1;
    real u2;
    real radius;
    if (has_spare) begin
      has_spare = 0;
      return spare;
    end
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(6.283185307179586 * u2);
    has_spare = 1;
    return radius * $cos(6.283185307179586 * u2);
  endfunction

  // Noise deviation of BPSK at an Eb/N0 in dB for the code rate 14400/16384
  static function real sigma_of(real ebn0_db);
    real es_n0;
    es_n0 = (14400.0 / 16384.0) * (10.0 ** (ebn0_db / 10.0));
    return $sqrt(1.0 / (2.0 * es_n0));
  endfunction

  // Quantize one received bit: code = round(scale * y), saturated to -16..15
  static function bit [4:0] llr(bit value, real sigma, int scale);
    real y;
    int code;
    y = value ? -1.0 : 1.0;
    if (sigma > 0.0) y += sigma * gaussian();
    code = $rtoi(y * scale + ((y >= 0.0) ? 0.5 : -0.5));
    if (code > 15) code = 15;
    if (code < -16) code = -16;
    return code[4:0];
  endfunction

  // Noise deviation at an Eb/N0 in dB for a given code rate, with Es = 1
  static function real sigma_at_rate(real ebn0_db, real rate);
    return $sqrt(1.0 / (2.0 * rate * (10.0 ** (ebn0_db / 10.0))));
  endfunction

  // Quantize the channel LLR of one received bit: code = round(2y / sigma^2), saturated to -16..15
  static function bit [4:0] llr_code(bit value, real sigma);
    real y;
    real llr;
    int code;
    y = (value ? -1.0 : 1.0) + sigma * gaussian();
    llr = 2.0 * y / (sigma * sigma);
    if (llr > 15.0) llr = 15.0;
    if (llr < -16.0) llr = -16.0;
    code = $rtoi(llr + ((llr >= 0.0) ? 0.5 : -0.5));
    return code[4:0];
  endfunction

  static function bit [4:0] flip(bit [4:0] code);
    int value;
    value = $signed(code);
    if (value == 0) return 5'h1f;
    if (value == -16) return 5'd15;
    value = -value;
    return value[4:0];
  endfunction

  static function bit [4:0] garbage();
    int code;
    code = $urandom_range(0, 31);
    return code[4:0];
  endfunction
endclass

// Receive-side options of one coded block
class imt_block_spec;
  bit [14335:0] payload;
  bit [63:0]    align;
  real          sigma;
  int           scale = 4;
  int           scale_max;
  int           marker_flips;
  bit           zero_llr;
  bit           erase_all;
  int           erase_first [$];
  int           erase_length [$];
  int           set_position [$];
  bit [4:0]     set_code [$];

  static function bit [14335:0] random_payload();
    bit [14335:0] p;
    for (int i = 0; i < 14336; i += 32) p[i +: 32] = $urandom;
    return p;
  endfunction

  // Copy the alignment word into row r, columns c..c+63 of the payload
  function void add_false_marker(int row, int column);
    for (int k = 0; k < 64; k++) payload[120 * row + column + k - 64] = align[k];
  endfunction

  // Input magnitude of one position, drawn from scale to scale_max when scale_max is above scale
  function int magnitude();
    return (scale_max > scale) ? $urandom_range(scale, scale_max) : scale;
  endfunction
endclass

class imt_stream;
  bit [4:0]       llr [$];
  bit             erase [$];
  int             block_start [$];
  imt_block_spec  blocks [$];

  // Bus cycles built from the stream
  bit             entry_valid [$];
  bit [799:0]     entry_llr [$];
  bit [7:0]       entry_erase [$];
  int             entry_word [$];
  int             word_entry [$];
  int             gap_before [int];

  function void add_noise(int lanes, int scale = 4);
    for (int i = 0; i < lanes; i++) begin
      llr.push_back($urandom_range(0, 1) ? 5'(scale) : 5'(-scale));
      erase.push_back(0);
    end
  endfunction

  function int add_block(imt_block_spec spec);
    bit [14399:0] info;
    bit [127:0] rows [128];
    bit [4:0] codes [16384];
    bit flags [16384];
    int start;
    info[63:0] = spec.align;
    info[14399:64] = spec.payload;
    imt_code::encode_block(info, rows);
    for (int k = 0; k < 16384; k++) begin
      codes[k] = imt_channel::llr(rows[k / 128][k % 128], spec.sigma, spec.magnitude());
      flags[k] = spec.erase_all;
      if (spec.zero_llr) codes[k] = 0;
    end

    // Corrupt the marker by flipping signs of its first bits
    for (int k = 0; k < spec.marker_flips; k++) codes[k] = imt_channel::flip(codes[k]);

    // Erasure bursts carry garbage under the flag
    foreach (spec.erase_first[i])
      for (int k = spec.erase_first[i]; k < spec.erase_first[i] + spec.erase_length[i] && k < 16384; k++) begin
        codes[k] = imt_channel::garbage();
        flags[k] = 1;
      end
    foreach (spec.set_position[i]) codes[spec.set_position[i]] = spec.set_code[i];

    start = llr.size();
    for (int k = 0; k < 16384; k++) begin
      llr.push_back(codes[k]);
      erase.push_back(flags[k]);
    end
    block_start.push_back(start);
    blocks.push_back(spec);
    return start;
  endfunction

  // Drop lanes (negative) or insert random lanes (positive) at a stream position
  function void slip(int position, int lanes);
    if (lanes < 0) begin
      for (int i = 0; i < -lanes; i++) begin
        llr.delete(position);
        erase.delete(position);
      end
    end else begin
      for (int i = 0; i < lanes; i++) begin
        llr.insert(position, imt_channel::garbage());
        erase.insert(position, 0);
      end
    end
    foreach (block_start[i]) if (block_start[i] > position) block_start[i] += lanes;
  endfunction

  // Pack lanes into bus words, with gaps before chosen words
  function void pack();
    int words;
    while (llr.size() % 160 != 0) begin
      llr.push_back(imt_channel::garbage());
      erase.push_back(0);
    end
    words = llr.size() / 160;
    for (int w = 0; w < words; w++) begin
      bit [799:0] word;
      bit [7:0] flags;
      if (gap_before.exists(w))
        for (int g = 0; g < gap_before[w]; g++) begin
          entry_valid.push_back(0);
          entry_llr.push_back({25{$urandom}});
          entry_erase.push_back($urandom);
          entry_word.push_back(-1);
        end
      flags = 0;
      for (int i = 0; i < 160; i++) begin
        word[5*i +: 5] = llr[160*w + i];
        if (erase[160*w + i]) flags[i / 20] = 1;
      end
      word_entry.push_back(entry_valid.size());
      entry_valid.push_back(1);
      entry_llr.push_back(word);
      entry_erase.push_back(flags);
      entry_word.push_back(w);
    end
  endfunction

  // Bus entry holding a stream position
  function int entry_of(int position);
    return word_entry[position / 160];
  endfunction
endclass
