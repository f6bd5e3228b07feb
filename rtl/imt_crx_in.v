// Receiver input unit

module imt_crx_in (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  15:0] cfg_los_thresh,
    input  wire [   6:0] cfg_sat_limit,
    input  wire          crx_in_valid,
    input  wire [ 671:0] crx_in_x,
    input  wire [ 671:0] crx_in_y,
    output reg           in_valid,
    output reg  [  15:0] in_tag,
    output reg  [ 799:0] in_x_ext,
    output reg  [ 799:0] in_y_ext,
    output wire [   1:0] in_flags,
    output reg  [   6:0] in_sat_count,
    output wire [1151:0] in_grad_samples
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam integer ADC_W = CRX_ADC_W;
  localparam integer SAMPLE_W = CRX_SAMPLE_W;
  localparam integer BOTH = 2 * CRX_SAMPLES;
  localparam integer GROUP = CRX_IN_GROUP;
  localparam integer GROUPS = CRX_IN_GROUPS;
  localparam integer SQ_W = CRX_IN_SQ_W;
  localparam integer GSUM_W = CRX_IN_GROUP_SUM_W;
  localparam integer GCNT_W = CRX_IN_GROUP_CNT_W;
  localparam integer SUM_W = CRX_IN_SUM_W;
  localparam integer HIST_W = CRX_HIST * SAMPLE_W;
  localparam integer TREE_LEVELS = 4;
  localparam integer TREE = 1 << TREE_LEVELS;
  localparam [ADC_W-1:0] ADC_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam [ADC_W-1:0] ADC_POS_MAX = CRX_ADC_MAX[ADC_W-1:0];
  localparam [ADC_W-1:0] ADC_NEG_MAX = ADC_MIN + 1'b1;

  integer                  sample;
  integer                  group;
  integer                  node;
  integer                  level;

  // Input register
  reg                      in_valid_i1;
  reg     [CRX_WORD_W-1:0] in_x_i1;
  reg     [CRX_WORD_W-1:0] in_y_i1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i1 <= 1'b0;
    end else begin
      in_valid_i1 <= crx_in_valid;
    end
  end

  always @(posedge clk) begin
    if (crx_in_valid) begin
      in_x_i1 <= crx_in_x;
      in_y_i1 <= crx_in_y;
    end
  end

  // Clip, mark saturated samples and square
  reg        [ 2*CRX_WORD_W-1:0] both_i1;
  reg        [ 2*CRX_WORD_W-1:0] clip_i2_d;
  reg        [         BOTH-1:0] sat_i2_d;
  reg        [    BOTH*SQ_W-1:0] square_i2_d;
  reg        [        ADC_W-1:0] comp_i;
  reg        [        ADC_W-1:0] comp_q;
  reg signed [        ADC_W-1:0] clip_i;
  reg signed [        ADC_W-1:0] clip_q;
  reg        [GROUPS*GSUM_W-1:0] group_sum_i2_d;
  reg        [GROUPS*GCNT_W-1:0] group_cnt_i2_d;
  reg        [       GSUM_W-1:0] pair_sum_a;
  reg        [       GSUM_W-1:0] pair_sum_b;
  reg        [       GSUM_W-1:0] pair_sum_c;

  always @(*) begin
    both_i1 = {in_y_i1, in_x_i1};
    for (sample = 0; sample < BOTH; sample = sample + 1) begin
      comp_i = both_i1[sample*SAMPLE_W+:ADC_W];
      comp_q = both_i1[sample*SAMPLE_W+ADC_W+:ADC_W];
      clip_i = (comp_i == ADC_MIN) ? ADC_NEG_MAX : comp_i;
      clip_q = (comp_q == ADC_MIN) ? ADC_NEG_MAX : comp_q;
      clip_i2_d[sample*SAMPLE_W+:SAMPLE_W] = {clip_q, clip_i};
      sat_i2_d[sample] = (clip_i == ADC_POS_MAX) || (clip_i == ADC_NEG_MAX) ||
          (clip_q == ADC_POS_MAX) || (clip_q == ADC_NEG_MAX);
      square_i2_d[sample*SQ_W+:SQ_W] = clip_i * clip_i + clip_q * clip_q;
    end

    // Sum squares and saturated samples in groups of six
    for (group = 0; group < GROUPS; group = group + 1) begin
      pair_sum_a = {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group)*SQ_W+:SQ_W]} +
          {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group+1)*SQ_W+:SQ_W]};
      pair_sum_b = {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group+2)*SQ_W+:SQ_W]} +
          {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group+3)*SQ_W+:SQ_W]};
      pair_sum_c = {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group+4)*SQ_W+:SQ_W]} +
          {{(GSUM_W - SQ_W) {1'b0}}, square_i2_d[(GROUP*group+5)*SQ_W+:SQ_W]};
      group_sum_i2_d[group*GSUM_W+:GSUM_W] = (pair_sum_a + pair_sum_b) + pair_sum_c;
      group_cnt_i2_d[group*GCNT_W+:GCNT_W] =
          ({2'b00, sat_i2_d[GROUP*group]} + {2'b00, sat_i2_d[GROUP*group+1]}) +
          ({2'b00, sat_i2_d[GROUP*group+2]} + {2'b00, sat_i2_d[GROUP*group+3]}) +
          ({2'b00, sat_i2_d[GROUP*group+4]} + {2'b00, sat_i2_d[GROUP*group+5]});
    end
  end

  // Stage two
  reg                     in_valid_i2;
  reg [ 2*CRX_WORD_W-1:0] in_clip_i2;
  reg [GROUPS*GSUM_W-1:0] in_group_sum_i2;
  reg [GROUPS*GCNT_W-1:0] in_group_cnt_i2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i2 <= 1'b0;
    end else begin
      in_valid_i2 <= in_valid_i1;
    end
  end

  always @(posedge clk) begin
    if (in_valid_i1) begin
      in_clip_i2      <= clip_i2_d;
      in_group_sum_i2 <= group_sum_i2_d;
      in_group_cnt_i2 <= group_cnt_i2_d;
    end
  end

  // Add the group results in a balanced tree
  reg [        TREE*SUM_W-1:0] sum_tree;
  reg [TREE*CRX_SAT_CNT_W-1:0] cnt_tree;
  // The power keeps the bits above the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg [             SUM_W-1:0] word_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [     CRX_SAT_CNT_W-1:0] word_cnt;

  always @(*) begin
    sum_tree = {(TREE * SUM_W) {1'b0}};
    cnt_tree = {(TREE * CRX_SAT_CNT_W) {1'b0}};
    for (node = 0; node < GROUPS; node = node + 1) begin
      sum_tree[node*SUM_W+:SUM_W] = {
        {(SUM_W - GSUM_W) {1'b0}}, in_group_sum_i2[node*GSUM_W+:GSUM_W]
      };
      cnt_tree[node*CRX_SAT_CNT_W+:CRX_SAT_CNT_W] = {
        {(CRX_SAT_CNT_W - GCNT_W) {1'b0}}, in_group_cnt_i2[node*GCNT_W+:GCNT_W]
      };
    end
    for (level = 1; level <= TREE_LEVELS; level = level + 1) begin
      for (node = 0; node < (TREE >> level); node = node + 1) begin
        sum_tree[node*SUM_W+:SUM_W] = sum_tree[(2*node)*SUM_W+:SUM_W] +
            sum_tree[(2*node+1)*SUM_W+:SUM_W];
        cnt_tree[node*CRX_SAT_CNT_W+:CRX_SAT_CNT_W] =
            cnt_tree[(2*node)*CRX_SAT_CNT_W+:CRX_SAT_CNT_W] +
            cnt_tree[(2*node+1)*CRX_SAT_CNT_W+:CRX_SAT_CNT_W];
      end
    end
    word_sum = sum_tree[SUM_W-1:0];
    word_cnt = cnt_tree[CRX_SAT_CNT_W-1:0];
  end

  // Output stage
  reg [  CRX_TAG_W-1:0] in_count_q;
  reg [CRX_POWER_W-1:0] in_power_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid     <= 1'b0;
      in_tag       <= {CRX_TAG_W{1'b0}};
      in_count_q   <= {CRX_TAG_W{1'b0}};
      in_x_ext     <= {CRX_EXT_W{1'b0}};
      in_y_ext     <= {CRX_EXT_W{1'b0}};
      in_sat_count <= {CRX_SAT_CNT_W{1'b0}};
      in_power_q   <= {CRX_POWER_W{1'b0}};
    end else begin
      in_valid <= in_valid_i2;
      if (in_valid_i2) begin
        in_tag       <= in_count_q;
        in_count_q   <= in_count_q + 1'b1;
        in_x_ext     <= {in_clip_i2[CRX_WORD_W-1:0], in_x_ext[CRX_EXT_W-1-:HIST_W]};
        in_y_ext     <= {in_clip_i2[2*CRX_WORD_W-1:CRX_WORD_W], in_y_ext[CRX_EXT_W-1-:HIST_W]};
        in_sat_count <= word_cnt;
        in_power_q   <= word_sum[CRX_IN_POWER_SHIFT+:CRX_POWER_W];
      end
    end
  end

  // Compare after the output register, so the word that follows a commit edge already
  // sees the new settings
  assign in_flags[CRX_WFLAG_LOS] = in_power_q < cfg_los_thresh;
  assign in_flags[CRX_WFLAG_SAT] = in_sat_count > cfg_sat_limit;

  // Gradient lanes
  genvar lane;
  genvar tap;

  generate
    for (lane = 0; lane < CRX_GRAD_LANES; lane = lane + 1) begin : g_grad_lane
      localparam integer SYMBOL = (lane == 0) ? CRX_GRAD_LANE_0 :
          (lane == 1) ? CRX_GRAD_LANE_1 : (lane == 2) ? CRX_GRAD_LANE_2 : CRX_GRAD_LANE_3;
      for (tap = 0; tap < CRX_TAPS; tap = tap + 1) begin : g_tap
        localparam integer SOURCE = 2 * SYMBOL + CRX_HIST - tap;
        assign in_grad_samples[(2*CRX_TAPS*lane+tap)*SAMPLE_W+:SAMPLE_W] =
            in_x_ext[SOURCE*SAMPLE_W+:SAMPLE_W];
        assign in_grad_samples[(2*CRX_TAPS*lane+CRX_TAPS+tap)*SAMPLE_W+:SAMPLE_W] =
            in_y_ext[SOURCE*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

endmodule
