// Framer marker distance search

module imt_rx_framer_search (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srch_valid_s1,
    input  wire [222:0] srch_window_s1,
    input  wire [ 63:0] srch_align_s1,
    input  wire [  5:0] srch_threshold_s1,
    input  wire         srch_first_s2,
    output reg          srch_valid_s3,
    output reg  [159:0] srch_match_s3
);

  `include "imt_params.vh"

  localparam integer OFFSETS = IMT_BUS_LANES;
  localparam integer HALF_W = IMT_ALIGN_W / 2;
  localparam integer PART_W = 6;
  localparam integer DIST_W = 7;
  localparam integer TAIL_W = IMT_ALIGN_W - 1;

  integer                      offset;
  integer                      bit_index;

  reg     [OFFSETS*PART_W-1:0] srch_lo_comb;
  reg     [OFFSETS*PART_W-1:0] srch_hi_comb;
  reg     [OFFSETS*PART_W-1:0] srch_lo_s2;
  reg     [OFFSETS*PART_W-1:0] srch_hi_s2;
  reg     [  IMT_THRESH_W-1:0] srch_threshold_s2;
  reg                          srch_valid_s2;
  reg     [       OFFSETS-1:0] srch_match_comb;
  reg     [   IMT_ALIGN_W-1:0] diff;
  reg     [        PART_W-1:0] count_lo;
  reg     [        PART_W-1:0] count_hi;
  reg     [        DIST_W-1:0] distance;

  // Count differing bits per half word
  always @(*) begin
    srch_lo_comb = {OFFSETS * PART_W{1'b0}};
    srch_hi_comb = {OFFSETS * PART_W{1'b0}};
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      diff = srch_window_s1[offset+:IMT_ALIGN_W] ^ srch_align_s1;
      count_lo = {PART_W{1'b0}};
      count_hi = {PART_W{1'b0}};
      for (bit_index = 0; bit_index < HALF_W; bit_index = bit_index + 1) begin
        count_lo = count_lo + {{PART_W - 1{1'b0}}, diff[bit_index]};
        count_hi = count_hi + {{PART_W - 1{1'b0}}, diff[HALF_W+bit_index]};
      end
      srch_lo_comb[offset*PART_W+:PART_W] = count_lo;
      srch_hi_comb[offset*PART_W+:PART_W] = count_hi;
    end
  end

  always @(posedge clk) begin
    srch_lo_s2        <= srch_lo_comb;
    srch_hi_s2        <= srch_hi_comb;
    srch_threshold_s2 <= srch_threshold_s1;
  end

  // Compare the distance with the threshold
  always @(*) begin
    srch_match_comb = {OFFSETS{1'b0}};
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      distance = {1'b0, srch_lo_s2[offset*PART_W +: PART_W]}
           + {1'b0, srch_hi_s2[offset*PART_W +: PART_W]};
      srch_match_comb[offset] = distance <= {1'b0, srch_threshold_s2};
    end

    // Drop positions before the first stream bit
    if (srch_first_s2) begin
      srch_match_comb[TAIL_W-1:0] = {TAIL_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    srch_match_s3 <= srch_match_comb;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_s2 <= 1'b0;
      srch_valid_s3 <= 1'b0;
    end else begin
      srch_valid_s2 <= srch_valid_s1;
      srch_valid_s3 <= srch_valid_s2;
    end
  end

endmodule
