// Phase search metric of one polarization

module imt_crx_bps_metric (
    input  wire          clk,
    input  wire          valid_s1,
    input  wire [4031:0] reduced_s1,
    input  wire          valid_s2,
    input  wire          valid_s3,
    output reg  [ 447:0] word_sum_s4
);

  `include "imt_crx_params.vh"
  `include "imt_crx_bps.vh"
  `include "imt_crx_phase_tables.vh"

  localparam integer SYMS = CRX_SYMS;
  localparam integer PHASES = CRX_BPS_PHASES;
  localparam integer IN_W = CRX_BPS_IN_W;
  localparam integer ODD = CRX_BPS_ODD;
  localparam integer MULT_W = CRX_BPS_MULT_W;
  localparam integer ROT_W = CRX_BPS_ROT_W;
  localparam integer PROD_W = IN_W + ROT_W + 1;
  localparam integer V_W = CRX_BPS_V_W;
  localparam integer DIST_W = CRX_BPS_DIST_W;
  localparam integer METRIC_W = CRX_BPS_METRIC_W;
  localparam integer WORD_W = CRX_BPS_WORD_W;
  localparam integer SQ_W = 2 * DIST_W;
  localparam signed [PROD_W-1:0] ROUND_HALF = 1 << (CRX_BPS_ROT_SHIFT - 1);
  localparam integer OUTER_LVL_INT = 3 * CRX_BPS_LVL;
  localparam signed [V_W-1:0] OUTER_LVL = OUTER_LVL_INT[V_W-1:0];
  localparam [DIST_W-1:0] DIST_MAX = CRX_BPS_DIST_MAX[DIST_W-1:0];
  localparam integer INNER_END_INT = 4 * CRX_BPS_LVL;
  localparam integer OUTER_END_INT = OUTER_LVL_INT + CRX_BPS_DIST_MAX - 1;
  localparam signed [V_W-1:0] INNER_END = INNER_END_INT[V_W-1:0];
  localparam signed [V_W-1:0] OUTER_END = OUTER_END_INT[V_W-1:0];
  localparam [SQ_W:0] CAP = CRX_BPS_CAP[SQ_W:0];

  // Multiply by a constant coefficient from the odd multiples of the input: each nibble of the
  // coefficient's magnitude is an odd multiple shifted left
  function signed [PROD_W-1:0] times_coef;
    input [ODD*MULT_W-1:0] multiples;
    input signed [ROT_W:0] coef;
    reg [ROT_W:0] magnitude;
    reg [3:0] nibble;
    reg signed [PROD_W-1:0] part;
    integer window;
    integer shift;
    integer step;
    begin
      magnitude  = coef[ROT_W] ? -coef : coef;
      times_coef = {PROD_W{1'b0}};
      for (window = 0; window < 2; window = window + 1) begin
        nibble = magnitude[4*window+:4];
        shift  = 4 * window;
        for (step = 0; step < 3; step = step + 1) begin
          if (nibble != 4'd0 && !nibble[0]) begin
            nibble = nibble >> 1;
            shift  = shift + 1;
          end
        end
        if (nibble != 4'd0) begin
          part = {
            {(PROD_W - MULT_W) {multiples[{1'b0, nibble[3:1]}*MULT_W+MULT_W-1]}},
            multiples[{1'b0, nibble[3:1]}*MULT_W+:MULT_W]
          } <<< shift;
          if (coef[ROT_W]) times_coef = times_coef - part;
          else times_coef = times_coef + part;
        end
      end
    end
  endfunction

  // Rotate one part by a test phase and round to half steps, halves up, so that the rounding
  // constant joins the adder tree
  function signed [V_W-1:0] rotate;
    input [ODD*MULT_W-1:0] first;
    input [ODD*MULT_W-1:0] second;
    input signed [ROT_W:0] first_coef;
    input signed [ROT_W:0] second_coef;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = times_coef(first, first_coef) + times_coef(second, second_coef) + ROUND_HALF;
      rotate = biased[CRX_BPS_ROT_SHIFT+V_W-1:CRX_BPS_ROT_SHIFT];
    end
  endfunction

  // Distance of one part to its nearest level, clamped where it can only reach the cap
  function [DIST_W-1:0] distance;
    input signed [V_W-1:0] value;
    reg [DIST_W-1:0] inner;
    begin
      // Levels sit at 16 + 32k, so inside +-64 the offset is the low five bits less 16
      inner = {~value[DIST_W-1], value[DIST_W-2:0]};
      if (value > OUTER_END || value < -OUTER_END) begin
        distance = DIST_MAX;
      end else if (value >= INNER_END) begin
        // Only the low bits matter, since the distance lies in 16..22 here
        distance = value[DIST_W-1:0] - OUTER_LVL[DIST_W-1:0];
      end else if (value < -INNER_END) begin
        distance = -value[DIST_W-1:0] - OUTER_LVL[DIST_W-1:0];
      end else begin
        distance = inner[DIST_W-1] ? -inner : inner;
      end
    end
  endfunction

  reg [   PHASES*SYMS*2*V_W-1:0] bps_rot_s2;
  reg [PHASES*SYMS*METRIC_W-1:0] bps_metric_s3;

  integer phase;
  integer sym;

  // Rotate every symbol by every test phase
  always @(posedge clk) begin
    if (valid_s1) begin
      for (phase = 0; phase < PHASES; phase = phase + 1) begin : rotation
        reg signed [ROT_W:0] cosine, sine;
        reg [ODD*MULT_W-1:0] part_re, part_im;
        cosine = {1'b0, CRX_BPS_COS_TABLE[phase*ROT_W+:ROT_W]};
        sine   = {CRX_BPS_SIN_TABLE[phase*ROT_W+ROT_W-1], CRX_BPS_SIN_TABLE[phase*ROT_W+:ROT_W]};
        for (sym = 0; sym < SYMS; sym = sym + 1) begin
          part_re = reduced_s1[(2*sym)*ODD*MULT_W+:ODD*MULT_W];
          part_im = reduced_s1[(2*sym+1)*ODD*MULT_W+:ODD*MULT_W];
          bps_rot_s2[(phase*SYMS+sym)*2*V_W+:V_W] <= rotate(part_re, part_im, cosine, sine);
          bps_rot_s2[(phase*SYMS+sym)*2*V_W+V_W+:V_W] <= rotate(part_im, part_re, cosine, -sine);
        end
      end
    end
  end

  // Capped squared distance to the nearest point
  always @(posedge clk) begin
    if (valid_s2) begin
      for (phase = 0; phase < PHASES; phase = phase + 1) begin
        for (sym = 0; sym < SYMS; sym = sym + 1) begin : square
          reg [DIST_W-1:0] dist_re, dist_im;
          reg [SQ_W:0] metric;
          dist_re = distance(bps_rot_s2[(phase*SYMS+sym)*2*V_W+:V_W]);
          dist_im = distance(bps_rot_s2[(phase*SYMS+sym)*2*V_W+V_W+:V_W]);
          metric = {{(DIST_W + 1) {1'b0}}, dist_re} * {{(DIST_W + 1) {1'b0}}, dist_re}
              + {{(DIST_W + 1) {1'b0}}, dist_im} * {{(DIST_W + 1) {1'b0}}, dist_im};
          if (metric > CAP) metric = CAP;
          bps_metric_s3[(phase*SYMS+sym)*METRIC_W+:METRIC_W] <= metric[METRIC_W-1:0];
        end
      end
    end
  end

  // Word sums
  always @(posedge clk) begin
    if (valid_s3) begin
      for (phase = 0; phase < PHASES; phase = phase + 1) begin : word
        reg [WORD_W-1:0] sum;
        sum = {WORD_W{1'b0}};
        for (sym = 0; sym < SYMS; sym = sym + 1) begin
          sum = sum + {{(WORD_W - METRIC_W) {1'b0}}, bps_metric_s3[(phase*SYMS+sym)*METRIC_W+:METRIC_W]};
        end
        word_sum_s4[phase*WORD_W+:WORD_W] <= sum;
      end
    end
  end

endmodule
