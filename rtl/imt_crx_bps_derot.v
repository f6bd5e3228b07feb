// Phase search derotation of one polarization

module imt_crx_bps_derot (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         valid_s7,
    input  wire [  6:0] u_s7,
    input  wire [419:0] sym_s7,
    output reg  [419:0] sym_s10
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"
  `include "imt_crx_phase_tables.vh"

  localparam integer SYMS = CRX_SYMS;
  localparam integer SYM_W = CRX_SYM_W;
  localparam integer CSYM_W = CRX_CSYM_W;
  localparam integer SIN_W = CRX_SIN_W;
  localparam integer SUM_W = CRX_ROT_PROD_W + 1;
  localparam integer SHIFT = CRX_SIN_SHIFT;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam integer DIGITS = (SYM_W + 1) / 2;
  localparam integer ROWS = 2 * DIGITS + 2;
  localparam integer FINE_STEP = 8;
  localparam integer QUARTER = 256;
  localparam signed [ROUNDED_W-1:0] SYM_MAX = CRX_SYM_MAX[ROUNDED_W-1:0];
  localparam integer MULT_W = CRX_TRIG_W;
  localparam [SUM_W-MULT_W-2:0] ROW_PAD = 0;

  // Add 1024 and take off the leading bits of the ten rows, 2^13 (1 + 4 + 16 + 64 + 256) twice
  localparam integer SIGN_WEIGHT = (1 << (MULT_W + 1)) * (((1 << (2 * DIGITS)) - 1) / 3);
  localparam integer BIAS = (1 << (SHIFT - 1)) - SIGN_WEIGHT;
  localparam [SUM_W-1:0] ROW_BIAS = BIAS[SUM_W-1:0];
  localparam integer COMPRESS_W = SUM_W;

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

  // Select the multiple of a factor for one digit, as {~negative, multiple}
  // A negative multiple is inverted, and the one that completes its negation is added in a
  // correction row. The leading bit replaces the sign extension, because a sign n of weight w
  // is worth -n w = (1 - n) w - w, and the bias takes off w for every row.
  function [MULT_W:0] multiple;
    input [2:0] digit;
    input negate;
    input [SIN_W-1:0] factor;
    reg              negative;
    reg [MULT_W-1:0] magnitude;
    begin
      negative  = digit[2] ^ negate;
      magnitude = ({MULT_W{digit[0]}} & {1'b0, factor}) | ({MULT_W{digit[1]}} & {factor, 1'b0});
      multiple  = {~negative, {MULT_W{negative}} ^ magnitude};
    end
  endfunction

  // Form the rows of a c + b s + 1024, or of a c - b s + 1024 with subtract set
  // The last two rows gather the ones of the negated rows, and the first of them the bias.
  function [ROWS*SUM_W-1:0] product_rows;
    input [3*DIGITS-1:0] digits_a;
    input [3*DIGITS-1:0] digits_b;
    input subtract;
    input [SIN_W-1:0] cos_value;
    input [SIN_W-1:0] sin_value;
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

  // Reduce twelve rows to a carry-save pair in five levels (8, 6, 4, 3 and 2 rows)
  function [2*SUM_W-1:0] reduce;
    input [ROWS*SUM_W-1:0] rows;
    reg [8*SUM_W-1:0] level_1;
    reg [6*SUM_W-1:0] level_2;
    reg [4*SUM_W-1:0] level_3;
    reg [3*SUM_W-1:0] level_4;
    begin
      level_1 = {
        compress(rows[11*SUM_W+:SUM_W], rows[10*SUM_W+:SUM_W], rows[9*SUM_W+:SUM_W]),
        compress(rows[8*SUM_W+:SUM_W], rows[7*SUM_W+:SUM_W], rows[6*SUM_W+:SUM_W]),
        compress(rows[5*SUM_W+:SUM_W], rows[4*SUM_W+:SUM_W], rows[3*SUM_W+:SUM_W]),
        compress(rows[2*SUM_W+:SUM_W], rows[1*SUM_W+:SUM_W], rows[0*SUM_W+:SUM_W])
      };
      level_2 = {
        level_1[6*SUM_W+:2*SUM_W],
        compress(level_1[5*SUM_W+:SUM_W], level_1[4*SUM_W+:SUM_W], level_1[3*SUM_W+:SUM_W]),
        compress(level_1[2*SUM_W+:SUM_W], level_1[1*SUM_W+:SUM_W], level_1[0*SUM_W+:SUM_W])
      };
      level_3 = {
        compress(level_2[5*SUM_W+:SUM_W], level_2[4*SUM_W+:SUM_W], level_2[3*SUM_W+:SUM_W]),
        compress(level_2[2*SUM_W+:SUM_W], level_2[1*SUM_W+:SUM_W], level_2[0*SUM_W+:SUM_W])
      };
      level_4 = {
        level_3[3*SUM_W+:SUM_W],
        compress(level_3[2*SUM_W+:SUM_W], level_3[1*SUM_W+:SUM_W], level_3[0*SUM_W+:SUM_W])
      };
      reduce = compress(level_4[2*SUM_W+:SUM_W], level_4[1*SUM_W+:SUM_W], level_4[0*SUM_W+:SUM_W]);
    end
  endfunction

  `include "imt_crx_round_sat.vh"

  reg                        valid_s8;
  reg                        valid_s9;
  wire    [             3:0] bps_quarter_sel_s7;
  wire    [       SIN_W-1:0] bps_cos_s7;
  wire    [       SIN_W-1:0] bps_sin_s7;
  reg     [       SIN_W-1:0] bps_cos_s8;
  reg     [       SIN_W-1:0] bps_sin_s8;
  reg     [ SYMS*CSYM_W-1:0] bps_sym_s8;
  reg     [SYMS*2*SUM_W-1:0] bps_sum_s9;
  reg     [SYMS*2*SUM_W-1:0] bps_carry_s9;
  wire    [             4:0] bps_fine;
  wire    [             8:0] bps_sin_index;
  wire    [             8:0] bps_cos_index;

  integer                    sym;

  // Look up the fine factors
  assign bps_fine = u_s7[4:0];
  assign bps_sin_index = FINE_STEP[8:0] * {4'd0, bps_fine};
  assign bps_cos_index = QUARTER[8:0] - bps_sin_index;

  // Advance the valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
    end
  end

  // Turn by the quarter with swap and negate before the fine rotation. Rounding and saturation
  // are odd functions, so the result equals turning the finely rotated symbol afterwards.
  assign bps_quarter_sel_s7 = 4'b0001 << u_s7[6:5];
  assign bps_cos_s7 = CRX_SIN_TABLE[bps_cos_index*CRX_SIN_W+:CRX_SIN_W];
  assign bps_sin_s7 = CRX_SIN_TABLE[bps_sin_index*CRX_SIN_W+:CRX_SIN_W];

  // Register the fine factors as they are, and the turned symbols
  // The factors feed every multiplier of the next stage straight from these flops.
  always @(posedge clk) begin
    if (valid_s7) begin
      bps_cos_s8 <= bps_cos_s7;
      bps_sin_s8 <= bps_sin_s7;
      for (sym = 0; sym < SYMS; sym = sym + 1) begin : quarter
        reg [SYM_W-1:0] part_re, part_im, turned_re, turned_im;
        part_re = sym_s7[sym*CSYM_W+:SYM_W];
        part_im = sym_s7[sym*CSYM_W+SYM_W+:SYM_W];
        turned_re = ({SYM_W{bps_quarter_sel_s7[0]}} & part_re)
            | ({SYM_W{bps_quarter_sel_s7[1]}} & part_im)
            | ({SYM_W{bps_quarter_sel_s7[2]}} & -part_re)
            | ({SYM_W{bps_quarter_sel_s7[3]}} & -part_im);
        turned_im = ({SYM_W{bps_quarter_sel_s7[0]}} & part_im)
            | ({SYM_W{bps_quarter_sel_s7[1]}} & -part_re)
            | ({SYM_W{bps_quarter_sel_s7[2]}} & -part_im)
            | ({SYM_W{bps_quarter_sel_s7[3]}} & part_re);
        bps_sym_s8[sym*CSYM_W+:SYM_W] <= turned_re;
        bps_sym_s8[sym*CSYM_W+SYM_W+:SYM_W] <= turned_im;
      end
    end
  end

  // Multiply into carry-save pairs of re c + im s + 1024 and im c - re s + 1024
  // Each symbol recodes its own parts, so that only the factor registers fan out widely.
  always @(posedge clk) begin
    if (valid_s8) begin
      for (sym = 0; sym < SYMS; sym = sym + 1) begin : product
        reg [3*DIGITS-1:0] digits_re, digits_im;
        reg [2*SUM_W-1:0] pair_re, pair_im;
        digits_re = recode(bps_sym_s8[sym*CSYM_W+:SYM_W]);
        digits_im = recode(bps_sym_s8[sym*CSYM_W+SYM_W+:SYM_W]);
        pair_re   = reduce(product_rows(digits_re, digits_im, 1'b0, bps_cos_s8, bps_sin_s8));
        pair_im   = reduce(product_rows(digits_im, digits_re, 1'b1, bps_cos_s8, bps_sin_s8));
        {bps_carry_s9[2*sym*SUM_W+:SUM_W], bps_sum_s9[2*sym*SUM_W+:SUM_W]} <= pair_re;
        {bps_carry_s9[(2*sym+1)*SUM_W+:SUM_W], bps_sum_s9[(2*sym+1)*SUM_W+:SUM_W]} <= pair_im;
      end
    end
  end

  // Add, round and saturate
  always @(posedge clk) begin
    if (valid_s9) begin
      for (sym = 0; sym < SYMS; sym = sym + 1) begin
        sym_s10[sym*CSYM_W+:SYM_W] <= round_sat(
            bps_sum_s9[2*sym*SUM_W+:SUM_W], bps_carry_s9[2*sym*SUM_W+:SUM_W]
        );
        sym_s10[sym*CSYM_W+SYM_W+:SYM_W] <= round_sat(
            bps_sum_s9[(2*sym+1)*SUM_W+:SUM_W], bps_carry_s9[(2*sym+1)*SUM_W+:SUM_W]
        );
      end
    end
  end

endmodule
