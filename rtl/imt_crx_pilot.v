// Pilots, slips and erasure regions

module imt_crx_pilot (
    input wire clk,
    input wire rst_n,

    input wire [7:0] cfg_lane_margin,
    input wire [1:0] cfg_slip_confirm,

    input wire [1:0] acq_state,
    input wire       acq_restart,

    input wire         bps_valid,
    input wire [ 15:0] bps_tag,
    input wire [419:0] bps_x,
    input wire [419:0] bps_y,
    input wire         bps_outlier_x,
    input wire         bps_outlier_y,
    input wire [  1:0] bps_flags,

    output reg         pil_valid,
    output reg [ 15:0] pil_tag,
    output reg [  4:0] pil_lane,
    output reg [419:0] pil_x,
    output reg [419:0] pil_y,
    output reg [ 20:0] pil_erase,

    output wire        pil_fb_valid,
    output wire [15:0] pil_fb_tag,
    output wire [ 1:0] pil_fb_quad_x,
    output wire [ 1:0] pil_fb_quad_y,
    output wire        pil_fb_dd_x,
    output wire        pil_fb_dd_y,
    output wire [ 4:0] pil_fb_lane_x,
    output wire [ 4:0] pil_fb_lane_y,
    output wire [ 1:0] pil_fb_pilot_x,
    output wire [ 1:0] pil_fb_pilot_y,

    output wire        pil_ev_valid,
    output wire [15:0] pil_ev_tag,
    output wire [ 1:0] pil_ev_flags,
    output wire        pil_ev_lane_ok,
    output wire        pil_ev_lane_fail,
    output wire        pil_ev_sync_ok,
    output wire        pil_ev_singular,
    output wire        pil_ev_disagree,
    output wire        pil_ev_slip,

    output wire [4:0] pil_lane_x,
    output wire [4:0] pil_lane_y,
    output wire [1:0] pil_rot_x,
    output wire [1:0] pil_rot_y,
    output wire       pil_poly_x,
    output wire       pil_poly_y,
    output wire       pil_swap,
    output wire [1:0] pil_skew
);

  `include "imt_crx_params.vh"
  `include "imt_crx_pilot.vh"

  localparam integer TAIL_SYMS = CRX_ALIGN_MAX;
  localparam integer EXT_W = (CRX_SYMS + TAIL_SYMS) * CRX_CSYM_W;
  // Take a pilot component at 1.5 L or more as a corner. The decision level 2 L
  // failed too many pilots at the operating noise and phase error.
  localparam integer LVL_OUTER_INT = 3 * CRX_LVL / 2;
  localparam integer LVL_OUTER_NEG_INT = -3 * CRX_LVL / 2;
  localparam signed [CRX_SYM_W-1:0] LVL_OUTER = LVL_OUTER_INT[CRX_SYM_W-1:0];
  localparam signed [CRX_SYM_W-1:0] LVL_OUTER_NEG = LVL_OUTER_NEG_INT[CRX_SYM_W-1:0];
  localparam [PIL_FILL_W-1:0] FILL_FULL = CRX_PILOT_DELAY[PIL_FILL_W-1:0];
  localparam [5:0] LANE_END = CRX_SYMS[5:0];

  // Corner and outer-level check of the symbol in one lane
  function automatic [2:0] pilot_read;
    input [CRX_SYM_BUS_W-1:0] word;
    input [CRX_LANE_W-1:0] lane;
    reg signed [CRX_SYM_W-1:0] sym_i;
    reg signed [CRX_SYM_W-1:0] sym_q;
    reg outer;
    integer j;
    begin
      sym_i = {CRX_SYM_W{1'b0}};
      sym_q = {CRX_SYM_W{1'b0}};
      for (j = 0; j < CRX_SYMS; j = j + 1) begin
        if (lane == j[CRX_LANE_W-1:0]) begin
          sym_i = word[j*CRX_CSYM_W+:CRX_SYM_W];
          sym_q = word[j*CRX_CSYM_W+CRX_SYM_W+:CRX_SYM_W];
        end
      end
      outer = (sym_i >= LVL_OUTER || sym_i <= LVL_OUTER_NEG) && (sym_q >= LVL_OUTER || sym_q <= LVL_OUTER_NEG);
      pilot_read = {outer, sym_q[CRX_SYM_W-1], sym_i[CRX_SYM_W-1] ^ sym_q[CRX_SYM_W-1]};
    end
  endfunction

  // Negate with symmetric saturation
  function automatic [CRX_SYM_W-1:0] sym_neg;
    input [CRX_SYM_W-1:0] value;
    begin
      if (value == {1'b1, {(CRX_SYM_W - 1) {1'b0}}}) begin
        sym_neg = {1'b0, {(CRX_SYM_W - 1) {1'b1}}};
      end else begin
        sym_neg = ~value + 1'b1;
      end
    end
  endfunction

  // Turn a symbol by exp(-i pi q/2)
  function automatic [CRX_CSYM_W-1:0] sym_turn;
    input [CRX_CSYM_W-1:0] sym;
    input [1:0] quad;
    reg [CRX_SYM_W-1:0] sym_i;
    reg [CRX_SYM_W-1:0] sym_q;
    begin
      sym_i = sym[CRX_SYM_W-1:0];
      sym_q = sym[CRX_CSYM_W-1:CRX_SYM_W];
      case (quad)
        2'd0: sym_turn = {sym_q, sym_i};
        2'd1: sym_turn = {sym_neg(sym_i), sym_q};
        2'd2: sym_turn = {sym_neg(sym_q), sym_neg(sym_i)};
        default: sym_turn = {sym_i, sym_neg(sym_q)};
      endcase
    end
  endfunction

  // Release state and local settings
  wire acq_lane = acq_state == CRX_ST_LANE[CRX_ST_W-1:0];
  wire acq_sync = acq_state == CRX_ST_SYNC[CRX_ST_W-1:0];
  wire acq_lock = acq_state == CRX_ST_LOCKED[CRX_ST_W-1:0];

  reg [PIL_FILL_W-1:0] fill_cnt;
  reg pil_rel_s1;
  reg [7:0] margin_local;
  reg [1:0] confirm_local;

  // Delay line of raw words
  reg [CRX_SYM_BUS_W-1:0] pil_line_x[0:CRX_PILOT_DELAY-1];
  reg [CRX_SYM_BUS_W-1:0] pil_line_y[0:CRX_PILOT_DELAY-1];
  reg [CRX_TAG_W-1:0] pil_line_tag[0:CRX_PILOT_DELAY-1];
  reg [CRX_WFLAG_W-1:0] pil_line_flags[0:CRX_PILOT_DELAY-1];
  reg [1:0] pil_line_outlier[0:CRX_PILOT_DELAY-1];

  reg [CRX_SYM_BUS_W-1:0] pil_x_s1;
  reg [CRX_SYM_BUS_W-1:0] pil_y_s1;
  reg [CRX_TAG_W-1:0] pil_tag_s1;
  reg [CRX_WFLAG_W-1:0] pil_flags_s1;
  reg [1:0] pil_outlier_s1;
  reg [TAIL_SYMS*CRX_CSYM_W-1:0] pil_tail_x_s1;
  reg [TAIL_SYMS*CRX_CSYM_W-1:0] pil_tail_y_s1;
  reg pil_prev_bad_s1;

  wire pil_bad_s1 = pil_flags_s1[CRX_WFLAG_LOS] || pil_flags_s1[CRX_WFLAG_SAT] || |pil_outlier_s1;

  // Count the first words, which release nothing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_cnt   <= {PIL_FILL_W{1'b0}};
      pil_rel_s1 <= 1'b0;
    end else begin
      pil_rel_s1 <= bps_valid && fill_cnt == FILL_FULL;
      if (bps_valid && fill_cnt != FILL_FULL) begin
        fill_cnt <= fill_cnt + 1'b1;
      end
    end
  end

  // Shift the line on every arriving word
  integer d;
  always @(posedge clk) begin
    if (bps_valid) begin
      pil_line_x[0]       <= bps_x;
      pil_line_y[0]       <= bps_y;
      pil_line_tag[0]     <= bps_tag;
      pil_line_flags[0]   <= bps_flags;
      pil_line_outlier[0] <= {bps_outlier_y, bps_outlier_x};
      for (d = 1; d < CRX_PILOT_DELAY; d = d + 1) begin
        pil_line_x[d]       <= pil_line_x[d-1];
        pil_line_y[d]       <= pil_line_y[d-1];
        pil_line_tag[d]     <= pil_line_tag[d-1];
        pil_line_flags[d]   <= pil_line_flags[d-1];
        pil_line_outlier[d] <= pil_line_outlier[d-1];
      end
      pil_x_s1        <= pil_line_x[CRX_PILOT_DELAY-1];
      pil_y_s1        <= pil_line_y[CRX_PILOT_DELAY-1];
      pil_tag_s1      <= pil_line_tag[CRX_PILOT_DELAY-1];
      pil_flags_s1    <= pil_line_flags[CRX_PILOT_DELAY-1];
      pil_outlier_s1  <= pil_line_outlier[CRX_PILOT_DELAY-1];
      pil_tail_x_s1   <= pil_x_s1[CRX_SYM_BUS_W-1-:TAIL_SYMS*CRX_CSYM_W];
      pil_tail_y_s1   <= pil_y_s1[CRX_SYM_BUS_W-1-:TAIL_SYMS*CRX_CSYM_W];
      pil_prev_bad_s1 <= pil_bad_s1;
    end
  end

  // Square the lanes of the arriving word in its release cycle
  reg [CRX_SYMS*PIL_POW_W-1:0] pil_pow_x_s2;
  reg [CRX_SYMS*PIL_POW_W-1:0] pil_pow_y_s2;

  genvar g;
  generate
    for (g = 0; g < CRX_SYMS; g = g + 1) begin : g_pow
      wire signed [  CRX_SYM_W-1:0] x_i = pil_line_x[0][g*CRX_CSYM_W+:CRX_SYM_W];
      wire signed [  CRX_SYM_W-1:0] x_q = pil_line_x[0][g*CRX_CSYM_W+CRX_SYM_W+:CRX_SYM_W];
      wire signed [  CRX_SYM_W-1:0] y_i = pil_line_y[0][g*CRX_CSYM_W+:CRX_SYM_W];
      wire signed [  CRX_SYM_W-1:0] y_q = pil_line_y[0][g*CRX_CSYM_W+CRX_SYM_W+:CRX_SYM_W];
      wire signed [2*CRX_SYM_W-1:0] x_ii = x_i * x_i;
      wire signed [2*CRX_SYM_W-1:0] x_qq = x_q * x_q;
      wire signed [2*CRX_SYM_W-1:0] y_ii = y_i * y_i;
      wire signed [2*CRX_SYM_W-1:0] y_qq = y_q * y_q;

      always @(posedge clk) begin
        if (pil_rel_s1) begin
          pil_pow_x_s2[g*PIL_POW_W+:PIL_POW_W] <= x_ii[PIL_POW_W-1:0] + x_qq[PIL_POW_W-1:0];
          pil_pow_y_s2[g*PIL_POW_W+:PIL_POW_W] <= y_ii[PIL_POW_W-1:0] + y_qq[PIL_POW_W-1:0];
        end
      end
    end
  endgenerate

  // Take the settings at commit words
  wire cfg_take = pil_rel_s1 && pil_tag_s1[PIL_COMMIT_LOG2-1:0] == {PIL_COMMIT_LOG2{1'b0}};
  wire [7:0] margin = cfg_take ? cfg_lane_margin : margin_local;
  wire [1:0] confirm = cfg_take ? cfg_slip_confirm : confirm_local;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_local  <= 8'd0;
      confirm_local <= 2'd2;
    end else if (cfg_take) begin
      margin_local  <= cfg_lane_margin;
      confirm_local <= cfg_slip_confirm;
    end
  end

  // Apply a restart at the next release, so that the word it lands on does not depend on gaps
  reg  restart_pending;
  wire restart_apply = pil_rel_s1 && (acq_restart || restart_pending);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
    end else if (pil_rel_s1) begin
      restart_pending <= 1'b0;
    end else if (acq_restart) begin
      restart_pending <= 1'b1;
    end
  end

  // Lane search
  wire       lane_report;
  wire       res_ok;
  wire [4:0] res_lane_x;
  wire [4:0] res_lane_y;
  wire [4:0] res_lane;
  wire [1:0] res_delay;
  wire       res_delay_y;

  imt_crx_pilot_lane u_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_run   (pil_rel_s1 && acq_lane),
      .lane_clear (pil_rel_s1 && !acq_lane),
      .margin     (margin),
      .pow_x      (pil_pow_x_s2),
      .pow_y      (pil_pow_y_s2),
      .lane_report(lane_report),
      .res_ok     (res_ok),
      .res_lane_x (res_lane_x),
      .res_lane_y (res_lane_y),
      .res_lane   (res_lane),
      .res_delay  (res_delay),
      .res_delay_y(res_delay_y)
  );

  // Lane result in use
  reg  [4:0] lane_x;
  reg  [4:0] lane_y;
  reg  [4:0] lane_common;
  reg  [1:0] delay;
  reg        delay_y;
  reg        wrap_x;
  reg        wrap_y;

  wire [5:0] res_end_x = {1'b0, res_lane_x} + {4'd0, res_delay};
  wire [5:0] res_end_y = {1'b0, res_lane_y} + {4'd0, res_delay};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_x      <= 5'd0;
      lane_y      <= 5'd0;
      lane_common <= 5'd0;
      delay       <= 2'd0;
      delay_y     <= 1'b0;
      wrap_x      <= 1'b0;
      wrap_y      <= 1'b0;
    end else if (restart_apply) begin
      lane_x      <= 5'd0;
      lane_y      <= 5'd0;
      lane_common <= 5'd0;
      delay       <= 2'd0;
      delay_y     <= 1'b0;
      wrap_x      <= 1'b0;
      wrap_y      <= 1'b0;
    end else if (lane_report && res_ok) begin
      lane_x      <= res_lane_x;
      lane_y      <= res_lane_y;
      lane_common <= res_lane;
      delay       <= res_delay;
      delay_y     <= res_delay_y;
      wrap_x      <= !res_delay_y && res_end_x >= LANE_END;
      wrap_y      <= res_delay_y && res_end_y >= LANE_END;
    end
  end

  // Pilots w+1 to w+4 of each output
  wire [2:0] read_x_0 = pilot_read(pil_x_s1, lane_x);
  wire [2:0] read_x_1 = pilot_read(pil_line_x[3], lane_x);
  wire [2:0] read_x_2 = pilot_read(pil_line_x[2], lane_x);
  wire [2:0] read_x_3 = pilot_read(pil_line_x[1], lane_x);
  wire [2:0] read_x_4 = pilot_read(pil_line_x[0], lane_x);
  wire [2:0] read_y_0 = pilot_read(pil_y_s1, lane_y);
  wire [2:0] read_y_1 = pilot_read(pil_line_y[3], lane_y);
  wire [2:0] read_y_2 = pilot_read(pil_line_y[2], lane_y);
  wire [2:0] read_y_3 = pilot_read(pil_line_y[1], lane_y);
  wire [2:0] read_y_4 = pilot_read(pil_line_y[0], lane_y);

  wire [2:0] pilot_x_1 = wrap_x ? read_x_0 : read_x_1;
  wire [2:0] pilot_x_2 = wrap_x ? read_x_1 : read_x_2;
  wire [2:0] pilot_x_3 = wrap_x ? read_x_2 : read_x_3;
  wire [2:0] pilot_x_4 = wrap_x ? read_x_3 : read_x_4;
  wire [2:0] pilot_y_1 = wrap_y ? read_y_0 : read_y_1;
  wire [2:0] pilot_y_2 = wrap_y ? read_y_1 : read_y_2;
  wire [2:0] pilot_y_3 = wrap_y ? read_y_2 : read_y_3;
  wire [2:0] pilot_y_4 = wrap_y ? read_y_3 : read_y_4;

  // PRBS checkers
  wire       sync_run = pil_rel_s1 && acq_sync;
  wire       sync_clear = pil_rel_s1 && !acq_sync;
  wire       locked_next_x;
  wire       locked_next_y;
  wire       lock_poly_x;
  wire       lock_poly_y;
  wire [1:0] lock_rot_x;
  wire [1:0] lock_rot_y;
  wire [6:0] lock_gen_x;
  wire [6:0] lock_gen_y;
  wire [1:0] lock_pred_x;
  wire [1:0] lock_pred_y;

  imt_crx_pilot_sync u_sync_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .sync_run    (sync_run),
      .sync_clear  (sync_clear),
      .pilot_corner(pilot_x_1[1:0]),
      .pilot_ok    (pilot_x_1[2]),
      .locked_next (locked_next_x),
      .lock_poly   (lock_poly_x),
      .lock_rot    (lock_rot_x),
      .lock_gen    (lock_gen_x),
      .lock_pred   (lock_pred_x)
  );

  imt_crx_pilot_sync u_sync_y (
      .clk         (clk),
      .rst_n       (rst_n),
      .sync_run    (sync_run),
      .sync_clear  (sync_clear),
      .pilot_corner(pilot_y_1[1:0]),
      .pilot_ok    (pilot_y_1[2]),
      .locked_next (locked_next_y),
      .lock_poly   (lock_poly_y),
      .lock_rot    (lock_rot_y),
      .lock_gen    (lock_gen_y),
      .lock_pred   (lock_pred_y)
  );

  wire       both_locked = sync_run && locked_next_x && locked_next_y;
  wire       sync_ok = both_locked && lock_poly_x != lock_poly_y;
  wire       singular = both_locked && lock_poly_x == lock_poly_y;

  // Quadrant trackers
  wire       track_run = pil_rel_s1 && acq_lock;
  wire [1:0] dec_next_x;
  wire [1:0] dec_next_y;
  wire [1:0] dec_cur_x;
  wire [1:0] dec_cur_y;
  wire [1:0] dec_old_x;
  wire [1:0] dec_old_y;
  wire [1:0] quad_old_x;
  wire [1:0] quad_old_y;
  wire [1:0] quad_cur_x;
  wire [1:0] quad_cur_y;
  wire [1:0] quad_next_x;
  wire [1:0] quad_next_y;
  wire [1:0] pred_cur_x;
  wire [1:0] pred_cur_y;
  wire [1:0] pred_next_x;
  wire [1:0] pred_next_y;
  wire       after_bad_x;
  wire       after_bad_y;
  wire       poly_x;
  wire       poly_y;

  imt_crx_pilot_track u_track_x (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_run    (track_run),
      .track_load   (sync_ok),
      .track_restart(restart_apply),
      .confirm      (confirm),
      .load_poly    (lock_poly_x),
      .load_rot     (lock_rot_x),
      .load_gen     (lock_gen_x),
      .load_pred    (lock_pred_x),
      .corner_1     (pilot_x_1[1:0]),
      .ok_1         (pilot_x_1[2]),
      .corner_2     (pilot_x_2[1:0]),
      .ok_2         (pilot_x_2[2]),
      .corner_3     (pilot_x_3[1:0]),
      .ok_3         (pilot_x_3[2]),
      .corner_4     (pilot_x_4[1:0]),
      .ok_4         (pilot_x_4[2]),
      .dec_next     (dec_next_x),
      .dec_cur      (dec_cur_x),
      .dec_old      (dec_old_x),
      .quad_old     (quad_old_x),
      .quad_cur     (quad_cur_x),
      .quad_next    (quad_next_x),
      .pred_cur     (pred_cur_x),
      .pred_next    (pred_next_x),
      .after_bad    (after_bad_x),
      .poly         (poly_x)
  );

  imt_crx_pilot_track u_track_y (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_run    (track_run),
      .track_load   (sync_ok),
      .track_restart(restart_apply),
      .confirm      (confirm),
      .load_poly    (lock_poly_y),
      .load_rot     (lock_rot_y),
      .load_gen     (lock_gen_y),
      .load_pred    (lock_pred_y),
      .corner_1     (pilot_y_1[1:0]),
      .ok_1         (pilot_y_1[2]),
      .corner_2     (pilot_y_2[1:0]),
      .ok_2         (pilot_y_2[2]),
      .corner_3     (pilot_y_3[1:0]),
      .ok_3         (pilot_y_3[2]),
      .corner_4     (pilot_y_4[1:0]),
      .ok_4         (pilot_y_4[2]),
      .dec_next     (dec_next_y),
      .dec_cur      (dec_cur_y),
      .dec_old      (dec_old_y),
      .quad_old     (quad_old_y),
      .quad_cur     (quad_cur_y),
      .quad_next    (quad_next_y),
      .pred_cur     (pred_cur_y),
      .pred_next    (pred_next_y),
      .after_bad    (after_bad_y),
      .poly         (poly_y)
  );

  // Regions w, w+1 and w+2
  wire good_cur_x = dec_cur_x == PIL_DEC_GOOD[1:0];
  wire good_cur_y = dec_cur_y == PIL_DEC_GOOD[1:0];
  wire good_next_x = dec_next_x == PIL_DEC_GOOD[1:0];
  wire good_next_y = dec_next_y == PIL_DEC_GOOD[1:0];
  wire dis_old = dec_old_x == PIL_DEC_DIS[1:0] || dec_old_y == PIL_DEC_DIS[1:0];
  wire dis_cur = dec_cur_x == PIL_DEC_DIS[1:0] || dec_cur_y == PIL_DEC_DIS[1:0];
  wire dis_next = dec_next_x == PIL_DEC_DIS[1:0] || dec_next_y == PIL_DEC_DIS[1:0];
  wire slip_next = dec_next_x == PIL_DEC_SLIP[1:0] || dec_next_y == PIL_DEC_SLIP[1:0];

  wire erase_head = !good_cur_x || !good_cur_y || dis_old;
  wire erase_tail = !good_next_x || !good_next_y || dis_cur;
  wire erase_after = after_bad_x || after_bad_y || dis_next;
  wire erase_word = !acq_lock || pil_bad_s1 || (delay != 2'd0 && pil_prev_bad_s1);

  // Events
  assign pil_ev_valid = pil_rel_s1;
  assign pil_ev_tag = pil_tag_s1;
  assign pil_ev_flags = pil_flags_s1;
  assign pil_ev_lane_ok = lane_report && res_ok;
  assign pil_ev_lane_fail = lane_report && !res_ok;
  assign pil_ev_sync_ok = sync_ok;
  assign pil_ev_singular = singular;
  assign pil_ev_disagree = track_run && dis_next;
  assign pil_ev_slip = track_run && slip_next;

  // Feedback per equalizer output, with b_I moved to bit 0
  wire [1:0] fb_pred_x = wrap_x ? pred_next_x : pred_cur_x;
  wire [1:0] fb_pred_y = wrap_y ? pred_next_y : pred_cur_y;

  assign pil_fb_valid = pil_rel_s1;
  assign pil_fb_tag = pil_tag_s1;
  assign pil_fb_lane_x = lane_x;
  assign pil_fb_lane_y = lane_y;
  assign pil_fb_quad_x = !track_run ? 2'd0 : (wrap_x ? quad_next_x : quad_cur_x);
  assign pil_fb_quad_y = !track_run ? 2'd0 : (wrap_y ? quad_next_y : quad_cur_y);
  assign pil_fb_pilot_x = !track_run ? 2'd0 : {fb_pred_x[0], fb_pred_x[1]};
  assign pil_fb_pilot_y = !track_run ? 2'd0 : {fb_pred_y[0], fb_pred_y[1]};
  assign pil_fb_dd_x      = pil_rel_s1 && acq_lock && !pil_bad_s1 &&
      (wrap_x ? !(erase_tail || erase_after) : !(erase_head || erase_tail));
  assign pil_fb_dd_y      = pil_rel_s1 && acq_lock && !pil_bad_s1 &&
      (wrap_y ? !(erase_tail || erase_after) : !(erase_head || erase_tail));

  // Status
  assign pil_lane_x = lane_x;
  assign pil_lane_y = lane_y;
  assign pil_rot_x = quad_cur_x;
  assign pil_rot_y = quad_cur_y;
  assign pil_poly_x = poly_x;
  assign pil_poly_y = poly_y;
  assign pil_swap = poly_x;
  assign pil_skew = delay;

  // Align the released word
  wire [EXT_W-1:0] ext_x = {pil_x_s1, pil_tail_x_s1};
  wire [EXT_W-1:0] ext_y = {pil_y_s1, pil_tail_y_s1};
  wire [1:0] delay_x_sel = delay_y ? 2'd0 : delay;
  wire [1:0] delay_y_sel = delay_y ? delay : 2'd0;
  wire [CRX_SYM_BUS_W-1:0] align_x = delay_x_sel == 2'd2 ? ext_x[0+:CRX_SYM_BUS_W] :
      (delay_x_sel == 2'd1 ? ext_x[CRX_CSYM_W+:CRX_SYM_BUS_W] : ext_x[2*CRX_CSYM_W+:CRX_SYM_BUS_W]);
  wire [CRX_SYM_BUS_W-1:0] align_y = delay_y_sel == 2'd2 ? ext_y[0+:CRX_SYM_BUS_W] :
      (delay_y_sel == 2'd1 ? ext_y[CRX_CSYM_W+:CRX_SYM_BUS_W] : ext_y[2*CRX_CSYM_W+:CRX_SYM_BUS_W]);

  // Turn, swap and erase the released word
  reg [CRX_SYM_BUS_W-1:0] turn_x;
  reg [CRX_SYM_BUS_W-1:0] turn_y;
  reg [CRX_SYMS-1:0] erase;

  integer j;
  always @(*) begin
    for (j = 0; j < CRX_SYMS; j = j + 1) begin
      if (j[4:0] < lane_common) begin
        turn_x[j*CRX_CSYM_W+:CRX_CSYM_W] = sym_turn(align_x[j*CRX_CSYM_W+:CRX_CSYM_W], quad_old_x);
        turn_y[j*CRX_CSYM_W+:CRX_CSYM_W] = sym_turn(align_y[j*CRX_CSYM_W+:CRX_CSYM_W], quad_old_y);
        erase[j] = erase_word || erase_head;
      end else begin
        turn_x[j*CRX_CSYM_W+:CRX_CSYM_W] = sym_turn(align_x[j*CRX_CSYM_W+:CRX_CSYM_W], quad_cur_x);
        turn_y[j*CRX_CSYM_W+:CRX_CSYM_W] = sym_turn(align_y[j*CRX_CSYM_W+:CRX_CSYM_W], quad_cur_y);
        if (j[4:0] == lane_common) begin
          erase[j] = erase_word || erase_head || erase_tail;
        end else begin
          erase[j] = erase_word || erase_tail;
        end
      end
    end
  end

  // Output register towards the demapper
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_valid <= 1'b0;
    end else begin
      pil_valid <= pil_rel_s1;
    end
  end

  always @(posedge clk) begin
    if (pil_rel_s1) begin
      pil_tag   <= pil_tag_s1;
      pil_lane  <= lane_common;
      pil_x     <= poly_x ? turn_y : turn_x;
      pil_y     <= poly_x ? turn_x : turn_y;
      pil_erase <= erase;
    end
  end

endmodule
