// Receive framer

module imt_rx_framer (
  input  wire         clk,
  input  wire         rst_n,
  input  wire         rx_in_valid,
  input  wire [799:0] rx_in_llr,
  input  wire [7:0]   rx_in_erase,
  input  wire [63:0]  cfg_align,
  input  wire [5:0]   cfg_threshold,
  input  wire [3:0]   cfg_lock_count,
  input  wire [3:0]   cfg_unlock_count,
  input  wire [3:0]   cfg_fail_limit,
  input  wire         cfg_framer_write,
  input  wire         fb_valid,
  input  wire         fb_fail,
  input  wire [2:0]   fb_epoch,
  output wire         frm_valid,
  output wire [799:0] frm_llr,
  output wire [7:0]   frm_erase,
  output wire         frm_sob,
  output wire [7:0]   frm_sob_lane,
  output wire         frm_eob,
  output wire [7:0]   frm_eob_lane,
  output wire         frm_lock_lost,
  output wire         frm_marker_miss,
  output wire [2:0]   frm_epoch,
  output reg          rx_lock,
  output reg          ev_lock_acq,
  output reg          ev_lock_lost,
  output reg  [3:0]   ev_erase_count
);

  `include "imt_params.vh"
  `include "imt_regmap.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer TAIL_W = IMT_ALIGN_W - 1;
  localparam integer TAIL_LO = LANES - TAIL_W;
  localparam integer PAD_W = 1 << LANE_W;
  localparam integer GRID_W = 7;
  localparam integer AGE_W = 3;
  localparam integer DELAY = IMT_FRM_DELAY;
  localparam [AGE_W-1:0] IDLE_MAX = 3'd6;
  localparam integer MARK_FIRST = 5;
  localparam integer MARK_STAGES = DELAY - MARK_FIRST + 1;

  // Marker spacing in words and offsets
  localparam [GRID_W-1:0] GRID_SKIP_NEAR = 7'd101;
  localparam [GRID_W-1:0] GRID_SKIP_FAR = 7'd102;
  localparam [LANE_W-1:0] BLOCK_SHIFT = 8'd64;
  localparam integer SHIFT_LANES = 64;
  localparam integer WRAP_LANES = 96;
  localparam [LANE_W-1:0] BLOCK_WRAP = 8'd96;
  localparam [LANE_W-1:0] SOB_PREV_MAX = 8'd62;
  localparam [LANE_W-1:0] SOB_PREV_SHIFT = 8'd97;
  localparam [LANE_W-1:0] EOB_SHIFT = 8'd63;

  // Framer states
  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_LOCKED = 2'd2;

  // Shadow record sources
  localparam integer RECORD_SEL_W = 4;
  localparam integer REC_BOUND_FIRST = 0;
  localparam integer REC_BOUND_SECOND = 1;
  localparam integer REC_ANY_FIRST = 2;
  localparam integer REC_ANY_SECOND = 3;

  integer lane;
  integer offset;
  integer stage;

  // Delay line
  reg                        dl_valid [1:DELAY];
  reg  [IMT_BUS_LLR_W-1:0]   dl_llr   [1:DELAY];
  reg  [IMT_ERASE_GROUPS-1:0] dl_erase [1:DELAY];
  reg                        dl_sob      [MARK_FIRST:DELAY];
  reg  [LANE_W-1:0]          dl_sob_lane [MARK_FIRST:DELAY];
  reg                        dl_eob      [MARK_FIRST:DELAY];
  reg  [LANE_W-1:0]          dl_eob_lane [MARK_FIRST:DELAY];
  reg                        dl_lost     [MARK_FIRST:DELAY];
  reg                        dl_miss     [MARK_FIRST:DELAY];
  reg  [IMT_EPOCH_W-1:0]     dl_epoch    [MARK_FIRST:DELAY];

  // Input stage
  reg                      frm_valid_s1;
  reg                      frm_first_s1;
  reg  [AGE_W-1:0]         frm_age_s1;
  reg  [TAIL_W-1:0]        frm_tail_s1;
  reg  [TAIL_W-1:0]        frm_tail_held;
  reg                      frm_seen;
  reg  [AGE_W-1:0]         frm_idle;
  reg                      frm_write_hold;
  reg  [LANES-1:0]         frm_sign_s1;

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

  // Carry the settings read with each word
  reg                      frm_write_s2;
  reg  [IMT_COUNT_W-1:0]   frm_lock_cnt_s2;
  reg  [IMT_COUNT_W-1:0]   frm_unlock_cnt_s2;
  reg  [IMT_COUNT_W-1:0]   frm_fail_lim_s2;
  reg                      frm_first_s2;
  reg  [AGE_W-1:0]         frm_age_s2;
  reg                      frm_write_s3;
  reg  [IMT_COUNT_W-1:0]   frm_lock_cnt_s3;
  reg  [IMT_COUNT_W-1:0]   frm_unlock_cnt_s3;
  reg  [IMT_COUNT_W-1:0]   frm_fail_lim_s3;
  reg  [AGE_W-1:0]         frm_age_s3;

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

  // Marker search
  wire                     srch_valid_s3;
  wire [LANES-1:0]         srch_match_s3;

  imt_rx_framer_search u_search (
    .clk               (clk),
    .rst_n             (rst_n),
    .srch_valid_s1     (frm_valid_s1),
    .srch_window_s1    ({frm_sign_s1, frm_tail_s1}),
    .srch_align_s1     (cfg_align),
    .srch_threshold_s1 (cfg_threshold),
    .srch_first_s2     (frm_first_s2),
    .srch_valid_s3     (srch_valid_s3),
    .srch_match_s3     (srch_match_s3)
  );


  // State
  reg  [1:0]               frm_state_q;
  reg  [GRID_W-1:0]        frm_grid_cnt_q;
  reg  [LANE_W-1:0]        frm_grid_off_q;
  reg  [LANES-1:0]         frm_grid_above_q;
  reg                      frm_grid_pend_q;
  reg  [IMT_COUNT_W-1:0]   frm_match_cnt_q;
  reg  [IMT_COUNT_W-1:0]   frm_miss_cnt_q;
  reg                      frm_sob_done_q;
  reg                      frm_tgt_framed_q;
  reg                      frm_shadow_q;
  reg  [GRID_W-1:0]        frm_shadow_cnt_q;
  reg  [LANE_W-1:0]        frm_shadow_off_q;
  reg  [LANES-1:0]         frm_shadow_above_q;
  reg                      frm_eob_pend_q;
  reg  [GRID_W-1:0]        frm_eob_cnt_q;
  reg  [LANE_W-1:0]        frm_eob_lane_q;
  reg                      frm_eob_lost_q;
  reg                      frm_eob_miss_q;
  reg  [IMT_EPOCH_W-1:0]   frm_eob_epoch_q;
  reg                      frm_last_eob_q;
  reg  [LANE_W-1:0]        frm_last_eob_lane_q;
  reg  [IMT_EPOCH_W-1:0]   frm_epoch_q;
  reg  [IMT_COUNT_W-1:0]   frm_fail_lim_q;

  // Quality drop, aligned with the word after the releasing cycle
  reg                      qd_drop_s3;

  // Offsets whose block would start at or before the last framed bit
  wire [LANE_W:0]          fired_limit = {1'b0, frm_eob_lane_q} + {1'b0, EOB_SHIFT};
  wire                     fired_reach = frm_eob_lane_q >= SOB_PREV_SHIFT;
  wire [LANE_W-1:0]        fired_far_limit = frm_eob_lane_q - SOB_PREV_SHIFT;
  wire                     last_reach = frm_last_eob_q && frm_last_eob_lane_q >= SOB_PREV_SHIFT;
  wire [LANE_W-1:0]        last_limit = frm_last_eob_lane_q - SOB_PREV_SHIFT;

  wire [PAD_W-1:0]         match_pad = {{PAD_W-LANES{1'b0}}, srch_match_s3};

  // Lock rule masks, thermometers from offset 0
  reg  [LANES-1:0]         fired_mask;
  reg  [LANES-1:0]         last_mask;

  always @(*) begin
    for (offset = 0; offset < LANES; offset = offset + 1) begin
      fired_mask[offset] = offset <= fired_limit;
      last_mask[offset]  = last_reach && offset <= last_limit;
    end
  end

  // Next state
  reg  [1:0]               st;
  reg  [GRID_W-1:0]        grid_cnt;
  reg  [LANE_W-1:0]        grid_off;
  reg  [LANES-1:0]         grid_above;
  reg                      grid_pend;
  reg  [IMT_COUNT_W-1:0]   match_cnt;
  reg  [IMT_COUNT_W-1:0]   miss_cnt;
  reg                      sob_done;
  reg                      tgt_framed;
  reg                      shadow;
  reg  [GRID_W-1:0]        shadow_cnt;
  reg  [LANE_W-1:0]        shadow_off;
  reg                      eob_pend;
  reg  [GRID_W-1:0]        eob_cnt;
  reg  [LANE_W-1:0]        eob_lane;
  reg                      eob_lost;
  reg                      eob_miss;
  reg  [IMT_EPOCH_W-1:0]   eob_epoch;
  reg                      last_eob;
  reg  [LANE_W-1:0]        last_eob_lane;
  reg  [IMT_EPOCH_W-1:0]   epoch;
  reg  [IMT_COUNT_W-1:0]   fail_lim;
  reg                      sm_acq;
  reg                      sm_loss;

  // Marks into the delay line
  reg                      mark_sob;
  reg  [MARK_STAGES-1:0]   mark_sob_sel;
  reg  [LANE_W-1:0]        mark_sob_off;
  reg                      mark_eob;
  reg  [LANE_W-1:0]        mark_eob_lane;
  reg                      mark_lost;
  reg                      mark_miss;
  reg  [IMT_EPOCH_W-1:0]   mark_epoch;

  // Working values
  reg                      hit;
  reg                      hunt_en;
  reg                      hunt_lo_en;
  reg  [LANE_W:0]          found;
  reg                      lock_en;
  reg  [LANE_W-1:0]        lock_off;
  reg  [GRID_W+LANE_W-1:0] lock_next;
  reg  [LANES-1:0]         lock_next_above;
  reg                      lock_here;
  reg                      lock_fired;
  reg                      lock_last;
  reg                      sob_here;
  reg                      fired;
  reg                      framed;
  reg                      take_shadow;
  reg                      record_en;
  reg  [RECORD_SEL_W-1:0]  record_sel;

  // Merge the match recorded in the previous cycle into the shadow candidate
  reg                      frm_rec_en_q;
  reg                      frm_rec_found_q;
  reg  [GRID_W+LANE_W-1:0] frm_rec_next_q;
  wire                     rec_late = frm_rec_en_q && frm_rec_found_q;
  wire [GRID_W+LANE_W-1:0] rec_late_next = frm_rec_next_q;
  reg                      rec_found;
  reg  [GRID_W+LANE_W-1:0] rec_next;
  reg  [LANES-1:0]         rec_next_above;
  reg  [LANES-1:0]         frm_rec_above_q;

  wire                     shadow_in = frm_shadow_q || rec_late;
  wire [GRID_W-1:0]        shadow_cnt_in = frm_shadow_q ? frm_shadow_cnt_q : rec_late_next[LANE_W +: GRID_W];
  wire [LANE_W-1:0]        shadow_off_in = frm_shadow_q ? frm_shadow_off_q : rec_late_next[LANE_W-1:0];
  wire [LANES-1:0]         shadow_above_in = frm_shadow_q ? frm_shadow_above_q : frm_rec_above_q;
  wire                     take_shadow_early = qd_drop_s3 && shadow_in
                                               && !(srch_valid_s3 && frm_write_s3);

  // Candidate offsets, above the tracked position and anywhere in the word
  wire                     grid_first;
  wire [LANE_W-1:0]        grid_first_off;
  wire                     grid_first_here;
  wire                     grid_first_fired;
  wire                     grid_first_last;
  wire [GRID_W+LANE_W-1:0] grid_first_next;
  wire [LANES-1:0]         grid_first_next_above;
  wire                     grid_second;
  wire [GRID_W+LANE_W-1:0] grid_second_next;
  wire [LANES-1:0]         grid_second_next_above;
  wire                     held_first;
  wire [LANE_W-1:0]        held_first_off;
  wire                     held_first_here;
  wire                     held_first_fired;
  wire                     held_first_last;
  wire [GRID_W+LANE_W-1:0] held_first_next;
  wire [LANES-1:0]         held_first_next_above;
  wire                     held_second;
  wire [GRID_W+LANE_W-1:0] held_second_next;
  wire [LANES-1:0]         held_second_next_above;
  wire                     record_first;
  wire [LANE_W-1:0]        record_first_off;
  wire                     record_first_here;
  wire                     record_first_fired;
  wire                     record_first_last;
  wire [GRID_W+LANE_W-1:0] record_first_next;
  wire [LANES-1:0]         record_first_next_above;
  wire                     record_second;
  wire [GRID_W+LANE_W-1:0] record_second_next;
  wire [LANES-1:0]         record_second_next_above;
  wire                     shadow_first;
  wire [LANE_W-1:0]        shadow_first_off;
  wire [GRID_W+LANE_W-1:0] shadow_first_next;
  wire [LANES-1:0]         shadow_first_next_above;
  wire                     shadow_second;
  wire [GRID_W+LANE_W-1:0] shadow_second_next;
  wire [LANES-1:0]         shadow_second_next_above;
  wire                     bound_first;
  wire [LANE_W-1:0]        bound_first_off;
  wire [GRID_W+LANE_W-1:0] bound_first_next;
  wire [LANES-1:0]         bound_first_next_above;
  wire                     bound_second;
  wire [GRID_W+LANE_W-1:0] bound_second_next;
  wire [LANES-1:0]         bound_second_next_above;
  wire                     any_first;
  wire [LANE_W-1:0]        any_first_off;
  wire                     any_first_here;
  wire                     any_first_fired;
  wire                     any_first_last;
  wire [GRID_W+LANE_W-1:0] any_first_next;
  wire [LANES-1:0]         any_first_next_above;
  wire                     any_second;
  wire [GRID_W+LANE_W-1:0] any_second_next;
  wire [LANES-1:0]         any_second_next_above;

  // Search above the grid position, the held shadow candidate and the recorded
  // one, and select among the results. The quality drop and the shadow flag then
  // act at the tail of the search and never at its bound.
  imt_rx_framer_pick u_pick_bound (
    .pick_match       (srch_match_s3),
    .pick_above       (frm_grid_above_q),
    .pick_fired_mask  (fired_mask),
    .pick_last_mask   (last_mask),
    .pick_first       (grid_first),
    .pick_first_off   (grid_first_off),
    .pick_first_here  (grid_first_here),
    .pick_first_fired (grid_first_fired),
    .pick_first_last  (grid_first_last),
    .pick_first_next  (grid_first_next),
    .pick_first_next_above (grid_first_next_above),
    .pick_second      (grid_second),
    .pick_second_next (grid_second_next),
    .pick_second_next_above (grid_second_next_above)
  );

  imt_rx_framer_pick u_pick_held (
    .pick_match       (srch_match_s3),
    .pick_above       (frm_shadow_above_q),
    .pick_fired_mask  (fired_mask),
    .pick_last_mask   (last_mask),
    .pick_first       (held_first),
    .pick_first_off   (held_first_off),
    .pick_first_here  (held_first_here),
    .pick_first_fired (held_first_fired),
    .pick_first_last  (held_first_last),
    .pick_first_next  (held_first_next),
    .pick_first_next_above (held_first_next_above),
    .pick_second      (held_second),
    .pick_second_next (held_second_next),
    .pick_second_next_above (held_second_next_above)
  );

  imt_rx_framer_pick u_pick_record (
    .pick_match       (srch_match_s3),
    .pick_above       (frm_rec_above_q),
    .pick_fired_mask  (fired_mask),
    .pick_last_mask   (last_mask),
    .pick_first       (record_first),
    .pick_first_off   (record_first_off),
    .pick_first_here  (record_first_here),
    .pick_first_fired (record_first_fired),
    .pick_first_last  (record_first_last),
    .pick_first_next  (record_first_next),
    .pick_first_next_above (record_first_next_above),
    .pick_second      (record_second),
    .pick_second_next (record_second_next),
    .pick_second_next_above (record_second_next_above)
  );

  imt_rx_framer_pick u_pick_any (
    .pick_match       (srch_match_s3),
    .pick_above       ({LANES{1'b1}}),
    .pick_fired_mask  (fired_mask),
    .pick_last_mask   (last_mask),
    .pick_first       (any_first),
    .pick_first_off   (any_first_off),
    .pick_first_here  (any_first_here),
    .pick_first_fired (any_first_fired),
    .pick_first_last  (any_first_last),
    .pick_first_next  (any_first_next),
    .pick_first_next_above (any_first_next_above),
    .pick_second      (any_second),
    .pick_second_next (any_second_next),
    .pick_second_next_above (any_second_next_above)
  );

  assign shadow_first = frm_shadow_q ? held_first : record_first;
  assign shadow_first_off = frm_shadow_q ? held_first_off : record_first_off;
  assign shadow_first_next = frm_shadow_q ? held_first_next : record_first_next;
  assign shadow_second = frm_shadow_q ? held_second : record_second;
  assign shadow_second_next = frm_shadow_q ? held_second_next : record_second_next;
  assign shadow_first_next_above = frm_shadow_q ? held_first_next_above : record_first_next_above;
  assign shadow_second_next_above = frm_shadow_q ? held_second_next_above : record_second_next_above;
  assign bound_first = take_shadow_early ? shadow_first : grid_first;
  assign bound_first_off = take_shadow_early ? shadow_first_off : grid_first_off;
  assign bound_first_next = take_shadow_early ? shadow_first_next : grid_first_next;
  assign bound_second = take_shadow_early ? shadow_second : grid_second;
  assign bound_second_next = take_shadow_early ? shadow_second_next : grid_second_next;
  assign bound_first_next_above = take_shadow_early ? shadow_first_next_above : grid_first_next_above;
  assign bound_second_next_above = take_shadow_early ? shadow_second_next_above : grid_second_next_above;

  wire                     shadow_first_here = frm_shadow_q ? held_first_here : record_first_here;
  wire                     shadow_first_fired = frm_shadow_q ? held_first_fired : record_first_fired;
  wire                     shadow_first_last = frm_shadow_q ? held_first_last : record_first_last;
  wire                     bound_first_here = take_shadow_early ? shadow_first_here : grid_first_here;
  wire                     bound_first_fired = take_shadow_early ? shadow_first_fired : grid_first_fired;
  wire                     bound_first_last = take_shadow_early ? shadow_first_last : grid_first_last;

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

  // Thermometer of the next marker, from the prefix form of an offset (bit i
  // set for every i at or above it)
  function [LANES-1:0] above_next;
    input [LANES-1:0] from;
    integer l;
    begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (from[WRAP_LANES-1]) begin
          above_next[l] = l > SHIFT_LANES && from[(l-SHIFT_LANES-1+LANES)%LANES];
        end else begin
          above_next[l] = l + WRAP_LANES > LANES || from[(l+WRAP_LANES-1)%LANES];
        end
      end
    end
  endfunction

  // Next marker of a block, 16,384 positions on
  function [GRID_W+LANE_W-1:0] next_marker;
    input [LANE_W-1:0] off;
    begin
      if (off < BLOCK_WRAP) begin
        next_marker = {GRID_SKIP_NEAR, off + BLOCK_SHIFT};
      end else begin
        next_marker = {GRID_SKIP_FAR, off - BLOCK_WRAP};
      end
    end
  endfunction

  always @(*) begin
    st            = frm_state_q;
    grid_cnt      = frm_grid_cnt_q;
    grid_off      = frm_grid_off_q;
    grid_above    = frm_grid_above_q;
    grid_pend     = frm_grid_pend_q;
    match_cnt     = frm_match_cnt_q;
    miss_cnt      = frm_miss_cnt_q;
    sob_done      = frm_sob_done_q;
    tgt_framed    = frm_tgt_framed_q;
    shadow        = shadow_in;
    shadow_cnt    = shadow_cnt_in;
    shadow_off    = shadow_off_in;
    eob_pend      = frm_eob_pend_q;
    eob_cnt       = frm_eob_cnt_q;
    eob_lane      = frm_eob_lane_q;
    eob_lost      = frm_eob_lost_q;
    eob_miss      = frm_eob_miss_q;
    eob_epoch     = frm_eob_epoch_q;
    last_eob      = frm_last_eob_q;
    last_eob_lane = frm_last_eob_lane_q;
    epoch         = frm_epoch_q;
    fail_lim      = frm_fail_lim_q;
    sm_acq        = 1'b0;
    sm_loss       = 1'b0;
    mark_sob      = 1'b0;
    mark_sob_sel  = {MARK_STAGES{1'b0}};
    mark_sob_off  = {LANE_W{1'b0}};
    mark_eob      = 1'b0;
    mark_eob_lane = {LANE_W{1'b0}};
    mark_lost     = 1'b0;
    mark_miss     = 1'b0;
    mark_epoch    = {IMT_EPOCH_W{1'b0}};
    hit           = 1'b0;
    hunt_en       = 1'b0;
    hunt_lo_en    = 1'b0;
    found         = {1'b0, {LANE_W{1'b0}}};
    lock_en       = 1'b0;
    lock_off      = {LANE_W{1'b0}};
    lock_next     = {GRID_W+LANE_W{1'b0}};
    lock_next_above = {LANES{1'b0}};
    lock_here     = 1'b0;
    lock_fired    = 1'b0;
    lock_last     = 1'b0;
    sob_here      = 1'b0;
    fired         = 1'b0;
    framed        = 1'b0;
    take_shadow   = 1'b0;
    record_en     = 1'b0;
    record_sel    = {RECORD_SEL_W{1'b0}};

    // Apply a quality drop before the word
    if (qd_drop_s3) begin
      if (eob_pend) begin
        eob_lost = 1'b1;
      end
      take_shadow = take_shadow_early;
      st          = ST_HUNT;
      grid_pend   = sob_done;
      sob_done    = 1'b0;
      shadow      = 1'b0;
      if (take_shadow) begin
        st        = ST_VERIFY;
        grid_cnt  = shadow_cnt_in;
        grid_off  = shadow_off_in;
        grid_above = shadow_above_in;
        grid_pend = 1'b0;
        match_cnt = 4'd1;
        if (frm_lock_cnt_s3 <= 4'd1) begin
          // The candidate lies inside the block just lost, so its block is never framed
          st         = ST_LOCKED;
          epoch      = epoch + 1'b1;
          sm_acq     = 1'b1;
          miss_cnt   = 4'd0;
          fail_lim   = frm_fail_lim_s3;
          tgt_framed = 1'b0;
        end
      end
    end

    // Apply a settings write while not locked
    if (srch_valid_s3 && frm_write_s3 && st != ST_LOCKED) begin
      st        = ST_HUNT;
      grid_pend = 1'b0;
      match_cnt = 4'd0;
    end

    if (srch_valid_s3) begin
      hit = grid_cnt == {GRID_W{1'b0}};

      // Close the framed block ending in this word
      last_eob = 1'b0;
      if (eob_pend) begin
        if (eob_cnt == {GRID_W{1'b0}}) begin
          fired         = 1'b1;
          mark_eob      = 1'b1;
          mark_eob_lane = eob_lane;
          mark_lost     = eob_lost;
          mark_miss     = eob_miss;
          mark_epoch    = eob_epoch;
          eob_pend      = 1'b0;
          last_eob      = 1'b1;
          last_eob_lane = eob_lane;
        end else begin
          eob_cnt = eob_cnt - 1'b1;
        end
      end

      case (st)
        ST_LOCKED: begin
          // Start the next block of the grid
          if ((grid_cnt == 7'd1 && grid_off <= SOB_PREV_MAX) || (hit && grid_off > SOB_PREV_MAX)) begin
            framed   = !eob_pend && !(fired && (hit ? {1'b0, grid_off} <= fired_limit
                                                    : fired_reach && grid_off <= fired_far_limit));
            if (framed) begin
              mark_sob        = 1'b1;
              mark_sob_sel[0] = 1'b1;
              mark_sob_off    = grid_off;
              eob_pend        = 1'b1;
              eob_cnt         = hit ? GRID_SKIP_NEAR : GRID_SKIP_FAR;
              eob_lane        = grid_off;
              eob_lost        = 1'b0;
              eob_miss        = 1'b0;
              eob_epoch       = epoch;
            end
            tgt_framed = framed;
            sob_done   = !hit;
            shadow     = 1'b0;
          end

          if (hit) begin
            // Check the marker with the settings of this word
            fail_lim = frm_fail_lim_s3;
            sob_done = 1'b0;
            if (match_pad[grid_off]) begin
              miss_cnt = 4'd0;
            end else begin
              miss_cnt = miss_cnt + 1'b1;
              if (tgt_framed) begin
                eob_miss = 1'b1;
              end
              if (miss_cnt >= frm_unlock_cnt_s3) begin
                st         = ST_HUNT;
                sm_loss    = 1'b1;
                hunt_en    = 1'b1;
                hunt_lo_en = 1'b1;
                if (tgt_framed) begin
                  eob_lost = 1'b1;
                end
              end
            end
            if (st == ST_LOCKED) begin
              shadow       = 1'b0;
              record_en    = 1'b1;
              record_sel   = 4'b0001 << REC_BOUND_FIRST;
              {grid_cnt, grid_off} = next_marker(grid_off);
              grid_above = above_next({1'b1, grid_above[LANES-1:1]});
              tgt_framed   = 1'b0;
            end
          end else begin
            grid_cnt = grid_cnt - 1'b1;
            if (!(grid_cnt == {GRID_W{1'b0}} && grid_off <= SOB_PREV_MAX)) begin
              record_en  = !shadow;
              record_sel = 4'b0001 << REC_ANY_FIRST;
            end
          end
        end

        ST_VERIFY: begin
          if (hit) begin
            if (match_pad[grid_off]) begin
              match_cnt = match_cnt + 1'b1;
              if (match_cnt >= frm_lock_cnt_s3) begin
                lock_en    = 1'b1;
                lock_off   = grid_off;
                lock_next  = next_marker(grid_off);
                lock_next_above = above_next({1'b1, grid_above[LANES-1:1]});
                lock_here  = grid_off > SOB_PREV_MAX;
                lock_fired = {1'b0, grid_off} <= fired_limit;
                lock_last  = last_reach && grid_off <= last_limit;
                record_sel = 4'b0001 << REC_BOUND_FIRST;
              end else begin
                {grid_cnt, grid_off} = next_marker(grid_off);
                grid_above = above_next({1'b1, grid_above[LANES-1:1]});
              end
            end else begin
              st         = ST_HUNT;
              hunt_en    = 1'b1;
              hunt_lo_en = 1'b1;
            end
          end else begin
            grid_cnt = grid_cnt - 1'b1;
          end
        end

        default: begin
          if (grid_pend) begin
            if (hit) begin
              grid_pend  = 1'b0;
              hunt_en    = 1'b1;
              hunt_lo_en = 1'b1;
            end else begin
              grid_cnt = grid_cnt - 1'b1;
            end
          end else begin
            hunt_en = 1'b1;
          end
        end
      endcase

      // Take the first match of the hunt
      if (hunt_en) begin
        found = hunt_lo_en ? {bound_first, bound_first_off} : {any_first, any_first_off};
        if (found[LANE_W]) begin
          if (frm_lock_cnt_s3 <= 4'd1) begin
            lock_en    = 1'b1;
            lock_off   = found[LANE_W-1:0];
            lock_next  = hunt_lo_en ? bound_first_next : any_first_next;
            lock_next_above = hunt_lo_en ? bound_first_next_above : any_first_next_above;
            lock_here  = hunt_lo_en ? bound_first_here : any_first_here;
            lock_fired = hunt_lo_en ? bound_first_fired : any_first_fired;
            lock_last  = hunt_lo_en ? bound_first_last : any_first_last;
            record_sel = hunt_lo_en ? 4'b0001 << REC_BOUND_SECOND : 4'b0001 << REC_ANY_SECOND;
          end else begin
            st        = ST_VERIFY;
            match_cnt = 4'd1;
            {grid_cnt, grid_off} = hunt_lo_en ? bound_first_next : any_first_next;
            grid_above = hunt_lo_en ? bound_first_next_above : any_first_next_above;
          end
        end
      end

      // Lock and frame the block at the lock position
      if (lock_en) begin
        st         = ST_LOCKED;
        epoch      = epoch + 1'b1;
        sm_acq     = 1'b1;
        miss_cnt   = 4'd0;
        fail_lim   = frm_fail_lim_s3;
        sob_done   = 1'b0;
        tgt_framed = 1'b0;
        {grid_cnt, grid_off} = lock_next;
        grid_above = lock_next_above;
        shadow       = 1'b0;
        record_en    = 1'b1;
        sob_here     = lock_here;
        if (sob_here) begin
          framed   = !eob_pend && !(fired && lock_fired);
        end else begin
          framed   = !eob_pend && !fired && !lock_last
                     && frm_age_s3 <= IMT_FRM_SPLIT_MAX[AGE_W-1:0];
        end
        if (framed) begin
          mark_sob      = 1'b1;
          mark_sob_sel  = sob_here ? 5'b00001 : (5'b00001 << frm_age_s3);
          mark_sob_off  = lock_off;
          eob_pend      = 1'b1;
          eob_cnt       = GRID_SKIP_NEAR;
          eob_lane      = lock_off;
          eob_lost      = 1'b0;
          eob_miss      = 1'b0;
          eob_epoch     = epoch;
        end
      end

      // Record the first match after the current block start
      if (shadow && shadow_cnt != {GRID_W{1'b0}}) begin
        shadow_cnt = shadow_cnt - 1'b1;
      end
      record_en = record_en && st == ST_LOCKED;
    end
  end

  // Record the first match after the block start one cycle late, off the decision path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_rec_en_q <= 1'b0;
    end else begin
      frm_rec_en_q <= record_en;
    end
  end

  always @(*) begin
    rec_found = (record_sel[REC_BOUND_FIRST] && bound_first)
              || (record_sel[REC_BOUND_SECOND] && bound_second)
              || (record_sel[REC_ANY_FIRST] && any_first)
              || (record_sel[REC_ANY_SECOND] && any_second);
    rec_next  = ({GRID_W+LANE_W{record_sel[REC_BOUND_FIRST]}} & bound_first_next)
              | ({GRID_W+LANE_W{record_sel[REC_BOUND_SECOND]}} & bound_second_next)
              | ({GRID_W+LANE_W{record_sel[REC_ANY_FIRST]}} & any_first_next)
              | ({GRID_W+LANE_W{record_sel[REC_ANY_SECOND]}} & any_second_next);
    rec_next_above = ({LANES{record_sel[REC_BOUND_FIRST]}} & bound_first_next_above)
                   | ({LANES{record_sel[REC_BOUND_SECOND]}} & bound_second_next_above)
                   | ({LANES{record_sel[REC_ANY_FIRST]}} & any_first_next_above)
                   | ({LANES{record_sel[REC_ANY_SECOND]}} & any_second_next_above);
  end

  always @(posedge clk) begin
    frm_rec_found_q <= rec_found;
    frm_rec_next_q  <= rec_next;
    frm_rec_above_q <= rec_next_above;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state_q         <= ST_HUNT;
      frm_grid_cnt_q      <= {GRID_W{1'b0}};
      frm_grid_off_q      <= {LANE_W{1'b0}};
      frm_grid_above_q    <= {{LANES-1{1'b1}}, 1'b0};
      frm_grid_pend_q     <= 1'b0;
      frm_match_cnt_q     <= 4'd0;
      frm_miss_cnt_q      <= 4'd0;
      frm_sob_done_q      <= 1'b0;
      frm_tgt_framed_q    <= 1'b0;
      frm_shadow_q        <= 1'b0;
      frm_shadow_cnt_q    <= {GRID_W{1'b0}};
      frm_shadow_off_q    <= {LANE_W{1'b0}};
      frm_shadow_above_q  <= {{LANES-1{1'b1}}, 1'b0};
      frm_eob_pend_q      <= 1'b0;
      frm_eob_cnt_q       <= {GRID_W{1'b0}};
      frm_eob_lane_q      <= {LANE_W{1'b0}};
      frm_eob_lost_q      <= 1'b0;
      frm_eob_miss_q      <= 1'b0;
      frm_eob_epoch_q     <= {IMT_EPOCH_W{1'b0}};
      frm_last_eob_q      <= 1'b0;
      frm_last_eob_lane_q <= {LANE_W{1'b0}};
      frm_epoch_q         <= {IMT_EPOCH_W{1'b0}};
      frm_fail_lim_q      <= IMT_FAIL_LIM_DEFAULT;
    end else begin
      frm_state_q         <= st;
      frm_grid_cnt_q      <= grid_cnt;
      frm_grid_off_q      <= grid_off;
      frm_grid_above_q    <= grid_above;
      frm_grid_pend_q     <= grid_pend;
      frm_match_cnt_q     <= match_cnt;
      frm_miss_cnt_q      <= miss_cnt;
      frm_sob_done_q      <= sob_done;
      frm_tgt_framed_q    <= tgt_framed;
      frm_shadow_q        <= shadow;
      frm_shadow_cnt_q    <= shadow_cnt;
      frm_shadow_off_q    <= shadow_off;
      frm_shadow_above_q  <= shadow_above_in;
      frm_eob_pend_q      <= eob_pend;
      frm_eob_cnt_q       <= eob_cnt;
      frm_eob_lane_q      <= eob_lane;
      frm_eob_lost_q      <= eob_lost;
      frm_eob_miss_q      <= eob_miss;
      frm_eob_epoch_q     <= eob_epoch;
      frm_last_eob_q      <= last_eob;
      frm_last_eob_lane_q <= last_eob_lane;
      frm_epoch_q         <= epoch;
      frm_fail_lim_q      <= fail_lim;
    end
  end

  // Quality drop count
  reg                      fb_valid_q;
  reg                      fb_fail_q;
  reg  [IMT_EPOCH_W-1:0]   fb_epoch_q;
  reg  [IMT_COUNT_W-1:0]   qd_count_q;
  reg                      qd_drop_s1;
  reg                      qd_drop_s2;
  reg                      qd_hit;
  reg                      qd_req;
  reg  [IMT_COUNT_W-1:0]   qd_count;
  wire                     qd_busy = qd_drop_s1 || qd_drop_s2 || qd_drop_s3;

  always @(*) begin
    qd_count = qd_count_q;
    qd_req   = 1'b0;
    qd_hit   = fb_valid_q && frm_state_q == ST_LOCKED && fb_epoch_q == frm_epoch_q
               && !qd_busy && !sm_loss;
    if (sm_acq) begin
      qd_count = 4'd0;
    end else if (qd_hit) begin
      if (fb_fail_q) begin
        qd_count = qd_count_q + 1'b1;
        if (frm_fail_lim_q != 4'd0 && qd_count >= frm_fail_lim_q) begin
          qd_req   = 1'b1;
          qd_count = 4'd0;
        end
      end else begin
        qd_count = 4'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q   <= 1'b0;
      fb_fail_q    <= 1'b0;
      fb_epoch_q   <= {IMT_EPOCH_W{1'b0}};
      qd_count_q   <= 4'd0;
      qd_drop_s1   <= 1'b0;
      qd_drop_s2   <= 1'b0;
      qd_drop_s3   <= 1'b0;
      rx_lock      <= 1'b0;
      ev_lock_acq  <= 1'b0;
      ev_lock_lost <= 1'b0;
    end else begin
      fb_valid_q   <= fb_valid;
      fb_fail_q    <= fb_fail;
      fb_epoch_q   <= fb_epoch;
      qd_count_q   <= qd_count;
      // A drop in flight belongs to the lock it was counted in, so any lock change cancels it
      qd_drop_s1   <= qd_req && !sm_acq;
      qd_drop_s2   <= qd_drop_s1 && !sm_acq && !sm_loss;
      qd_drop_s3   <= qd_drop_s2 && !sm_acq && !sm_loss;
      ev_lock_acq  <= sm_acq;
      // A miss that ends a lock already dropped by the decoder is not a second loss
      ev_lock_lost <= qd_req || (sm_loss && !qd_busy);
      if (sm_acq) begin
        rx_lock <= 1'b1;
      end else if (qd_req || sm_loss) begin
        rx_lock <= 1'b0;
      end
    end
  end

  // Register the marks, and turn the block-start offset into its lane a cycle
  // after the decision to keep the encoder off the search path
  reg                      mark_sob_s4;
  reg  [MARK_STAGES-1:0]   mark_sob_sel_s4;
  reg  [LANE_W-1:0]        mark_sob_off_s4;
  reg                      mark_eob_s4;
  reg  [LANE_W-1:0]        mark_eob_lane_s4;
  reg                      mark_lost_s4;
  reg                      mark_miss_s4;
  reg  [IMT_EPOCH_W-1:0]   mark_epoch_s4;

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

  wire [LANE_W-1:0]        mark_sob_lane_s4 = mark_sob_off_s4 > SOB_PREV_MAX ? mark_sob_off_s4 - EOB_SHIFT
                                                                            : mark_sob_off_s4 + SOB_PREV_SHIFT;

  // Delay line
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
        dl_sob[stage]      <= dl_sob[stage-1] || (mark_sob_s4 && mark_sob_sel_s4[stage-MARK_FIRST]);
        dl_sob_lane[stage] <= mark_sob_sel_s4[stage-MARK_FIRST] ? mark_sob_lane_s4 : dl_sob_lane[stage-1];
        dl_eob[stage]      <= dl_eob[stage-1];
        dl_eob_lane[stage] <= dl_eob_lane[stage-1];
        dl_lost[stage]     <= dl_lost[stage-1];
        dl_miss[stage]     <= dl_miss[stage-1];
        dl_epoch[stage]    <= dl_epoch[stage-1];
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
