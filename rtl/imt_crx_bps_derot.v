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
  localparam integer TRIG_W = CRX_TRIG_W;
  localparam integer SUM_W = CRX_ROT_PROD_W + 1;
  localparam integer SHIFT = CRX_SIN_SHIFT;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam integer FINE_STEP = 8;
  localparam integer QUARTER = 256;
  localparam signed [ROUNDED_W-1:0] SYM_MAX = CRX_SYM_MAX[ROUNDED_W-1:0];

  `include "imt_crx_derot.vh"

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
        pair_re = reduce(
            product_rows(digits_re, digits_im, 1'b0, {1'b0, bps_cos_s8}, {1'b0, bps_sin_s8}));
        pair_im = reduce(
            product_rows(digits_im, digits_re, 1'b1, {1'b0, bps_cos_s8}, {1'b0, bps_sin_s8}));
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
