// Pilot unit assertions

module imt_crx_pilot_checker (
    input logic clk,
    input logic rst_n,

    input logic       bps_valid,
    input logic [1:0] acq_state,
    input logic       rel_valid,
    input logic [1:0] delay,
    input logic       delay_y,
    input logic       wrap_x,
    input logic       wrap_y,
    input logic [4:0] lane_x,
    input logic [4:0] lane_y,
    input logic [4:0] lane_common,
    input logic [1:0] delay_x_sel,
    input logic [1:0] delay_y_sel,
    input logic [1:0] dec_next_x,
    input logic [1:0] dec_next_y,
    input logic [1:0] dec_cur_x,
    input logic [1:0] dec_cur_y,
    input logic       locked_x,
    input logic       locked_y,

    input logic        pil_valid,
    input logic [15:0] pil_tag,
    input logic [ 4:0] pil_lane,
    input logic [20:0] pil_erase,
    input logic        pil_fb_valid,
    input logic [15:0] pil_fb_tag,
    input logic        pil_fb_dd_x,
    input logic        pil_fb_dd_y,
    input logic [ 1:0] pil_fb_quad_x,
    input logic [ 1:0] pil_fb_quad_y,
    input logic [ 1:0] pil_fb_pilot_x,
    input logic [ 1:0] pil_fb_pilot_y,
    input logic        pil_ev_valid,
    input logic [15:0] pil_ev_tag,
    input logic        pil_ev_lane_ok,
    input logic        pil_ev_lane_fail,
    input logic        pil_ev_sync_ok,
    input logic        pil_ev_singular,
    input logic        pil_ev_disagree,
    input logic        pil_ev_slip
);

  localparam logic [1:0] ST_LANE = 2'd1;
  localparam logic [1:0] ST_SYNC = 2'd2;
  localparam logic [1:0] ST_LOCKED = 2'd3;
  localparam int LANES = 21;

  // Count the arriving words up to the depth of the line
  int arrived_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arrived_q <= 0;
    else if (bps_valid && arrived_q < 4) arrived_q <= arrived_q + 1;
  end

  // One release per word arriving beyond the fourth, one cycle later
  a_release_per_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) |-> pil_ev_valid == ($past(bps_valid) && $past(arrived_q) == 4));

  // Constant offsets of the three outputs
  a_feedback_with_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_fb_valid == pil_ev_valid && (!pil_ev_valid || pil_fb_tag == pil_ev_tag));
  a_word_after_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) |-> pil_valid == $past(pil_ev_valid));
  a_word_tag :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_valid |-> pil_tag == $past(pil_ev_tag));

  // No unerased symbol unless released in LOCKED
  a_erased_unless_locked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (pil_valid && $past(acq_state) != ST_LOCKED) |-> &pil_erase);
  a_feedback_zero_between :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !pil_fb_valid |-> (pil_fb_quad_x == 2'd0 && pil_fb_quad_y == 2'd0 && pil_fb_pilot_x == 2'd0 &&
                       pil_fb_pilot_y == 2'd0));
  a_dd_only_locked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (pil_fb_dd_x || pil_fb_dd_y) |-> (pil_fb_valid && acq_state == ST_LOCKED));

  // Events only in a release and in the state that makes them
  a_events_in_state :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    ((pil_ev_lane_ok || pil_ev_lane_fail) |-> (pil_ev_valid && acq_state == ST_LANE))
    and ((pil_ev_sync_ok || pil_ev_singular) |-> (pil_ev_valid && acq_state == ST_SYNC))
    and ((pil_ev_slip || pil_ev_disagree) |-> (pil_ev_valid && acq_state == ST_LOCKED)));
  a_events_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      {pil_ev_lane_ok, pil_ev_lane_fail}
  ) && $onehot0(
      {pil_ev_sync_ok, pil_ev_singular}
  ));

  // Alignment selects: one delay per output, and at most one output delayed
  a_delay_x_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot(
      {delay_x_sel == 2'd0, delay_x_sel == 2'd1, delay_x_sel == 2'd2}
  ));
  a_delay_y_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot(
      {delay_y_sel == 2'd0, delay_y_sel == 2'd1, delay_y_sel == 2'd2}
  ));
  a_one_output_delayed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      {delay_x_sel != 2'd0, delay_y_sel != 2'd0}
  ) && (!delay_y || delay != 2'd0));
  a_wrap_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      {wrap_x, wrap_y}
  ) && (!wrap_x || delay_x_sel != 2'd0) && (!wrap_y || delay_y_sel != 2'd0));

  // Lane result in range and pilots in one common lane
  a_lanes_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    lane_x < LANES && lane_y < LANES && lane_common < LANES && (!pil_valid || pil_lane < LANES));
  a_common_lane :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    lane_common == (32'(lane_x) + 32'(delay_x_sel)) % LANES
    && lane_common == (32'(lane_y) + 32'(delay_y_sel)) % LANES);

  // Decision codes legal, and the checkers stop outside SYNC
  a_decisions_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    dec_cur_x != 2'd3 && dec_cur_y != 2'd3
    && (!rel_valid || (dec_next_x != 2'd3 && dec_next_y != 2'd3)));
  a_checkers_cleared :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (rel_valid && acq_state != ST_SYNC) |=> !locked_x && !locked_y);

  c_slip :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_ev_slip);
  c_disagree :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_ev_disagree);
  c_singular :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_ev_singular);
  c_wrap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_ev_valid && (wrap_x || wrap_y) && acq_state == ST_LOCKED);

