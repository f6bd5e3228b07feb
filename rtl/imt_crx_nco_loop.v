// Frequency loop, phase slope and reload

module imt_crx_nco_loop (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [23:0] cfg_freq_init,
    input  wire [ 3:0] cfg_freq_gain,
    input  wire [ 3:0] cfg_slope_gain,
    input  wire [15:0] cfg_fd_thresh,
    input  wire        acq_locked,
    input  wire        acq_freq_reload,
    input  wire        word_valid,
    input  wire [15:0] word_tag,
    input  wire        bps_valid,
    // Only the low tag bits index the ring
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] bps_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 6:0] bps_u_x,
    input  wire [ 6:0] bps_u_y,
    input  wire        pil_fb_valid,
    input  wire [15:0] pil_fb_tag,
    input  wire [ 1:0] pil_fb_quad_x,
    input  wire [ 1:0] pil_fb_quad_y,
    input  wire        det_done,
    input  wire [21:0] det_angle,
    input  wire [26:0] det_magnitude,
    input  wire        det_los,
    output wire [23:0] freq
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"

  localparam integer NCO_W = CRX_NCO_W;
  localparam integer IDX_W = CRX_BPS_IDX_W;
  localparam integer TAG_W = CRX_TAG_W;
  localparam integer SLOPE_W = CRX_SLOPE_W;
  localparam integer TOTAL_W = SLOPE_W + 1;
  localparam integer RING_W = CRX_FB_RING_W;
  localparam integer SUM_W = NCO_W + 1;
  localparam integer MAG_W = 27;
  localparam integer RELOAD_AHEAD_INT = CRX_D_A + CRX_FREQ_WORDS - 1;
  localparam integer INTERVAL_MASK_INT = ~(CRX_FREQ_WORDS - 1);
  localparam signed [SUM_W-1:0] LIMIT = CRX_NCO_LIMIT[SUM_W-1:0];
  localparam [TAG_W-1:0] RELOAD_AHEAD = RELOAD_AHEAD_INT[TAG_W-1:0];
  localparam [TAG_W-1:0] INTERVAL_MASK = INTERVAL_MASK_INT[TAG_W-1:0];
  localparam [TAG_W-1:0] INTERVAL_WORDS = CRX_FREQ_WORDS[TAG_W-1:0];
  localparam [5:0] LAST_OF_INTERVAL = 6'd63;
  localparam integer FAST_W = 7;
  localparam [FAST_W-1:0] FAST_INTERVALS = 7'd64;
  localparam [3:0] GAIN_MAX = 4'd15;
  localparam [3:0] SLOW_STEP = 4'd2;

  // Bias v for a division by 2^shift that rounds half away from zero
  function [NCO_W:0] round_bias;
    input [NCO_W-1:0] value;
    input [3:0] shift;
    reg [NCO_W:0] half;
    begin
      if (shift == 4'd0) begin
        round_bias = {value[NCO_W-1], value};
      end else begin
        half = {{NCO_W{1'b0}}, 1'b1} << (shift - 4'd1);
        round_bias = {value[NCO_W-1], value} + half - {{NCO_W{1'b0}}, value[NCO_W-1]};
      end
    end
  endfunction

  reg  [      NCO_W-1:0] loop_freq_q;
  reg  [            3:0] loop_gain_q;
  reg  [            3:0] loop_slope_gain_q;
  reg  [           15:0] loop_thresh_q;
  reg                    loop_started_q;
  reg  [     FAST_W-1:0] loop_fast_count_q;
  wire                   loop_fast;
  wire [            3:0] loop_gain_now;
  reg  [      IDX_W-1:0] loop_ring_x           [0:CRX_FB_RING-1];
  reg  [      IDX_W-1:0] loop_ring_y           [0:CRX_FB_RING-1];
  reg  [      IDX_W-1:0] loop_prev_x_q;
  reg  [      IDX_W-1:0] loop_prev_y_q;
  reg  [    SLOPE_W-1:0] loop_slope_x_q;
  reg  [    SLOPE_W-1:0] loop_slope_y_q;
  reg  [    TOTAL_W-1:0] loop_slope_total_q;
  reg                    loop_locked_q;
  reg                    loop_locked_all_q;
  wire                   loop_locked_all;
  reg                    loop_slope_ready_q;
  reg                    loop_fb_valid_q;
  reg  [      TAG_W-1:0] loop_fb_tag_q;
  reg  [            1:0] loop_fb_quad_x_q;
  reg  [            1:0] loop_fb_quad_y_q;
  reg                    loop_fb_locked_q;
  reg                    loop_det_ready_q;
  reg  [CRX_ANGLE_W-1:0] loop_det_angle_q;
  reg  [      MAG_W-1:0] loop_det_mag_q;
  reg                    loop_det_los_q;
  reg                    loop_calc_a_q;
  reg                    loop_calc_b_q;
  reg                    loop_hold_a;
  reg                    loop_hold_b;
  reg                    loop_hold_los_a;
  reg                    loop_hold_los_b;
  reg  [        NCO_W:0] loop_bias_det_a;
  reg  [        NCO_W:0] loop_bias_slope_a;
  reg  [            3:0] loop_shift_det_a;
  reg  [            3:0] loop_shift_slope_a;
  reg  [        NCO_W:0] loop_step_det_b;
  reg  [        NCO_W:0] loop_step_slope_b;
  reg  [      NCO_W-1:0] loop_next_freq_q;
  reg                    loop_next_valid_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg                    loop_result_seen_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                    loop_discard_q;
  reg                    loop_reload_pending_q;
  reg                    loop_reload_second_q;
  reg  [      TAG_W-1:0] loop_reload_target_q;
  reg                    loop_reload_pending;
  reg                    loop_reload_second;
  reg  [      TAG_W-1:0] loop_reload_target;
  wire                   loop_word_start;
  wire [      NCO_W-1:0] loop_init_sat;
  wire [            2:0] loop_source_sel;
  wire [      IDX_W-1:0] loop_pos_x;
  wire [      IDX_W-1:0] loop_pos_y;
  wire [      IDX_W-1:0] loop_step_x;
  wire [      IDX_W-1:0] loop_step_y;
  wire [    SLOPE_W-1:0] loop_term_x;
  wire [    SLOPE_W-1:0] loop_term_y;
  wire [    SLOPE_W-1:0] loop_slope_x;
  wire [    SLOPE_W-1:0] loop_slope_y;
  wire                   loop_calc_start;
  wire [      TAG_W-1:0] loop_reload_new;
  wire [      SUM_W-1:0] loop_sum;
  wire [      NCO_W-1:0] loop_sum_sat;
  wire [      NCO_W-1:0] loop_angle_ext;
  wire [      NCO_W-1:0] loop_slope_scaled;

  assign loop_word_start = word_valid && word_tag[5:0] == 6'd0;

  // Limit the reload value like every other increment
  assign loop_init_sat = $signed(
      cfg_freq_init
  ) > $signed(
      LIMIT[NCO_W-1:0]
  ) ? LIMIT[NCO_W-1:0] : $signed(
      cfg_freq_init
  ) < -$signed(
      LIMIT[NCO_W-1:0]
  ) ? -LIMIT[NCO_W-1:0] : cfg_freq_init;

  // Select the increment source of an interval start
  assign loop_source_sel[0] = loop_reload_pending_q && word_tag == loop_reload_target_q;
  assign loop_source_sel[1] = !loop_source_sel[0] && loop_next_valid_q;
  assign loop_source_sel[2] = !loop_source_sel[0] && !loop_next_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_freq_q       <= {NCO_W{1'b0}};
      loop_gain_q       <= 4'd0;
      loop_slope_gain_q <= 4'd0;
      loop_thresh_q     <= 16'd0;
      loop_started_q    <= 1'b0;
    end else if (loop_word_start) begin
      loop_freq_q <= ({NCO_W{loop_source_sel[0]}} & loop_init_sat)
          | ({NCO_W{loop_source_sel[1]}} & loop_next_freq_q)
          | ({NCO_W{loop_source_sel[2]}} & loop_freq_q);
      loop_gain_q <= cfg_freq_gain;
      loop_slope_gain_q <= cfg_slope_gain;
      loop_thresh_q <= cfg_fd_thresh;
      loop_started_q <= 1'b1;
    end
  end

  // The detector pulls in fast for 64 updating intervals, then with a quarter of the gain
  assign loop_fast = loop_fast_count_q < FAST_INTERVALS;
  assign loop_gain_now = loop_fast ? loop_gain_q
      : (loop_gain_q > GAIN_MAX - SLOW_STEP) ? GAIN_MAX : loop_gain_q + SLOW_STEP;

  // Register the released word's feedback and the lock state that comes with it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fb_valid_q  <= 1'b0;
      loop_fb_tag_q    <= {TAG_W{1'b0}};
      loop_fb_quad_x_q <= 2'd0;
      loop_fb_quad_y_q <= 2'd0;
      loop_fb_locked_q <= 1'b0;
    end else begin
      loop_fb_valid_q <= pil_fb_valid;
      if (pil_fb_valid) begin
        loop_fb_tag_q    <= pil_fb_tag;
        loop_fb_quad_x_q <= pil_fb_quad_x;
        loop_fb_quad_y_q <= pil_fb_quad_y;
        loop_fb_locked_q <= acq_locked;
      end
    end
  end

  // Keep the unwrapped index of recent words until their quadrant arrives
  always @(posedge clk) begin
    if (bps_valid) begin
      loop_ring_x[bps_tag[RING_W-1:0]] <= bps_u_x;
      loop_ring_y[bps_tag[RING_W-1:0]] <= bps_u_y;
    end
  end

  // Per-word phase steps of the released words
  assign loop_pos_x = loop_ring_x[loop_fb_tag_q[RING_W-1:0]] + {loop_fb_quad_x_q, 5'd0};
  assign loop_pos_y = loop_ring_y[loop_fb_tag_q[RING_W-1:0]] + {loop_fb_quad_y_q, 5'd0};
  assign loop_step_x = loop_pos_x - loop_prev_x_q;
  assign loop_step_y = loop_pos_y - loop_prev_y_q;
  assign loop_term_x = loop_fb_locked_q ? {{(SLOPE_W - IDX_W) {loop_step_x[IDX_W-1]}}, loop_step_x} : {SLOPE_W{1'b0}};
  assign loop_term_y = loop_fb_locked_q ? {{(SLOPE_W - IDX_W) {loop_step_y[IDX_W-1]}}, loop_step_y} : {SLOPE_W{1'b0}};
  assign loop_slope_x = (loop_fb_tag_q[5:0] == 6'd0 ? {SLOPE_W{1'b0}} : loop_slope_x_q) + loop_term_x;
  assign loop_slope_y = (loop_fb_tag_q[5:0] == 6'd0 ? {SLOPE_W{1'b0}} : loop_slope_y_q) + loop_term_y;

  // An interval released wholly in lock steers by its slope alone
  assign loop_locked_all = (loop_fb_tag_q[5:0] == 6'd0 || loop_locked_q) && loop_fb_locked_q;

  // Sum the slope over the interval
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_prev_x_q      <= {IDX_W{1'b0}};
      loop_prev_y_q      <= {IDX_W{1'b0}};
      loop_slope_x_q     <= {SLOPE_W{1'b0}};
      loop_slope_y_q     <= {SLOPE_W{1'b0}};
      loop_slope_total_q <= {TOTAL_W{1'b0}};
      loop_slope_ready_q <= 1'b0;
      loop_locked_q      <= 1'b0;
      loop_locked_all_q  <= 1'b0;
    end else begin
      if (loop_fb_valid_q) begin
        loop_prev_x_q  <= loop_pos_x;
        loop_prev_y_q  <= loop_pos_y;
        loop_slope_x_q <= loop_slope_x;
        loop_slope_y_q <= loop_slope_y;
        loop_locked_q  <= loop_locked_all;
      end
      if (loop_fb_valid_q && loop_fb_tag_q[5:0] == LAST_OF_INTERVAL) begin
        loop_slope_total_q <= {loop_slope_x[SLOPE_W-1], loop_slope_x}
            + {loop_slope_y[SLOPE_W-1], loop_slope_y};
        loop_locked_all_q <= loop_locked_all;
        loop_slope_ready_q <= 1'b1;
      end else if (loop_calc_start) begin
        loop_slope_ready_q <= 1'b0;
      end
    end
  end

  // Keep the detector result until the slope of its interval is complete
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_det_ready_q <= 1'b0;
      loop_det_angle_q <= {CRX_ANGLE_W{1'b0}};
      loop_det_mag_q   <= {MAG_W{1'b0}};
      loop_det_los_q   <= 1'b0;
    end else if (det_done) begin
      loop_det_ready_q <= 1'b1;
      loop_det_angle_q <= det_angle;
      loop_det_mag_q   <= det_magnitude;
      loop_det_los_q   <= det_los;
    end else if (loop_calc_start) begin
      loop_det_ready_q <= 1'b0;
    end
  end

  assign loop_calc_start = loop_det_ready_q && loop_slope_ready_q;
  assign loop_angle_ext = {
    {(NCO_W - CRX_ANGLE_W) {loop_det_angle_q[CRX_ANGLE_W-1]}}, loop_det_angle_q
  };
  assign loop_slope_scaled = {
    {(NCO_W - TOTAL_W - CRX_SLOPE_SHIFT) {loop_slope_total_q[TOTAL_W-1]}},
    loop_slope_total_q,
    {CRX_SLOPE_SHIFT{1'b0}}
  };

  // Scale the two terms: bias, then shift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_calc_a_q      <= 1'b0;
      loop_calc_b_q      <= 1'b0;
      loop_hold_a        <= 1'b0;
      loop_hold_b        <= 1'b0;
      loop_hold_los_a    <= 1'b0;
      loop_hold_los_b    <= 1'b0;
      loop_bias_det_a    <= {(NCO_W + 1) {1'b0}};
      loop_bias_slope_a  <= {(NCO_W + 1) {1'b0}};
      loop_shift_det_a   <= 4'd0;
      loop_shift_slope_a <= 4'd0;
      loop_step_det_b    <= {(NCO_W + 1) {1'b0}};
      loop_step_slope_b  <= {(NCO_W + 1) {1'b0}};
    end else begin
      loop_calc_a_q <= loop_calc_start;
      loop_calc_b_q <= loop_calc_a_q;
      if (loop_calc_start) begin
        loop_hold_a <= loop_det_los_q || loop_det_mag_q < {{(MAG_W - 16) {1'b0}}, loop_thresh_q};
        loop_hold_los_a <= loop_det_los_q;
        loop_bias_det_a <= loop_locked_all_q ? {(NCO_W + 1) {1'b0}} : round_bias(
            loop_angle_ext, loop_gain_now
        );
        loop_bias_slope_a <= round_bias(loop_slope_scaled, loop_slope_gain_q);
        loop_shift_det_a <= loop_gain_now;
        loop_shift_slope_a <= loop_slope_gain_q;
      end
      if (loop_calc_a_q) begin
        loop_hold_b       <= loop_hold_a;
        loop_hold_los_b   <= loop_hold_los_a;
        loop_step_det_b   <= $signed(loop_bias_det_a) >>> loop_shift_det_a;
        loop_step_slope_b <= $signed(loop_bias_slope_a) >>> loop_shift_slope_a;
      end
    end
  end

  // Add, saturate and keep until the interval start two intervals on
  assign loop_sum = {loop_freq_q[NCO_W-1], loop_freq_q} + loop_step_det_b + loop_step_slope_b;
  assign loop_sum_sat = $signed(
      loop_sum
  ) > LIMIT ? LIMIT[NCO_W-1:0] : $signed(
      loop_sum
  ) < -LIMIT ? -LIMIT[NCO_W-1:0] : loop_sum[NCO_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_next_freq_q   <= {NCO_W{1'b0}};
      loop_next_valid_q  <= 1'b0;
      loop_result_seen_q <= 1'b0;
      loop_discard_q     <= 1'b0;
    end else begin
      if (loop_calc_b_q) begin
        loop_next_freq_q   <= loop_sum_sat;
        loop_next_valid_q  <= !loop_hold_b && !loop_discard_q;
        loop_result_seen_q <= 1'b1;
        loop_discard_q     <= 1'b0;
      end
      if (loop_word_start) begin
        loop_next_valid_q  <= 1'b0;
        loop_result_seen_q <= 1'b0;
        if (loop_source_sel[0] && loop_started_q) loop_discard_q <= 1'b1;
      end
    end
  end

  // Count the updating intervals since the last reload or loss of signal. A held interval
  // leaves the count, so that a long hold does not use up the fast pull-in before the
  // signal is back, and a loss of signal starts it again, since the frequency may have moved.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fast_count_q <= {FAST_W{1'b0}};
    end else if (loop_word_start && loop_source_sel[0]) begin
      loop_fast_count_q <= {FAST_W{1'b0}};
    end else if (loop_calc_b_q && !loop_discard_q) begin
      if (loop_hold_los_b) loop_fast_count_q <= {FAST_W{1'b0}};
      else if (!loop_hold_b && loop_fast) loop_fast_count_q <= loop_fast_count_q + 1'b1;
    end
  end

  // Reload word: the first interval start at least CRX_D_A words after the deciding word
  assign loop_reload_new = (loop_fb_tag_q + RELOAD_AHEAD) & INTERVAL_MASK;

  always @(*) begin
    loop_reload_pending = loop_reload_pending_q;
    loop_reload_second  = loop_reload_second_q;
    loop_reload_target  = loop_reload_target_q;
    if (loop_word_start && loop_source_sel[0]) begin
      if (loop_reload_second_q) begin
        loop_reload_second = 1'b0;
        loop_reload_target = loop_reload_target_q + INTERVAL_WORDS;
      end else begin
        loop_reload_pending = 1'b0;
      end
    end
    if (acq_freq_reload) begin
      if (!loop_reload_pending) begin
        loop_reload_pending = 1'b1;
        loop_reload_target  = loop_reload_new;
      end else if (loop_reload_new != loop_reload_target) begin
        loop_reload_second = 1'b1;
      end
    end
  end

  // The datapath reset acts as a reload at word 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_reload_pending_q <= 1'b1;
      loop_reload_second_q  <= 1'b0;
      loop_reload_target_q  <= {TAG_W{1'b0}};
    end else begin
      loop_reload_pending_q <= loop_reload_pending;
      loop_reload_second_q  <= loop_reload_second;
      loop_reload_target_q  <= loop_reload_target;
    end
  end

  assign freq = loop_freq_q;

endmodule
