// Receive framer

module imt_rx_framer (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rx_in_valid,
    input  wire [799:0] rx_in_llr,
    input  wire [  7:0] rx_in_erase,
    input  wire [ 63:0] cfg_align,
    input  wire [  5:0] cfg_threshold,
    input  wire [  3:0] cfg_lock_count,
    input  wire [  3:0] cfg_unlock_count,
    input  wire [  3:0] cfg_fail_limit,
    input  wire         cfg_framer_write,
    input  wire         fb_valid,
    input  wire         fb_fail,
    input  wire [  2:0] fb_epoch,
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
    output wire         rx_lock,
    output wire         ev_lock_acq,
    output wire         ev_lock_lost,
    output wire [  3:0] ev_erase_count
);

  // Input stage and settings
  wire         frm_valid_s1;
  wire [222:0] frm_window_s1;
  wire         frm_first_s2;
  wire         frm_write_s3;
  wire [  3:0] frm_lock_cnt_s3;
  wire [  3:0] frm_unlock_cnt_s3;
  wire [  3:0] frm_fail_lim_s3;
  wire [  2:0] frm_age_s3;

  // Marker search
  wire         srch_valid_s3;
  wire [159:0] srch_match_s3;

  // Lock state seen by the searches and the quality drop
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

  // Candidates
  wire         shadow_in;
  wire [  6:0] shadow_cnt_in;
  wire [  7:0] shadow_off_in;
  wire [159:0] shadow_above_in;
  wire         take_shadow_early;
  wire         bound_first;
  wire [  7:0] bound_first_off;
  wire         bound_first_here;
  wire         bound_first_fired;
  wire         bound_first_last;
  wire [ 14:0] bound_first_next;
  wire [159:0] bound_first_next_above;
  wire         bound_second;
  wire         any_first;
  wire [  7:0] any_first_off;
  wire         any_first_here;
  wire         any_first_fired;
  wire         any_first_last;
  wire [ 14:0] any_first_next;
  wire [159:0] any_first_next_above;
  wire         any_second;

  // Block marks
  wire         mark_sob;
  wire [  4:0] mark_sob_sel;
  wire [  7:0] mark_sob_off;
  wire         mark_eob;
  wire [  7:0] mark_eob_lane;
  wire         mark_lost;
  wire         mark_miss;
  wire         mark_rival;
  wire [  2:0] mark_epoch;

  // Quality drop, aligned with the word after the releasing cycle
  wire         qd_drop_s3;

  imt_rx_framer_line u_line (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_in_valid      (rx_in_valid),
      .rx_in_llr        (rx_in_llr),
      .rx_in_erase      (rx_in_erase),
      .cfg_lock_count   (cfg_lock_count),
      .cfg_unlock_count (cfg_unlock_count),
      .cfg_fail_limit   (cfg_fail_limit),
      .cfg_framer_write (cfg_framer_write),
      .mark_sob         (mark_sob),
      .mark_sob_sel     (mark_sob_sel),
      .mark_sob_off     (mark_sob_off),
      .mark_eob         (mark_eob),
      .mark_eob_lane    (mark_eob_lane),
      .mark_lost        (mark_lost),
      .mark_miss        (mark_miss),
      .mark_epoch       (mark_epoch),
      .frm_valid_s1     (frm_valid_s1),
      .frm_window_s1    (frm_window_s1),
      .frm_first_s2     (frm_first_s2),
      .frm_write_s3     (frm_write_s3),
      .frm_lock_cnt_s3  (frm_lock_cnt_s3),
      .frm_unlock_cnt_s3(frm_unlock_cnt_s3),
      .frm_fail_lim_s3  (frm_fail_lim_s3),
      .frm_age_s3       (frm_age_s3),
      .frm_valid        (frm_valid),
      .frm_llr          (frm_llr),
      .frm_erase        (frm_erase),
      .frm_sob          (frm_sob),
      .frm_sob_lane     (frm_sob_lane),
      .frm_eob          (frm_eob),
      .frm_eob_lane     (frm_eob_lane),
      .frm_lock_lost    (frm_lock_lost),
      .frm_marker_miss  (frm_marker_miss),
      .frm_epoch        (frm_epoch),
      .ev_erase_count   (ev_erase_count)
  );

  imt_rx_framer_search u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .srch_valid_s1    (frm_valid_s1),
      .srch_window_s1   (frm_window_s1),
      .srch_align_s1    (cfg_align),
      .srch_threshold_s1(cfg_threshold),
      .srch_first_s2    (frm_first_s2),
      .srch_valid_s3    (srch_valid_s3),
      .srch_match_s3    (srch_match_s3)
  );

  imt_rx_framer_cand u_cand (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .srch_match_s3         (srch_match_s3),
      .qd_drop_s3            (qd_drop_s3),
      .frm_grid_above_q      (frm_grid_above_q),
      .frm_shadow_q          (frm_shadow_q),
      .frm_shadow_cnt_q      (frm_shadow_cnt_q),
      .frm_shadow_off_q      (frm_shadow_off_q),
      .frm_shadow_above_q    (frm_shadow_above_q),
      .frm_eob_lane_q        (frm_eob_lane_q),
      .frm_last_eob_q        (frm_last_eob_q),
      .frm_last_eob_lane_q   (frm_last_eob_lane_q),
      .record_en             (record_en),
      .record_sel            (record_sel),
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
      .any_second            (any_second)
  );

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

  imt_rx_framer_quality u_quality (
      .clk           (clk),
      .rst_n         (rst_n),
      .fb_valid      (fb_valid),
      .fb_fail       (fb_fail),
      .fb_epoch      (fb_epoch),
      .frm_state_q   (frm_state_q),
      .frm_epoch_q   (frm_epoch_q),
      .frm_fail_lim_q(frm_fail_lim_q),
      .sm_acq        (sm_acq),
      .sm_loss       (sm_loss),
      .mark_eob      (mark_eob),
      .mark_rival    (mark_rival),
      .qd_drop_s3    (qd_drop_s3),
      .rx_lock       (rx_lock),
      .ev_lock_acq   (ev_lock_acq),
      .ev_lock_lost  (ev_lock_lost)
  );

endmodule