endmodule

bind imt_crx_pilot imt_crx_pilot_checker u_crx_pilot_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .bps_valid       (bps_valid),
    .acq_state       (acq_state),
    .rel_valid       (pil_rel_s1),
    .delay           (delay),
    .delay_y         (delay_y),
    .wrap_x          (wrap_x),
    .wrap_y          (wrap_y),
    .lane_x          (lane_x),
    .lane_y          (lane_y),
    .lane_common     (lane_common),
    .delay_x_sel     (delay_x_sel),
    .delay_y_sel     (delay_y_sel),
    .dec_next_x      (dec_next_x),
    .dec_next_y      (dec_next_y),
    .dec_cur_x       (dec_cur_x),
    .dec_cur_y       (dec_cur_y),
    .locked_x        (u_sync_x.locked),
    .locked_y        (u_sync_y.locked),
    .pil_valid       (pil_valid),
    .pil_tag         (pil_tag),
    .pil_lane        (pil_lane),
    .pil_erase       (pil_erase),
    .pil_fb_valid    (pil_fb_valid),
    .pil_fb_tag      (pil_fb_tag),
    .pil_fb_dd_x     (pil_fb_dd_x),
    .pil_fb_dd_y     (pil_fb_dd_y),
    .pil_fb_quad_x   (pil_fb_quad_x),
    .pil_fb_quad_y   (pil_fb_quad_y),
    .pil_fb_pilot_x  (pil_fb_pilot_x),
    .pil_fb_pilot_y  (pil_fb_pilot_y),
    .pil_ev_valid    (pil_ev_valid),
    .pil_ev_tag      (pil_ev_tag),
    .pil_ev_lane_ok  (pil_ev_lane_ok),
    .pil_ev_lane_fail(pil_ev_lane_fail),
    .pil_ev_sync_ok  (pil_ev_sync_ok),
    .pil_ev_singular (pil_ev_singular),
    .pil_ev_disagree (pil_ev_disagree),
    .pil_ev_slip     (pil_ev_slip)
);

// Checker selection of one output

