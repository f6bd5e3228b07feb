// Adaptation error of one gradient lane

module imt_crx_adapt_err (
    input  wire        clk,
    input  wire        err_en_s1,
    input  wire        err_en_s2,
    input  wire        err_en_s3,
    input  wire        err_en_s4,
    input  wire [19:0] err_y_s1,
    input  wire [19:0] err_b_s1,
    input  wire [ 9:0] err_phase_s1,
    input  wire [ 6:0] err_u_s1,
    input  wire [ 1:0] err_quad_s1,
    input  wire        err_pilot_sel_s1,
    input  wire [ 1:0] err_pilot_s1,
    input  wire [15:0] err_radius_s1,
    input  wire [ 2:0] err_mode_s1,
    output reg  [23:0] err_out_s5
);

  `include "imt_crx_params.vh"
  `include "imt_crx_adapt.vh"
  `include "imt_crx_adapt_cos.vh"

  localparam integer SYM_W = CRX_SYM_W;
  localparam integer ERR_W = CRX_ADAPT_ERR_W;
  localparam integer DIFF_W = CRX_ADAPT_DIFF_W;
  localparam integer POW_W = CRX_ADAPT_POW_W;
  localparam integer CMA_W = POW_W + 1;
  localparam integer CMA_PROD_W = SYM_W + CMA_W;
  localparam integer COS_W = CRX_ADAPT_COS_W;
  localparam integer ROT_PROD_W = DIFF_W + COS_W;
  localparam integer ROT_SUM_W = ROT_PROD_W + 1;
  localparam integer MODE_CMA = 0;
  localparam integer MODE_DD = 1;
  localparam integer LOW_W = 11;
  localparam integer LOW_PROD_W = SYM_W + LOW_W + 1;
  localparam integer HIGH_PROD_W = SYM_W + CMA_W - LOW_W;
  localparam integer COS_LOW_W = 6;
  localparam integer ROT_LOW_PROD_W = DIFF_W + COS_LOW_W + 1;
  localparam integer ROT_HIGH_PROD_W = DIFF_W + COS_W - COS_LOW_W + 1;
  localparam integer CMA_OUT_W = CMA_PROD_W - CRX_ADAPT_CMA_SHIFT;
  localparam signed [SYM_W-1:0] LEVEL_1 = CRX_LVL[SYM_W-1:0];
  localparam signed [SYM_W-1:0] LEVEL_2 = LEVEL_1 * 2;
  localparam signed [SYM_W-1:0] LEVEL_3 = LEVEL_1 * 3;
  localparam signed [ERR_W-1:0] ERR_MAX = CRX_ADAPT_ERR_MAX[ERR_W-1:0];
  localparam signed [CMA_OUT_W-1:0] CMA_MAX = CRX_ADAPT_ERR_MAX[CMA_OUT_W-1:0];
  localparam signed [CMA_PROD_W-1:0] CMA_HALF = 1 <<< (CRX_ADAPT_CMA_SHIFT - 1);
  localparam signed [ROT_SUM_W-1:0] ROT_HALF = 1 <<< (CRX_ADAPT_ROT_SHIFT - 1);

  // Decide one dimension
  function automatic signed [SYM_W-1:0] decide;
    input signed [SYM_W-1:0] value;
    begin
      if (value >= LEVEL_2) decide = LEVEL_3;
      else if (value >= 0) decide = LEVEL_1;
      else if (value >= -LEVEL_2) decide = -LEVEL_1;
      else decide = -LEVEL_3;
    end
  endfunction

  // Read one cosine table entry
  function automatic [COS_W-1:0] cos_entry;
    input [8:0] index;
    begin
      cos_entry = CRX_ADAPT_COS[index*COS_W+:COS_W];
    end
  endfunction

  // Add the partial products of the CMA error
  function automatic signed [CMA_PROD_W-1:0] join_cma;
    input signed [HIGH_PROD_W-1:0] high;
    input signed [LOW_PROD_W-1:0] low;
    begin
      join_cma = {high, {LOW_W{1'b0}}} + {{(CMA_PROD_W - LOW_PROD_W) {low[LOW_PROD_W-1]}}, low};
    end
  endfunction

  // Add the partial products of one rotation product
  function automatic signed [ROT_SUM_W-1:0] join_rot;
    input signed [ROT_HIGH_PROD_W-1:0] high;
    input signed [ROT_LOW_PROD_W-1:0] low;
    reg signed [ROT_SUM_W-1:0] wide_high;
    begin
      wide_high = {{(ROT_SUM_W - ROT_HIGH_PROD_W) {high[ROT_HIGH_PROD_W-1]}}, high};
      join_rot  = (wide_high <<< COS_LOW_W) + {{(ROT_SUM_W - ROT_LOW_PROD_W) {low[ROT_LOW_PROD_W-1]}}, low};
    end
  endfunction

  // Round half away from zero and clamp to the error range
  function automatic signed [ERR_W-1:0] round_cma;
    input signed [CMA_PROD_W-1:0] value;
    // The rounding shift drops the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [CMA_PROD_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ CMA_OUT_W-1:0] shifted;
    begin
      biased  = value + CMA_HALF - {{(CMA_PROD_W - 1) {1'b0}}, value[CMA_PROD_W-1]};
      shifted = biased[CMA_PROD_W-1:CRX_ADAPT_CMA_SHIFT];
      if (shifted > CMA_MAX) round_cma = ERR_MAX;
      else if (shifted < -CMA_MAX) round_cma = -ERR_MAX;
      else round_cma = shifted[ERR_W-1:0];
    end
  endfunction

  // Round half away from zero after the fine rotation
  // The rotated error stays within -860..860, so it needs no clamp.
  function automatic signed [ERR_W-1:0] round_rot;
    input signed [ROT_SUM_W-1:0] value;
    // The rounding shift drops the low bits, and the high bits only repeat the sign
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ROT_SUM_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased    = value + ROT_HALF - {{(ROT_SUM_W - 1) {1'b0}}, value[ROT_SUM_W-1]};
      round_rot = biased[CRX_ADAPT_ROT_SHIFT+:ERR_W];
    end
  endfunction

  // Derotate by the tracked quadrant and subtract from the reference
  wire signed [SYM_W-1:0] b_i = err_b_s1[SYM_W-1:0];
  wire signed [SYM_W-1:0] b_q = err_b_s1[2*SYM_W-1:SYM_W];
  wire signed [SYM_W-1:0] y_i = err_y_s1[SYM_W-1:0];
  wire signed [SYM_W-1:0] y_q = err_y_s1[2*SYM_W-1:SYM_W];
  reg signed  [SYM_W-1:0] r_i;
  reg signed  [SYM_W-1:0] r_q;
  reg signed  [SYM_W-1:0] d_i;
  reg signed  [SYM_W-1:0] d_q;

  always @(*) begin
    case (err_quad_s1)
      2'd0: begin
        r_i = b_i;
        r_q = b_q;
      end
      2'd1: begin
        r_i = b_q;
        r_q = -b_i;
      end
      2'd2: begin
        r_i = -b_i;
        r_q = -b_q;
      end
      default: begin
        r_i = -b_q;
        r_q = b_i;
      end
    endcase

    if (err_pilot_sel_s1) begin
      d_i = err_pilot_s1[0] ? -LEVEL_3 : LEVEL_3;
      d_q = err_pilot_s1[1] ? -LEVEL_3 : LEVEL_3;
    end else begin
      d_i = decide(r_i);
      d_q = decide(r_q);
    end
  end

  // Square both components
  wire signed [2*SYM_W-1:0] sq_i = y_i * y_i;
  wire signed [2*SYM_W-1:0] sq_q = y_q * y_q;

  // Stage 2: power, difference and total phase
  reg         [  POW_W-1:0] pow_s2;
  reg signed  [  SYM_W-1:0] y_i_s2;
  reg signed  [  SYM_W-1:0] y_q_s2;
  reg         [       15:0] radius_s2;
  reg signed  [ DIFF_W-1:0] delta_i_s2;
  reg signed  [ DIFF_W-1:0] delta_q_s2;
  reg         [        9:0] theta_s2;
  reg         [        2:0] mode_s2;

  always @(posedge clk) begin
    if (err_en_s1) begin
      pow_s2     <= $unsigned(sq_i) + $unsigned(sq_q);
      y_i_s2     <= y_i;
      y_q_s2     <= y_q;
      radius_s2  <= err_radius_s1;
      delta_i_s2 <= {d_i[SYM_W-1], d_i} - {r_i[SYM_W-1], r_i};
      delta_q_s2 <= {d_q[SYM_W-1], d_q} - {r_q[SYM_W-1], r_q};
      theta_s2   <= err_phase_s1 + {err_u_s1, 3'b000} + {err_quad_s1, 8'd0};
      mode_s2    <= err_mode_s1;
    end
  end

  // Stage 3: radius error and table lookup
  reg signed [ CMA_W-1:0] diff_s3;
  reg signed [ SYM_W-1:0] y_i_s3;
  reg signed [ SYM_W-1:0] y_q_s3;
  reg signed [DIFF_W-1:0] delta_i_s3;
  reg signed [DIFF_W-1:0] delta_q_s3;
  reg        [ COS_W-1:0] cos_s3;
  reg        [ COS_W-1:0] sin_s3;
  reg        [       1:0] turn_s3;
  reg        [       2:0] mode_s3;

  always @(posedge clk) begin
    if (err_en_s2) begin
      diff_s3    <= $signed({5'd0, radius_s2}) - $signed({1'b0, pow_s2});
      y_i_s3     <= y_i_s2;
      y_q_s3     <= y_q_s2;
      delta_i_s3 <= delta_i_s2;
      delta_q_s3 <= delta_q_s2;
      cos_s3     <= cos_entry({1'b0, theta_s2[7:0]});
      sin_s3     <= cos_entry(9'd256 - {1'b0, theta_s2[7:0]});
      turn_s3    <= theta_s2[9:8];
      mode_s3    <= mode_s2;
    end
  end

  // Stage 4: products, the CMA product as two partial products
  reg signed  [     LOW_PROD_W-1:0] cma_i_low_s4;
  reg signed  [     LOW_PROD_W-1:0] cma_q_low_s4;
  reg signed  [    HIGH_PROD_W-1:0] cma_i_high_s4;
  reg signed  [    HIGH_PROD_W-1:0] cma_q_high_s4;
  reg signed  [ ROT_LOW_PROD_W-1:0] ic_low_s4;
  reg signed  [ ROT_LOW_PROD_W-1:0] qs_low_s4;
  reg signed  [ ROT_LOW_PROD_W-1:0] is_low_s4;
  reg signed  [ ROT_LOW_PROD_W-1:0] qc_low_s4;
  reg signed  [ROT_HIGH_PROD_W-1:0] ic_high_s4;
  reg signed  [ROT_HIGH_PROD_W-1:0] qs_high_s4;
  reg signed  [ROT_HIGH_PROD_W-1:0] is_high_s4;
  reg signed  [ROT_HIGH_PROD_W-1:0] qc_high_s4;
  reg         [                1:0] turn_s4;
  reg         [                2:0] mode_s4;

  wire signed [            LOW_W:0] diff_low = {1'b0, diff_s3[LOW_W-1:0]};
  wire signed [    CMA_W-LOW_W-1:0] diff_high = diff_s3[CMA_W-1:LOW_W];
  wire signed [        COS_LOW_W:0] cos_low = {1'b0, cos_s3[COS_LOW_W-1:0]};
  wire signed [        COS_LOW_W:0] sin_low = {1'b0, sin_s3[COS_LOW_W-1:0]};
  wire signed [  COS_W-COS_LOW_W:0] cos_high = {1'b0, cos_s3[COS_W-1:COS_LOW_W]};
  wire signed [  COS_W-COS_LOW_W:0] sin_high = {1'b0, sin_s3[COS_W-1:COS_LOW_W]};

  always @(posedge clk) begin
    if (err_en_s3) begin
      cma_i_low_s4  <= y_i_s3 * diff_low;
      cma_q_low_s4  <= y_q_s3 * diff_low;
      cma_i_high_s4 <= y_i_s3 * diff_high;
      cma_q_high_s4 <= y_q_s3 * diff_high;
      ic_low_s4     <= delta_i_s3 * cos_low;
      qs_low_s4     <= delta_q_s3 * sin_low;
      is_low_s4     <= delta_i_s3 * sin_low;
      qc_low_s4     <= delta_q_s3 * cos_low;
      ic_high_s4    <= delta_i_s3 * cos_high;
      qs_high_s4    <= delta_q_s3 * sin_high;
      is_high_s4    <= delta_i_s3 * sin_high;
      qc_high_s4    <= delta_q_s3 * cos_high;
      turn_s4       <= turn_s3;
      mode_s4       <= mode_s3;
    end
  end

  // Stage 5: CMA product and rotation sums
  reg signed [CMA_PROD_W-1:0] cma_i_s5;
  reg signed [CMA_PROD_W-1:0] cma_q_s5;
  reg signed [ ROT_SUM_W-1:0] rot_i_s5;
  reg signed [ ROT_SUM_W-1:0] rot_q_s5;
  reg        [           1:0] turn_s5;
  reg        [           2:0] mode_s5;

  always @(posedge clk) begin
    if (err_en_s4) begin
      cma_i_s5 <= join_cma(cma_i_high_s4, cma_i_low_s4);
      cma_q_s5 <= join_cma(cma_q_high_s4, cma_q_low_s4);
      rot_i_s5 <= join_rot(ic_high_s4, ic_low_s4) - join_rot(qs_high_s4, qs_low_s4);
      rot_q_s5 <= join_rot(is_high_s4, is_low_s4) + join_rot(qc_high_s4, qc_low_s4);
      turn_s5  <= turn_s4;
      mode_s5  <= mode_s4;
    end
  end

  // Round the rotation and turn it by the quadrant
  wire signed [ERR_W-1:0] fine_i = round_rot(rot_i_s5);
  wire signed [ERR_W-1:0] fine_q = round_rot(rot_q_s5);
  reg signed  [ERR_W-1:0] dd_e_i;
  reg signed  [ERR_W-1:0] dd_e_q;

  always @(*) begin
    case (turn_s5)
      2'd0: begin
        dd_e_i = fine_i;
        dd_e_q = fine_q;
      end
      2'd1: begin
        dd_e_i = -fine_q;
        dd_e_q = fine_i;
      end
      2'd2: begin
        dd_e_i = -fine_i;
        dd_e_q = -fine_q;
      end
      default: begin
        dd_e_i = fine_q;
        dd_e_q = -fine_i;
      end
    endcase
  end

  // Select the error of the word's mode
  always @(*) begin
    err_out_s5 = {ERR_W * 2{1'b0}};
    if (mode_s5[MODE_CMA]) err_out_s5 = {round_cma(cma_q_s5), round_cma(cma_i_s5)};
    if (mode_s5[MODE_DD]) err_out_s5 = {dd_e_q, dd_e_i};
  end

endmodule
