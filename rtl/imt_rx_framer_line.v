// Framer input stage and delay line

module imt_rx_framer_line (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rx_in_valid,
    input  wire [799:0] rx_in_llr,
    input  wire [  7:0] rx_in_erase,
    input  wire [  3:0] cfg_lock_count,
    input  wire [  3:0] cfg_unlock_count,
    input  wire [  3:0] cfg_fail_limit,
    input  wire         cfg_framer_write,
    input  wire         mark_sob,
    input  wire [  4:0] mark_sob_sel,
    input  wire [  7:0] mark_sob_off,
    input  wire         mark_eob,
    input  wire [  7:0] mark_eob_lane,
    input  wire         mark_lost,
    input  wire         mark_miss,
    input  wire [  2:0] mark_epoch,
    output reg          frm_valid_s1,
    output wire [222:0] frm_window_s1,
    output reg          frm_first_s2,
    output reg          frm_write_s3,
    output reg  [  3:0] frm_lock_cnt_s3,
    output reg  [  3:0] frm_unlock_cnt_s3,
    output reg  [  3:0] frm_fail_lim_s3,
    output reg  [  2:0] frm_age_s3,
    output wire         frm_valid,
    output wire [799:0] frm_llr,
    output wire [  7:0] frm_erase,
    output wire         frm_sob,
    output wire [  7:0] frm_sob_lane,
    output wire         frm_eob,
    output wire [  7:0] frm_eob_lane,
    output wire         frm_lock_lost,
    output wire         frm_marker_miss,
    output wire [  2:0] frm_epoch,
    output reg  [  3:0] ev_erase_count
);

  `include "imt_params.vh"
  `include "imt_regmap.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer TAIL_W = IMT_ALIGN_W - 1;
  localparam integer TAIL_LO = LANES - TAIL_W;
  localparam integer AGE_W = 3;
  localparam integer DELAY = IMT_FRM_DELAY;
  localparam [AGE_W-1:0] IDLE_MAX = 3'd6;
  localparam integer MARK_FIRST = IMT_FRM_DELAY - IMT_FRM_SPLIT_MAX;
  localparam integer MARK_STAGES = IMT_FRM_SPLIT_MAX + 1;
  localparam [LANE_W-1:0] SOB_PREV_MAX = 8'd62;
  localparam [LANE_W-1:0] SOB_PREV_SHIFT = 8'd97;
  localparam [LANE_W-1:0] EOB_SHIFT = 8'd63;

  integer                        lane;
  integer                        stage;

  // Delay line
  reg                            dl_valid       [         1:DELAY];
  reg     [   IMT_BUS_LLR_W-1:0] dl_llr         [         1:DELAY];
  reg     [IMT_ERASE_GROUPS-1:0] dl_erase       [         1:DELAY];
  reg                            dl_sob         [MARK_FIRST:DELAY];
  reg     [          LANE_W-1:0] dl_sob_lane    [MARK_FIRST:DELAY];
  reg                            dl_eob         [MARK_FIRST:DELAY];
  reg     [          LANE_W-1:0] dl_eob_lane    [MARK_FIRST:DELAY];
  reg                            dl_lost        [MARK_FIRST:DELAY];
  reg                            dl_miss        [MARK_FIRST:DELAY];
  reg     [     IMT_EPOCH_W-1:0] dl_epoch       [MARK_FIRST:DELAY];

  // Input stage
  reg                            frm_first_s1;
  reg     [           AGE_W-1:0] frm_age_s1;
  reg     [          TAIL_W-1:0] frm_tail_s1;
  reg     [          TAIL_W-1:0] frm_tail_held;
  reg                            frm_seen;
  reg     [           AGE_W-1:0] frm_idle;
  reg                            frm_write_hold;
  reg     [           LANES-1:0] frm_sign_s1;

  function [3:0] erase_count;
    input [IMT_ERASE_GROUPS-1:0] flags;
    integer g;
    begin
      erase_count = 4'd0;
      for (g = 0; g < IMT_ERASE_GROUPS; g = g + 1) begin
        erase_count = erase_count + {3'd0, flags[g]};
      end
    end
  endfunction

  // Take the sign bits of stage one
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      frm_sign_s1[lane] = dl_llr[1][lane*IMT_LLR_W+IMT_LLR_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_valid_s1   <= 1'b0;
      frm_first_s1   <= 1'b0;
      frm_age_s1     <= {AGE_W{1'b0}};
      frm_seen       <= 1'b0;
      frm_idle       <= {AGE_W{1'b0}};
      ev_erase_count <= 4'd0;
    end else begin
      frm_valid_s1   <= rx_in_valid;
      ev_erase_count <= 4'd0;
      if (rx_in_valid) begin
        frm_first_s1   <= !frm_seen;
        frm_age_s1     <= frm_idle + 1'b1;
        frm_seen       <= 1'b1;
        frm_idle       <= {AGE_W{1'b0}};
        ev_erase_count <= erase_count(rx_in_erase);
      end else if (frm_idle != IDLE_MAX) begin
        frm_idle <= frm_idle + 1'b1;
      end
    end
  end

  // Keep the tail of the previous valid word
  always @(posedge clk) begin
    if (rx_in_valid) begin
      frm_tail_s1 <= frm_valid_s1 ? frm_sign_s1[LANES-1:TAIL_LO] : frm_tail_held;
    end
    if (frm_valid_s1) begin
      frm_tail_held <= frm_sign_s1[LANES-1:TAIL_LO];
    end
  end

  assign frm_window_s1 = {frm_sign_s1, frm_tail_s1};

  // Carry the settings read with each word
  reg                   frm_write_s2;
  reg [IMT_COUNT_W-1:0] frm_lock_cnt_s2;
  reg [IMT_COUNT_W-1:0] frm_unlock_cnt_s2;
  reg [IMT_COUNT_W-1:0] frm_fail_lim_s2;
  reg [      AGE_W-1:0] frm_age_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_write_hold    <= 1'b0;
      frm_write_s2      <= 1'b0;
      frm_write_s3      <= 1'b0;
      frm_lock_cnt_s2   <= IMT_LOCK_CNT_DEFAULT;
      frm_unlock_cnt_s2 <= IMT_UNLOCK_CNT_DEFAULT;
      frm_fail_lim_s2   <= IMT_FAIL_LIM_DEFAULT;
      frm_lock_cnt_s3   <= IMT_LOCK_CNT_DEFAULT;
      frm_unlock_cnt_s3 <= IMT_UNLOCK_CNT_DEFAULT;
      frm_fail_lim_s3   <= IMT_FAIL_LIM_DEFAULT;
      frm_first_s2      <= 1'b0;
      frm_age_s2        <= {AGE_W{1'b0}};
      frm_age_s3        <= {AGE_W{1'b0}};
    end else begin
      frm_write_hold    <= !frm_valid_s1 && (cfg_framer_write || frm_write_hold);
      frm_write_s2      <= frm_valid_s1 && (cfg_framer_write || frm_write_hold);
      frm_write_s3      <= frm_write_s2;
      frm_lock_cnt_s2   <= cfg_lock_count;
      frm_unlock_cnt_s2 <= cfg_unlock_count;
      frm_fail_lim_s2   <= cfg_fail_limit;
      frm_lock_cnt_s3   <= frm_lock_cnt_s2;
      frm_unlock_cnt_s3 <= frm_unlock_cnt_s2;
      frm_fail_lim_s3   <= frm_fail_lim_s2;
      frm_first_s2      <= frm_first_s1;
      frm_age_s2        <= frm_age_s1;
      frm_age_s3        <= frm_age_s2;
    end
  end

  // Register the marks, and turn the block-start offset into its lane a cycle
  // after the decision to keep the encoder off the search path
  reg                   mark_sob_s4;
  reg [MARK_STAGES-1:0] mark_sob_sel_s4;
  reg [     LANE_W-1:0] mark_sob_off_s4;
  reg                   mark_eob_s4;
  reg [     LANE_W-1:0] mark_eob_lane_s4;
  reg                   mark_lost_s4;
  reg                   mark_miss_s4;
  reg [IMT_EPOCH_W-1:0] mark_epoch_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sob_s4      <= 1'b0;
      mark_sob_sel_s4  <= {MARK_STAGES{1'b0}};
      mark_sob_off_s4  <= {LANE_W{1'b0}};
      mark_eob_s4      <= 1'b0;
      mark_eob_lane_s4 <= {LANE_W{1'b0}};
      mark_lost_s4     <= 1'b0;
      mark_miss_s4     <= 1'b0;
      mark_epoch_s4    <= {IMT_EPOCH_W{1'b0}};
    end else begin
      mark_sob_s4      <= mark_sob;
      mark_sob_sel_s4  <= mark_sob_sel;
      mark_sob_off_s4  <= mark_sob_off;
      mark_eob_s4      <= mark_eob;
      mark_eob_lane_s4 <= mark_eob_lane;
      mark_lost_s4     <= mark_lost;
      mark_miss_s4     <= mark_miss;
      mark_epoch_s4    <= mark_epoch;
    end
  end

  wire [LANE_W-1:0] mark_sob_lane_s4 = mark_sob_off_s4 > SOB_PREV_MAX ? mark_sob_off_s4 - EOB_SHIFT
                                                                      : mark_sob_off_s4 + SOB_PREV_SHIFT;

  // Shift the data words
  always @(posedge clk) begin
    dl_llr[1]   <= rx_in_llr;
    dl_erase[1] <= rx_in_erase;
    for (stage = 2; stage <= DELAY; stage = stage + 1) begin
      dl_llr[stage]   <= dl_llr[stage-1];
      dl_erase[stage] <= dl_erase[stage-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DELAY; stage = stage + 1) begin
        dl_valid[stage] <= 1'b0;
      end
      for (stage = MARK_FIRST; stage <= DELAY; stage = stage + 1) begin
        dl_sob[stage]      <= 1'b0;
        dl_sob_lane[stage] <= {LANE_W{1'b0}};
        dl_eob[stage]      <= 1'b0;
        dl_eob_lane[stage] <= {LANE_W{1'b0}};
        dl_lost[stage]     <= 1'b0;
        dl_miss[stage]     <= 1'b0;
        dl_epoch[stage]    <= {IMT_EPOCH_W{1'b0}};
      end
    end else begin
      dl_valid[1] <= rx_in_valid;
      for (stage = 2; stage <= DELAY; stage = stage + 1) begin
        dl_valid[stage] <= dl_valid[stage-1];
      end

      // Mark the decided word on its way into stage five
      dl_sob[MARK_FIRST]      <= mark_sob_s4 && mark_sob_sel_s4[0];
      dl_sob_lane[MARK_FIRST] <= mark_sob_sel_s4[0] ? mark_sob_lane_s4 : {LANE_W{1'b0}};
      dl_eob[MARK_FIRST]      <= mark_eob_s4;
      dl_eob_lane[MARK_FIRST] <= mark_eob_lane_s4;
      dl_lost[MARK_FIRST]     <= mark_lost_s4;
      dl_miss[MARK_FIRST]     <= mark_miss_s4;
      dl_epoch[MARK_FIRST]    <= mark_epoch_s4;

      // Shift the older words, placing a late block start on the word that holds it
      for (stage = MARK_FIRST + 1; stage <= DELAY; stage = stage + 1) begin
        dl_sob[stage] <= dl_sob[stage-1] || (mark_sob_s4 && mark_sob_sel_s4[stage-MARK_FIRST]);
        dl_sob_lane[stage] <= mark_sob_sel_s4[stage-MARK_FIRST] ? mark_sob_lane_s4 : dl_sob_lane[stage-1];
        dl_eob[stage] <= dl_eob[stage-1];
        dl_eob_lane[stage] <= dl_eob_lane[stage-1];
        dl_lost[stage] <= dl_lost[stage-1];
        dl_miss[stage] <= dl_miss[stage-1];
        dl_epoch[stage] <= dl_epoch[stage-1];
      end
    end
  end

  assign frm_valid       = dl_valid[DELAY];
  assign frm_llr         = dl_llr[DELAY];
  assign frm_erase       = dl_erase[DELAY];
  assign frm_sob         = dl_sob[DELAY];
  assign frm_sob_lane    = dl_sob_lane[DELAY];
  assign frm_eob         = dl_eob[DELAY];
  assign frm_eob_lane    = dl_eob_lane[DELAY];
  assign frm_lock_lost   = dl_lost[DELAY];
  assign frm_marker_miss = dl_miss[DELAY];
  assign frm_epoch       = dl_epoch[DELAY];

endmodule
