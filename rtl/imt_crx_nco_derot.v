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
  localparam integer SUM_W = CRX_ROT_PROD_W + 1;
  localparam integer SHIFT = CRX_SIN_SHIFT;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam [8:0] QUARTER_STEPS = 9'd256;
  localparam signed [ROUNDED_W-1:0] SYM_MAX = CRX_SYM_MAX[ROUNDED_W-1:0];

  `include "imt_crx_derot.vh"

  reg                      valid_s3;
  reg                      valid_s4;
  reg        [        3:0] nco_quarter_sel;
  reg        [        7:0] nco_step;
  reg        [        8:0] nco_step_comp;
  reg signed [ TRIG_W-1:0] nco_sin_k;
  reg signed [ TRIG_W-1:0] nco_sin_comp;
  reg signed [ TRIG_W-1:0] nco_cos;
  reg signed [ TRIG_W-1:0] nco_sin;
  reg signed [ TRIG_W-1:0] nco_cos_s3;
  reg signed [ TRIG_W-1:0] nco_sin_s3;
  reg        [       19:0] nco_x_s3;
  reg        [       19:0] nco_y_s3;
  reg        [2*SUM_W-1:0] nco_xr_s4;
  reg        [2*SUM_W-1:0] nco_xi_s4;
  reg        [2*SUM_W-1:0] nco_yr_s4;
  reg        [2*SUM_W-1:0] nco_yi_s4;
  reg        [       19:0] nco_x_s5;
  reg        [       19:0] nco_y_s5;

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

  // Multiply into carry-save pairs of re c + im s and im c - re s, each with the rounding half
  // Each part recodes itself, so that the products need no decode of the shared factors.
  always @(posedge clk) begin
    if (valid_s3) begin : product
      reg [3*DIGITS-1:0] digits_xr, digits_xi, digits_yr, digits_yi;
      digits_xr = recode(nco_x_s3[9:0]);
      digits_xi = recode(nco_x_s3[19:10]);
      digits_yr = recode(nco_y_s3[9:0]);
      digits_yi = recode(nco_y_s3[19:10]);
      nco_xr_s4 <= reduce(product_rows(digits_xr, digits_xi, 1'b0, nco_cos_s3, nco_sin_s3));
      nco_xi_s4 <= reduce(product_rows(digits_xi, digits_xr, 1'b1, nco_cos_s3, nco_sin_s3));
      nco_yr_s4 <= reduce(product_rows(digits_yr, digits_yi, 1'b0, nco_cos_s3, nco_sin_s3));
      nco_yi_s4 <= reduce(product_rows(digits_yi, digits_yr, 1'b1, nco_cos_s3, nco_sin_s3));
    end
  end

  // Add, round and saturate
  always @(posedge clk) begin
    if (valid_s4) begin
      nco_x_s5[9:0]   <= round_sat(nco_xr_s4[0+:SUM_W], nco_xr_s4[SUM_W+:SUM_W]);
      nco_x_s5[19:10] <= round_sat(nco_xi_s4[0+:SUM_W], nco_xi_s4[SUM_W+:SUM_W]);
      nco_y_s5[9:0]   <= round_sat(nco_yr_s4[0+:SUM_W], nco_yr_s4[SUM_W+:SUM_W]);
      nco_y_s5[19:10] <= round_sat(nco_yi_s4[0+:SUM_W], nco_yi_s4[SUM_W+:SUM_W]);
    end
  end

  assign x_s5 = nco_x_s5;
  assign y_s5 = nco_y_s5;

endmodule
