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
  localparam integer TRIG_W = CRX_TRIG_W;
  localparam integer PROD_W = CRX_ROT_PROD_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer PAIR_W = SYM_W + 1;
  localparam integer FACTOR_W = TRIG_W + 1;
  localparam integer SHIFT = CRX_SIN_SHIFT;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam integer FINE_STEP = 8;
  localparam integer QUARTER = 256;
  localparam signed [ROUNDED_W-1:0] SYM_MAX = CRX_SYM_MAX[ROUNDED_W-1:0];
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (SHIFT - 1);

  // Round half away from zero, then saturate symmetrically
  function [SYM_W-1:0] round_sat;
    input signed [SUM_W-1:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ROUNDED_W-1:0] rounded;
    begin
      biased  = value + ROUND_HALF - {{(SUM_W - 1) {1'b0}}, value[SUM_W-1]};
      rounded = biased[SUM_W-1:SHIFT];
      if (rounded > SYM_MAX) round_sat = SYM_MAX[SYM_W-1:0];
      else if (rounded < -SYM_MAX) round_sat = -SYM_MAX[SYM_W-1:0];
      else round_sat = rounded[SYM_W-1:0];
    end
  endfunction

  reg                         valid_s8;
  reg                         valid_s9;
  wire    [              3:0] bps_quarter_sel_s7;
  wire    [       TRIG_W-1:0] bps_cos_s7;
  wire    [       TRIG_W-1:0] bps_sin_s7;
  reg     [       TRIG_W-1:0] bps_cos_s8;
  reg     [     FACTOR_W-1:0] bps_diff_s8;
  reg     [     FACTOR_W-1:0] bps_total_s8;
  reg     [  SYMS*CSYM_W-1:0] bps_sym_s8;
  reg     [  SYMS*PAIR_W-1:0] bps_pair_s8;
  reg     [SYMS*3*PROD_W-1:0] bps_prod_s9;
  wire    [              4:0] bps_fine;
  wire    [              8:0] bps_sin_index;
  wire    [              8:0] bps_cos_index;

  integer                     sym;

  assign bps_fine = u_s7[4:0];
  assign bps_sin_index = FINE_STEP[8:0] * {4'd0, bps_fine};
  assign bps_cos_index = QUARTER[8:0] - bps_sin_index;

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
  assign bps_cos_s7 = {1'b0, CRX_SIN_TABLE[bps_cos_index*CRX_SIN_W+:CRX_SIN_W]};
  assign bps_sin_s7 = {1'b0, CRX_SIN_TABLE[bps_sin_index*CRX_SIN_W+:CRX_SIN_W]};

  // Form the three factors of the fine rotation, so that each one feeds only a third of the
  // multipliers: re c + im s = c (re + im) + im (s - c) and im c - re s = c (re + im) - re (c + s)
  always @(posedge clk) begin
    if (valid_s7) begin
      bps_cos_s8   <= bps_cos_s7;
      bps_diff_s8  <= {1'b0, bps_sin_s7} - {1'b0, bps_cos_s7};
      bps_total_s8 <= {1'b0, bps_sin_s7} + {1'b0, bps_cos_s7};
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
        bps_pair_s8[sym*PAIR_W+:PAIR_W] <= {turned_re[SYM_W-1], turned_re}
            + {turned_im[SYM_W-1], turned_im};
      end
    end
  end

  // Multiply
  always @(posedge clk) begin
    if (valid_s8) begin
      for (sym = 0; sym < SYMS; sym = sym + 1) begin : product
        reg signed [SYM_W-1:0] part_re, part_im;
        reg signed [PAIR_W-1:0] pair;
        part_re = bps_sym_s8[sym*CSYM_W+:SYM_W];
        part_im = bps_sym_s8[sym*CSYM_W+SYM_W+:SYM_W];
        pair = bps_pair_s8[sym*PAIR_W+:PAIR_W];
        bps_prod_s9[(3*sym+0)*PROD_W+:PROD_W] <= pair * $signed(bps_cos_s8);
        bps_prod_s9[(3*sym+1)*PROD_W+:PROD_W] <= part_im * $signed(bps_diff_s8);
        bps_prod_s9[(3*sym+2)*PROD_W+:PROD_W] <= part_re * $signed(bps_total_s8);
      end
    end
  end

  // Round and saturate
  always @(posedge clk) begin
    if (valid_s9) begin
      for (sym = 0; sym < SYMS; sym = sym + 1) begin : fine
        reg signed [SUM_W-1:0] sum_re, sum_im;
        sum_re = $signed(bps_prod_s9[(3*sym+0)*PROD_W+:PROD_W]) +
            $signed(bps_prod_s9[(3*sym+1)*PROD_W+:PROD_W]);
        sum_im = $signed(bps_prod_s9[(3*sym+0)*PROD_W+:PROD_W]) -
            $signed(bps_prod_s9[(3*sym+2)*PROD_W+:PROD_W]);
        sym_s10[sym*CSYM_W+:SYM_W] <= round_sat(sum_re);
        sym_s10[sym*CSYM_W+SYM_W+:SYM_W] <= round_sat(sum_im);
      end
    end
  end

endmodule
