// Derotation arithmetic
// The including module sets SYM_W, TRIG_W, SUM_W, SHIFT, ROUNDED_W and SYM_MAX. A part is SYM_W
// bits and a factor TRIG_W bits, both signed, and a sum of two products with the rounding half
// fits SUM_W bits.

localparam integer DIGITS = (SYM_W + 1) / 2;
localparam integer ROWS = 2 * DIGITS + 2;
localparam integer COMPRESS_W = SUM_W;
localparam integer COMPRESS_ROWS = ROWS;
localparam [SUM_W-TRIG_W-2:0] ROW_PAD = 0;

// Add the rounding half and take off the leading bit of every row, 2^TRIG_W for each digit
// weight 4^k, k = 0..DIGITS-1, in both products
localparam integer SIGN_WEIGHT = (1 << (TRIG_W + 1)) * (((1 << (2 * DIGITS)) - 1) / 3);
localparam integer BIAS = (1 << (SHIFT - 1)) - SIGN_WEIGHT;
localparam [SUM_W-1:0] ROW_BIAS = BIAS[SUM_W-1:0];

`include "imt_crx_compress.vh"

// Recode a part into radix-4 Booth digits, {negative, two, one} each
function [3*DIGITS-1:0] recode;
  input [SYM_W-1:0] part;
  reg     [SYM_W:0] bits;
  integer           k;
  begin
    bits = {part, 1'b0};
    for (k = 0; k < DIGITS; k = k + 1) begin
      recode[3*k]   = bits[2*k+1] ^ bits[2*k];
      recode[3*k+1] = (bits[2*k+2] ^ bits[2*k+1]) & ~(bits[2*k+1] ^ bits[2*k]);
      recode[3*k+2] = bits[2*k+2];
    end
  end
endfunction

// Select the multiple of a factor for one digit, with its leading bit inverted
// A negative multiple is inverted, and the one that completes its negation is added in a
// correction row. The inverted leading bit replaces the sign extension, because a sign n of
// weight w is worth -n w = (1 - n) w - w, and the bias takes off w for every row.
function [TRIG_W:0] multiple;
  input [2:0] digit;
  input negate;
  input [TRIG_W-1:0] factor;
  reg            negative;
  reg [TRIG_W:0] value;
  begin
    negative = digit[2] ^ negate;
    value = ({(TRIG_W + 1) {digit[0]}} & {factor[TRIG_W-1], factor})
        | ({(TRIG_W + 1) {digit[1]}} & {factor, 1'b0});
    value = {(TRIG_W + 1) {negative}} ^ value;
    multiple = {~value[TRIG_W], value[TRIG_W-1:0]};
  end
endfunction

// Form the rows of a c + b s plus the rounding half, or of a c - b s with subtract set
// The last two rows gather the ones of the negated rows, and the first of them the bias.
function [ROWS*SUM_W-1:0] product_rows;
  input [3*DIGITS-1:0] digits_a;
  input [3*DIGITS-1:0] digits_b;
  input subtract;
  input [TRIG_W-1:0] cos_value;
  input [TRIG_W-1:0] sin_value;
  reg     [SUM_W-1:0] ones_a;
  reg     [SUM_W-1:0] ones_b;
  integer             k;
  begin
    ones_a = ROW_BIAS;
    ones_b = {SUM_W{1'b0}};
    for (k = 0; k < DIGITS; k = k + 1) begin
      product_rows[k*SUM_W+:SUM_W] = {ROW_PAD, multiple(digits_a[3*k+:3], 1'b0, cos_value)} <<
          (2 * k);
      product_rows[(DIGITS+k)*SUM_W+:SUM_W] =
          {ROW_PAD, multiple(digits_b[3*k+:3], subtract, sin_value)} << (2 * k);
      ones_a[2*k] = digits_a[3*k+2];
      ones_b[2*k] = digits_b[3*k+2] ^ subtract;
    end
    product_rows[2*DIGITS*SUM_W+:2*SUM_W] = {ones_b, ones_a};
  end
endfunction

// Saturate symmetrically
function [SYM_W-1:0] saturate;
  input signed [ROUNDED_W-1:0] value;
  begin
    if (value > SYM_MAX) saturate = SYM_MAX[SYM_W-1:0];
    else if (value < -SYM_MAX) saturate = -SYM_MAX[SYM_W-1:0];
    else saturate = value[SYM_W-1:0];
  end
endfunction

// Add a pair holding T = v + 2^(SHIFT-1), round v half away from zero and saturate
// The floor of T / 2^SHIFT rounds v half up and that of (T - 1) / 2^SHIFT half down. The two
// differ only when T is a multiple of 2^SHIFT, and v is then negative exactly when T - 1 is,
// so the sign of the second sum selects. Both sums are formed side by side to keep one carry
// chain ahead of the saturation.
function [SYM_W-1:0] round_sat;
  input [SUM_W-1:0] sum;
  input [SUM_W-1:0] carry;
  reg [2*SUM_W-1:0] less;
  // The bits below the rounding point only carry
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  SUM_W-1:0] total;
  reg [  SUM_W-1:0] total_less;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    less = compress(sum, carry, {SUM_W{1'b1}});
    total = sum + carry;
    total_less = less[SUM_W-1:0] + less[2*SUM_W-1:SUM_W];
    if (total_less[SUM_W-1]) round_sat = saturate(total_less[SUM_W-1:SHIFT]);
    else round_sat = saturate(total[SUM_W-1:SHIFT]);
  end
endfunction
