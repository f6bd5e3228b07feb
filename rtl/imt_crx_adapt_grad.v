// Adaptation gradient of one tap

module imt_crx_adapt_grad (
    input  wire        clk,
    input  wire        grad_en,
    input  wire [95:0] grad_err_u1,
    input  wire [63:0] grad_samples_u1,
    input  wire [ 3:0] grad_mu_u3,
    input  wire [14:0] grad_half_u3,
    input  wire        grad_zero_u3,
    output reg  [47:0] grad_scaled_u4
);

  `include "imt_crx_params.vh"
  `include "imt_crx_adapt.vh"

  localparam integer LANES = CRX_GRAD_LANES;
  localparam integer ERR_W = CRX_ADAPT_ERR_W;
  localparam integer ADC_W = CRX_ADC_W;
  localparam integer PROD_W = CRX_ADAPT_PROD_W;
  localparam integer GRAD_W = CRX_ADAPT_GRAD_W;
  localparam integer WIDE_W = GRAD_W + CRX_ADAPT_GAIN_SHIFT;
  localparam integer BIAS_W = WIDE_W + 1;
  localparam integer ACC_W = CRX_ACC_W;
  localparam integer MU_W = CRX_ADAPT_MU_W;
  localparam integer HALF_W = 15;
  localparam signed [BIAS_W-1:0] ACC_MAX = CRX_ADAPT_ACC_MAX[BIAS_W-1:0];

  // Scale by 2^(6 - mu) with rounding half away from zero and clamp
  // The half of the rounding, 2^(mu - 1) or 0 for mu = 0, comes precomputed from a register.
  function automatic signed [ACC_W-1:0] scale;
    input signed [GRAD_W-1:0] grad;
    input [MU_W-1:0] mu;
    input [HALF_W-1:0] half;
    reg signed [BIAS_W-1:0] wide;
    reg signed [BIAS_W-1:0] bias;
    reg signed [BIAS_W-1:0] shifted;
    begin
      wide = {{(BIAS_W - GRAD_W) {grad[GRAD_W-1]}}, grad} <<< CRX_ADAPT_GAIN_SHIFT;
      bias    = {{(BIAS_W - HALF_W) {1'b0}}, half} - {{(BIAS_W - 1) {1'b0}}, grad[GRAD_W-1] && (|half)};
      shifted = (wide + bias) >>> mu;
      if (shifted > ACC_MAX) scale = ACC_MAX[ACC_W-1:0];
      else if (shifted < -ACC_MAX) scale = -ACC_MAX[ACC_W-1:0];
      else scale = shifted[ACC_W-1:0];
    end
  endfunction

  // Sign-extend a product to the gradient width
  function automatic signed [GRAD_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(GRAD_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // Stage 2: the four real products of each lane
  // The products are registered before any sum so that the multiplier has the cycle to itself.
  reg signed [PROD_W-1:0] ii_u2[0:LANES-1];
  reg signed [PROD_W-1:0] qq_u2[0:LANES-1];
  reg signed [PROD_W-1:0] qi_u2[0:LANES-1];
  reg signed [PROD_W-1:0] iq_u2[0:LANES-1];

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire signed [ERR_W-1:0] e_i = grad_err_u1[g*2*ERR_W+:ERR_W];
      wire signed [ERR_W-1:0] e_q = grad_err_u1[g*2*ERR_W+ERR_W+:ERR_W];
      wire signed [ADC_W-1:0] x_i = grad_samples_u1[g*2*ADC_W+:ADC_W];
      wire signed [ADC_W-1:0] x_q = grad_samples_u1[g*2*ADC_W+ADC_W+:ADC_W];

      always @(posedge clk) begin
        if (grad_en) begin
          ii_u2[g] <= e_i * x_i;
          qq_u2[g] <= e_q * x_q;
          qi_u2[g] <= e_q * x_i;
          iq_u2[g] <= e_i * x_q;
        end
      end
    end
  endgenerate

  // Stage 3: error times conjugate sample, summed over the lanes
  reg signed [GRAD_W-1:0] grad_i_u3;
  reg signed [GRAD_W-1:0] grad_q_u3;

  always @(posedge clk) begin
    if (grad_en) begin
      grad_i_u3 <= widen(
          ii_u2[0]
      ) + widen(
          qq_u2[0]
      ) + widen(
          ii_u2[1]
      ) + widen(
          qq_u2[1]
      ) + widen(
          ii_u2[2]
      ) + widen(
          qq_u2[2]
      ) + widen(
          ii_u2[3]
      ) + widen(
          qq_u2[3]
      );
      grad_q_u3 <= widen(
          qi_u2[0]
      ) - widen(
          iq_u2[0]
      ) + widen(
          qi_u2[1]
      ) - widen(
          iq_u2[1]
      ) + widen(
          qi_u2[2]
      ) - widen(
          iq_u2[2]
      ) + widen(
          qi_u2[3]
      ) - widen(
          iq_u2[3]
      );
    end
  end

  // Stage 4: step scaling, or nothing for a frozen word
  always @(posedge clk) begin
    if (grad_en) begin
      if (grad_zero_u3) begin
        grad_scaled_u4 <= {2 * ACC_W{1'b0}};
      end else begin
        grad_scaled_u4 <= {
          scale(grad_q_u3, grad_mu_u3, grad_half_u3), scale(grad_i_u3, grad_mu_u3, grad_half_u3)
        };
      end
    end
  end

endmodule
