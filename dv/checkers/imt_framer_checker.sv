// Framer assertions

module imt_framer_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       frm_valid,
    input logic       frm_sob,
    input logic [7:0] frm_sob_lane,
    input logic       frm_eob,
    input logic [7:0] frm_eob_lane,
    input logic [3:0] cfg_lock_count,
    input logic [3:0] cfg_unlock_count,
    input logic [3:0] frm_lock_cnt_s3,
    input logic [3:0] frm_unlock_cnt_s3,
    input logic       mark_sob,
    input logic [4:0] mark_sob_sel,
    input logic       record_en,
    input logic [3:0] record_sel,
    input logic       qd_drop_s3,
    input logic [1:0] frm_state_q,
    input logic       rx_lock,
    input logic       mark_eob,
    input logic [2:0] mark_epoch,
    input logic       fb_valid,
    input logic [2:0] fb_epoch
);

  localparam int LANES = 160;
  localparam int BLOCK_BITS = 16384;
  localparam int MIN_GAP = 102;

  // Track the framed block on the output
  logic        open_q;
  int unsigned lanes_q;
  int unsigned since_sob_q;
  bit          seen_sob_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      lanes_q     <= 0;
      since_sob_q <= 0;
      seen_sob_q  <= 1'b0;
    end else begin
      since_sob_q <= frm_sob ? 1 : since_sob_q + 1;
      if (frm_sob) seen_sob_q <= 1'b1;
      if (frm_valid) begin
        if (frm_sob) begin
          open_q  <= 1'b1;
          lanes_q <= LANES - frm_sob_lane;
        end else if (frm_eob) begin
          open_q <= 1'b0;
        end else if (open_q) begin
          lanes_q <= lanes_q + LANES;
        end
      end
    end
  end

  // Marks only on accepted words, with lanes in range
  a_marks_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (frm_sob || frm_eob) |-> frm_valid);
  a_lane_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (frm_sob |-> frm_sob_lane < LANES) and (frm_eob |-> frm_eob_lane < LANES));

  // Blocks start and end in turn
  a_eob_needs_sob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_eob |-> open_q);
  a_sob_after_eob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_sob |-> (!open_q || (frm_eob && frm_eob_lane < frm_sob_lane)));

  // Exactly one block of positions from sob to eob
  a_block_length :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_eob |-> lanes_q + frm_eob_lane + 1 == BLOCK_BITS);

  // Framed blocks at least 102 cycles apart
  a_block_gap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (frm_sob && seen_sob_q) |-> since_sob_q >= MIN_GAP);

  // One delay-line stage takes a late block start
  a_sob_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      mark_sob_sel
  ) && (mark_sob_sel != 5'd0 || !mark_sob));

  // One source feeds the shadow record
  a_record_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      record_sel
  ) && (!record_en || record_sel != 4'd0));

  // A drop reaches the word pipeline only while locked
  a_drop_locked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    qd_drop_s3 |-> frm_state_q == 2'd2);

  // Counts are never zero
  a_counts_nonzero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cfg_lock_count != 4'd0 && cfg_unlock_count != 4'd0
    && frm_lock_cnt_s3 != 4'd0 && frm_unlock_cnt_s3 != 4'd0);

  // State encoding stays legal
  a_state_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_state_q != 2'd3);

  // Feedback comes once per framed block, in framing order, with its epoch.
  // The rival queue of the quality drop relies on this.
  logic [2:0] pending_epoch[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_epoch.delete();
    end else if (!imt_chk_pkg::startup_hold) begin
      if (fb_valid) begin
        a_feedback_has_block :
        assert (pending_epoch.size() > 0)
        else $error("feedback without a framed block waiting for it");
        if (pending_epoch.size() > 0) begin
          a_feedback_epoch :
          assert (pending_epoch[0] == fb_epoch)
          else $error("feedback epoch %0d, oldest framed block %0d", fb_epoch, pending_epoch[0]);
          void'(pending_epoch.pop_front());
        end
      end
      if (mark_eob) pending_epoch.push_back(mark_epoch);
    end
  end

  c_block_framed :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) frm_eob);
  c_late_sob :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) mark_sob && mark_sob_sel[4]);
  c_end_and_start :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) frm_sob && frm_eob);
  c_lock :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $rose(
      rx_lock
  ));

endmodule

bind imt_rx_framer imt_framer_checker u_framer_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .frm_valid        (frm_valid),
    .frm_sob          (frm_sob),
    .frm_sob_lane     (frm_sob_lane),
    .frm_eob          (frm_eob),
    .frm_eob_lane     (frm_eob_lane),
    .cfg_lock_count   (cfg_lock_count),
    .cfg_unlock_count (cfg_unlock_count),
    .frm_lock_cnt_s3  (frm_lock_cnt_s3),
    .frm_unlock_cnt_s3(frm_unlock_cnt_s3),
    .mark_sob         (mark_sob),
    .mark_sob_sel     (mark_sob_sel),
    .record_en        (record_en),
    .record_sel       (record_sel),
    .qd_drop_s3       (qd_drop_s3),
    .frm_state_q      (frm_state_q),
    .rx_lock          (rx_lock),
    .mark_eob         (mark_eob),
    .mark_epoch       (mark_epoch),
    .fb_valid         (fb_valid),
    .fb_epoch         (fb_epoch)
);

// Framer quality-drop assertions

