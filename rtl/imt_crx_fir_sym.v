// Equalizer output symbol

module imt_crx_fir_sym (
    input  wire         clk,
    input  wire         fir_valid_f4,
    input  wire [224:0] sym_x_f1,
    input  wire [224:0] sym_y_f1,
    input  wire [341:0] sym_taps_x_f1,
    input  wire [341:0] sym_taps_y_f1,
    output reg  [ 19:0] sym_out
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam integer ADC_W = CRX_ADC_W;
  localparam integer SAMPLE_W = CRX_SAMPLE_W;
  localparam integer TAP_W = CRX_TAP_W;
  localparam integer PRODUCTS = CRX_FIR_PRODUCTS;
  localparam integer GROUP = CRX_FIR_GROUP;
  localparam integer GROUPS = CRX_FIR_GROUPS;
  localparam integer REAL_W = CRX_FIR_REAL_W;
  localparam integer PAIR_W = CRX_FIR_PAIR_W;
  localparam integer TAP_PAIR_W = CRX_FIR_TAP_PAIR_W;
  localparam integer OPER_W = CRX_FIR_OPER_W;
  localparam integer TAP_OPER_W = CRX_FIR_TAP_OPER_W;
  localparam integer GROUP_W = CRX_FIR_GROUP_W;
  localparam integer SUM_W = CRX_FIR_SUM_W;
  localparam integer SCALED_W = CRX_FIR_SCALED_W;
  localparam integer SYM_W = CRX_SYM_W;
  localparam integer SYM_MIN = -CRX_SYM_MAX;
  localparam signed [SCALED_W-1:0] SYM_POS_MAX = CRX_SYM_MAX[SCALED_W-1:0];
  localparam signed [SCALED_W-1:0] SYM_NEG_MAX = SYM_MIN[SCALED_W-1:0];
  localparam signed [SUM_W-1:0] ROUND_BELOW_HALF = (1 << (CRX_FIR_SHIFT - 1)) - 1;

  integer                                product;
  integer                                group;
  integer                                member;
  integer                                index;

  // Multiply in three real products, one register each
  // With sample a + ib and tap c + id: k1 = c(a + b), k2 = a(d - c), k3 = b(c + d),
  // so the real part is k1 - k3 and the imaginary part k1 + k2.
  reg        [    2*CRX_TAPS*OPER_W-1:0] samples_f1;
  reg        [2*CRX_TAPS*TAP_OPER_W-1:0] taps_f1;
  reg signed [                ADC_W-1:0] sample_a;
  reg signed [                ADC_W-1:0] sample_b;
  reg signed [               PAIR_W-1:0] sample_ab;
  reg signed [                TAP_W-1:0] tap_c;
  reg signed [           TAP_PAIR_W-1:0] tap_dc;
  reg signed [           TAP_PAIR_W-1:0] tap_cd;
  reg signed [               REAL_W-1:0] prod_k1;
  reg signed [               REAL_W-1:0] prod_k2;
  reg signed [               REAL_W-1:0] prod_k3;
  reg        [      PRODUCTS*REAL_W-1:0] prod_k1_f2_d;
  reg        [      PRODUCTS*REAL_W-1:0] prod_k2_f2_d;
  reg        [      PRODUCTS*REAL_W-1:0] prod_k3_f2_d;

  always @(*) begin
    samples_f1 = {sym_y_f1, sym_x_f1};
    taps_f1 = {sym_taps_y_f1, sym_taps_x_f1};
    for (product = 0; product < PRODUCTS; product = product + 1) begin
      sample_a = samples_f1[product*OPER_W+:ADC_W];
      sample_b = samples_f1[product*OPER_W+ADC_W+:ADC_W];
      sample_ab = samples_f1[product*OPER_W+SAMPLE_W+:PAIR_W];
      tap_c = taps_f1[product*TAP_OPER_W+:TAP_W];
      tap_dc = taps_f1[product*TAP_OPER_W+TAP_W+:TAP_PAIR_W];
      tap_cd = taps_f1[product*TAP_OPER_W+TAP_W+TAP_PAIR_W+:TAP_PAIR_W];
      prod_k1 = tap_c * sample_ab;
      prod_k2 = sample_a * tap_dc;
      prod_k3 = sample_b * tap_cd;
      prod_k1_f2_d[product*REAL_W+:REAL_W] = prod_k1;
      prod_k2_f2_d[product*REAL_W+:REAL_W] = prod_k2;
      prod_k3_f2_d[product*REAL_W+:REAL_W] = prod_k3;
    end
  end

  reg [PRODUCTS*REAL_W-1:0] sym_k1_f2;
  reg [PRODUCTS*REAL_W-1:0] sym_k2_f2;
  reg [PRODUCTS*REAL_W-1:0] sym_k3_f2;

  // Load every cycle, since the input stage holds each word until the next one
  always @(posedge clk) begin
    sym_k1_f2 <= prod_k1_f2_d;
    sym_k2_f2 <= prod_k2_f2_d;
    sym_k3_f2 <= prod_k3_f2_d;
  end

  // Add three complex products in each group
  // The partial sums may wrap in GROUP_W bits, but every group total fits.
  reg [GROUPS*GROUP_W-1:0] group_re_f3_d;
  reg [GROUPS*GROUP_W-1:0] group_im_f3_d;
  reg [       GROUP_W-1:0] group_re;
  reg [       GROUP_W-1:0] group_im;

  function [GROUP_W-1:0] widen_product;
    input [REAL_W-1:0] value;
    widen_product = {{(GROUP_W - REAL_W) {value[REAL_W-1]}}, value};
  endfunction

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_re = {GROUP_W{1'b0}};
      group_im = {GROUP_W{1'b0}};
      for (member = 0; member < GROUP; member = member + 1) begin
        index = GROUP * group + member;
        group_re = group_re + widen_product(sym_k1_f2[index*REAL_W+:REAL_W]) -
            widen_product(sym_k3_f2[index*REAL_W+:REAL_W]);
        group_im = group_im + widen_product(sym_k1_f2[index*REAL_W+:REAL_W]) +
            widen_product(sym_k2_f2[index*REAL_W+:REAL_W]);
      end
      group_re_f3_d[group*GROUP_W+:GROUP_W] = group_re;
      group_im_f3_d[group*GROUP_W+:GROUP_W] = group_im;
    end
  end

  reg [GROUPS*GROUP_W-1:0] sym_re_f3;
  reg [GROUPS*GROUP_W-1:0] sym_im_f3;

  always @(posedge clk) begin
    sym_re_f3 <= group_re_f3_d;
    sym_im_f3 <= group_im_f3_d;
  end

  // Add the six groups
  function [SUM_W-1:0] widen_group;
    input [GROUP_W-1:0] value;
    widen_group = {{(SUM_W - GROUP_W) {value[GROUP_W-1]}}, value};
  endfunction

  function [SUM_W-1:0] sum_groups;
    input [GROUPS*GROUP_W-1:0] groups;
    reg [SUM_W-1:0] pair_a;
    reg [SUM_W-1:0] pair_b;
    reg [SUM_W-1:0] pair_c;
    begin
      pair_a = widen_group(groups[0*GROUP_W+:GROUP_W]) + widen_group(groups[1*GROUP_W+:GROUP_W]);
      pair_b = widen_group(groups[2*GROUP_W+:GROUP_W]) + widen_group(groups[3*GROUP_W+:GROUP_W]);
      pair_c = widen_group(groups[4*GROUP_W+:GROUP_W]) + widen_group(groups[5*GROUP_W+:GROUP_W]);
      sum_groups = (pair_a + pair_b) + pair_c;
    end
  endfunction

  wire [SUM_W-1:0] sum_re_f4_d;
  wire [SUM_W-1:0] sum_im_f4_d;

  assign sum_re_f4_d = sum_groups(sym_re_f3);
  assign sum_im_f4_d = sum_groups(sym_im_f3);

  reg signed [SUM_W-1:0] sym_re_f4;
  reg signed [SUM_W-1:0] sym_im_f4;

  always @(posedge clk) begin
    sym_re_f4 <= sum_re_f4_d;
    sym_im_f4 <= sum_im_f4_d;
  end

  // Round half away from zero and saturate

  // The shift drops the low bits of the rounded sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   SUM_W-1:0] round_re;
  wire signed [   SUM_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled_re;
  wire signed [SCALED_W-1:0] scaled_im;
  wire        [         2:0] sel_re_f4;
  wire        [         2:0] sel_im_f4;
  reg         [   SYM_W-1:0] sym_re_f5_d;
  reg         [   SYM_W-1:0] sym_im_f5_d;

  // Bias by half less one, plus one for a positive sum, so ties move away from zero
  assign round_re = sym_re_f4 + ROUND_BELOW_HALF + {{(SUM_W - 1) {1'b0}}, ~sym_re_f4[SUM_W-1]};
  assign round_im = sym_im_f4 + ROUND_BELOW_HALF + {{(SUM_W - 1) {1'b0}}, ~sym_im_f4[SUM_W-1]};
  assign scaled_re = round_re[SUM_W-1:CRX_FIR_SHIFT];
  assign scaled_im = round_im[SUM_W-1:CRX_FIR_SHIFT];

  // Saturation selects: above the range, below it, inside it
  assign sel_re_f4[2] = scaled_re > SYM_POS_MAX;
  assign sel_re_f4[1] = scaled_re < SYM_NEG_MAX;
  assign sel_re_f4[0] = !sel_re_f4[2] && !sel_re_f4[1];
  assign sel_im_f4[2] = scaled_im > SYM_POS_MAX;
  assign sel_im_f4[1] = scaled_im < SYM_NEG_MAX;
  assign sel_im_f4[0] = !sel_im_f4[2] && !sel_im_f4[1];

  // Select the symbol with an AND-OR mux on the one-hot selects
  always @(*) begin
    sym_re_f5_d = ({SYM_W{sel_re_f4[2]}} & SYM_POS_MAX[SYM_W-1:0]) |
        ({SYM_W{sel_re_f4[1]}} & SYM_NEG_MAX[SYM_W-1:0]) |
        ({SYM_W{sel_re_f4[0]}} & scaled_re[SYM_W-1:0]);
    sym_im_f5_d = ({SYM_W{sel_im_f4[2]}} & SYM_POS_MAX[SYM_W-1:0]) |
        ({SYM_W{sel_im_f4[1]}} & SYM_NEG_MAX[SYM_W-1:0]) |
        ({SYM_W{sel_im_f4[0]}} & scaled_im[SYM_W-1:0]);
  end

  // Output register
  always @(posedge clk) begin
    if (fir_valid_f4) begin
      sym_out <= {sym_im_f5_d, sym_re_f5_d};
    end
  end

endmodule
