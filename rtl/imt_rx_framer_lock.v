// Framer lock state and block marks

module imt_rx_framer_lock (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         srch_valid_s3,
    input  wire [159:0] srch_match_s3,
    input  wire         frm_write_s3,
    input  wire [  3:0] frm_lock_cnt_s3,
    input  wire [  3:0] frm_unlock_cnt_s3,
    input  wire [  3:0] frm_fail_lim_s3,
    input  wire [  2:0] frm_age_s3,
    input  wire         qd_drop_s3,
    input  wire         shadow_in,
    input  wire [  6:0] shadow_cnt_in,
    input  wire [  7:0] shadow_off_in,
    input  wire [159:0] shadow_above_in,
    input  wire         take_shadow_early,
    input  wire         bound_first,
    input  wire [  7:0] bound_first_off,
    input  wire         bound_first_here,
    input  wire         bound_first_fired,
    input  wire         bound_first_last,
    input  wire [ 14:0] bound_first_next,
    input  wire [159:0] bound_first_next_above,
    input  wire         bound_second,
    input  wire         any_first,
    input  wire [  7:0] any_first_off,
    input  wire         any_first_here,
    input  wire         any_first_fired,
    input  wire         any_first_last,
    input  wire [ 14:0] any_first_next,
    input  wire [159:0] any_first_next_above,
    input  wire         any_second,
    output reg  [  1:0] frm_state_q,
    output reg  [159:0] frm_grid_above_q,
    output reg          frm_shadow_q,
    output reg  [  6:0] frm_shadow_cnt_q,
    output reg  [  7:0] frm_shadow_off_q,
    output reg  [159:0] frm_shadow_above_q,
    output reg  [  7:0] frm_eob_lane_q,
    output reg          frm_last_eob_q,
    output reg  [  7:0] frm_last_eob_lane_q,
    output reg  [  2:0] frm_epoch_q,
    output reg  [  3:0] frm_fail_lim_q,
    output reg          sm_acq,
    output reg          sm_loss,
    output reg          record_en,
    output reg  [  3:0] record_sel,
    output reg          mark_sob,
    output reg  [  4:0] mark_sob_sel,
    output reg  [  7:0] mark_sob_off,
    output reg          mark_eob,
    output reg  [  7:0] mark_eob_lane,
    output reg          mark_lost,
    output reg          mark_miss,
    output reg          mark_rival,
    output reg  [  2:0] mark_epoch
);

  `include "imt_params.vh"
  `include "imt_regmap.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer PAD_W = 1 << LANE_W;
  localparam integer GRID_W = 7;
  localparam integer AGE_W = 3;
  localparam integer MARK_STAGES = IMT_FRM_SPLIT_MAX + 1;
  localparam integer RECORD_SEL_W = 4;

  // Marker spacing in words and offsets
  localparam [GRID_W-1:0] GRID_SKIP_NEAR = 7'd101;
  localparam [GRID_W-1:0] GRID_SKIP_FAR = 7'd102;
  localparam [LANE_W-1:0] BLOCK_SHIFT = 8'd64;
  localparam [LANE_W-1:0] BLOCK_WRAP = 8'd96;
  localparam integer SHIFT_LANES = 64;
  localparam integer WRAP_LANES = 96;
  localparam [LANE_W-1:0] SOB_PREV_MAX = 8'd62;
  localparam [LANE_W-1:0] SOB_PREV_SHIFT = 8'd97;
  localparam [LANE_W-1:0] EOB_SHIFT = 8'd63;

  // Framer states
  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_LOCKED = 2'd2;

  // Shadow record sources
  localparam integer REC_BOUND_FIRST = 0;
  localparam integer REC_BOUND_SECOND = 1;
  localparam integer REC_ANY_FIRST = 2;
  localparam integer REC_ANY_SECOND = 3;

  // State
  reg  [       GRID_W-1:0] frm_grid_cnt_q;
  reg  [       LANE_W-1:0] frm_grid_off_q;
  reg                      frm_grid_pend_q;
  reg  [  IMT_COUNT_W-1:0] frm_match_cnt_q;
  reg  [  IMT_COUNT_W-1:0] frm_miss_cnt_q;
  reg                      frm_sob_done_q;
  reg                      frm_tgt_framed_q;
  reg                      frm_eob_pend_q;
  reg  [       GRID_W-1:0] frm_eob_cnt_q;
  reg                      frm_eob_lost_q;
  reg                      frm_eob_miss_q;
  reg  [  IMT_EPOCH_W-1:0] frm_eob_epoch_q;
  reg                      frm_eob_rival_q;
  reg                      frm_rival_q;

  // Offsets whose block would start at or before the last framed bit
  wire [         LANE_W:0] fired_limit = {1'b0, frm_eob_lane_q} + {1'b0, EOB_SHIFT};
  wire                     fired_reach = frm_eob_lane_q >= SOB_PREV_SHIFT;
  wire [       LANE_W-1:0] fired_far_limit = frm_eob_lane_q - SOB_PREV_SHIFT;
  wire                     last_reach = frm_last_eob_q && frm_last_eob_lane_q >= SOB_PREV_SHIFT;
  wire [       LANE_W-1:0] last_limit = frm_last_eob_lane_q - SOB_PREV_SHIFT;

  wire [        PAD_W-1:0] match_pad = {{PAD_W - LANES{1'b0}}, srch_match_s3};

  // Matches of the word below and above the tracked position. A drop that
  // takes the shadow moves that position before the word. The drop arrives
  // late, so it selects between two finished reductions.
  wire [        LANES-1:0] grid_below = ~{1'b1, frm_grid_above_q[LANES-1:1]};
  wire [        LANES-1:0] shadow_below = ~{1'b1, shadow_above_in[LANES-1:1]};
  wire                     grid_match_above = |(srch_match_s3 & frm_grid_above_q);
  wire                     grid_match_below = |(srch_match_s3 & grid_below);
  wire                     shadow_match_above = |(srch_match_s3 & shadow_above_in);
  wire                     shadow_match_below = |(srch_match_s3 & shadow_below);
  wire                     rival_any = |srch_match_s3;
  wire                     rival_above = take_shadow_early ? shadow_match_above : grid_match_above;
  wire                     rival_below = take_shadow_early ? shadow_match_below : grid_match_below;

  // Tests of the tracked position, made on the grid and on the shadow apart.
  // The drop selects among the results, so the offset mux stays off the
  // marker lookup.
  wire                     take_shadow_now = qd_drop_s3 && take_shadow_early;
  wire                     grid_due = frm_grid_cnt_q == {GRID_W{1'b0}};
  wire                     shadow_due = shadow_cnt_in == {GRID_W{1'b0}};
  wire                     grid_next = frm_grid_cnt_q == 7'd1;
  wire                     shadow_next = shadow_cnt_in == 7'd1;
  wire                     grid_marker = match_pad[frm_grid_off_q];
  wire                     shadow_marker = match_pad[shadow_off_in];
  wire                     grid_here = frm_grid_off_q > SOB_PREV_MAX;
  wire                     shadow_here = shadow_off_in > SOB_PREV_MAX;
  wire                     grid_before = {1'b0, frm_grid_off_q} <= fired_limit;
  wire                     shadow_before = {1'b0, shadow_off_in} <= fired_limit;
  wire                     grid_far = fired_reach && frm_grid_off_q <= fired_far_limit;
  wire                     shadow_far = fired_reach && shadow_off_in <= fired_far_limit;
  wire                     grid_last = last_reach && frm_grid_off_q <= last_limit;
  wire                     shadow_last = last_reach && shadow_off_in <= last_limit;

  // Next state
  reg  [              1:0] st;
  reg  [       GRID_W-1:0] grid_cnt;
  reg  [       LANE_W-1:0] grid_off;
  reg  [        LANES-1:0] grid_above;
  reg                      grid_pend;
  reg  [  IMT_COUNT_W-1:0] match_cnt;
  reg  [  IMT_COUNT_W-1:0] miss_cnt;
  reg                      sob_done;
  reg                      tgt_framed;
  reg                      shadow;
  reg  [       GRID_W-1:0] shadow_cnt;
  reg  [       LANE_W-1:0] shadow_off;
  reg                      eob_pend;
  reg  [       GRID_W-1:0] eob_cnt;
  reg  [       LANE_W-1:0] eob_lane;
  reg                      eob_lost;
  reg                      eob_miss;
  reg  [  IMT_EPOCH_W-1:0] eob_epoch;
  reg                      eob_rival;
  reg                      rival;
  reg                      last_eob;
  reg  [       LANE_W-1:0] last_eob_lane;
  reg  [  IMT_EPOCH_W-1:0] epoch;
  reg  [  IMT_COUNT_W-1:0] fail_lim;

  // Working values
  reg                      hit;
  reg                      hunt_en;
  reg                      hunt_lo_en;
  reg  [         LANE_W:0] found;
  reg                      lock_en;
  reg  [       LANE_W-1:0] lock_off;
  reg  [GRID_W+LANE_W-1:0] lock_next;
  reg  [        LANES-1:0] lock_next_above;
  reg                      lock_here;
  reg                      lock_fired;
  reg                      lock_last;
  reg                      lock_rival;
  reg                      sob_here;
  reg                      fired;
  reg                      framed;
  reg                      take_shadow;
  reg                      track_due;
  reg                      track_marker;
  reg                      track_here;
  reg                      track_start;
  reg                      track_before;
  reg                      track_fired;
  reg                      track_last;

  // Select the tests of the position in use
  always @(*) begin
    if (take_shadow_now) begin
      track_due    = shadow_due;
      track_marker = shadow_marker;
      track_here   = shadow_here;
      track_start  = (shadow_next && !shadow_here) || (shadow_due && shadow_here);
      track_before = shadow_before;
      track_fired  = shadow_due ? shadow_before : shadow_far;
      track_last   = shadow_last;
    end else begin
      track_due    = grid_due;
      track_marker = grid_marker;
      track_here   = grid_here;
      track_start  = (grid_next && !grid_here) || (grid_due && grid_here);
      track_before = grid_before;
      track_fired  = grid_due ? grid_before : grid_far;
      track_last   = grid_last;
    end
  end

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
    st              = frm_state_q;
    grid_cnt        = frm_grid_cnt_q;
    grid_off        = frm_grid_off_q;
    grid_above      = frm_grid_above_q;
    grid_pend       = frm_grid_pend_q;
    match_cnt       = frm_match_cnt_q;
    miss_cnt        = frm_miss_cnt_q;
    sob_done        = frm_sob_done_q;
    tgt_framed      = frm_tgt_framed_q;
    shadow          = shadow_in;
    shadow_cnt      = shadow_cnt_in;
    shadow_off      = shadow_off_in;
    eob_pend        = frm_eob_pend_q;
    eob_cnt         = frm_eob_cnt_q;
    eob_lane        = frm_eob_lane_q;
    eob_lost        = frm_eob_lost_q;
    eob_miss        = frm_eob_miss_q;
    eob_epoch       = frm_eob_epoch_q;
    eob_rival       = frm_eob_rival_q;
    rival           = frm_rival_q;
    last_eob        = frm_last_eob_q;
    last_eob_lane   = frm_last_eob_lane_q;
    epoch           = frm_epoch_q;
    fail_lim        = frm_fail_lim_q;
    sm_acq          = 1'b0;
    sm_loss         = 1'b0;
    mark_sob        = 1'b0;
    mark_sob_sel    = {MARK_STAGES{1'b0}};
    mark_sob_off    = {LANE_W{1'b0}};
    mark_eob        = 1'b0;
    mark_eob_lane   = {LANE_W{1'b0}};
    mark_lost       = 1'b0;
    mark_miss       = 1'b0;
    mark_rival      = 1'b0;
    mark_epoch      = {IMT_EPOCH_W{1'b0}};
    hit             = 1'b0;
    hunt_en         = 1'b0;
    hunt_lo_en      = 1'b0;
    found           = {1'b0, {LANE_W{1'b0}}};
    lock_en         = 1'b0;
    lock_off        = {LANE_W{1'b0}};
    lock_next       = {GRID_W + LANE_W{1'b0}};
    lock_next_above = {LANES{1'b0}};
    lock_here       = 1'b0;
    lock_fired      = 1'b0;
    lock_last       = 1'b0;
    lock_rival      = 1'b0;
    sob_here        = 1'b0;
    fired           = 1'b0;
    framed          = 1'b0;
    take_shadow     = 1'b0;
    record_en       = 1'b0;
    record_sel      = {RECORD_SEL_W{1'b0}};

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
        st         = ST_VERIFY;
        grid_cnt   = shadow_cnt_in;
        grid_off   = shadow_off_in;
        grid_above = shadow_above_in;
        grid_pend  = 1'b0;
        match_cnt  = 4'd1;
        if (frm_lock_cnt_s3 <= 4'd1) begin
          // The candidate lies inside the block just lost, so its block is never framed
          st         = ST_LOCKED;
          epoch      = epoch + 1'b1;
          sm_acq     = 1'b1;
          miss_cnt   = 4'd0;
          fail_lim   = frm_fail_lim_s3;
          tgt_framed = 1'b0;
          rival      = 1'b0;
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
      hit = track_due;

      // Close the framed block ending in this word
      last_eob = 1'b0;
      if (eob_pend) begin
        if (eob_cnt == {GRID_W{1'b0}}) begin
          fired         = 1'b1;
          mark_eob      = 1'b1;
          mark_eob_lane = eob_lane;
          mark_lost     = eob_lost;
          mark_miss     = eob_miss;
          mark_rival    = eob_rival;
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
          if (track_start) begin
            framed = !eob_pend && !(fired && track_fired);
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
              eob_rival       = 1'b0;
            end
            tgt_framed = framed;
            sob_done   = !hit;
            shadow     = 1'b0;
          end

          if (hit) begin
            // Close the rival window at the marker and open the next above it
            if (tgt_framed) begin
              eob_rival = rival || rival_below;
            end
            rival = rival_above;

            // Check the marker with the settings of this word
            fail_lim = frm_fail_lim_s3;
            sob_done = 1'b0;
            if (track_marker) begin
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
              shadow               = 1'b0;
              record_en            = 1'b1;
              record_sel           = 4'b0001 << REC_BOUND_FIRST;
              {grid_cnt, grid_off} = next_marker(grid_off);
              grid_above           = above_next({1'b1, grid_above[LANES-1:1]});
              tgt_framed           = 1'b0;
            end
          end else begin
            rival    = rival || rival_any;
            grid_cnt = grid_cnt - 1'b1;
            if (!(grid_cnt == {GRID_W{1'b0}} && grid_off <= SOB_PREV_MAX)) begin
              record_en  = !shadow;
              record_sel = 4'b0001 << REC_ANY_FIRST;
            end
          end
        end

        ST_VERIFY: begin
          if (hit) begin
            if (track_marker) begin
              match_cnt = match_cnt + 1'b1;
              if (match_cnt >= frm_lock_cnt_s3) begin
                lock_en    = 1'b1;
                lock_off   = grid_off;
                lock_next  = next_marker(grid_off);
                lock_next_above = above_next({1'b1, grid_above[LANES-1:1]});
                lock_here  = track_here;
                lock_fired = track_before;
                lock_last  = track_last;
                lock_rival = rival_above;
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
          // A pending grid position is always due in the next word, because a
          // drop sets it only while a marked start waits for its marker word.
          hunt_en = 1'b1;
          if (grid_pend) begin
            grid_pend  = 1'b0;
            hunt_lo_en = 1'b1;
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
            lock_rival = hunt_lo_en ? bound_second : any_second;
            record_sel = hunt_lo_en ? 4'b0001 << REC_BOUND_SECOND : 4'b0001 << REC_ANY_SECOND;
          end else begin
            st                   = ST_VERIFY;
            match_cnt            = 4'd1;
            {grid_cnt, grid_off} = hunt_lo_en ? bound_first_next : any_first_next;
            grid_above           = hunt_lo_en ? bound_first_next_above : any_first_next_above;
          end
        end
      end

      // Lock and frame the block at the lock position
      if (lock_en) begin
        st                   = ST_LOCKED;
        epoch                = epoch + 1'b1;
        sm_acq               = 1'b1;
        miss_cnt             = 4'd0;
        fail_lim             = frm_fail_lim_s3;
        sob_done             = 1'b0;
        tgt_framed           = 1'b0;
        {grid_cnt, grid_off} = lock_next;
        grid_above           = lock_next_above;
        shadow               = 1'b0;
        record_en            = 1'b1;
        rival                = lock_rival;
        sob_here             = lock_here;
        if (sob_here) begin
          framed = !eob_pend && !(fired && lock_fired);
        end else begin
          framed = !eob_pend && !fired && !lock_last && frm_age_s3 <= IMT_FRM_SPLIT_MAX[AGE_W-1:0];
        end
        if (framed) begin
          mark_sob     = 1'b1;
          mark_sob_sel = sob_here ? 5'b00001 : (5'b00001 << frm_age_s3);
          mark_sob_off = lock_off;
          eob_pend     = 1'b1;
          eob_cnt      = GRID_SKIP_NEAR;
          eob_lane     = lock_off;
          eob_lost     = 1'b0;
          eob_miss     = 1'b0;
          eob_epoch    = epoch;
          eob_rival    = 1'b0;
        end
      end

      // Record the first match after the current block start
      if (shadow && shadow_cnt != {GRID_W{1'b0}}) begin
        shadow_cnt = shadow_cnt - 1'b1;
      end
      record_en = record_en && st == ST_LOCKED;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state_q         <= ST_HUNT;
      frm_grid_cnt_q      <= {GRID_W{1'b0}};
      frm_grid_off_q      <= {LANE_W{1'b0}};
      frm_grid_above_q    <= {{LANES - 1{1'b1}}, 1'b0};
      frm_grid_pend_q     <= 1'b0;
      frm_match_cnt_q     <= 4'd0;
      frm_miss_cnt_q      <= 4'd0;
      frm_sob_done_q      <= 1'b0;
      frm_tgt_framed_q    <= 1'b0;
      frm_shadow_q        <= 1'b0;
      frm_shadow_cnt_q    <= {GRID_W{1'b0}};
      frm_shadow_off_q    <= {LANE_W{1'b0}};
      frm_shadow_above_q  <= {{LANES - 1{1'b1}}, 1'b0};
      frm_eob_pend_q      <= 1'b0;
      frm_eob_cnt_q       <= {GRID_W{1'b0}};
      frm_eob_lane_q      <= {LANE_W{1'b0}};
      frm_eob_lost_q      <= 1'b0;
      frm_eob_miss_q      <= 1'b0;
      frm_eob_epoch_q     <= {IMT_EPOCH_W{1'b0}};
      frm_eob_rival_q     <= 1'b0;
      frm_rival_q         <= 1'b0;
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
      frm_eob_rival_q     <= eob_rival;
      frm_rival_q         <= rival;
      frm_last_eob_q      <= last_eob;
      frm_last_eob_lane_q <= last_eob_lane;
      frm_epoch_q         <= epoch;
      frm_fail_lim_q      <= fail_lim;
    end
  end

endmodule