module imt_framer_quality_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       mark_eob,
    input logic       mark_rival,
    input logic       fb_valid_q,
    input logic       rival_pop,
    input logic [4:0] rival_write,
    input logic [4:0] qd_rival_q,
    input logic [2:0] qd_rival_cnt_q
);

  localparam int DEPTH = 5;

  // A pushed flag lands in exactly one entry
  a_rival_write_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      rival_write
  ) && ((rival_write != 5'd0) == mark_eob));

  // The queue never overflows or runs dry
  a_rival_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (mark_eob && !rival_pop) |-> qd_rival_cnt_q < DEPTH);
  a_rival_count_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    qd_rival_cnt_q <= DEPTH);
  a_rival_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fb_valid_q |-> qd_rival_cnt_q != 3'd0);

  // The head holds the flag of the oldest block still waiting for feedback
  logic expected_rival[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_rival.delete();
    end else if (!imt_chk_pkg::startup_hold) begin
      if (fb_valid_q && expected_rival.size() > 0) begin
        a_rival_head :
        assert (qd_rival_q[0] == expected_rival[0])
        else $error("rival head %b, oldest framed block %b", qd_rival_q[0], expected_rival[0]);
        void'(expected_rival.pop_front());
      end
      if (mark_eob) expected_rival.push_back(mark_rival);
    end
  end

  c_rival_counted :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fb_valid_q && qd_rival_q[0]);
  c_rival_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    qd_rival_cnt_q == DEPTH);

endmodule

bind imt_rx_framer_quality imt_framer_quality_checker u_framer_quality_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mark_eob      (mark_eob),
    .mark_rival    (mark_rival),
    .fb_valid_q    (fb_valid_q),
    .rival_pop     (rival_pop),
    .rival_write   (rival_write),
    .qd_rival_q    (qd_rival_q),
    .qd_rival_cnt_q(qd_rival_cnt_q)
);

// Framer lock-state assertions

module imt_framer_lock_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         srch_valid_s3,
    input logic [159:0] srch_match_s3,
    input logic         qd_drop_s3,
    input logic [  1:0] frm_state_q,
    input logic [  6:0] frm_grid_cnt_q,
    input logic [  7:0] frm_grid_off_q,
    input logic [159:0] frm_grid_above_q,
    input logic         frm_grid_pend_q,
    input logic         frm_sob_done_q,
    input logic         frm_tgt_framed_q,
    input logic         frm_shadow_q,
    input logic [  7:0] frm_shadow_off_q,
    input logic [159:0] frm_shadow_above_q,
    input logic         mark_sob,
    input logic [  7:0] mark_sob_off,
    input logic         sm_loss
);

  localparam int LANES = 160;
  localparam logic [1:0] ST_HUNT = 2'd0;
  localparam logic [1:0] ST_LOCKED = 2'd2;
  localparam logic [7:0] SOB_PREV_MAX = 8'd62;

  function automatic logic [LANES-1:0] thermometer(logic [7:0] offset);
    for (int lane = 0; lane < LANES; lane++) thermometer[lane] = lane > offset;
  endfunction

  // Search bounds agree with the offsets they stand for. The shadow bound
  // is checked only while a shadow candidate is held, because an empty record
  // loads zeros into both.
  a_grid_above :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   frm_grid_above_q == thermometer(
      frm_grid_off_q
  ));
  a_shadow_above :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   frm_shadow_q |-> frm_shadow_above_q == thermometer(
      frm_shadow_off_q
  ));

  // A start marked one word ahead waits only for its marker word, and so does
  // the hunt that a drop leaves pending on it
  a_sob_done_due :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_sob_done_q |-> frm_state_q == ST_LOCKED && frm_grid_cnt_q == 7'd0
                       && frm_grid_off_q <= SOB_PREV_MAX);
  a_grid_pend_due :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    frm_grid_pend_q |-> frm_state_q == ST_HUNT && frm_grid_cnt_q == 7'd0);

  // Grid block starts and marker checks of the locked state. A relock after the
  // last miss can mark a block start in the same word, at a higher offset.
  logic locked_word;
  logic start_prev;
  logic start_here;
  logic marker_here;
  logic grid_marked;
  logic unframed_start;
  logic unframed_check;

  always_comb begin
    locked_word    = srch_valid_s3 && !qd_drop_s3 && frm_state_q == ST_LOCKED;
    marker_here    = frm_grid_cnt_q == 7'd0;
    start_prev     = frm_grid_cnt_q == 7'd1 && frm_grid_off_q <= SOB_PREV_MAX;
    start_here     = marker_here && frm_grid_off_q > SOB_PREV_MAX;
    grid_marked    = mark_sob && mark_sob_off == frm_grid_off_q;
    unframed_start = locked_word && (start_prev || start_here) && !grid_marked;
    unframed_check = locked_word && marker_here && (start_here ? !grid_marked : !frm_tgt_framed_q);
  end

  c_grid_start_unframed :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    unframed_start);
  c_unframed_miss :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    unframed_check && !srch_match_s3[frm_grid_off_q]);
  c_unframed_loss :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    unframed_check && !srch_match_s3[frm_grid_off_q] && sm_loss);

endmodule

bind imt_rx_framer_lock imt_framer_lock_checker u_framer_lock_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .srch_valid_s3     (srch_valid_s3),
    .srch_match_s3     (srch_match_s3),
    .qd_drop_s3        (qd_drop_s3),
    .frm_state_q       (frm_state_q),
    .frm_grid_cnt_q    (frm_grid_cnt_q),
    .frm_grid_off_q    (frm_grid_off_q),
    .frm_grid_above_q  (frm_grid_above_q),
    .frm_grid_pend_q   (frm_grid_pend_q),
    .frm_sob_done_q    (frm_sob_done_q),
    .frm_tgt_framed_q  (frm_tgt_framed_q),
    .frm_shadow_q      (frm_shadow_q),
    .frm_shadow_off_q  (frm_shadow_off_q),
    .frm_shadow_above_q(frm_shadow_above_q),
    .mark_sob          (mark_sob),
    .mark_sob_off      (mark_sob_off),
    .sm_loss           (sm_loss)
);
