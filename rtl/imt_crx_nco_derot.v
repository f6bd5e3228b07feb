// Symbol derotation by table phase

module imt_crx_nco_derot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        valid_s2,
    input  wire [ 9:0] phase_s2,
    input  wire [19:0] x_s2,
    input  wire [19:0] y_s2,
    output wire [19:0] x_s5,
    output wire [19:0] y_s5
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"
  `include "imt_crx_phase_tables.vh"

  localparam integer SYM_W = CRX_SYM_W;
  localparam integer TRIG_W = CRX_TRIG_W;
  localparam integer PROD_W = CRX_ROT_PROD_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SHIFT = CRX_SIN_SHIFT;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam [8:0] QUARTER_STEPS = 9'd256;
  localparam signed [ROUNDED_W-1:0] SYM_MAX = CRX_SYM_MAX[ROUNDED_W-1:0];
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (SHIFT - 1);
  localparam integer COMPRESS_W = SUM_W;

  `include "imt_crx_compress.vh"

  `include "imt_crx_round_sat.vh"

  reg                     valid_s3;
  reg                     valid_s4;
  reg        [       3:0] nco_quarter_sel;
  reg        [       7:0] nco_step;
  reg        [       8:0] nco_step_comp;
  reg signed [TRIG_W-1:0] nco_sin_k;
  reg signed [TRIG_W-1:0] nco_sin_comp;
  reg signed [TRIG_W-1:0] nco_cos;
  reg signed [TRIG_W-1:0] nco_sin;
  reg signed [TRIG_W-1:0] nco_cos_s3;
  reg signed [TRIG_W-1:0] nco_sin_s3;
  reg        [      19:0] nco_x_s3;
  reg        [      19:0] nco_y_s3;
  reg signed [PROD_W-1:0] nco_xr_cos_s4;
  reg signed [PROD_W-1:0] nco_xi_sin_s4;
  reg signed [PROD_W-1:0] nco_xi_cos_s4;
  reg signed [PROD_W-1:0] nco_xr_sin_s4;
  reg signed [PROD_W-1:0] nco_yr_cos_s4;
  reg signed [PROD_W-1:0] nco_yi_sin_s4;
  reg signed [PROD_W-1:0] nco_yi_cos_s4;
  reg signed [PROD_W-1:0] nco_yr_sin_s4;
  reg        [      19:0] nco_x_s5;
  reg        [      19:0] nco_y_s5;

  // Look up the quarter-wave table
  always @(*) begin
    nco_quarter_sel = 4'b0001 << phase_s2[9:8];
    nco_step = phase_s2[7:0];
    nco_step_comp = QUARTER_STEPS - {1'b0, nco_step};
    nco_sin_k = $signed({1'b0, CRX_SIN_TABLE[nco_step*CRX_SIN_W+:CRX_SIN_W]});
    nco_sin_comp = $signed({1'b0, CRX_SIN_TABLE[nco_step_comp*CRX_SIN_W+:CRX_SIN_W]});
    nco_cos = ({TRIG_W{nco_quarter_sel[0]}} & nco_sin_comp)
        | ({TRIG_W{nco_quarter_sel[1]}} & -nco_sin_k)
        | ({TRIG_W{nco_quarter_sel[2]}} & -nco_sin_comp)
        | ({TRIG_W{nco_quarter_sel[3]}} & nco_sin_k);
    nco_sin = ({TRIG_W{nco_quarter_sel[0]}} & nco_sin_k)
        | ({TRIG_W{nco_quarter_sel[1]}} & nco_sin_comp)
        | ({TRIG_W{nco_quarter_sel[2]}} & -nco_sin_k)
        | ({TRIG_W{nco_quarter_sel[3]}} & -nco_sin_comp);
  end

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // Register the rotation
  always @(posedge clk) begin
    if (valid_s2) begin
      nco_cos_s3 <= nco_cos;
      nco_sin_s3 <= nco_sin;
      nco_x_s3   <= x_s2;
      nco_y_s3   <= y_s2;
    end
  end

  // Multiply
  always @(posedge clk) begin
    if (valid_s3) begin
      nco_xr_cos_s4 <= $signed(nco_x_s3[9:0]) * nco_cos_s3;
      nco_xi_sin_s4 <= $signed(nco_x_s3[19:10]) * nco_sin_s3;
      nco_xi_cos_s4 <= $signed(nco_x_s3[19:10]) * nco_cos_s3;
      nco_xr_sin_s4 <= $signed(nco_x_s3[9:0]) * nco_sin_s3;
      nco_yr_cos_s4 <= $signed(nco_y_s3[9:0]) * nco_cos_s3;
      nco_yi_sin_s4 <= $signed(nco_y_s3[19:10]) * nco_sin_s3;
      nco_yi_cos_s4 <= $signed(nco_y_s3[19:10]) * nco_cos_s3;
      nco_yr_sin_s4 <= $signed(nco_y_s3[9:0]) * nco_sin_s3;
    end
  end

  // Widen the products
  wire [  SUM_W-1:0] xr_cos_s4 = {nco_xr_cos_s4[PROD_W-1], nco_xr_cos_s4};
  wire [  SUM_W-1:0] xi_sin_s4 = {nco_xi_sin_s4[PROD_W-1], nco_xi_sin_s4};
  wire [  SUM_W-1:0] xi_cos_s4 = {nco_xi_cos_s4[PROD_W-1], nco_xi_cos_s4};
  wire [  SUM_W-1:0] xr_sin_s4 = {nco_xr_sin_s4[PROD_W-1], nco_xr_sin_s4};
  wire [  SUM_W-1:0] yr_cos_s4 = {nco_yr_cos_s4[PROD_W-1], nco_yr_cos_s4};
  wire [  SUM_W-1:0] yi_sin_s4 = {nco_yi_sin_s4[PROD_W-1], nco_yi_sin_s4};
  wire [  SUM_W-1:0] yi_cos_s4 = {nco_yi_cos_s4[PROD_W-1], nco_yi_cos_s4};
  wire [  SUM_W-1:0] yr_sin_s4 = {nco_yr_sin_s4[PROD_W-1], nco_yr_sin_s4};

  // Add the rounding half to each sum or difference, as a carry-save pair
  // A difference is taken as the sum with the inverted row and a carry of one.
  wire [2*SUM_W-1:0] x_real_s4 = compress(xr_cos_s4, xi_sin_s4, ROUND_HALF);
  wire [2*SUM_W-1:0] x_imag_s4 = compress(xi_cos_s4, ~xr_sin_s4, ROUND_HALF + 1'b1);
  wire [2*SUM_W-1:0] y_real_s4 = compress(yr_cos_s4, yi_sin_s4, ROUND_HALF);
  wire [2*SUM_W-1:0] y_imag_s4 = compress(yi_cos_s4, ~yr_sin_s4, ROUND_HALF + 1'b1);

  // Round and saturate
  always @(posedge clk) begin
    if (valid_s4) begin
      nco_x_s5[9:0]   <= round_sat(x_real_s4[0+:SUM_W], x_real_s4[SUM_W+:SUM_W]);
      nco_x_s5[19:10] <= round_sat(x_imag_s4[0+:SUM_W], x_imag_s4[SUM_W+:SUM_W]);
      nco_y_s5[9:0]   <= round_sat(y_real_s4[0+:SUM_W], y_real_s4[SUM_W+:SUM_W]);
      nco_y_s5[19:10] <= round_sat(y_imag_s4[0+:SUM_W], y_imag_s4[SUM_W+:SUM_W]);
    end
  end

  assign x_s5 = nco_x_s5;
  assign y_s5 = nco_y_s5;

endmodule
