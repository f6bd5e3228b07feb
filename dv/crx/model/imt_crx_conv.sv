// Receiver conventions

// Decide one dimension on the grid of L and 3L
function automatic int crx_decide(int value);
  if (value >= 2 * CRX_LVL) return 3 * CRX_LVL;
  if (value >= 0) return CRX_LVL;
  if (value >= -2 * CRX_LVL) return -CRX_LVL;
  return -3 * CRX_LVL;
endfunction

// Gray label of a level in units of L: bit 0 sign, bit 1 amplitude
function automatic bit [1:0] crx_gray_label(int level);
  bit [1:0] label;
  label[0] = level < 0;
  label[1] = (level > 1) || (level < -1);
  return label;
endfunction

// Level in units of L (-3, -1, 1, 3) of a Gray label
function automatic int crx_gray_level(bit sign_bit, bit amp_bit);
  int magnitude;
  magnitude = amp_bit ? 3 : 1;
  return sign_bit ? -magnitude : magnitude;
endfunction

// Map the 4 bits of one polarization in lane order (I sign, I amplitude,
// Q sign, Q amplitude) to levels in units of L
function automatic void crx_map_16qam(bit [3:0] bits, output int level_i, output int level_q);
  level_i = crx_gray_level(bits[0], bits[1]);
  level_q = crx_gray_level(bits[2], bits[3]);
endfunction

// Bits in lane order of a decided point given in units of L
function automatic bit [3:0] crx_demap_16qam(int level_i, int level_q);
  return {crx_gray_label(level_q), crx_gray_label(level_i)};
endfunction

// Pilot sequence of one polarization
class imt_crx_prbs;
  int       tap;
  bit [6:0] history;

  // Seed the last seven bits (bit 0 is the latest); poly_y selects x^7 + x^3 + 1
  function new(bit poly_y = 0, bit [6:0] seed = 7'h7f);
    tap = poly_y ? 3 : 6;
    history = seed;
  endfunction

  function void load(bit poly_y, bit [6:0] seed);
    tap = poly_y ? 3 : 6;
    history = seed;
  endfunction

  // Next bit b[n] = b[n-tap] xor b[n-7]
  function bit next_bit();
    bit value;
    value = history[tap-1] ^ history[6];
    history = {history[5:0], value};
    return value;
  endfunction

  // Next pilot: bit 0 for I, bit 1 for Q, 0 giving +3L
  function bit [1:0] next_pilot();
    bit [1:0] pilot;
    pilot[0] = next_bit();
    pilot[1] = next_bit();
    return pilot;
  endfunction
endclass

// Symmetric saturation
function automatic int crx_sat(int value, int limit);
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
endfunction

function automatic longint crx_sat_long(longint value, longint limit);
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
endfunction

// Divide by 2^shift and round halves away from zero
function automatic longint crx_rnd(longint value, int shift);
  if (shift == 0) return value;
  return (value + (longint'(1) << (shift - 1)) - (value < 0 ? 1 : 0)) >>> shift;
endfunction

function automatic int crx_rnd_int(int value, int shift);
  if (shift == 0) return value;
  return (value + (1 << (shift - 1)) - (value < 0 ? 1 : 0)) >>> shift;
endfunction

// Round a real to the nearest integer, halves away from zero
function automatic int crx_round(real value);
  if (value >= 0.0) return $rtoi(value + 0.5);
  return -$rtoi(0.5 - value);
endfunction

// Wrap to an n-bit two's complement value
function automatic int crx_wrap(longint value, int bits);
  longint modulus;
  longint result;
  modulus = longint'(1) << bits;
  result = value % modulus;
  if (result < 0) result += modulus;
  if (result >= modulus / 2) result -= modulus;
  return int'(result);
endfunction

// Phase tables shared by the frequency unit and the phase search
class imt_crx_tables;
  static int sine[257];
  static bit built = 0;

  static function void build();
    if (built) return;
    for (int k = 0; k <= 256; k++) sine[k] = crx_round(2048.0 * $sin(2.0 * 3.141592653589793 * k / 1024.0));
    built = 1;
  endfunction

  // Cosine and sine of a 10-bit table phase
  static function void cos_sin(int phase, output int c, output int s);
    int k;
    k = phase & 255;
    case ((phase >> 8) & 3)
      0: begin
        c = sine[256-k];
        s = sine[k];
      end
      1: begin
        c = -sine[k];
        s = sine[256-k];
      end
      2: begin
        c = -sine[256-k];
        s = -sine[k];
      end
      default: begin
        c = sine[k];
        s = -sine[256-k];
      end
    endcase
  endfunction

  // Derotate a symbol by exp(-i 2 pi phase / 1024)
  static function void derot(int in_i, int in_q, int phase, output int out_i, output int out_q);
    int c;
    int s;
    cos_sin(phase, c, s);
    out_i = crx_sat(crx_rnd_int(in_i * c + in_q * s, 11), CRX_SYM_MAX);
    out_q = crx_sat(crx_rnd_int(in_q * c - in_i * s, 11), CRX_SYM_MAX);
  endfunction
endclass
