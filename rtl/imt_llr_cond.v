// LLR conditioner

module imt_llr_cond (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frm_valid,
    input  wire [799:0] frm_llr,
    input  wire [  7:0] frm_erase,
    input  wire         frm_sob,
    input  wire [  7:0] frm_sob_lane,
    input  wire         frm_eob,
    input  wire [  7:0] frm_eob_lane,
    input  wire         frm_lock_lost,
    input  wire         frm_marker_miss,
    input  wire [  2:0] frm_epoch,
    input  wire [  4:0] cfg_gain,
    input  wire [  3:0] cfg_floor,
    input  wire [ 14:0] cfg_erase_limit,
    input  wire [159:0] cfg_mean_table,
    output reg          cnd_valid,
    output reg  [159:0] cnd_c_sign,
    output reg  [639:0] cnd_c_mag,
    output reg          cnd_sob,
    output reg  [  7:0] cnd_sob_lane,
    output reg          cnd_eob,
    output reg  [  7:0] cnd_eob_lane,
    output reg          cnd_blk_low_conf,
    output reg  [  4:0] cnd_blk_clip,
    output reg  [  4:0] cnd_blk_scale,
    output reg          cnd_blk_lock_lost,
    output reg          cnd_blk_marker_miss,
    output reg  [  2:0] cnd_blk_epoch
);

  `include "imt_params.vh"
  `include "imt_regmap.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer GROUPS = IMT_ERASE_GROUPS;
  localparam integer SPAN = IMT_ERASE_SPAN;
  localparam integer TABLE_W = IMT_MEAN_ENTRIES * 2 * IMT_PARAM_W;
  localparam integer PROD_W = IMT_CMAG_W + IMT_PARAM_W;
  localparam integer ROUND_SHIFT = 3;
  localparam integer GROUP_SUM_W = 9;
  localparam integer GROUP_CNT_W = 5;
  localparam integer WORD_SUM_W = 12;
  localparam integer WORD_CNT_W = 8;
  localparam [PROD_W-1:0] ROUND_HALF = 9'd4;
  localparam [IMT_MEAN_W-1:0] FIRST_ENTRY = 4'd15;
  localparam [PROD_W-ROUND_SHIFT-1:0] ROUNDED_MAX = 6'd15;
  localparam integer COLS = IMT_N;
  localparam integer COL_W = IMT_ROW_IDX_W;
  localparam integer HIGH_LANES = LANES - COLS;
  localparam integer PHASE_STEP = LANES % COLS;
  localparam integer COL_CNT_W = $clog2(IMT_ERASE_COL_DEPTH + 1);
  localparam integer FULL_CNT_W = $clog2(IMT_ERASE_COL_COUNT + 1);
  localparam [COL_CNT_W-1:0] COL_DEPTH = IMT_ERASE_COL_DEPTH[COL_CNT_W-1:0];
  localparam [FULL_CNT_W-1:0] COL_COUNT = IMT_ERASE_COL_COUNT[FULL_CNT_W-1:0];

  integer                          lane;
  integer                          group;

  // Requantize each lane with the gain of the block it belongs to
  reg     [       IMT_PARAM_W-1:0] cnd_gain_q;
  reg     [       IMT_PARAM_W-1:0] lane_gain;
  reg     [         IMT_LLR_W-1:0] raw;
  reg     [        IMT_CMAG_W-1:0] raw_mag;
  // The rounding shift drops the low product bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [            PROD_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [PROD_W-ROUND_SHIFT-1:0] rounded;
  reg     [  LANES*IMT_CMAG_W-1:0] cnd_mag_c1_d;
  reg     [             LANES-1:0] cnd_sign_c1_d;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw = frm_llr[lane*IMT_LLR_W+:IMT_LLR_W];
      if (!raw[IMT_LLR_W-1]) begin
        raw_mag = raw[IMT_CMAG_W-1:0];
      end else if (raw[IMT_CMAG_W-1:0] == {IMT_CMAG_W{1'b0}}) begin
        raw_mag = IMT_CMAG_MAX[IMT_CMAG_W-1:0];
      end else begin
        raw_mag = ~raw[IMT_CMAG_W-1:0] + 1'b1;
      end
      lane_gain = (frm_sob && lane >= frm_sob_lane) ? cfg_gain : cnd_gain_q;
      product = raw_mag * lane_gain + ROUND_HALF;
      rounded = product[PROD_W-1:ROUND_SHIFT];
      cnd_sign_c1_d[lane] = raw[IMT_LLR_W-1];
      if (frm_erase[lane/SPAN]) begin
        cnd_mag_c1_d[lane*IMT_CMAG_W+:IMT_CMAG_W] = {IMT_CMAG_W{1'b0}};
      end else if (rounded > ROUNDED_MAX) begin
        cnd_mag_c1_d[lane*IMT_CMAG_W+:IMT_CMAG_W] = IMT_CMAG_MAX[IMT_CMAG_W-1:0];
      end else begin
        cnd_mag_c1_d[lane*IMT_CMAG_W+:IMT_CMAG_W] = rounded[IMT_CMAG_W-1:0];
      end
    end
  end

  // Stage one
  reg [LANES*IMT_CMAG_W-1:0] cnd_mag_c1;
  reg [           LANES-1:0] cnd_sign_c1;
  reg [          GROUPS-1:0] cnd_erase_c1;
  reg                        cnd_valid_c1;
  reg                        cnd_sob_c1;
  reg [          LANE_W-1:0] cnd_sob_lane_c1;
  reg                        cnd_eob_c1;
  reg [          LANE_W-1:0] cnd_eob_lane_c1;
  reg                        cnd_lost_c1;
  reg                        cnd_miss_c1;
  reg [     IMT_EPOCH_W-1:0] cnd_epoch_c1;

  // Settings sampled in the block-start cycle
  reg [      IMT_MEAN_W-1:0] cnd_floor_next;
  reg [IMT_ERASED_CNT_W-1:0] cnd_limit_next;
  reg [         TABLE_W-1:0] cnd_table_next;
  reg [      IMT_MEAN_W-1:0] cnd_floor_q;
  reg [IMT_ERASED_CNT_W-1:0] cnd_limit_q;
  reg [         TABLE_W-1:0] cnd_table_q;

  always @(posedge clk) begin
    cnd_mag_c1   <= cnd_mag_c1_d;
    cnd_sign_c1  <= cnd_sign_c1_d;
    cnd_erase_c1 <= frm_erase;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_valid_c1    <= 1'b0;
      cnd_sob_c1      <= 1'b0;
      cnd_sob_lane_c1 <= {LANE_W{1'b0}};
      cnd_eob_c1      <= 1'b0;
      cnd_eob_lane_c1 <= {LANE_W{1'b0}};
      cnd_lost_c1     <= 1'b0;
      cnd_miss_c1     <= 1'b0;
      cnd_epoch_c1    <= {IMT_EPOCH_W{1'b0}};
      cnd_gain_q      <= IMT_GAIN_DEFAULT;
      cnd_floor_next  <= IMT_FLOOR_DEFAULT;
      cnd_limit_next  <= IMT_ERASE_LIM_DEFAULT;
      cnd_table_next  <= {TABLE_W{1'b0}};
    end else begin
      cnd_valid_c1    <= frm_valid;
      cnd_sob_c1      <= frm_valid && frm_sob;
      cnd_sob_lane_c1 <= frm_sob_lane;
      cnd_eob_c1      <= frm_valid && frm_eob;
      cnd_eob_lane_c1 <= frm_eob_lane;
      cnd_lost_c1     <= frm_lock_lost;
      cnd_miss_c1     <= frm_marker_miss;
      cnd_epoch_c1    <= frm_epoch;
      if (frm_valid && frm_sob) begin
        cnd_gain_q     <= cfg_gain;
        cnd_floor_next <= cfg_floor;
        cnd_limit_next <= cfg_erase_limit;
        cnd_table_next <= cfg_mean_table;
      end
    end
  end

  // Split each word between the block ending and the block starting in it
  reg             cnd_open_q;
  reg             open_next;
  reg             end_cut;
  reg [LANES-1:0] cnd_end_mask_d;
  reg [LANES-1:0] cnd_start_mask_d;
  reg [LANES-1:0] cnd_end_mask_c1;
  reg [LANES-1:0] cnd_start_mask_c1;

  always @(*) begin
    open_next = cnd_open_q;
    if (cnd_sob_c1) begin
      open_next = 1'b1;
    end else if (cnd_eob_c1) begin
      open_next = 1'b0;
    end
    end_cut = frm_valid && frm_eob;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cnd_end_mask_d[lane]   = open_next && (!end_cut || lane <= frm_eob_lane);
      cnd_start_mask_d[lane] = frm_valid && frm_sob && lane >= frm_sob_lane;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_end_mask_c1   <= {LANES{1'b0}};
      cnd_start_mask_c1 <= {LANES{1'b0}};
    end else begin
      cnd_end_mask_c1   <= cnd_end_mask_d;
      cnd_start_mask_c1 <= cnd_start_mask_d;
    end
  end

  // Track the column of lane 0 in the open block
  reg  [COL_W-1:0] cnd_phase_q;
  wire [COL_W-1:0] phase_start = ~cnd_sob_lane_c1[COL_W-1:0] + 1'b1;
  wire [COL_W-1:0] phase_end = cnd_eob_c1 ? ~cnd_eob_lane_c1[COL_W-1:0] : cnd_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_phase_q <= {COL_W{1'b0}};
    end else if (cnd_sob_c1) begin
      cnd_phase_q <= phase_start + PHASE_STEP[COL_W-1:0];
    end else if (cnd_valid_c1) begin
      cnd_phase_q <= cnd_phase_q + PHASE_STEP[COL_W-1:0];
    end
  end

  // Rotate the erased lanes of each part onto the block columns
  function [COLS-1:0] rotate_left;
    input [COLS-1:0] bits;
    input [COL_W-1:0] amount;
    integer level;
    begin
      rotate_left = bits;
      for (level = 0; level < COL_W; level = level + 1) begin
        if (amount[level]) begin
          rotate_left = (rotate_left << (1 << level)) | (rotate_left >> (COLS - (1 << level)));
        end
      end
    end
  endfunction

  reg  [LANES-1:0] erased_end;
  reg  [LANES-1:0] erased_start;
  wire [ COLS-1:0] hit_end_low_d;
  wire [ COLS-1:0] hit_end_high_d;
  wire [ COLS-1:0] hit_start_low_d;
  wire [ COLS-1:0] hit_start_high_d;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      erased_end[lane]   = cnd_erase_c1[lane/SPAN] && cnd_end_mask_c1[lane];
      erased_start[lane] = cnd_erase_c1[lane/SPAN] && cnd_start_mask_c1[lane];
    end
  end

  // Lanes 128 and up fall on the columns of lanes 0 to 31
  assign hit_end_low_d = rotate_left(erased_end[COLS-1:0], phase_end);
  assign hit_end_high_d = rotate_left(
      {{COLS - HIGH_LANES{1'b0}}, erased_end[LANES-1:COLS]}, phase_end
  );
  assign hit_start_low_d = rotate_left(erased_start[COLS-1:0], phase_start);
  assign hit_start_high_d = rotate_left(
      {{COLS - HIGH_LANES{1'b0}}, erased_start[LANES-1:COLS]}, phase_start
  );

  // Add the 20 lanes of a group in a balanced tree
  function [GROUP_SUM_W-1:0] tree_sum;
    input [SPAN*GROUP_SUM_W-1:0] terms;
    reg [SPAN*GROUP_SUM_W-1:0] level;
    integer count;
    integer pair;
    begin
      level = terms;
      for (count = SPAN; count > 1; count = (count + 1) >> 1) begin
        for (pair = 0; pair < (count + 1) >> 1; pair = pair + 1) begin
          if (2 * pair + 1 < count) begin
            level[pair*GROUP_SUM_W +: GROUP_SUM_W] = level[2*pair*GROUP_SUM_W +: GROUP_SUM_W]
                + level[(2*pair+1)*GROUP_SUM_W +: GROUP_SUM_W];
          end else begin
            level[pair*GROUP_SUM_W+:GROUP_SUM_W] = level[2*pair*GROUP_SUM_W+:GROUP_SUM_W];
          end
        end
      end
      tree_sum = level[0+:GROUP_SUM_W];
    end
  endfunction

  reg     [GROUPS*GROUP_SUM_W-1:0] cnd_sum_end_d;
  reg     [GROUPS*GROUP_SUM_W-1:0] cnd_sum_start_d;
  reg     [GROUPS*GROUP_CNT_W-1:0] cnd_cnt_end_d;
  reg     [GROUPS*GROUP_CNT_W-1:0] cnd_cnt_start_d;
  reg     [  SPAN*GROUP_SUM_W-1:0] terms_end;
  reg     [  SPAN*GROUP_SUM_W-1:0] terms_start;
  reg     [  SPAN*GROUP_SUM_W-1:0] lanes_end;
  reg     [  SPAN*GROUP_SUM_W-1:0] lanes_start;
  // Group counts never pass 20, so the upper bits of their trees are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       GROUP_SUM_W-1:0] group_cnt_end;
  reg     [       GROUP_SUM_W-1:0] group_cnt_start;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [        IMT_CMAG_W-1:0] mag;
  integer                          member;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < SPAN; member = member + 1) begin
        lane = group * SPAN + member;
        mag = cnd_mag_c1[lane*IMT_CMAG_W+:IMT_CMAG_W];
        terms_end[member*GROUP_SUM_W+:GROUP_SUM_W] = {
          5'd0, mag & {IMT_CMAG_W{cnd_end_mask_c1[lane]}}
        };
        terms_start[member*GROUP_SUM_W+:GROUP_SUM_W] = {
          5'd0, mag & {IMT_CMAG_W{cnd_start_mask_c1[lane]}}
        };
        lanes_end[member*GROUP_SUM_W+:GROUP_SUM_W] = {8'd0, cnd_end_mask_c1[lane]};
        lanes_start[member*GROUP_SUM_W+:GROUP_SUM_W] = {8'd0, cnd_start_mask_c1[lane]};
      end
      group_cnt_end = cnd_erase_c1[group] ? tree_sum(lanes_end) : {GROUP_SUM_W{1'b0}};
      group_cnt_start = cnd_erase_c1[group] ? tree_sum(lanes_start) : {GROUP_SUM_W{1'b0}};
      cnd_sum_end_d[group*GROUP_SUM_W+:GROUP_SUM_W] = tree_sum(terms_end);
      cnd_sum_start_d[group*GROUP_SUM_W+:GROUP_SUM_W] = tree_sum(terms_start);
      cnd_cnt_end_d[group*GROUP_CNT_W+:GROUP_CNT_W] = group_cnt_end[GROUP_CNT_W-1:0];
      cnd_cnt_start_d[group*GROUP_CNT_W+:GROUP_CNT_W] = group_cnt_start[GROUP_CNT_W-1:0];
    end
  end

  // Stage two
  reg [GROUPS*GROUP_SUM_W-1:0] cnd_sum_end_c2;
  reg [GROUPS*GROUP_SUM_W-1:0] cnd_sum_start_c2;
  reg [GROUPS*GROUP_CNT_W-1:0] cnd_cnt_end_c2;
  reg [GROUPS*GROUP_CNT_W-1:0] cnd_cnt_start_c2;
  reg [  LANES*IMT_CMAG_W-1:0] cnd_mag_c2;
  reg [             LANES-1:0] cnd_sign_c2;
  reg                          cnd_valid_c2;
  reg                          cnd_sob_c2;
  reg [            LANE_W-1:0] cnd_sob_lane_c2;
  reg                          cnd_eob_c2;
  reg [            LANE_W-1:0] cnd_eob_lane_c2;
  reg                          cnd_lost_c2;
  reg                          cnd_miss_c2;
  reg [       IMT_EPOCH_W-1:0] cnd_epoch_c2;

  always @(posedge clk) begin
    cnd_sum_end_c2   <= cnd_sum_end_d;
    cnd_sum_start_c2 <= cnd_sum_start_d;
    cnd_cnt_end_c2   <= cnd_cnt_end_d;
    cnd_cnt_start_c2 <= cnd_cnt_start_d;
    cnd_mag_c2       <= cnd_mag_c1;
    cnd_sign_c2      <= cnd_sign_c1;
  end

  reg [COLS-1:0] cnd_hit_end_low_c2;
  reg [COLS-1:0] cnd_hit_end_high_c2;
  reg [COLS-1:0] cnd_hit_start_low_c2;
  reg [COLS-1:0] cnd_hit_start_high_c2;

  always @(posedge clk) begin
    cnd_hit_end_low_c2    <= hit_end_low_d;
    cnd_hit_end_high_c2   <= hit_end_high_d;
    cnd_hit_start_low_c2  <= hit_start_low_d;
    cnd_hit_start_high_c2 <= hit_start_high_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_open_q      <= 1'b0;
      cnd_valid_c2    <= 1'b0;
      cnd_sob_c2      <= 1'b0;
      cnd_sob_lane_c2 <= {LANE_W{1'b0}};
      cnd_eob_c2      <= 1'b0;
      cnd_eob_lane_c2 <= {LANE_W{1'b0}};
      cnd_lost_c2     <= 1'b0;
      cnd_miss_c2     <= 1'b0;
      cnd_epoch_c2    <= {IMT_EPOCH_W{1'b0}};
    end else begin
      if (cnd_sob_c1) begin
        cnd_open_q <= 1'b1;
      end else if (cnd_eob_c1) begin
        cnd_open_q <= 1'b0;
      end
      cnd_valid_c2    <= cnd_valid_c1;
      cnd_sob_c2      <= cnd_sob_c1;
      cnd_sob_lane_c2 <= cnd_sob_lane_c1;
      cnd_eob_c2      <= cnd_eob_c1;
      cnd_eob_lane_c2 <= cnd_eob_lane_c1;
      cnd_lost_c2     <= cnd_lost_c1;
      cnd_miss_c2     <= cnd_miss_c1;
      cnd_epoch_c2    <= cnd_epoch_c1;
    end
  end

  // Add the group sums of the word
  reg [WORD_SUM_W-1:0] word_sum_end;
  reg [WORD_SUM_W-1:0] word_sum_start;
  reg [WORD_CNT_W-1:0] word_cnt_end;
  reg [WORD_CNT_W-1:0] word_cnt_start;

  always @(*) begin
    word_sum_end   = {WORD_SUM_W{1'b0}};
    word_sum_start = {WORD_SUM_W{1'b0}};
    word_cnt_end   = {WORD_CNT_W{1'b0}};
    word_cnt_start = {WORD_CNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      word_sum_end   = word_sum_end + {3'd0, cnd_sum_end_c2[group*GROUP_SUM_W+:GROUP_SUM_W]};
      word_sum_start = word_sum_start + {3'd0, cnd_sum_start_c2[group*GROUP_SUM_W+:GROUP_SUM_W]};
      word_cnt_end   = word_cnt_end + {3'd0, cnd_cnt_end_c2[group*GROUP_CNT_W+:GROUP_CNT_W]};
      word_cnt_start = word_cnt_start + {3'd0, cnd_cnt_start_c2[group*GROUP_CNT_W+:GROUP_CNT_W]};
    end
  end

  // Block totals, mean and table entry
  reg  [   IMT_MAG_SUM_W-1:0] cnd_sum_q;
  reg  [IMT_ERASED_CNT_W-1:0] cnd_erased_q;
  reg  [      IMT_MEAN_W-1:0] cnd_prev_mean_q;
  reg  [   IMT_MAG_SUM_W-1:0] block_sum;
  reg  [IMT_ERASED_CNT_W-1:0] block_erased;
  wire [      IMT_MEAN_W-1:0] block_mean = block_sum[IMT_MAG_SUM_W-1:IMT_BLOCK_POS_W];
  wire [   2*IMT_PARAM_W-1:0] entry = cnd_table_q[cnd_prev_mean_q*2*IMT_PARAM_W+:2*IMT_PARAM_W];

  always @(*) begin
    block_sum    = cnd_sum_q + {{IMT_MAG_SUM_W-WORD_SUM_W{1'b0}}, word_sum_end};
    block_erased = cnd_erased_q + {{IMT_ERASED_CNT_W-WORD_CNT_W{1'b0}}, word_cnt_end};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_sum_q       <= {IMT_MAG_SUM_W{1'b0}};
      cnd_erased_q    <= {IMT_ERASED_CNT_W{1'b0}};
      cnd_prev_mean_q <= FIRST_ENTRY;
      cnd_floor_q     <= IMT_FLOOR_DEFAULT;
      cnd_limit_q     <= IMT_ERASE_LIM_DEFAULT;
      cnd_table_q     <= {TABLE_W{1'b0}};
    end else begin
      if (cnd_sob_c2) begin
        cnd_sum_q    <= {{IMT_MAG_SUM_W-WORD_SUM_W{1'b0}}, word_sum_start};
        cnd_erased_q <= {{IMT_ERASED_CNT_W-WORD_CNT_W{1'b0}}, word_cnt_start};
        cnd_floor_q  <= cnd_floor_next;
        cnd_limit_q  <= cnd_limit_next;
        cnd_table_q  <= cnd_table_next;
      end else if (cnd_valid_c2) begin
        cnd_sum_q    <= block_sum;
        cnd_erased_q <= block_erased;
      end
      if (cnd_eob_c2) begin
        cnd_prev_mean_q <= block_mean;
      end
    end
  end

  // Count the erased positions of each column, saturating at the depth
  // A word can hit one column twice, so the sum is held one bit wider than the stored count.
  function [COL_CNT_W-1:0] add_hits;
    input [COL_CNT_W-1:0] count;
    input low;
    input high;
    reg [COL_CNT_W:0] total;
    begin
      total = {1'b0, count} + {{COL_CNT_W{1'b0}}, low} + {{COL_CNT_W{1'b0}}, high};
      add_hits = total > {1'b0, COL_DEPTH} ? COL_DEPTH : total[COL_CNT_W-1:0];
    end
  endfunction

  // Tally the erasure-full columns in a saturating tree
  function enough_full;
    input [COLS-1:0] full;
    reg [COLS*FULL_CNT_W-1:0] level;
    reg [FULL_CNT_W:0] pair_sum;
    integer count;
    integer pair;
    begin
      for (pair = 0; pair < COLS; pair = pair + 1) begin
        level[pair*FULL_CNT_W+:FULL_CNT_W] = {{FULL_CNT_W - 1{1'b0}}, full[pair]};
      end
      for (count = COLS; count > 1; count = count >> 1) begin
        for (pair = 0; pair < count >> 1; pair = pair + 1) begin
          pair_sum = {1'b0, level[2*pair*FULL_CNT_W+:FULL_CNT_W]}
              + {1'b0, level[(2*pair+1)*FULL_CNT_W+:FULL_CNT_W]};
          level[pair*FULL_CNT_W+:FULL_CNT_W] = pair_sum > {1'b0, COL_COUNT} ? COL_COUNT
              : pair_sum[FULL_CNT_W-1:0];
        end
      end
      enough_full = level[0+:FULL_CNT_W] == COL_COUNT;
    end
  endfunction

  reg     [COLS*COL_CNT_W-1:0] cnd_col_cnt_q;
  reg     [COLS*COL_CNT_W-1:0] col_cnt_end;
  reg     [COLS*COL_CNT_W-1:0] col_cnt_start;
  reg     [          COLS-1:0] col_full;
  wire                         block_cols_full = enough_full(col_full);
  integer                      col;

  always @(*) begin
    for (col = 0; col < COLS; col = col + 1) begin
      col_cnt_end[col*COL_CNT_W+:COL_CNT_W] =
          add_hits(cnd_col_cnt_q[col*COL_CNT_W+:COL_CNT_W], cnd_hit_end_low_c2[col],
                   cnd_hit_end_high_c2[col]);
      col_cnt_start[col*COL_CNT_W+:COL_CNT_W] =
          add_hits({COL_CNT_W{1'b0}}, cnd_hit_start_low_c2[col], cnd_hit_start_high_c2[col]);
      col_full[col] = col_cnt_end[col*COL_CNT_W+:COL_CNT_W] == COL_DEPTH;
    end
  end

  // Apply the three low-confidence rules
  wire block_low_conf = block_mean < cnd_floor_q || block_erased > cnd_limit_q || block_cols_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_col_cnt_q <= {COLS * COL_CNT_W{1'b0}};
    end else if (cnd_sob_c2) begin
      cnd_col_cnt_q <= col_cnt_start;
    end else if (cnd_valid_c2) begin
      cnd_col_cnt_q <= col_cnt_end;
    end
  end

  // Output stage
  always @(posedge clk) begin
    cnd_c_sign <= cnd_sign_c2;
    cnd_c_mag  <= cnd_mag_c2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_valid           <= 1'b0;
      cnd_sob             <= 1'b0;
      cnd_sob_lane        <= {LANE_W{1'b0}};
      cnd_eob             <= 1'b0;
      cnd_eob_lane        <= {LANE_W{1'b0}};
      cnd_blk_low_conf    <= 1'b0;
      cnd_blk_clip        <= {IMT_PARAM_W{1'b0}};
      cnd_blk_scale       <= {IMT_PARAM_W{1'b0}};
      cnd_blk_lock_lost   <= 1'b0;
      cnd_blk_marker_miss <= 1'b0;
      cnd_blk_epoch       <= {IMT_EPOCH_W{1'b0}};
    end else begin
      cnd_valid           <= cnd_valid_c2;
      cnd_sob             <= cnd_sob_c2;
      cnd_sob_lane        <= cnd_sob_c2 ? cnd_sob_lane_c2 : {LANE_W{1'b0}};
      cnd_eob             <= cnd_eob_c2;
      cnd_eob_lane        <= cnd_eob_c2 ? cnd_eob_lane_c2 : {LANE_W{1'b0}};
      cnd_blk_low_conf    <= cnd_eob_c2 && block_low_conf;
      cnd_blk_clip        <= cnd_eob_c2 ? entry[IMT_PARAM_W-1:0] : {IMT_PARAM_W{1'b0}};
      cnd_blk_scale       <= cnd_eob_c2 ? entry[2*IMT_PARAM_W-1:IMT_PARAM_W] : {IMT_PARAM_W{1'b0}};
      cnd_blk_lock_lost   <= cnd_eob_c2 && cnd_lost_c2;
      cnd_blk_marker_miss <= cnd_eob_c2 && cnd_miss_c2;
      cnd_blk_epoch       <= cnd_eob_c2 ? cnd_epoch_c2 : {IMT_EPOCH_W{1'b0}};
    end
  end

endmodule
