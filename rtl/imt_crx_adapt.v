// Equalizer adaptation

module imt_crx_adapt (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   3:0] cfg_mu_cma,
    input  wire [   3:0] cfg_mu_dd,
    input  wire [   2:0] cfg_u_log2,
    input  wire [  15:0] cfg_cma_radius,
    input  wire          cfg_freeze,
    input  wire          cfg_tap_load,
    input  wire [ 863:0] cfg_tap_values,
    input  wire [   1:0] acq_state,
    input  wire          acq_reinit_all,
    input  wire          acq_reinit_y,
    input  wire          in_valid,
    // Only the low tag bits address the memories and tell their laps apart
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] in_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [1151:0] in_grad_samples,
    input  wire          fir_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] fir_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 419:0] fir_x,
    input  wire [ 419:0] fir_y,
    input  wire          nco_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] nco_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  39:0] nco_grad_phase,
    input  wire          bps_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] bps_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 419:0] bps_x,
    input  wire [ 419:0] bps_y,
    input  wire [   6:0] bps_u_x,
    input  wire [   6:0] bps_u_y,
    input  wire          pil_fb_valid,
    input  wire [  15:0] pil_fb_tag,
    input  wire [   1:0] pil_fb_quad_x,
    input  wire [   1:0] pil_fb_quad_y,
    input  wire          pil_fb_dd_x,
    input  wire          pil_fb_dd_y,
    input  wire [   4:0] pil_fb_lane_x,
    input  wire [   4:0] pil_fb_lane_y,
    input  wire [   1:0] pil_fb_pilot_x,
    input  wire [   1:0] pil_fb_pilot_y,
    output wire [ 863:0] adapt_taps
);

  `include "imt_crx_params.vh"
  `include "imt_crx_adapt.vh"

  localparam integer LANES = CRX_GRAD_LANES;
  localparam integer TAG_W = CRX_TAG_W;
  localparam integer CSYM_W = CRX_CSYM_W;
  localparam integer LANE_SYM_W = CRX_ADAPT_LANE_SYM_W;
  localparam integer PHASE_BUS_W = CRX_GRAD_LANES * CRX_PHASE_W;
  localparam integer IDX_W = CRX_BPS_IDX_W;
  localparam integer MU_W = CRX_ADAPT_MU_W;
  localparam integer U_W = 3;
  localparam integer RADIUS_W = CRX_ADAPT_RADIUS_W;
  localparam integer CERR_W = CRX_ADAPT_CERR_W;
  localparam integer ERR_BUS_W = CRX_ADAPT_ERR_BUS_W;
  localparam integer CTL_W = CRX_ADAPT_CTL_W;
  localparam integer LAP_W = 3;
  localparam integer DATA_DEPTH = CRX_ADAPT_DATA_DEPTH;
  localparam integer DATA_IDX_W = CRX_ADAPT_DATA_IDX_W;
  localparam integer ERR_DEPTH = CRX_ADAPT_ERR_DEPTH;
  localparam integer ERR_IDX_W = CRX_ADAPT_ERR_IDX_W;
  localparam integer LAP_TAG_W = ERR_IDX_W + LAP_W;
  localparam integer DELAY = CRX_ADAPT_SAMPLE_DELAY;
  localparam integer PTR_W = CRX_ADAPT_PTR_W;
  localparam integer SAMPLE_W = CRX_SAMPLE_W;
  localparam integer SAMPLE_BUS_W = CRX_GRAD_BUS_W;
  localparam integer CTAPS = CRX_ADAPT_CTAPS;
  localparam integer ACC_W = CRX_ACC_W;
  localparam integer COMMIT_IDX_W = 6;
  localparam integer MODE_W = 3;
  localparam integer HALF_W = 15;
  localparam integer MODE_CMA = 0;
  localparam integer MODE_DD = 1;
  localparam integer MODE_NONE = 2;
  localparam [PTR_W-1:0] FULL = DELAY[PTR_W-1:0];
  localparam [LAP_TAG_W-1:0] DELAY_TAG = DELAY[LAP_TAG_W-1:0];
  localparam [U_W-1:0] U_LOG2_MAX = CRX_U_LOG2_MAX[U_W-1:0];
  localparam [MU_W-1:0] RESET_MU_CMA = 4'd10;
  localparam [MU_W-1:0] RESET_MU_DD = 4'd11;
  localparam [U_W-1:0] RESET_U_LOG2 = 3'd3;
  localparam [RADIUS_W-1:0] RESET_RADIUS = 16'd13517;

  // Pick the gradient lanes of a symbol word
  function automatic [LANE_SYM_W-1:0] grad_lanes;
    // Only the gradient lanes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input [CRX_SYM_BUS_W-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      grad_lanes = {
        word[CRX_GRAD_LANE_3*CSYM_W+:CSYM_W],
        word[CRX_GRAD_LANE_2*CSYM_W+:CSYM_W],
        word[CRX_GRAD_LANE_1*CSYM_W+:CSYM_W],
        word[CRX_GRAD_LANE_0*CSYM_W+:CSYM_W]
      };
    end
  endfunction

  // Symbol lane of a gradient lane
  function automatic [CRX_LANE_W-1:0] grad_lane_pos;
    input integer lane;
    begin
      case (lane)
        0: grad_lane_pos = CRX_GRAD_LANE_0[CRX_LANE_W-1:0];
        1: grad_lane_pos = CRX_GRAD_LANE_1[CRX_LANE_W-1:0];
        2: grad_lane_pos = CRX_GRAD_LANE_2[CRX_LANE_W-1:0];
        default: grad_lane_pos = CRX_GRAD_LANE_3[CRX_LANE_W-1:0];
      endcase
    end
  endfunction

  // Store the equalizer outputs of the gradient lanes
  reg [2*LANE_SYM_W-1:0] fir_mem    [0:DATA_DEPTH-1];
  reg [       LAP_W-1:0] fir_lap_mem[0:DATA_DEPTH-1];

  always @(posedge clk) begin
    if (fir_valid) begin
      fir_mem[fir_tag[DATA_IDX_W-1:0]]     <= {grad_lanes(fir_y), grad_lanes(fir_x)};
      fir_lap_mem[fir_tag[DATA_IDX_W-1:0]] <= fir_tag[DATA_IDX_W+:LAP_W];
    end
  end

  // Store the frequency phases of the gradient lanes
  reg [PHASE_BUS_W-1:0] nco_mem    [0:DATA_DEPTH-1];
  reg [      LAP_W-1:0] nco_lap_mem[0:DATA_DEPTH-1];

  always @(posedge clk) begin
    if (nco_valid) begin
      nco_mem[nco_tag[DATA_IDX_W-1:0]]     <= nco_grad_phase;
      nco_lap_mem[nco_tag[DATA_IDX_W-1:0]] <= nco_tag[DATA_IDX_W+:LAP_W];
    end
  end

  // Store the phase-search symbols and indices of the gradient lanes
  reg [2*LANE_SYM_W+2*IDX_W-1:0] bps_mem    [0:DATA_DEPTH-1];
  reg [               LAP_W-1:0] bps_lap_mem[0:DATA_DEPTH-1];

  always @(posedge clk) begin
    if (bps_valid) begin
      bps_mem[bps_tag[DATA_IDX_W-1:0]] <= {bps_u_y, bps_u_x, grad_lanes(bps_y), grad_lanes(bps_x)};
      bps_lap_mem[bps_tag[DATA_IDX_W-1:0]] <= bps_tag[DATA_IDX_W+:LAP_W];
    end
  end

  // Copy the settings at every commit word
  reg [MU_W-1:0] copy_mu_cma;
  reg [MU_W-1:0] copy_mu_dd;
  reg [U_W-1:0] copy_u_log2;
  reg [RADIUS_W-1:0] copy_radius;
  reg copy_freeze;

  wire copy_now = pil_fb_valid && (pil_fb_tag[COMMIT_IDX_W-1:0] == {COMMIT_IDX_W{1'b0}});
  wire [MU_W-1:0] eff_mu_cma = copy_now ? cfg_mu_cma : copy_mu_cma;
  wire [MU_W-1:0] eff_mu_dd = copy_now ? cfg_mu_dd : copy_mu_dd;
  wire [U_W-1:0] eff_u_log2 = copy_now ? cfg_u_log2 : copy_u_log2;
  wire [RADIUS_W-1:0] eff_radius = copy_now ? cfg_cma_radius : copy_radius;
  wire eff_freeze = copy_now ? cfg_freeze : copy_freeze;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_mu_cma <= RESET_MU_CMA;
      copy_mu_dd  <= RESET_MU_DD;
      copy_u_log2 <= RESET_U_LOG2;
      copy_radius <= RESET_RADIUS;
      copy_freeze <= 1'b0;
    end else if (copy_now) begin
      copy_mu_cma <= cfg_mu_cma;
      copy_mu_dd  <= cfg_mu_dd;
      copy_u_log2 <= cfg_u_log2;
      copy_radius <= cfg_cma_radius;
      copy_freeze <= cfg_freeze;
    end
  end

  // Decide the word's mode, step and window end
  wire              fb_locked = (acq_state == CRX_ST_LOCKED[CRX_ST_W-1:0]);
  wire [   U_W-1:0] fb_u_log2 = (eff_u_log2 > U_LOG2_MAX) ? U_LOG2_MAX : eff_u_log2;
  wire [ TAG_W-1:0] fb_u_mask = ({{(TAG_W - 1) {1'b0}}, 1'b1} << fb_u_log2) - 1'b1;
  wire              fb_end = (pil_fb_tag & fb_u_mask) == {TAG_W{1'b0}};
  wire              fb_load = copy_now && cfg_tap_load && cfg_freeze;
  wire [  MU_W-1:0] fb_mu = fb_locked ? eff_mu_dd : eff_mu_cma;

  wire [ CTL_W-1:0] fb_ctl;
  wire [MODE_W-1:0] fb_mode_x;
  wire [MODE_W-1:0] fb_mode_y;

  // Leave the requests to the next stage, since they come a cycle later
  assign fb_ctl[CRX_ADAPT_CTL_END]      = fb_end;
  assign fb_ctl[CRX_ADAPT_CTL_FREEZE]   = eff_freeze;
  assign fb_ctl[CRX_ADAPT_CTL_LOAD]     = fb_load;
  assign fb_ctl[CRX_ADAPT_CTL_REINIT]   = 1'b0;
  assign fb_ctl[CRX_ADAPT_CTL_REINIT_Y] = 1'b0;
  assign fb_ctl[CRX_ADAPT_CTL_MU+:MU_W] = fb_mu;

  assign fb_mode_x[MODE_CMA]            = !fb_locked;
  assign fb_mode_x[MODE_DD]             = fb_locked && pil_fb_dd_x;
  assign fb_mode_x[MODE_NONE]           = fb_locked && !pil_fb_dd_x;
  assign fb_mode_y[MODE_CMA]            = !fb_locked;
  assign fb_mode_y[MODE_DD]             = fb_locked && pil_fb_dd_y;
  assign fb_mode_y[MODE_NONE]           = fb_locked && !pil_fb_dd_y;

  // Read the stored data of the released word
  wire [DATA_IDX_W-1:0] fb_idx = pil_fb_tag[DATA_IDX_W-1:0];
  wire [LAP_W-1:0] fb_lap = pil_fb_tag[DATA_IDX_W+:LAP_W];
  wire fb_fresh = (fir_lap_mem[fb_idx] == fb_lap) && (nco_lap_mem[fb_idx] == fb_lap) && (bps_lap_mem[fb_idx] == fb_lap);

  // Stage 1 of the error part: captured release
  reg err_valid_s1;
  reg [LAP_TAG_W-1:0] err_tag_s1;
  reg [CTL_W-1:0] err_ctl_s1;
  reg err_fresh_s1;
  reg [2*LANE_SYM_W-1:0] err_fir_s1;
  reg [PHASE_BUS_W-1:0] err_phase_s1;
  reg [2*LANE_SYM_W+2*IDX_W-1:0] err_bps_s1;
  reg [1:0] err_quad_x_s1;
  reg [1:0] err_quad_y_s1;
  reg [CRX_LANE_W-1:0] err_lane_x_s1;
  reg [CRX_LANE_W-1:0] err_lane_y_s1;
  reg [1:0] err_pilot_x_s1;
  reg [1:0] err_pilot_y_s1;
  reg [RADIUS_W-1:0] err_radius_s1;
  reg [MODE_W-1:0] err_mode_x_s1;
  reg [MODE_W-1:0] err_mode_y_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_s1 <= 1'b0;
    end else begin
      err_valid_s1 <= pil_fb_valid;
    end
  end

  always @(posedge clk) begin
    if (pil_fb_valid) begin
      err_tag_s1     <= pil_fb_tag[LAP_TAG_W-1:0];
      err_fresh_s1   <= fb_fresh;
      err_ctl_s1     <= fb_ctl;
      err_fir_s1     <= fir_mem[fb_idx];
      err_phase_s1   <= nco_mem[fb_idx];
      err_bps_s1     <= bps_mem[fb_idx];
      err_quad_x_s1  <= pil_fb_quad_x;
      err_quad_y_s1  <= pil_fb_quad_y;
      err_lane_x_s1  <= pil_fb_lane_x;
      err_lane_y_s1  <= pil_fb_lane_y;
      err_pilot_x_s1 <= pil_fb_pilot_x;
      err_pilot_y_s1 <= pil_fb_pilot_y;
      err_radius_s1  <= eff_radius;
      err_mode_x_s1  <= fb_mode_x;
      err_mode_y_s1  <= fb_mode_y;
    end
  end

  // Stages 2 to 5 of the error part: control beside the error lanes
  reg                 err_valid_s2;
  reg                 err_valid_s3;
  reg                 err_valid_s4;
  reg                 err_valid_s5;
  reg [LAP_TAG_W-1:0] err_tag_s2;
  reg [LAP_TAG_W-1:0] err_tag_s3;
  reg [LAP_TAG_W-1:0] err_tag_s4;
  reg [LAP_TAG_W-1:0] err_tag_s5;
  reg [    CTL_W-1:0] err_ctl_s2;
  reg [    CTL_W-1:0] err_ctl_s3;
  reg [    CTL_W-1:0] err_ctl_s4;
  reg [    CTL_W-1:0] err_ctl_s5;
  reg                 err_fresh_s2;
  reg                 err_fresh_s3;
  reg                 err_fresh_s4;
  reg                 err_fresh_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_s2 <= 1'b0;
      err_valid_s3 <= 1'b0;
      err_valid_s4 <= 1'b0;
      err_valid_s5 <= 1'b0;
    end else begin
      err_valid_s2 <= err_valid_s1;
      err_valid_s3 <= err_valid_s2;
      err_valid_s4 <= err_valid_s3;
      err_valid_s5 <= err_valid_s4;
    end
  end

  // Attach the acquisition requests that follow a release to its word
  always @(posedge clk) begin
    if (err_valid_s1) begin
      err_tag_s2 <= err_tag_s1;
      err_fresh_s2 <= err_fresh_s1;
      err_ctl_s2 <= err_ctl_s1;
      err_ctl_s2[CRX_ADAPT_CTL_REINIT] <= acq_reinit_all;
      err_ctl_s2[CRX_ADAPT_CTL_REINIT_Y] <= acq_reinit_y;
    end
    if (err_valid_s2) begin
      err_tag_s3   <= err_tag_s2;
      err_fresh_s3 <= err_fresh_s2;
      err_ctl_s3   <= err_ctl_s2;
    end
    if (err_valid_s3) begin
      err_tag_s4   <= err_tag_s3;
      err_fresh_s4 <= err_fresh_s3;
      err_ctl_s4   <= err_ctl_s3;
    end
    if (err_valid_s4) begin
      err_tag_s5   <= err_tag_s4;
      err_fresh_s5 <= err_fresh_s4;
      err_ctl_s5   <= err_ctl_s4;
    end
  end

  // Error lanes of both outputs
  wire [ERR_BUS_W-1:0] err_x_s5;
  wire [ERR_BUS_W-1:0] err_y_s5;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_err
      imt_crx_adapt_err u_err_x (
          .clk             (clk),
          .err_en_s1       (err_valid_s1),
          .err_en_s2       (err_valid_s2),
          .err_en_s3       (err_valid_s3),
          .err_en_s4       (err_valid_s4),
          .err_y_s1        (err_fir_s1[lane*CSYM_W+:CSYM_W]),
          .err_b_s1        (err_bps_s1[lane*CSYM_W+:CSYM_W]),
          .err_phase_s1    (err_phase_s1[lane*CRX_PHASE_W+:CRX_PHASE_W]),
          .err_u_s1        (err_bps_s1[2*LANE_SYM_W+:IDX_W]),
          .err_quad_s1     (err_quad_x_s1),
          .err_pilot_sel_s1(err_lane_x_s1 == grad_lane_pos(lane)),
          .err_pilot_s1    (err_pilot_x_s1),
          .err_radius_s1   (err_radius_s1),
          .err_mode_s1     (err_mode_x_s1),
          .err_out_s5      (err_x_s5[lane*CERR_W+:CERR_W])
      );

      imt_crx_adapt_err u_err_y (
          .clk             (clk),
          .err_en_s1       (err_valid_s1),
          .err_en_s2       (err_valid_s2),
          .err_en_s3       (err_valid_s3),
          .err_en_s4       (err_valid_s4),
          .err_y_s1        (err_fir_s1[LANE_SYM_W+lane*CSYM_W+:CSYM_W]),
          .err_b_s1        (err_bps_s1[LANE_SYM_W+lane*CSYM_W+:CSYM_W]),
          .err_phase_s1    (err_phase_s1[lane*CRX_PHASE_W+:CRX_PHASE_W]),
          .err_u_s1        (err_bps_s1[2*LANE_SYM_W+IDX_W+:IDX_W]),
          .err_quad_s1     (err_quad_y_s1),
          .err_pilot_sel_s1(err_lane_y_s1 == grad_lane_pos(lane)),
          .err_pilot_s1    (err_pilot_y_s1),
          .err_radius_s1   (err_radius_s1),
          .err_mode_s1     (err_mode_y_s1),
          .err_out_s5      (err_y_s5[lane*CERR_W+:CERR_W])
      );
    end
  endgenerate

  // Write the word's errors, or none for a word whose data had been overwritten
  // The errors of each output sit in a memory of their own to keep each array small.
  reg [LAP_W+CTL_W+ERR_BUS_W-1:0] err_x_mem[0:ERR_DEPTH-1];
  reg [ERR_BUS_W-1:0] err_y_mem[0:ERR_DEPTH-1];

  wire [ERR_BUS_W-1:0] err_x_kept_s5 = err_fresh_s5 ? err_x_s5 : {ERR_BUS_W{1'b0}};
  wire [ERR_BUS_W-1:0] err_y_kept_s5 = err_fresh_s5 ? err_y_s5 : {ERR_BUS_W{1'b0}};

  always @(posedge clk) begin
    if (err_valid_s5) begin
      err_x_mem[err_tag_s5[ERR_IDX_W-1:0]] <= {
        err_tag_s5[ERR_IDX_W+:LAP_W], err_ctl_s5, err_x_kept_s5
      };
      err_y_mem[err_tag_s5[ERR_IDX_W-1:0]] <= err_y_kept_s5;
    end
  end

  // Keep the gradient samples for the sample delay in a ring of registers
  reg [             DELAY-1:0] samp_slot;
  reg [             PTR_W-1:0] samp_fill;
  reg [DELAY*SAMPLE_BUS_W-1:0] samp_ring;
  reg [      SAMPLE_BUS_W-1:0] samp_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samp_slot <= {{(DELAY - 1) {1'b0}}, 1'b1};
      samp_fill <= {PTR_W{1'b0}};
    end else if (in_valid) begin
      samp_slot <= {samp_slot[DELAY-2:0], samp_slot[DELAY-1]};
      if (samp_fill != FULL) begin
        samp_fill <= samp_fill + 1'b1;
      end
    end
  end

  genvar slot;

  generate
    for (slot = 0; slot < DELAY; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (in_valid && samp_slot[slot]) begin
          samp_ring[slot*SAMPLE_BUS_W+:SAMPLE_BUS_W] <= in_grad_samples;
        end
      end
    end
  endgenerate

  // Read the slot about to be written, which holds word in_tag - 41
  integer entry;

  always @(*) begin
    samp_read = {SAMPLE_BUS_W{1'b0}};
    for (entry = 0; entry < DELAY; entry = entry + 1) begin
      samp_read = samp_read | (samp_ring[entry*SAMPLE_BUS_W+:SAMPLE_BUS_W] & {SAMPLE_BUS_W{samp_slot[entry]}});
    end
  end

  // Stage 1 of the update part: samples and errors of word in_tag - 41
  wire [            LAP_TAG_W-1:0] up_tag = in_tag[LAP_TAG_W-1:0] - DELAY_TAG;
  wire [LAP_W+CTL_W+ERR_BUS_W-1:0] up_entry_x = err_x_mem[up_tag[ERR_IDX_W-1:0]];
  wire [            ERR_BUS_W-1:0] up_entry_y = err_y_mem[up_tag[ERR_IDX_W-1:0]];
  wire [                LAP_W-1:0] up_lap = up_entry_x[ERR_BUS_W+CTL_W+:LAP_W];
  wire                             up_exists = (samp_fill == FULL);
  wire                             up_ready = (up_lap == up_tag[ERR_IDX_W+:LAP_W]);

  reg                              up_valid_u1;
  reg  [                CTL_W-1:0] up_ctl_u1;
  reg  [          2*ERR_BUS_W-1:0] up_err_u1;
  reg  [         SAMPLE_BUS_W-1:0] up_samples_u1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_u1 <= 1'b0;
    end else if (in_valid) begin
      up_valid_u1 <= up_exists && up_ready;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      up_ctl_u1     <= up_entry_x[ERR_BUS_W+:CTL_W];
      up_err_u1     <= {up_entry_y, up_entry_x[ERR_BUS_W-1:0]};
      up_samples_u1 <= samp_read;
    end
  end

  // Stages 2 to 4 of the update part: control beside the gradient taps
  reg             up_valid_u2;
  reg             up_valid_u3;
  reg             up_valid_u4;
  reg [CTL_W-1:0] up_ctl_u2;
  reg [CTL_W-1:0] up_ctl_u3;
  reg [CTL_W-1:0] up_ctl_u4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_u2 <= 1'b0;
      up_valid_u3 <= 1'b0;
      up_valid_u4 <= 1'b0;
    end else if (in_valid) begin
      up_valid_u2 <= up_valid_u1;
      up_valid_u3 <= up_valid_u2;
      up_valid_u4 <= up_valid_u3;
    end
  end

  // Precompute the rounding half of the step, 2^(mu - 1), for the scaling stage
  wire [  MU_W-1:0] up_mu_u2 = up_ctl_u2[CRX_ADAPT_CTL_MU+:MU_W];
  reg  [HALF_W-1:0] up_half_u3;

  always @(posedge clk) begin
    if (in_valid) begin
      up_ctl_u2 <= up_ctl_u1;
      up_ctl_u3 <= up_ctl_u2;
      up_ctl_u4 <= up_ctl_u3;
      up_half_u3 <= (up_mu_u2 == {MU_W{1'b0}}) ? {HALF_W{1'b0}} : ({{(HALF_W - 1) {1'b0}}, 1'b1} << (up_mu_u2 - 1'b1));
    end
  end

  // Gradient of every tap
  wire [CTAPS*2*ACC_W-1:0] grad_scaled_u4;

  genvar tap;

  generate
    for (tap = 0; tap < CTAPS; tap = tap + 1) begin : g_grad
      localparam integer FILTER = tap / CRX_TAPS;
      localparam integer K = tap % CRX_TAPS;
      localparam integer IN_POL = FILTER % 2;
      localparam integer OUT_POL = FILTER / 2;

      wire [4*SAMPLE_W-1:0] samples;
      wire [ ERR_BUS_W-1:0] errors = up_err_u1[OUT_POL*ERR_BUS_W+:ERR_BUS_W];

      assign samples = {
        up_samples_u1[SAMPLE_W*(18*3+9*IN_POL+K)+:SAMPLE_W],
        up_samples_u1[SAMPLE_W*(18*2+9*IN_POL+K)+:SAMPLE_W],
        up_samples_u1[SAMPLE_W*(18*1+9*IN_POL+K)+:SAMPLE_W],
        up_samples_u1[SAMPLE_W*(18*0+9*IN_POL+K)+:SAMPLE_W]
      };

      imt_crx_adapt_grad u_grad (
          .clk            (clk),
          .grad_en        (in_valid),
          .grad_err_u1    (errors),
          .grad_samples_u1(samples),
          .grad_mu_u3     (up_ctl_u3[CRX_ADAPT_CTL_MU+:MU_W]),
          .grad_half_u3   (up_half_u3),
          .grad_zero_u3   (up_ctl_u3[CRX_ADAPT_CTL_FREEZE]),
          .grad_scaled_u4 (grad_scaled_u4[tap*2*ACC_W+:2*ACC_W])
      );
    end
  endgenerate

  // Window sums, accumulators and applied taps
  imt_crx_adapt_bank u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_en         (in_valid),
      .bank_valid_u4   (up_valid_u4),
      .bank_end_u4     (up_ctl_u4[CRX_ADAPT_CTL_END]),
      .bank_freeze_u4  (up_ctl_u4[CRX_ADAPT_CTL_FREEZE]),
      .bank_load_u4    (up_ctl_u4[CRX_ADAPT_CTL_LOAD]),
      .bank_reinit_u4  (up_ctl_u4[CRX_ADAPT_CTL_REINIT]),
      .bank_reinit_y_u4(up_ctl_u4[CRX_ADAPT_CTL_REINIT_Y]),
      .bank_scaled_u4  (grad_scaled_u4),
      .cfg_tap_values  (cfg_tap_values),
      .bank_taps_u7    (adapt_taps)
  );

endmodule
