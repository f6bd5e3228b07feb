// Demapper LLR pair of one dimension

module imt_crx_demap_dim (
    input wire clk,

    input wire        d0_valid,
    input wire [ 9:0] d0_value,
    input wire        d1_valid,
    input wire [16:0] d1_scale,
    input wire        d2_valid,
    input wire        d3_valid,
    input wire [ 4:0] d3_shift,
    input wire [ 3:0] d3_prior,

    output reg [4:0] d4_llr_sign,
    output reg [4:0] d4_llr_amp
);

  `include "imt_crx_params.vh"
  `include "imt_crx_demap.vh"

  localparam integer QUOT_W = 6;
  localparam integer SCALE_LO_W = 9;
  localparam integer SCALE_HI_W = CRX_DEM_SCALE_W - SCALE_LO_W;
  localparam integer PART_LO_W = CRX_DEM_MAG_W + SCALE_LO_W;
  localparam integer PART_HI_W = CRX_DEM_MAG_W + SCALE_HI_W;
  localparam integer SUM_W = 7;
  localparam integer TWO_L_VALUE = 2 * CRX_LVL;
  localparam integer QUOT_TOP_VALUE = 2 * CRX_DEM_CLAMP;
  localparam integer LLR_BOTTOM_VALUE = -CRX_LLR_MAX;
  localparam [CRX_DEM_MAG_W-1:0] TWO_L = TWO_L_VALUE[CRX_DEM_MAG_W-1:0];
  localparam [QUOT_W-1:0] QUOT_TOP = QUOT_TOP_VALUE[QUOT_W-1:0];
  localparam signed [SUM_W-1:0] LLR_TOP = CRX_LLR_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] LLR_BOTTOM = LLR_BOTTOM_VALUE[SUM_W-1:0];
  localparam integer COMPRESS_W = PART_LO_W;
  localparam integer COMPRESS_ROWS = CRX_DEM_MAG_W;

  // Distances from the decision thresholds
  wire [CRX_DEM_MAG_W-1:0] value_abs = d0_value[CRX_SYM_W-1] ? -d0_value : d0_value;
  wire value_outer = value_abs > TWO_L;
  wire [CRX_DEM_MAG_W-1:0] sign_mag_d0 = value_outer ? {value_abs[CRX_DEM_MAG_W-2:0], 1'b0} - TWO_L
      : value_abs;
  wire [CRX_DEM_MAG_W-1:0] amp_diff_d0 = value_outer ? value_abs - TWO_L : TWO_L - value_abs;

  reg [CRX_DEM_MAG_W-1:0] d1_sign_mag;
  reg d1_sign_neg;
  reg [CRX_DEM_MAG_W-1:0] d1_amp_mag;
  reg d1_amp_neg;

  always @(posedge clk) begin
    if (d0_valid) begin
      d1_sign_mag <= sign_mag_d0;
      d1_sign_neg <= d0_value[CRX_SYM_W-1];
      d1_amp_mag  <= amp_diff_d0;
      d1_amp_neg  <= value_outer;
    end
  end

  `include "imt_crx_compress.vh"

  // Multiply a magnitude by one part of the scale
  // The rows take the scale straight from its register and a tree of 3:2 compressors
  // leaves one carry chain. A plain multiply lets synthesis recode the shared scale once
  // and drive every product from that decode, which left too little margin at 400 MHz.
  function [PART_LO_W-1:0] scale_product;
    input [CRX_DEM_MAG_W-1:0] mag;
    input [SCALE_LO_W-1:0] scale;
    reg [CRX_DEM_MAG_W*PART_LO_W-1:0] rows;
    reg [2*PART_LO_W-1:0] pair;
    integer row;
    begin
      // Gate the scale with each magnitude bit
      for (row = 0; row < CRX_DEM_MAG_W; row = row + 1) begin
        rows[row*PART_LO_W+:PART_LO_W] = {
          {(PART_LO_W - SCALE_LO_W) {1'b0}}, scale & {SCALE_LO_W{mag[row]}}
        } << row;
      end

      // Reduce ten rows to two and resolve them
      pair = reduce(rows);
      scale_product = pair[0+:PART_LO_W] + pair[PART_LO_W+:PART_LO_W];
    end
  endfunction

  // Scale in two partial products
  // The product is split at bit 9 of the scale and summed a stage later, because one
  // 10x17 multiply with its final carry chain does not fit a cycle in the full design.
  reg [PART_LO_W-1:0] d2_sign_lo;
  reg [PART_HI_W-1:0] d2_sign_hi;
  reg d2_sign_neg;
  reg [PART_LO_W-1:0] d2_amp_lo;
  reg [PART_HI_W-1:0] d2_amp_hi;
  reg d2_amp_neg;

  wire [SCALE_LO_W-1:0] scale_lo_d1 = d1_scale[SCALE_LO_W-1:0];
  wire [SCALE_LO_W-1:0] scale_hi_d1 = {
    {(SCALE_LO_W - SCALE_HI_W) {1'b0}}, d1_scale[CRX_DEM_SCALE_W-1:SCALE_LO_W]
  };
  wire [PART_LO_W-1:0] sign_lo_d1 = scale_product(d1_sign_mag, scale_lo_d1);
  wire [PART_LO_W-1:0] amp_lo_d1 = scale_product(d1_amp_mag, scale_lo_d1);
  /* verilator lint_off UNUSEDSIGNAL */
  // The high products are one bit narrower than the rows
  wire [PART_LO_W-1:0] sign_hi_d1 = scale_product(d1_sign_mag, scale_hi_d1);
  wire [PART_LO_W-1:0] amp_hi_d1 = scale_product(d1_amp_mag, scale_hi_d1);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (d1_valid) begin
      d2_sign_lo  <= sign_lo_d1;
      d2_sign_hi  <= sign_hi_d1[PART_HI_W-1:0];
      d2_sign_neg <= d1_sign_neg;
      d2_amp_lo   <= amp_lo_d1;
      d2_amp_hi   <= amp_hi_d1[PART_HI_W-1:0];
      d2_amp_neg  <= d1_amp_neg;
    end
  end

  // Sum the partial products
  reg [CRX_DEM_PROD_W-1:0] d3_sign_prod;
  reg d3_sign_neg;
  reg [CRX_DEM_PROD_W-1:0] d3_amp_prod;
  reg d3_amp_neg;

  always @(posedge clk) begin
    if (d2_valid) begin
      d3_sign_prod <= {{(CRX_DEM_PROD_W - PART_LO_W) {1'b0}}, d2_sign_lo}
          + {{(CRX_DEM_PROD_W - PART_HI_W - SCALE_LO_W) {1'b0}}, d2_sign_hi, {SCALE_LO_W{1'b0}}};
      d3_sign_neg <= d2_sign_neg;
      d3_amp_prod <= {{(CRX_DEM_PROD_W - PART_LO_W) {1'b0}}, d2_amp_lo}
          + {{(CRX_DEM_PROD_W - PART_HI_W - SCALE_LO_W) {1'b0}}, d2_amp_hi, {SCALE_LO_W{1'b0}}};
      d3_amp_neg <= d2_amp_neg;
    end
  end

  // Round half away from zero and clamp the magnitude at 31
  wire [CRX_DEM_PROD_W-1:0] sign_quot = d3_sign_prod >> d3_shift;
  wire [CRX_DEM_PROD_W-1:0] amp_quot = d3_amp_prod >> d3_shift;
  wire [QUOT_W-1:0] sign_quot_sat = (sign_quot > {{(CRX_DEM_PROD_W - QUOT_W) {1'b0}}, QUOT_TOP})
      ? QUOT_TOP : sign_quot[QUOT_W-1:0];
  wire [QUOT_W-1:0] amp_quot_sat = (amp_quot > {{(CRX_DEM_PROD_W - QUOT_W) {1'b0}}, QUOT_TOP})
      ? QUOT_TOP : amp_quot[QUOT_W-1:0];
  wire signed [SUM_W-1:0] sign_mag_d3 = {2'b00, sign_quot_sat[QUOT_W-1:1] + sign_quot_sat[0]};
  wire signed [SUM_W-1:0] amp_mag_d3 = {2'b00, amp_quot_sat[QUOT_W-1:1] + amp_quot_sat[0]};

  // Apply the sign, add the prior on the amplitude bit and saturate to +-15
  wire signed [SUM_W-1:0] sign_value = d3_sign_neg ? -sign_mag_d3 : sign_mag_d3;
  wire signed [SUM_W-1:0] amp_value = (d3_amp_neg ? -amp_mag_d3 : amp_mag_d3) + $signed(
      {{(SUM_W - CRX_DEM_PRIOR_W) {1'b0}}, d3_prior}
  );
  wire [CRX_LLR_W-1:0] sign_sat = (sign_value > LLR_TOP) ? LLR_TOP[CRX_LLR_W-1:0]
      : (sign_value < LLR_BOTTOM) ? LLR_BOTTOM[CRX_LLR_W-1:0] : sign_value[CRX_LLR_W-1:0];
  wire [CRX_LLR_W-1:0] amp_sat = (amp_value > LLR_TOP) ? LLR_TOP[CRX_LLR_W-1:0]
      : (amp_value < LLR_BOTTOM) ? LLR_BOTTOM[CRX_LLR_W-1:0] : amp_value[CRX_LLR_W-1:0];

  always @(posedge clk) begin
    if (d3_valid) begin
      d4_llr_sign <= sign_sat;
      d4_llr_amp  <= amp_sat;
    end
  end

endmodule
