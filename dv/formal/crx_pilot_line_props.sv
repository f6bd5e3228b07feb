// Pilot unit delay line proof

module crx_pilot_line_props (
    input wire         clk,
    input wire         rst_n,
    input wire [  7:0] cfg_lane_margin,
    input wire [  1:0] cfg_slip_confirm,
    input wire [  1:0] acq_state,
    input wire         acq_restart,
    input wire         bps_valid,
    input wire [ 15:0] bps_tag,
    input wire [419:0] bps_x,
    input wire [419:0] bps_y,
    input wire         bps_outlier_x,
    input wire         bps_outlier_y,
    input wire [  1:0] bps_flags
);

  `include "imt_crx_params.vh"

  localparam integer DELAY = CRX_PILOT_DELAY;

  wire        pil_valid;
  wire [15:0] pil_tag;
  wire        pil_ev_valid;
  wire [15:0] pil_ev_tag;
  wire [ 1:0] pil_ev_flags;

  imt_crx_pilot u_pilot (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .acq_state       (acq_state),
      .acq_restart     (acq_restart),
      .bps_valid       (bps_valid),
      .bps_tag         (bps_tag),
      .bps_x           (bps_x),
      .bps_y           (bps_y),
      .bps_outlier_x   (bps_outlier_x),
      .bps_outlier_y   (bps_outlier_y),
      .bps_flags       (bps_flags),
      .pil_valid       (pil_valid),
      .pil_tag         (pil_tag),
      .pil_lane        (),
      .pil_x           (),
      .pil_y           (),
      .pil_erase       (),
      .pil_fb_valid    (),
      .pil_fb_tag      (),
      .pil_fb_quad_x   (),
      .pil_fb_quad_y   (),
      .pil_fb_dd_x     (),
      .pil_fb_dd_y     (),
      .pil_fb_lane_x   (),
      .pil_fb_lane_y   (),
      .pil_fb_pilot_x  (),
      .pil_fb_pilot_y  (),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_tag      (pil_ev_tag),
      .pil_ev_flags    (pil_ev_flags),
      .pil_ev_lane_ok  (),
      .pil_ev_lane_fail(),
      .pil_ev_sync_ok  (),
      .pil_ev_singular (),
      .pil_ev_disagree (),
      .pil_ev_slip     (),
      .pil_lane_x      (),
      .pil_lane_y      (),
      .pil_rot_x       (),
      .pil_rot_y       (),
      .pil_poly_x      (),
      .pil_poly_y      (),
      .pil_swap        (),
      .pil_skew        ()
  );

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Keep the tags and flags of the last four arrivals and count the first ones
  reg [          15:0] seen_tag  [0:DELAY-1];
  reg [           1:0] seen_flags[0:DELAY-1];
  reg [           2:0] seen_count;
  reg                  release_due;
  reg [          15:0] release_tag;
  reg [           1:0] release_flags;
  reg                  out_due;
  reg [          15:0] out_tag;
  integer              d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_count  <= 3'd0;
      release_due <= 1'b0;
      out_due     <= 1'b0;
    end else begin
      release_due <= bps_valid && seen_count == DELAY;
      out_due     <= release_due;
      if (bps_valid && seen_count != DELAY) seen_count <= seen_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bps_valid) begin
      seen_tag[0]   <= bps_tag;
      seen_flags[0] <= bps_flags;
      for (d = 1; d < DELAY; d = d + 1) begin
        seen_tag[d]   <= seen_tag[d-1];
        seen_flags[d] <= seen_flags[d-1];
      end
      release_tag   <= seen_tag[DELAY-1];
      release_flags <= seen_flags[DELAY-1];
    end
    if (release_due) out_tag <= release_tag;
  end

  always @* begin
    if (started && rst_n) begin
      // word w is released once, with its tag and flags, when word w + 4 arrives
      assert (pil_ev_valid == release_due);
      if (release_due) begin
        assert (pil_ev_tag == release_tag);
        assert (pil_ev_flags == release_flags);
      end

      // and leaves the unit one cycle later
      assert (pil_valid == out_due);
      if (out_due) assert (pil_tag == out_tag);

      // induction helpers: the line holds the arrivals counted
      assert (u_pilot.fill_cnt == seen_count);
      for (d = 0; d < DELAY; d = d + 1) begin
        if (seen_count > d) begin
          assert (u_pilot.pil_line_tag[d] == seen_tag[d]);
          assert (u_pilot.pil_line_flags[d] == seen_flags[d]);
        end
      end
      if (release_due) begin
        assert (u_pilot.pil_tag_s1 == release_tag);
        assert (u_pilot.pil_flags_s1 == release_flags);
      end
      if (out_due) assert (u_pilot.pil_tag == out_tag);
    end
  end

endmodule
