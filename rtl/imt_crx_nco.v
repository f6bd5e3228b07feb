// Carrier frequency unit

module imt_crx_nco (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 23:0] cfg_freq_init,
    input  wire [  3:0] cfg_freq_gain,
    input  wire [  3:0] cfg_slope_gain,
    input  wire [ 15:0] cfg_fd_thresh,
    input  wire         acq_locked,
    input  wire         acq_freq_reload,
    input  wire         fir_valid,
    input  wire [ 15:0] fir_tag,
    input  wire [419:0] fir_x,
    input  wire [419:0] fir_y,
    input  wire [  1:0] fir_flags,
    input  wire         bps_valid,
    input  wire [ 15:0] bps_tag,
    input  wire [  6:0] bps_u_x,
    input  wire [  6:0] bps_u_y,
    input  wire         pil_fb_valid,
    input  wire [ 15:0] pil_fb_tag,
    input  wire [  1:0] pil_fb_quad_x,
    input  wire [  1:0] pil_fb_quad_y,
    output wire         nco_valid,
    output wire [ 15:0] nco_tag,
    output wire [419:0] nco_x,
    output wire [419:0] nco_y,
    output wire [  1:0] nco_flags,
    output wire [ 39:0] nco_grad_phase,
    output wire [ 23:0] nco_freq
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"

  localparam integer NCO_W = CRX_NCO_W;
  localparam integer PHASE_W = CRX_PHASE_W;
  localparam integer SYMS = CRX_SYMS;
  localparam integer CSYM_W = CRX_CSYM_W;
  localparam integer GRAD_W = CRX_GRAD_LANES * PHASE_W;
  localparam [NCO_W-1:0] PHASE_HALF = 1 << (CRX_NCO_PHASE_LSB - 1);
  localparam [NCO_W-1:0] WORD_SYMS = CRX_SYMS[NCO_W-1:0];

  reg                         nco_valid_s1;
  reg     [    CRX_TAG_W-1:0] nco_tag_s1;
  reg     [  CRX_WFLAG_W-1:0] nco_flags_s1;
  reg     [CRX_SYM_BUS_W-1:0] nco_x_s1;
  reg     [CRX_SYM_BUS_W-1:0] nco_y_s1;
  reg     [        NCO_W-1:0] nco_base_q;
  reg                         nco_valid_s2;
  reg     [    CRX_TAG_W-1:0] nco_tag_s2;
  reg     [  CRX_WFLAG_W-1:0] nco_flags_s2;
  reg     [CRX_SYM_BUS_W-1:0] nco_x_s2;
  reg     [CRX_SYM_BUS_W-1:0] nco_y_s2;
  reg     [ SYMS*PHASE_W-1:0] nco_phase_s2;
  reg     [              5:3] nco_valid_q;
  reg     [    CRX_TAG_W-1:0] nco_tag_q        [3:5];
  reg     [  CRX_WFLAG_W-1:0] nco_flags_q      [3:5];
  reg     [       GRAD_W-1:0] nco_grad_q       [3:5];
  wire    [        NCO_W-1:0] nco_freq_word;
  wire    [       GRAD_W-1:0] nco_grad_s2;
  wire                        fd_done;
  wire    [ CRX_FD_ACC_W-1:0] fd_sum_re;
  wire    [ CRX_FD_ACC_W-1:0] fd_sum_im;
  wire                        fd_los;
  wire                        cordic_done;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        cordic_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        cordic_los;
  wire    [  CRX_ANGLE_W-1:0] cordic_angle;
  wire    [             26:0] cordic_magnitude;

  integer                     lane;
  integer                     stage;

  // Input stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s1 <= 1'b0;
      nco_valid_s2 <= 1'b0;
      nco_valid_q  <= 3'd0;
    end else begin
      nco_valid_s1 <= fir_valid;
      nco_valid_s2 <= nco_valid_s1;
      nco_valid_q  <= {nco_valid_q[4:3], nco_valid_s2};
    end
  end

  always @(posedge clk) begin
    if (fir_valid) begin
      nco_tag_s1   <= fir_tag;
      nco_flags_s1 <= fir_flags;
      nco_x_s1     <= fir_x;
      nco_y_s1     <= fir_y;
    end
  end

  // Advance the base phase by 21 increments per word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_base_q <= {NCO_W{1'b0}};
    end else if (nco_valid_s1) begin
      nco_base_q <= nco_base_q + nco_freq_word * WORD_SYMS;
    end
  end

  // Round each symbol phase to the table phase
  always @(posedge clk) begin
    if (nco_valid_s1) begin
      nco_tag_s2   <= nco_tag_s1;
      nco_flags_s2 <= nco_flags_s1;
      nco_x_s2     <= nco_x_s1;
      nco_y_s2     <= nco_y_s1;
      for (lane = 0; lane < SYMS; lane = lane + 1) begin : phase
        // The bits below the table phase only round
        /* verilator lint_off UNUSEDSIGNAL */
        reg [NCO_W-1:0] symbol_phase;
        /* verilator lint_on UNUSEDSIGNAL */
        symbol_phase = nco_base_q + nco_freq_word * lane[NCO_W-1:0] + PHASE_HALF;
        nco_phase_s2[lane*PHASE_W+:PHASE_W] <= symbol_phase[NCO_W-1:CRX_NCO_PHASE_LSB];
      end
    end
  end

  // Derotate every lane of both polarizations
  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_lane
      imt_crx_nco_derot u_derot (
          .clk     (clk),
          .rst_n   (rst_n),
          .valid_s2(nco_valid_s2),
          .phase_s2(nco_phase_s2[sym*PHASE_W+:PHASE_W]),
          .x_s2    (nco_x_s2[sym*CSYM_W+:CSYM_W]),
          .y_s2    (nco_y_s2[sym*CSYM_W+:CSYM_W]),
          .x_s5    (nco_x[sym*CSYM_W+:CSYM_W]),
          .y_s5    (nco_y[sym*CSYM_W+:CSYM_W])
      );
    end
  endgenerate

  // Carry tag, flags and gradient-lane phases beside the derotation
  assign nco_grad_s2 = {
    nco_phase_s2[CRX_GRAD_LANE_3*PHASE_W+:PHASE_W],
    nco_phase_s2[CRX_GRAD_LANE_2*PHASE_W+:PHASE_W],
    nco_phase_s2[CRX_GRAD_LANE_1*PHASE_W+:PHASE_W],
    nco_phase_s2[CRX_GRAD_LANE_0*PHASE_W+:PHASE_W]
  };

  always @(posedge clk) begin
    if (nco_valid_s2) begin
      nco_tag_q[3]   <= nco_tag_s2;
      nco_flags_q[3] <= nco_flags_s2;
      nco_grad_q[3]  <= nco_grad_s2;
    end
    for (stage = 4; stage <= 5; stage = stage + 1) begin
      if (nco_valid_q[stage-1]) begin
        nco_tag_q[stage]   <= nco_tag_q[stage-1];
        nco_flags_q[stage] <= nco_flags_q[stage-1];
        nco_grad_q[stage]  <= nco_grad_q[stage-1];
      end
    end
  end

  assign nco_valid = nco_valid_q[5];
  assign nco_tag = nco_tag_q[5];
  assign nco_flags = nco_flags_q[5];
  assign nco_grad_phase = nco_grad_q[5];

  // Fourth-power detector on the derotated word
  imt_crx_nco_fd u_fd (
      .clk      (clk),
      .rst_n    (rst_n),
      .nco_valid(nco_valid),
      .nco_tag  (nco_tag),
      .nco_x    (nco_x),
      .nco_y    (nco_y),
      .nco_los  (nco_flags[CRX_WFLAG_LOS]),
      .fd_done  (fd_done),
      .fd_sum_re(fd_sum_re),
      .fd_sum_im(fd_sum_im),
      .fd_los   (fd_los)
  );

  // Angle once per interval
  imt_crx_nco_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (fd_done),
      .start_re (fd_sum_re),
      .start_im (fd_sum_im),
      .start_los(fd_los),
      .done     (cordic_done),
      .los      (cordic_los),
      .busy     (cordic_busy),
      .angle    (cordic_angle),
      .magnitude(cordic_magnitude)
  );

  // Frequency loop
  imt_crx_nco_loop u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_freq_init  (cfg_freq_init),
      .cfg_freq_gain  (cfg_freq_gain),
      .cfg_slope_gain (cfg_slope_gain),
      .cfg_fd_thresh  (cfg_fd_thresh),
      .acq_locked     (acq_locked),
      .acq_freq_reload(acq_freq_reload),
      .word_valid     (fir_valid),
      .word_tag       (fir_tag),
      .bps_valid      (bps_valid),
      .bps_tag        (bps_tag),
      .bps_u_x        (bps_u_x),
      .bps_u_y        (bps_u_y),
      .pil_fb_valid   (pil_fb_valid),
      .pil_fb_tag     (pil_fb_tag),
      .pil_fb_quad_x  (pil_fb_quad_x),
      .pil_fb_quad_y  (pil_fb_quad_y),
      .det_done       (cordic_done),
      .det_angle      (cordic_angle),
      .det_magnitude  (cordic_magnitude),
      .det_los        (cordic_los),
      .freq           (nco_freq_word)
  );

  assign nco_freq = nco_freq_word;

endmodule
