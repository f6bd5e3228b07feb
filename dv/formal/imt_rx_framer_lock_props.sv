// Framer lock state proof

module imt_rx_framer_lock_props (
    input wire         clk,
    input wire         rst_n,
    input wire         srch_valid_s3,
    input wire [159:0] srch_match_s3,
    input wire         frm_write_s3,
    input wire [  3:0] frm_lock_cnt_s3,
    input wire [  3:0] frm_unlock_cnt_s3,
    input wire [  3:0] frm_fail_lim_s3,
    input wire [  2:0] frm_age_s3,
    input wire         qd_drop_s3,
    input wire         shadow_in,
    input wire [  6:0] shadow_cnt_in,
    input wire [  7:0] shadow_off_in,
    input wire [159:0] shadow_above_in,
    input wire         take_shadow_early,
    input wire         bound_first,
    input wire [  7:0] bound_first_off,
    input wire         bound_first_here,
    input wire         bound_first_fired,
    input wire         bound_first_last,
    input wire [ 14:0] bound_first_next,
    input wire [159:0] bound_first_next_above,
    input wire         bound_second,
    input wire         any_first,
    input wire [  7:0] any_first_off,
    input wire         any_first_here,
    input wire         any_first_fired,
    input wire         any_first_last,
    input wire [ 14:0] any_first_next,
    input wire [159:0] any_first_next_above,
    input wire         any_second
);

  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_LOCKED = 2'd2;
  localparam [7:0] SOB_PREV_MAX = 8'd62;

  wire [  1:0] frm_state_q;
  wire [159:0] frm_grid_above_q;
  wire         frm_shadow_q;
  wire [  6:0] frm_shadow_cnt_q;
  wire [  7:0] frm_shadow_off_q;
  wire [159:0] frm_shadow_above_q;
  wire [  7:0] frm_eob_lane_q;
  wire         frm_last_eob_q;
  wire [  7:0] frm_last_eob_lane_q;
  wire [  2:0] frm_epoch_q;
  wire [  3:0] frm_fail_lim_q;
  wire         sm_acq;
  wire         sm_loss;
  wire         record_en;
  wire [  3:0] record_sel;
  wire         mark_sob;
  wire [  4:0] mark_sob_sel;
  wire [  7:0] mark_sob_off;
  wire         mark_eob;
  wire [  7:0] mark_eob_lane;
  wire         mark_lost;
  wire         mark_miss;
  wire         mark_rival;
  wire [  2:0] mark_epoch;

  // Every input free, the search results and the shadow record included
  imt_rx_framer_lock u_lock (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .srch_valid_s3         (srch_valid_s3),
      .srch_match_s3         (srch_match_s3),
      .frm_write_s3          (frm_write_s3),
      .frm_lock_cnt_s3       (frm_lock_cnt_s3),
      .frm_unlock_cnt_s3     (frm_unlock_cnt_s3),
      .frm_fail_lim_s3       (frm_fail_lim_s3),
      .frm_age_s3            (frm_age_s3),
      .qd_drop_s3            (qd_drop_s3),
      .shadow_in             (shadow_in),
      .shadow_cnt_in         (shadow_cnt_in),
      .shadow_off_in         (shadow_off_in),
      .shadow_above_in       (shadow_above_in),
      .take_shadow_early     (take_shadow_early),
      .bound_first           (bound_first),
      .bound_first_off       (bound_first_off),
      .bound_first_here      (bound_first_here),
      .bound_first_fired     (bound_first_fired),
      .bound_first_last      (bound_first_last),
      .bound_first_next      (bound_first_next),
      .bound_first_next_above(bound_first_next_above),
      .bound_second          (bound_second),
      .any_first             (any_first),
      .any_first_off         (any_first_off),
      .any_first_here        (any_first_here),
      .any_first_fired       (any_first_fired),
      .any_first_last        (any_first_last),
      .any_first_next        (any_first_next),
      .any_first_next_above  (any_first_next_above),
      .any_second            (any_second),
      .frm_state_q           (frm_state_q),
      .frm_grid_above_q      (frm_grid_above_q),
      .frm_shadow_q          (frm_shadow_q),
      .frm_shadow_cnt_q      (frm_shadow_cnt_q),
      .frm_shadow_off_q      (frm_shadow_off_q),
      .frm_shadow_above_q    (frm_shadow_above_q),
      .frm_eob_lane_q        (frm_eob_lane_q),
      .frm_last_eob_q        (frm_last_eob_q),
      .frm_last_eob_lane_q   (frm_last_eob_lane_q),
      .frm_epoch_q           (frm_epoch_q),
      .frm_fail_lim_q        (frm_fail_lim_q),
      .sm_acq                (sm_acq),
      .sm_loss               (sm_loss),
      .record_en             (record_en),
      .record_sel            (record_sel),
      .mark_sob              (mark_sob),
      .mark_sob_sel          (mark_sob_sel),
      .mark_sob_off          (mark_sob_off),
      .mark_eob              (mark_eob),
      .mark_eob_lane         (mark_eob_lane),
      .mark_lost             (mark_lost),
      .mark_miss             (mark_miss),
      .mark_rival            (mark_rival),
      .mark_epoch            (mark_epoch)
  );

  // Start from reset
  reg started = 1'b0;
  reg lock_framed_q = 1'b0;

  always @(posedge clk) begin
    started       <= 1'b1;
    lock_framed_q <= rst_n && u_lock.lock_en && u_lock.framed;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Check each property
  always @* begin
    if (rst_n && started) begin
      // the state encoding stays legal
      assert (frm_state_q != 2'd3);

      // a start marked one word ahead waits for its marker in the next word
      if (u_lock.frm_sob_done_q) begin
        assert (frm_state_q == ST_LOCKED);
        assert (u_lock.frm_grid_cnt_q == 7'd0);
        assert (u_lock.frm_grid_off_q <= SOB_PREV_MAX);
      end

      // the block framed where the lock completes has no rival
      if (lock_framed_q) begin
        assert (!u_lock.frm_eob_rival_q);
      end

      // a hunt left pending by a drop waits for that same word
      if (u_lock.frm_grid_pend_q) begin
        assert (frm_state_q == ST_HUNT);
        assert (u_lock.frm_grid_cnt_q == 7'd0);
      end
    end
  end

endmodule
