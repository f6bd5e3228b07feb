// Coherent receiver top level

module imt_crx_top (
    input wire clk,
    input wire presetn,
    input wire crx_rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,

    input wire         crx_in_valid,
    input wire [671:0] crx_in_x,
    input wire [671:0] crx_in_y,

    output wire         crx_out_valid,
    output wire [799:0] crx_out_llr,
    output wire [  7:0] crx_out_erase,
    output wire         crx_lock
);

  `include "imt_crx_params.vh"

  // Reset synchronizers
  wire reg_rst_n;
  wire dp_rst_n;

  imt_rst_sync u_reg_rst_sync (
      .clk       (clk),
      .rst_pin_n (presetn),
      .rst_sync_n(reg_rst_n)
  );

  imt_rst_sync u_dp_rst_sync (
      .clk       (clk),
      .rst_pin_n (crx_rst_n),
      .rst_sync_n(dp_rst_n)
  );

  // Committed settings
  wire [               CRX_POWER_W-1:0] cfg_los_thresh;
  wire [             CRX_SAT_CNT_W-1:0] cfg_sat_limit;
  wire [                 CRX_NCO_W-1:0] cfg_freq_init;
  wire [                           3:0] cfg_freq_gain;
  wire [                           3:0] cfg_slope_gain;
  wire [                          15:0] cfg_fd_thresh;
  wire [                           7:0] cfg_bps_limit;
  wire [                           7:0] cfg_lane_margin;
  wire [                           1:0] cfg_slip_confirm;
  wire [                           3:0] cfg_loss_limit;
  wire [                          15:0] cfg_cma_words;
  wire [                          15:0] cfg_sync_timeout;
  wire [                          15:0] cfg_acq_timeout;
  wire                                  cfg_hold_cma;
  wire                                  cfg_freeze;
  wire                                  cfg_restart;
  wire [                           3:0] cfg_mu_cma;
  wire [                           3:0] cfg_mu_dd;
  wire [                           2:0] cfg_u_log2;
  wire [                          15:0] cfg_cma_radius;
  wire                                  cfg_tap_load;
  wire [             CRX_TAP_BUS_W-1:0] cfg_tap_values;
  wire [                           7:0] cfg_llr_gain;
  wire [                           3:0] cfg_prior;

  // Input unit to equalizer and adaptation
  wire                                  in_valid;
  wire [                 CRX_TAG_W-1:0] in_tag;
  wire [                 CRX_EXT_W-1:0] in_x_ext;
  wire [                 CRX_EXT_W-1:0] in_y_ext;
  wire [               CRX_WFLAG_W-1:0] in_flags;
  wire [             CRX_SAT_CNT_W-1:0] in_sat_count;
  wire [            CRX_GRAD_BUS_W-1:0] in_grad_samples;

  // Equalizer output
  wire                                  fir_valid;
  wire [                 CRX_TAG_W-1:0] fir_tag;
  wire [             CRX_SYM_BUS_W-1:0] fir_x;
  wire [             CRX_SYM_BUS_W-1:0] fir_y;
  wire [               CRX_WFLAG_W-1:0] fir_flags;

  // Frequency recovery output
  wire                                  nco_valid;
  wire [                 CRX_TAG_W-1:0] nco_tag;
  wire [             CRX_SYM_BUS_W-1:0] nco_x;
  wire [             CRX_SYM_BUS_W-1:0] nco_y;
  wire [               CRX_WFLAG_W-1:0] nco_flags;
  wire [CRX_GRAD_LANES*CRX_PHASE_W-1:0] nco_grad_phase;
  wire [                 CRX_NCO_W-1:0] nco_freq;

  // Phase search output
  wire                                  bps_valid;
  wire [                 CRX_TAG_W-1:0] bps_tag;
  wire [             CRX_SYM_BUS_W-1:0] bps_x;
  wire [             CRX_SYM_BUS_W-1:0] bps_y;
  wire [             CRX_BPS_IDX_W-1:0] bps_u_x;
  wire [             CRX_BPS_IDX_W-1:0] bps_u_y;
  wire                                  bps_outlier_x;
  wire                                  bps_outlier_y;
  wire [               CRX_WFLAG_W-1:0] bps_flags;

  // Pilot unit output towards the demapper
  wire                                  pil_valid;
  wire [                 CRX_TAG_W-1:0] pil_tag;
  wire [                CRX_LANE_W-1:0] pil_lane;
  wire [             CRX_SYM_BUS_W-1:0] pil_x;
  wire [             CRX_SYM_BUS_W-1:0] pil_y;
  wire [                  CRX_SYMS-1:0] pil_erase;

  // Pilot unit feedback per equalizer output
  wire                                  pil_fb_valid;
  wire [                 CRX_TAG_W-1:0] pil_fb_tag;
  wire [                           1:0] pil_fb_quad_x;
  wire [                           1:0] pil_fb_quad_y;
  wire                                  pil_fb_dd_x;
  wire                                  pil_fb_dd_y;
  wire [                CRX_LANE_W-1:0] pil_fb_lane_x;
  wire [                CRX_LANE_W-1:0] pil_fb_lane_y;
  wire [                           1:0] pil_fb_pilot_x;
  wire [                           1:0] pil_fb_pilot_y;

  // Pilot unit events per released word
  wire                                  pil_ev_valid;
  wire [                 CRX_TAG_W-1:0] pil_ev_tag;
  wire [               CRX_WFLAG_W-1:0] pil_ev_flags;
  wire                                  pil_ev_lane_ok;
  wire                                  pil_ev_lane_fail;
  wire                                  pil_ev_sync_ok;
  wire                                  pil_ev_singular;
  wire                                  pil_ev_disagree;
  wire                                  pil_ev_slip;

  // Pilot unit status
  wire [                CRX_LANE_W-1:0] pil_lane_x;
  wire [                CRX_LANE_W-1:0] pil_lane_y;
  wire [                           1:0] pil_rot_x;
  wire [                           1:0] pil_rot_y;
  wire                                  pil_poly_x;
  wire                                  pil_poly_y;
  wire                                  pil_swap;
  wire [                           1:0] pil_skew;

  // Acquisition control
  wire [                  CRX_ST_W-1:0] acq_state;
  wire                                  acq_locked;
  wire                                  acq_out_locked;
  wire                                  acq_restart;
  wire                                  acq_reinit_all;
  wire                                  acq_reinit_y;
  wire                                  acq_freq_reload;
  wire                                  acq_ev_lock_gain;
  wire                                  acq_ev_lock_loss;

  // Adaptation output
  wire [             CRX_TAP_BUS_W-1:0] adapt_taps;

  // Demapper status
  wire [                          15:0] dem_noise_x;
  wire [                          15:0] dem_noise_y;
  wire                                  dem_ev_word;
  wire                                  dem_ev_erased;

  // Input
  imt_crx_in u_in (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .cfg_los_thresh (cfg_los_thresh),
      .cfg_sat_limit  (cfg_sat_limit),
      .crx_in_valid   (crx_in_valid),
      .crx_in_x       (crx_in_x),
      .crx_in_y       (crx_in_y),
      .in_valid       (in_valid),
      .in_tag         (in_tag),
      .in_x_ext       (in_x_ext),
      .in_y_ext       (in_y_ext),
      .in_flags       (in_flags),
      .in_sat_count   (in_sat_count),
      .in_grad_samples(in_grad_samples)
  );

  // Butterfly equalizer
  imt_crx_fir u_fir (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_x_ext (in_x_ext),
      .in_y_ext (in_y_ext),
      .in_flags (in_flags),
      .taps     (adapt_taps),
      .fir_valid(fir_valid),
      .fir_tag  (fir_tag),
      .fir_x    (fir_x),
      .fir_y    (fir_y),
      .fir_flags(fir_flags)
  );

  // Carrier frequency
  imt_crx_nco u_nco (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .cfg_freq_init  (cfg_freq_init),
      .cfg_freq_gain  (cfg_freq_gain),
      .cfg_slope_gain (cfg_slope_gain),
      .cfg_fd_thresh  (cfg_fd_thresh),
      .acq_locked     (acq_locked),
      .acq_freq_reload(acq_freq_reload),
      .fir_valid      (fir_valid),
      .fir_tag        (fir_tag),
      .fir_x          (fir_x),
      .fir_y          (fir_y),
      .fir_flags      (fir_flags),
      .bps_valid      (bps_valid),
      .bps_tag        (bps_tag),
      .bps_u_x        (bps_u_x),
      .bps_u_y        (bps_u_y),
      .pil_fb_valid   (pil_fb_valid),
      .pil_fb_tag     (pil_fb_tag),
      .pil_fb_quad_x  (pil_fb_quad_x),
      .pil_fb_quad_y  (pil_fb_quad_y),
      .nco_valid      (nco_valid),
      .nco_tag        (nco_tag),
      .nco_x          (nco_x),
      .nco_y          (nco_y),
      .nco_flags      (nco_flags),
      .nco_grad_phase (nco_grad_phase),
      .nco_freq       (nco_freq)
  );

  // Blind phase search
  imt_crx_bps u_bps (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg_bps_limit(cfg_bps_limit),
      .nco_valid    (nco_valid),
      .nco_tag      (nco_tag),
      .nco_x        (nco_x),
      .nco_y        (nco_y),
      .nco_flags    (nco_flags),
      .bps_valid    (bps_valid),
      .bps_tag      (bps_tag),
      .bps_x        (bps_x),
      .bps_y        (bps_y),
      .bps_u_x      (bps_u_x),
      .bps_u_y      (bps_u_y),
      .bps_outlier_x(bps_outlier_x),
      .bps_outlier_y(bps_outlier_y),
      .bps_flags    (bps_flags)
  );

  // Pilots, slips and erasure regions
  imt_crx_pilot u_pilot (
      .clk             (clk),
      .rst_n           (dp_rst_n),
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
      .pil_lane        (pil_lane),
      .pil_x           (pil_x),
      .pil_y           (pil_y),
      .pil_erase       (pil_erase),
      .pil_fb_valid    (pil_fb_valid),
      .pil_fb_tag      (pil_fb_tag),
      .pil_fb_quad_x   (pil_fb_quad_x),
      .pil_fb_quad_y   (pil_fb_quad_y),
      .pil_fb_dd_x     (pil_fb_dd_x),
      .pil_fb_dd_y     (pil_fb_dd_y),
      .pil_fb_lane_x   (pil_fb_lane_x),
      .pil_fb_lane_y   (pil_fb_lane_y),
      .pil_fb_pilot_x  (pil_fb_pilot_x),
      .pil_fb_pilot_y  (pil_fb_pilot_y),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_tag      (pil_ev_tag),
      .pil_ev_flags    (pil_ev_flags),
      .pil_ev_lane_ok  (pil_ev_lane_ok),
      .pil_ev_lane_fail(pil_ev_lane_fail),
      .pil_ev_sync_ok  (pil_ev_sync_ok),
      .pil_ev_singular (pil_ev_singular),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .pil_lane_x      (pil_lane_x),
      .pil_lane_y      (pil_lane_y),
      .pil_rot_x       (pil_rot_x),
      .pil_rot_y       (pil_rot_y),
      .pil_poly_x      (pil_poly_x),
      .pil_poly_y      (pil_poly_y),
      .pil_swap        (pil_swap),
      .pil_skew        (pil_skew)
  );

  // Acquisition control
  imt_crx_acq u_acq (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_hold_cma    (cfg_hold_cma),
      .cfg_restart     (cfg_restart),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_tag      (pil_ev_tag),
      .pil_ev_flags    (pil_ev_flags),
      .pil_ev_lane_ok  (pil_ev_lane_ok),
      .pil_ev_lane_fail(pil_ev_lane_fail),
      .pil_ev_sync_ok  (pil_ev_sync_ok),
      .pil_ev_singular (pil_ev_singular),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .acq_state       (acq_state),
      .acq_locked      (acq_locked),
      .acq_out_locked  (acq_out_locked),
      .acq_restart     (acq_restart),
      .acq_reinit_all  (acq_reinit_all),
      .acq_reinit_y    (acq_reinit_y),
      .acq_freq_reload (acq_freq_reload),
      .acq_ev_lock_gain(acq_ev_lock_gain),
      .acq_ev_lock_loss(acq_ev_lock_loss)
  );

  // Equalizer adaptation
  imt_crx_adapt u_adapt (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .cfg_mu_cma     (cfg_mu_cma),
      .cfg_mu_dd      (cfg_mu_dd),
      .cfg_u_log2     (cfg_u_log2),
      .cfg_cma_radius (cfg_cma_radius),
      .cfg_freeze     (cfg_freeze),
      .cfg_tap_load   (cfg_tap_load),
      .cfg_tap_values (cfg_tap_values),
      .acq_state      (acq_state),
      .acq_reinit_all (acq_reinit_all),
      .acq_reinit_y   (acq_reinit_y),
      .in_valid       (in_valid),
      .in_tag         (in_tag),
      .in_grad_samples(in_grad_samples),
      .fir_valid      (fir_valid),
      .fir_tag        (fir_tag),
      .fir_x          (fir_x),
      .fir_y          (fir_y),
      .nco_valid      (nco_valid),
      .nco_tag        (nco_tag),
      .nco_grad_phase (nco_grad_phase),
      .bps_valid      (bps_valid),
      .bps_tag        (bps_tag),
      .bps_x          (bps_x),
      .bps_y          (bps_y),
      .bps_u_x        (bps_u_x),
      .bps_u_y        (bps_u_y),
      .pil_fb_valid   (pil_fb_valid),
      .pil_fb_tag     (pil_fb_tag),
      .pil_fb_quad_x  (pil_fb_quad_x),
      .pil_fb_quad_y  (pil_fb_quad_y),
      .pil_fb_dd_x    (pil_fb_dd_x),
      .pil_fb_dd_y    (pil_fb_dd_y),
      .pil_fb_lane_x  (pil_fb_lane_x),
      .pil_fb_lane_y  (pil_fb_lane_y),
      .pil_fb_pilot_x (pil_fb_pilot_x),
      .pil_fb_pilot_y (pil_fb_pilot_y),
      .adapt_taps     (adapt_taps)
  );

  // Demapper
  imt_crx_demap u_demap (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg_llr_gain (cfg_llr_gain),
      .cfg_prior    (cfg_prior),
      .pil_valid    (pil_valid),
      .pil_tag      (pil_tag),
      .pil_lane     (pil_lane),
      .pil_x        (pil_x),
      .pil_y        (pil_y),
      .pil_erase    (pil_erase),
      .crx_out_valid(crx_out_valid),
      .crx_out_llr  (crx_out_llr),
      .crx_out_erase(crx_out_erase),
      .dem_noise_x  (dem_noise_x),
      .dem_noise_y  (dem_noise_y),
      .dem_ev_word  (dem_ev_word),
      .dem_ev_erased(dem_ev_erased)
  );

  // Registers, counters and interrupt
  imt_crx_regs u_regs (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .dp_rst_n        (dp_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .in_valid        (in_valid),
      .in_tag          (in_tag),
      .in_flags        (in_flags),
      .in_sat_count    (in_sat_count),
      .cfg_los_thresh  (cfg_los_thresh),
      .cfg_sat_limit   (cfg_sat_limit),
      .cfg_freq_init   (cfg_freq_init),
      .cfg_freq_gain   (cfg_freq_gain),
      .cfg_slope_gain  (cfg_slope_gain),
      .cfg_fd_thresh   (cfg_fd_thresh),
      .cfg_bps_limit   (cfg_bps_limit),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_hold_cma    (cfg_hold_cma),
      .cfg_freeze      (cfg_freeze),
      .cfg_restart     (cfg_restart),
      .cfg_mu_cma      (cfg_mu_cma),
      .cfg_mu_dd       (cfg_mu_dd),
      .cfg_u_log2      (cfg_u_log2),
      .cfg_cma_radius  (cfg_cma_radius),
      .cfg_tap_load    (cfg_tap_load),
      .cfg_tap_values  (cfg_tap_values),
      .cfg_llr_gain    (cfg_llr_gain),
      .cfg_prior       (cfg_prior),
      .acq_state       (acq_state),
      .acq_locked      (acq_locked),
      .acq_ev_lock_gain(acq_ev_lock_gain),
      .acq_ev_lock_loss(acq_ev_lock_loss),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .pil_lane_x      (pil_lane_x),
      .pil_lane_y      (pil_lane_y),
      .pil_rot_x       (pil_rot_x),
      .pil_rot_y       (pil_rot_y),
      .pil_poly_x      (pil_poly_x),
      .pil_poly_y      (pil_poly_y),
      .pil_swap        (pil_swap),
      .pil_skew        (pil_skew),
      .nco_freq        (nco_freq),
      .dem_noise_x     (dem_noise_x),
      .dem_noise_y     (dem_noise_y),
      .dem_ev_word     (dem_ev_word),
      .dem_ev_erased   (dem_ev_erased),
      .adapt_taps      (adapt_taps)
  );

  assign crx_lock = acq_out_locked;

endmodule
