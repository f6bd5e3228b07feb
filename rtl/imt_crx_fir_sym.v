// Equalizer output symbol

module imt_crx_fir_sym (
    input  wire         clk,
    input  wire         fir_valid_f1,
    input  wire         fir_valid_f2,
    input  wire         fir_valid_f3,
    input  wire         fir_valid_f4,
    input  wire [143:0] sym_x_f1,
    input  wire [143:0] sym_y_f1,
    input  wire [215:0] sym_taps_x_f1,
    input  wire [215:0] sym_taps_y_f1,
    output reg  [ 19:0] sym_out
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam integer ADC_W = CRX_ADC_W;
  localparam integer SAMPLE_W = CRX_SAMPLE_W;
  localparam integer TAP_W = CRX_TAP_W;
  localparam integer CTAP_W = CRX_CTAP_W;
  localparam integer PRODUCTS = CRX_FIR_PRODUCTS;
  localparam integer GROUP = CRX_FIR_GROUP;
  localparam integer GROUPS = CRX_FIR_GROUPS;
  localparam integer PROD_W = CRX_FIR_PROD_W;
  localparam integer GROUP_W = CRX_FIR_GROUP_W;
  localparam integer SUM_W = CRX_FIR_SUM_W;
  localparam integer SCALED_W = CRX_FIR_SCALED_W;
  localparam integer SYM_W = CRX_SYM_W;
  localparam integer SYM_MIN = -CRX_SYM_MAX;
  localparam signed [SCALED_W-1:0] SYM_POS_MAX = CRX_SYM_MAX[SCALED_W-1:0];
  localparam signed [SCALED_W-1:0] SYM_NEG_MAX = SYM_MIN[SCALED_W-1:0];
  localparam signed [SUM_W-1:0] ROUND_BELOW_HALF = (1 << (CRX_FIR_SHIFT - 1)) - 1;

  integer                              product;
  integer                              group;

  // Multiply each tap with its sample
  reg        [2*CRX_TAPS*SAMPLE_W-1:0] samples_f1;
  reg        [  2*CRX_TAPS*CTAP_W-1:0] taps_f1;
  reg signed [              ADC_W-1:0] sample_i;
  reg signed [              ADC_W-1:0] sample_q;
  reg signed [              TAP_W-1:0] tap_i;
  reg signed [              TAP_W-1:0] tap_q;
  reg signed [             PROD_W-1:0] prod_re;
  reg signed [             PROD_W-1:0] prod_im;
  reg        [    PRODUCTS*PROD_W-1:0] prod_re_f2_d;
  reg        [    PRODUCTS*PROD_W-1:0] prod_im_f2_d;

  always @(*) begin
    samples_f1 = {sym_y_f1, sym_x_f1};
    taps_f1 = {sym_taps_y_f1, sym_taps_x_f1};
    for (product = 0; product < PRODUCTS; product = product + 1) begin
      sample_i = samples_f1[product*SAMPLE_W+:ADC_W];
      sample_q = samples_f1[product*SAMPLE_W+ADC_W+:ADC_W];
      tap_i = taps_f1[product*CTAP_W+:TAP_W];
      tap_q = taps_f1[product*CTAP_W+TAP_W+:TAP_W];
      prod_re = tap_i * sample_i - tap_q * sample_q;
      prod_im = tap_i * sample_q + tap_q * sample_i;
      prod_re_f2_d[product*PROD_W+:PROD_W] = prod_re;
      prod_im_f2_d[product*PROD_W+:PROD_W] = prod_im;
    end
  end

  reg [PRODUCTS*PROD_W-1:0] sym_re_f2;
  reg [PRODUCTS*PROD_W-1:0] sym_im_f2;

  always @(posedge clk) begin
    if (fir_valid_f1) begin
      sym_re_f2 <= prod_re_f2_d;
      sym_im_f2 <= prod_im_f2_d;
    end
  end

  // Add products in groups of three
  reg [GROUPS*GROUP_W-1:0] group_re_f3_d;
  reg [GROUPS*GROUP_W-1:0] group_im_f3_d;

  function [GROUP_W-1:0] widen_product;
    input [PROD_W-1:0] value;
    widen_product = {{(GROUP_W - PROD_W) {value[PROD_W-1]}}, value};
  endfunction

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_re_f3_d[group*GROUP_W+:GROUP_W] = widen_product(sym_re_f2[(GROUP*group)*PROD_W+:PROD_W])
          + widen_product(sym_re_f2[(GROUP*group+1)*PROD_W+:PROD_W]) +
          widen_product(sym_re_f2[(GROUP*group+2)*PROD_W+:PROD_W]);
      group_im_f3_d[group*GROUP_W+:GROUP_W] = widen_product(sym_im_f2[(GROUP*group)*PROD_W+:PROD_W])
          + widen_product(sym_im_f2[(GROUP*group+1)*PROD_W+:PROD_W]) +
          widen_product(sym_im_f2[(GROUP*group+2)*PROD_W+:PROD_W]);
    end
  end

  reg [GROUPS*GROUP_W-1:0] sym_re_f3;
  reg [GROUPS*GROUP_W-1:0] sym_im_f3;

  always @(posedge clk) begin
    if (fir_valid_f2) begin
      sym_re_f3 <= group_re_f3_d;
      sym_im_f3 <= group_im_f3_d;
    end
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
    if (fir_valid_f3) begin
      sym_re_f4 <= sum_re_f4_d;
      sym_im_f4 <= sum_im_f4_d;
    end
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