module imt_crx_pilot_sync_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       sync_run,
    input logic       locked,
    input logic [7:0] chk_hit,
    input logic [2:0] hit_hyp
);

  // The lock leaves the reset cleared
  a_reset_unlocked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $rose(rst_n) |-> !locked);

  // The winner is a checker that reached the run, and no lower one did
  a_winner_hit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (sync_run && !locked && chk_hit != 8'd0) |-> chk_hit[hit_hyp]
    && (chk_hit & ((8'd1 << hit_hyp) - 8'd1)) == 8'd0);

endmodule

bind imt_crx_pilot_sync imt_crx_pilot_sync_checker u_crx_pilot_sync_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .sync_run(sync_run),
    .locked  (locked),
    .chk_hit (chk_hit),
    .hit_hyp (hit_hyp)
);

// Quadrant tracker of one output

module imt_crx_pilot_track_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       track_run,
    input logic       track_load,
    input logic [1:0] confirm,
    input logic       ok_1,
    input logic       ok_2,
    input logic       ok_3,
    input logic       ok_4,
    input logic [1:0] dec_next,
    input logic [1:0] dec_cur,
    input logic [1:0] quad_cur,
    input logic [1:0] quad_next
);

  localparam logic [1:0] DEC_GOOD = 2'd0;
  localparam logic [1:0] DEC_SLIP = 2'd1;
  localparam logic [1:0] DEC_DIS = 2'd2;

  // The quadrant moves only on a confirmed slip, and never on an invalid pilot
  a_quad_moves_on_slip :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    track_run |-> (quad_next != quad_cur) == (dec_next == DEC_SLIP));
  a_no_slip_on_invalid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (track_run && !ok_1) |-> dec_next != DEC_SLIP);
  a_weak_agrees_between_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (track_run && !ok_1 && dec_next == DEC_GOOD) |-> (dec_cur != DEC_DIS && ok_2));

  // A weak confirming pilot needs a valid pilot after it
  a_weak_confirm_guarded_2 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (track_run && dec_next == DEC_SLIP && confirm >= 2'd2 && !ok_2) |-> ok_3);
  a_weak_confirm_guarded_3 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (track_run && dec_next == DEC_SLIP && confirm == 2'd3 && !ok_3) |-> (ok_2 && ok_4));
  a_load_or_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !(track_run && track_load));

endmodule

bind imt_crx_pilot_track imt_crx_pilot_track_checker u_crx_pilot_track_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .track_run (track_run),
    .track_load(track_load),
    .confirm   (confirm),
    .ok_1      (ok_1),
    .ok_2      (ok_2),
    .ok_3      (ok_3),
    .ok_4      (ok_4),
    .dec_next  (dec_next),
    .dec_cur   (dec_cur),
    .quad_cur  (quad_cur),
    .quad_next (quad_next)
);

// ---------------------------------------------------------------------------
// Formal properties in simulation (crx_pilot_line proof)

module imt_crx_pilot_line_formal_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bps_valid,
    input logic [15:0] bps_tag,
    input logic [ 1:0] bps_flags,
    input logic        pil_ev_valid,
    input logic [15:0] pil_ev_tag,
    input logic [ 1:0] pil_ev_flags,
    input logic        pil_valid,
    input logic [15:0] pil_tag
);

  `include "imt_crx_params.vh"

  localparam int DELAY = CRX_PILOT_DELAY;

  // Keep the tags and flags of the last four arrivals and count the first ones
  logic [15:0] seen_tag  [DELAY];
  logic [ 1:0] seen_flags[DELAY];
  logic [ 2:0] seen_count;
  logic        release_due;
  logic [15:0] release_tag;
  logic [ 1:0] release_flags;
  logic        out_due;
  logic [15:0] out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_count  <= '0;
      release_due <= 1'b0;
      out_due     <= 1'b0;
    end else begin
      release_due <= bps_valid && seen_count == DELAY;
      out_due     <= release_due;
      if (bps_valid && seen_count != DELAY) seen_count <= seen_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bps_valid) begin
      seen_tag[0]   <= bps_tag;
      seen_flags[0] <= bps_flags;
      for (int d = 1; d < DELAY; d++) begin
        seen_tag[d]   <= seen_tag[d-1];
        seen_flags[d] <= seen_flags[d-1];
      end
      release_tag   <= seen_tag[DELAY-1];
      release_flags <= seen_flags[DELAY-1];
    end
    if (release_due) out_tag <= release_tag;
  end

  // Word w is released once, with its tag and flags, when word w + 4 arrives
  a_pilot_formal_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pil_ev_valid == release_due
      && (!release_due || (pil_ev_tag == release_tag && pil_ev_flags == release_flags)));

  // It leaves the unit one cycle later
  a_pilot_formal_output :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pil_valid == out_due && (!out_due || pil_tag == out_tag));

endmodule

bind imt_crx_pilot imt_crx_pilot_line_formal_checker u_crx_pilot_line_formal_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .bps_valid   (bps_valid),
    .bps_tag     (bps_tag),
    .bps_flags   (bps_flags),
    .pil_ev_valid(pil_ev_valid),
    .pil_ev_tag  (pil_ev_tag),
    .pil_ev_flags(pil_ev_flags),
    .pil_valid   (pil_valid),
    .pil_tag     (pil_tag)
);
