// Fourth power of one symbol pair

module imt_crx_nco_fd_pair (
    input  wire        clk,
    input  wire        valid_f0,
    input  wire [19:0] late_f0,
    input  wire [19:0] early_f0,
    input  wire        valid_f1,
    input  wire        valid_f2,
    input  wire        valid_f3,
    input  wire        valid_f4,
    input  wire        valid_f5,
    input  wire        valid_f6,
    input  wire        valid_f7,
    output reg  [22:0] g_re_f8,
    output reg  [22:0] g_im_f8
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"

  localparam integer SYM_W = CRX_SYM_W;
  localparam integer IN_W = CRX_FD_IN_W;
  localparam integer IN_SHIFT = CRX_FD_IN_SHIFT;
  localparam integer D_W = CRX_FD_D_W;
  localparam integer SPLIT = 8;
  localparam integer D_HI_W = D_W - SPLIT;
  localparam integer D_HI_P_W = D_W + D_HI_W;
  localparam integer D_LO_P_W = D_W + SPLIT + 1;
  localparam integer D_SQ_W = 2 * D_W + 1;
  localparam integer E_W = CRX_FD_SQ_W;
  localparam integer SLICE = 5;
  localparam integer E_TOP_W = E_W - 2 * SLICE;
  localparam integer E_P_W = E_W + SLICE + 1;
  localparam integer E_PROD_W = 2 * E_W;
  localparam integer E_SQ_W = 2 * E_W + 1;
  localparam integer G_W = CRX_FD_QUAD_W;
  localparam integer E_SHIFT = CRX_FD_SQ_SHIFT;
  localparam integer G_SHIFT = CRX_FD_QUAD_SHIFT;
  localparam integer E_ROUNDED_W = D_SQ_W - E_SHIFT;
  localparam signed [E_ROUNDED_W-1:0] E_MAX = CRX_FD_SQ_MAX[E_ROUNDED_W-1:0];
  localparam signed [SYM_W:0] IN_HALF = 1 << (IN_SHIFT - 1);
  localparam [2*IN_W-1:0] RING_LOW = CRX_FD_RING_LOW[2*IN_W-1:0];
  localparam [2*IN_W-1:0] RING_HIGH = CRX_FD_RING_HIGH[2*IN_W-1:0];
  localparam signed [D_SQ_W-1:0] E_HALF = 1 << (E_SHIFT - 1);
  localparam signed [E_SQ_W-1:0] G_HALF = 1 << (G_SHIFT - 1);

  // Reduce one part to an eighth, rounding half away from zero
  function signed [IN_W-1:0] reduce;
    input signed [SYM_W-1:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SYM_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = {value[SYM_W-1], value} + IN_HALF - {{SYM_W{1'b0}}, value[SYM_W-1]};
      reduce = biased[SYM_W:IN_SHIFT];
    end
  endfunction

  reg signed  [        D_W-1:0] fd_d_re_f1;
  reg signed  [        D_W-1:0] fd_d_im_f1;
  reg signed  [   D_HI_P_W-1:0] fd_re_hi_f2;
  reg signed  [   D_LO_P_W-1:0] fd_re_lo_f2;
  reg signed  [   D_HI_P_W-1:0] fd_im_hi_f2;
  reg signed  [   D_LO_P_W-1:0] fd_im_lo_f2;
  reg signed  [   D_HI_P_W-1:0] fd_cross_hi_f2;
  reg signed  [   D_LO_P_W-1:0] fd_cross_lo_f2;
  reg signed  [     D_SQ_W-1:0] fd_d_diff_f3;
  reg signed  [     D_SQ_W-1:0] fd_d_twice_f3;
  reg signed  [        E_W-1:0] fd_e_re_f4;
  reg signed  [        E_W-1:0] fd_e_im_f4;
  reg signed  [      E_P_W-1:0] fd_ere_top_f5;
  reg signed  [      E_P_W-1:0] fd_ere_mid_f5;
  reg signed  [      E_P_W-1:0] fd_ere_low_f5;
  reg signed  [      E_P_W-1:0] fd_eim_top_f5;
  reg signed  [      E_P_W-1:0] fd_eim_mid_f5;
  reg signed  [      E_P_W-1:0] fd_eim_low_f5;
  reg signed  [      E_P_W-1:0] fd_ecross_top_f5;
  reg signed  [      E_P_W-1:0] fd_ecross_mid_f5;
  reg signed  [      E_P_W-1:0] fd_ecross_low_f5;
  reg signed  [   E_PROD_W-1:0] fd_ere_sq_f6;
  reg signed  [   E_PROD_W-1:0] fd_eim_sq_f6;
  reg signed  [   E_PROD_W-1:0] fd_ecross_f6;
  reg signed  [     E_SQ_W-1:0] fd_e_diff_f7;
  reg signed  [     E_SQ_W-1:0] fd_e_twice_f7;
  wire signed [     D_HI_W-1:0] fd_d_re_hi;
  wire signed [     D_HI_W-1:0] fd_d_im_hi;
  wire signed [        SPLIT:0] fd_d_re_lo;
  wire signed [        SPLIT:0] fd_d_im_lo;
  wire signed [    E_TOP_W-1:0] fd_e_re_top;
  wire signed [    E_TOP_W-1:0] fd_e_im_top;
  wire signed [        SLICE:0] fd_e_re_mid;
  wire signed [        SLICE:0] fd_e_im_mid;
  wire signed [        SLICE:0] fd_e_re_low;
  wire signed [        SLICE:0] fd_e_im_low;
  wire signed [     D_SQ_W-1:0] fd_re_hi_ext;
  wire signed [     D_SQ_W-1:0] fd_re_lo_ext;
  wire signed [     D_SQ_W-1:0] fd_im_hi_ext;
  wire signed [     D_SQ_W-1:0] fd_im_lo_ext;
  wire signed [     D_SQ_W-1:0] fd_cross_hi_ext;
  wire signed [     D_SQ_W-1:0] fd_cross_lo_ext;
  wire signed [   E_PROD_W-1:0] fd_ere_top_ext;
  wire signed [   E_PROD_W-1:0] fd_ere_mid_ext;
  wire signed [   E_PROD_W-1:0] fd_ere_low_ext;
  wire signed [   E_PROD_W-1:0] fd_eim_top_ext;
  wire signed [   E_PROD_W-1:0] fd_eim_mid_ext;
  wire signed [   E_PROD_W-1:0] fd_eim_low_ext;
  wire signed [   E_PROD_W-1:0] fd_ecross_top_ext;
  wire signed [   E_PROD_W-1:0] fd_ecross_mid_ext;
  wire signed [   E_PROD_W-1:0] fd_ecross_low_ext;
  // The bits below each rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     D_SQ_W-1:0] fd_d_diff_biased;
  wire signed [     D_SQ_W-1:0] fd_d_twice_biased;
  wire signed [E_ROUNDED_W-1:0] fd_d_diff_rounded;
  wire signed [E_ROUNDED_W-1:0] fd_d_twice_rounded;
  wire signed [     E_SQ_W-1:0] fd_e_diff_biased;
  wire signed [     E_SQ_W-1:0] fd_e_twice_biased;
  /* verilator lint_on UNUSEDSIGNAL */

  // Differential product a conj(b). A symbol of the middle ring has a fourth power of another
  // phase than the inner and outer rings, so a pair with one gives no term.
  always @(posedge clk) begin
    if (valid_f0) begin : differential
      reg signed [IN_W-1:0] late_re, late_im, early_re, early_im;
      reg [2*IN_W-1:0] late_power, early_power;
      reg signed [D_W-1:0] product_re, product_im;
      reg middle;
      late_re = reduce(late_f0[SYM_W-1:0]);
      late_im = reduce(late_f0[2*SYM_W-1:SYM_W]);
      early_re = reduce(early_f0[SYM_W-1:0]);
      early_im = reduce(early_f0[2*SYM_W-1:SYM_W]);
      late_power = late_re * late_re + late_im * late_im;
      early_power = early_re * early_re + early_im * early_im;
      middle = (late_power > RING_LOW && late_power < RING_HIGH)
          || (early_power > RING_LOW && early_power < RING_HIGH);
      product_re = late_re * early_re + late_im * early_im;
      product_im = late_im * early_re - late_re * early_im;
      fd_d_re_f1 <= middle ? {D_W{1'b0}} : product_re;
      fd_d_im_f1 <= middle ? {D_W{1'b0}} : product_im;
    end
  end

  // Square in two halves of the multiplier
  assign fd_d_re_hi = fd_d_re_f1[D_W-1:SPLIT];
  assign fd_d_im_hi = fd_d_im_f1[D_W-1:SPLIT];
  assign fd_d_re_lo = {1'b0, fd_d_re_f1[SPLIT-1:0]};
  assign fd_d_im_lo = {1'b0, fd_d_im_f1[SPLIT-1:0]};

  always @(posedge clk) begin
    if (valid_f1) begin
      fd_re_hi_f2    <= fd_d_re_f1 * fd_d_re_hi;
      fd_re_lo_f2    <= fd_d_re_f1 * fd_d_re_lo;
      fd_im_hi_f2    <= fd_d_im_f1 * fd_d_im_hi;
      fd_im_lo_f2    <= fd_d_im_f1 * fd_d_im_lo;
      fd_cross_hi_f2 <= fd_d_re_f1 * fd_d_im_hi;
      fd_cross_lo_f2 <= fd_d_re_f1 * fd_d_im_lo;
    end
  end

  // Join the halves
  assign fd_re_hi_ext = {
    {(D_SQ_W - D_HI_P_W - SPLIT) {fd_re_hi_f2[D_HI_P_W-1]}}, fd_re_hi_f2, {SPLIT{1'b0}}
  };
  assign fd_im_hi_ext = {
    {(D_SQ_W - D_HI_P_W - SPLIT) {fd_im_hi_f2[D_HI_P_W-1]}}, fd_im_hi_f2, {SPLIT{1'b0}}
  };
  assign fd_cross_hi_ext = {
    {(D_SQ_W - D_HI_P_W - SPLIT) {fd_cross_hi_f2[D_HI_P_W-1]}}, fd_cross_hi_f2, {SPLIT{1'b0}}
  };
  assign fd_re_lo_ext = {{(D_SQ_W - D_LO_P_W) {fd_re_lo_f2[D_LO_P_W-1]}}, fd_re_lo_f2};
  assign fd_im_lo_ext = {{(D_SQ_W - D_LO_P_W) {fd_im_lo_f2[D_LO_P_W-1]}}, fd_im_lo_f2};
  assign fd_cross_lo_ext = {{(D_SQ_W - D_LO_P_W) {fd_cross_lo_f2[D_LO_P_W-1]}}, fd_cross_lo_f2};

  always @(posedge clk) begin
    if (valid_f2) begin
      fd_d_diff_f3  <= fd_re_hi_ext + fd_re_lo_ext - fd_im_hi_ext - fd_im_lo_ext;
      fd_d_twice_f3 <= (fd_cross_hi_ext + fd_cross_lo_ext) <<< 1;
    end
  end

  // Round by 2^6 half away from zero and saturate
  assign fd_d_diff_biased = fd_d_diff_f3 + E_HALF - {{(D_SQ_W - 1) {1'b0}}, fd_d_diff_f3[D_SQ_W-1]};
  assign fd_d_twice_biased = fd_d_twice_f3 + E_HALF - {{(D_SQ_W - 1) {1'b0}}, fd_d_twice_f3[D_SQ_W-1]};
  assign fd_d_diff_rounded = fd_d_diff_biased[D_SQ_W-1:E_SHIFT];
  assign fd_d_twice_rounded = fd_d_twice_biased[D_SQ_W-1:E_SHIFT];

  always @(posedge clk) begin
    if (valid_f3) begin
      if (fd_d_diff_rounded > E_MAX) fd_e_re_f4 <= E_MAX[E_W-1:0];
      else if (fd_d_diff_rounded < -E_MAX) fd_e_re_f4 <= -E_MAX[E_W-1:0];
      else fd_e_re_f4 <= fd_d_diff_rounded[E_W-1:0];
      if (fd_d_twice_rounded > E_MAX) fd_e_im_f4 <= E_MAX[E_W-1:0];
      else if (fd_d_twice_rounded < -E_MAX) fd_e_im_f4 <= -E_MAX[E_W-1:0];
      else fd_e_im_f4 <= fd_d_twice_rounded[E_W-1:0];
    end
  end

  // Square again in three slices, so that each product is short enough for one cycle
  assign fd_e_re_top = fd_e_re_f4[E_W-1:2*SLICE];
  assign fd_e_im_top = fd_e_im_f4[E_W-1:2*SLICE];
  assign fd_e_re_mid = {1'b0, fd_e_re_f4[2*SLICE-1:SLICE]};
  assign fd_e_im_mid = {1'b0, fd_e_im_f4[2*SLICE-1:SLICE]};
  assign fd_e_re_low = {1'b0, fd_e_re_f4[SLICE-1:0]};
  assign fd_e_im_low = {1'b0, fd_e_im_f4[SLICE-1:0]};

  always @(posedge clk) begin
    if (valid_f4) begin
      fd_ere_top_f5    <= fd_e_re_f4 * fd_e_re_top;
      fd_ere_mid_f5    <= fd_e_re_f4 * fd_e_re_mid;
      fd_ere_low_f5    <= fd_e_re_f4 * fd_e_re_low;
      fd_eim_top_f5    <= fd_e_im_f4 * fd_e_im_top;
      fd_eim_mid_f5    <= fd_e_im_f4 * fd_e_im_mid;
      fd_eim_low_f5    <= fd_e_im_f4 * fd_e_im_low;
      fd_ecross_top_f5 <= fd_e_re_f4 * fd_e_im_top;
      fd_ecross_mid_f5 <= fd_e_re_f4 * fd_e_im_mid;
      fd_ecross_low_f5 <= fd_e_re_f4 * fd_e_im_low;
    end
  end

  // Join the slices
  assign fd_ere_top_ext = {fd_ere_top_f5, {(2 * SLICE) {1'b0}}};
  assign fd_eim_top_ext = {fd_eim_top_f5, {(2 * SLICE) {1'b0}}};
  assign fd_ecross_top_ext = {fd_ecross_top_f5, {(2 * SLICE) {1'b0}}};
  assign fd_ere_mid_ext = {
    {(E_PROD_W - E_P_W - SLICE) {fd_ere_mid_f5[E_P_W-1]}}, fd_ere_mid_f5, {SLICE{1'b0}}
  };
  assign fd_eim_mid_ext = {
    {(E_PROD_W - E_P_W - SLICE) {fd_eim_mid_f5[E_P_W-1]}}, fd_eim_mid_f5, {SLICE{1'b0}}
  };
  assign fd_ecross_mid_ext = {
    {(E_PROD_W - E_P_W - SLICE) {fd_ecross_mid_f5[E_P_W-1]}}, fd_ecross_mid_f5, {SLICE{1'b0}}
  };
  assign fd_ere_low_ext = {{(E_PROD_W - E_P_W) {fd_ere_low_f5[E_P_W-1]}}, fd_ere_low_f5};
  assign fd_eim_low_ext = {{(E_PROD_W - E_P_W) {fd_eim_low_f5[E_P_W-1]}}, fd_eim_low_f5};
  assign fd_ecross_low_ext = {{(E_PROD_W - E_P_W) {fd_ecross_low_f5[E_P_W-1]}}, fd_ecross_low_f5};

  always @(posedge clk) begin
    if (valid_f5) begin
      fd_ere_sq_f6 <= fd_ere_top_ext + fd_ere_mid_ext + fd_ere_low_ext;
      fd_eim_sq_f6 <= fd_eim_top_ext + fd_eim_mid_ext + fd_eim_low_ext;
      fd_ecross_f6 <= fd_ecross_top_ext + fd_ecross_mid_ext + fd_ecross_low_ext;
    end
  end

  // Take the difference and the doubled cross product
  always @(posedge clk) begin
    if (valid_f6) begin
      fd_e_diff_f7  <= {fd_ere_sq_f6[E_PROD_W-1], fd_ere_sq_f6} - {fd_eim_sq_f6[E_PROD_W-1], fd_eim_sq_f6};
      fd_e_twice_f7 <= {fd_ecross_f6, 1'b0};
    end
  end

  // Round by 2^10 half away from zero
  assign fd_e_diff_biased = fd_e_diff_f7 + G_HALF - {{(E_SQ_W - 1) {1'b0}}, fd_e_diff_f7[E_SQ_W-1]};
  assign fd_e_twice_biased = fd_e_twice_f7 + G_HALF - {{(E_SQ_W - 1) {1'b0}}, fd_e_twice_f7[E_SQ_W-1]};

  always @(posedge clk) begin
    if (valid_f7) begin
      g_re_f8 <= fd_e_diff_biased[G_SHIFT+G_W-1:G_SHIFT];
      g_im_f8 <= fd_e_twice_biased[G_SHIFT+G_W-1:G_SHIFT];
    end
  end

endmodule
