// Imatra-TPC top level

module imt_top (
    input wire clk,
    input wire presetn,
    input wire rx_rst_n,
    input wire tx_rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,

    input  wire         rx_in_valid,
    input  wire [799:0] rx_in_llr,
    input  wire [  7:0] rx_in_erase,
    output wire         rx_lock,
    output wire         rx_out_valid,
    output wire [159:0] rx_out_data,
    output wire         rx_out_sob,
    output wire         rx_out_eob,
    output wire [ 31:0] rx_out_status,

    input  wire         tx_in_valid,
    output wire         tx_in_ready,
    input  wire [159:0] tx_in_data,
    input  wire         tx_in_sob,
    output wire         tx_in_eob,
    output wire         tx_out_valid,
    output wire [159:0] tx_out_data
);

  `include "imt_params.vh"

  // Reset synchronizers
  wire reg_rst_n;
  wire rx_rst_sync_n;
  wire tx_rst_sync_n;

  imt_rst_sync u_reg_rst_sync (
      .clk       (clk),
      .rst_pin_n (presetn),
      .rst_sync_n(reg_rst_n)
  );

  imt_rst_sync u_rx_rst_sync (
      .clk       (clk),
      .rst_pin_n (rx_rst_n),
      .rst_sync_n(rx_rst_sync_n)
  );

  imt_rst_sync u_tx_rst_sync (
      .clk       (clk),
      .rst_pin_n (tx_rst_n),
      .rst_sync_n(tx_rst_sync_n)
  );

  // Configuration
  wire                                      cfg_early_term;
  wire [                   IMT_ALIGN_W-1:0] cfg_align;
  wire [                  IMT_THRESH_W-1:0] cfg_threshold;
  wire [                   IMT_COUNT_W-1:0] cfg_lock_count;
  wire [                   IMT_COUNT_W-1:0] cfg_unlock_count;
  wire [                   IMT_COUNT_W-1:0] cfg_fail_limit;
  wire [               IMT_FAIL_DIST_W-1:0] cfg_fail_dist;
  wire                                      cfg_framer_write;
  wire [                   IMT_PARAM_W-1:0] cfg_gain;
  wire [                    IMT_MEAN_W-1:0] cfg_floor;
  wire [              IMT_ERASED_CNT_W-1:0] cfg_erase_limit;
  wire [IMT_MEAN_ENTRIES*2*IMT_PARAM_W-1:0] cfg_mean_table;
  wire [  IMT_TABLE_PASSES*IMT_PARAM_W-1:0] cfg_alpha;
  wire [  IMT_TABLE_PASSES*IMT_PARAM_W-1:0] cfg_beta;

  // Events and status
  wire                                      ev_lock_acq;
  wire                                      ev_lock_lost;
  wire [                               3:0] ev_erase_count;
  wire                                      ev_blk_out;
  wire [                              31:0] ev_blk_status;
  wire                                      ev_tx_block;
  wire                                      ev_tx_underrun;
  wire                                      ev_tx_sync_err;
  wire                                      st_tx_in_step;

  // Framer stream
  wire                                      frm_valid;
  wire [                 IMT_BUS_LLR_W-1:0] frm_llr;
  wire [              IMT_ERASE_GROUPS-1:0] frm_erase;
  wire                                      frm_sob;
  wire [                IMT_LANE_IDX_W-1:0] frm_sob_lane;
  wire                                      frm_eob;
  wire [                IMT_LANE_IDX_W-1:0] frm_eob_lane;
  wire                                      frm_lock_lost;
  wire                                      frm_marker_miss;
  wire [                   IMT_EPOCH_W-1:0] frm_epoch;

  // Conditioned stream
  wire                                      cnd_valid;
  wire [                 IMT_BUS_LANES-1:0] cnd_c_sign;
  wire [      IMT_BUS_LANES*IMT_CMAG_W-1:0] cnd_c_mag;
  wire                                      cnd_sob;
  wire [                IMT_LANE_IDX_W-1:0] cnd_sob_lane;
  wire                                      cnd_eob;
  wire [                IMT_LANE_IDX_W-1:0] cnd_eob_lane;
  wire                                      cnd_blk_low_conf;
  wire [                   IMT_PARAM_W-1:0] cnd_blk_clip;
  wire [                   IMT_PARAM_W-1:0] cnd_blk_scale;
  wire                                      cnd_blk_lock_lost;
  wire                                      cnd_blk_marker_miss;
  wire [                   IMT_EPOCH_W-1:0] cnd_blk_epoch;

  // SISO ports
  localparam integer LINE_BITS = IMT_SISO_LANES * IMT_N;

  wire                            siso_in_valid;
  wire                            siso_in_ctx;
  wire                            siso_in_col;
  wire [     IMT_GROUP_IDX_W-1:0] siso_in_group;
  wire [          IMT_PASS_W-1:0] siso_in_pass;
  wire [         IMT_PARAM_W-1:0] siso_in_alpha;
  wire [         IMT_PARAM_W-1:0] siso_in_beta;
  wire [         IMT_PARAM_W-1:0] siso_in_clip;
  wire [           LINE_BITS-1:0] siso_in_r_sign;
  wire [LINE_BITS*IMT_RMAG_W-1:0] siso_in_r_mag;
  wire [           LINE_BITS-1:0] siso_in_c_sign;
  wire [LINE_BITS*IMT_CMAG_W-1:0] siso_in_c_mag;
  wire                            siso_out_valid;
  wire                            siso_out_ctx;
  wire                            siso_out_col;
  wire [     IMT_GROUP_IDX_W-1:0] siso_out_group;
  wire [          IMT_PASS_W-1:0] siso_out_pass;
  wire [           LINE_BITS-1:0] siso_out_r_sign;
  wire [LINE_BITS*IMT_RMAG_W-1:0] siso_out_r_mag;
  wire [           LINE_BITS-1:0] siso_out_dec;
  wire [           LINE_BITS-1:0] siso_out_h;

  // Readout, release and output buffer
  wire                            ro_start;
  wire                            ro_ctx;
  wire                            ro_oslot;
  wire [          IMT_PASS_W-1:0] ro_passes;
  wire [         IMT_ALIGN_W-1:0] ro_align;
  wire [     IMT_FAIL_DIST_W-1:0] ro_fail_dist;
  wire                            ro_lock_lost;
  wire                            ro_marker_miss;
  wire                            ro_low_conf;
  wire [         IMT_EPOCH_W-1:0] ro_epoch;
  wire [        IMT_ST_SEQ_W-1:0] ro_seq;
  wire                            ro_rd_en;
  wire                            ro_rd_ctx;
  wire [                     5:0] ro_rd_pair;
  wire [             2*IMT_N-1:0] ro_rd_dec;
  wire [             2*IMT_N-1:0] ro_rd_h;
  wire                            rel_start;
  wire                            rel_oslot;
  wire                            obuf_wr_en;
  wire                            obuf_wr_slot;
  wire [                     5:0] obuf_wr_addr;
  wire [                   255:0] obuf_wr_data;
  wire                            obuf_rd_en;
  wire                            obuf_rd_slot;
  wire [                     5:0] obuf_rd_addr;
  wire [                   255:0] obuf_rd_data;

  // Decoder feedback to the framer
  wire                            fb_valid;
  wire                            fb_fail;
  wire [         IMT_EPOCH_W-1:0] fb_epoch;

  // Buffer and schedule handshakes
  wire                            wb_rd_ctx;
  wire                            wb_rd_col;
  wire [     IMT_GROUP_IDX_W-1:0] wb_rd_group;
  wire                            wb_rd_c_as_r;
  wire [                     4:0] ld_free_ctx0;
  wire [                     4:0] ld_free_ctx1;
  wire                            ld_done;
  wire                            ld_done_ctx;

  imt_regs u_regs (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .cfg_early_term  (cfg_early_term),
      .cfg_align       (cfg_align),
      .cfg_threshold   (cfg_threshold),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_fail_limit  (cfg_fail_limit),
      .cfg_fail_dist   (cfg_fail_dist),
      .cfg_framer_write(cfg_framer_write),
      .cfg_gain        (cfg_gain),
      .cfg_floor       (cfg_floor),
      .cfg_erase_limit (cfg_erase_limit),
      .cfg_mean_table  (cfg_mean_table),
      .cfg_alpha       (cfg_alpha),
      .cfg_beta        (cfg_beta),
      .st_rx_lock      (rx_lock),
      .st_tx_in_step   (st_tx_in_step),
      .ev_lock_acq     (ev_lock_acq),
      .ev_lock_lost    (ev_lock_lost),
      .ev_erase_count  (ev_erase_count),
      .ev_blk_out      (ev_blk_out),
      .ev_blk_status   (ev_blk_status),
      .ev_tx_block     (ev_tx_block),
      .ev_tx_underrun  (ev_tx_underrun),
      .ev_tx_sync_err  (ev_tx_sync_err)
  );

  imt_rx_framer u_rx_framer (
      .clk             (clk),
      .rst_n           (rx_rst_sync_n),
      .rx_in_valid     (rx_in_valid),
      .rx_in_llr       (rx_in_llr),
      .rx_in_erase     (rx_in_erase),
      .cfg_align       (cfg_align),
      .cfg_threshold   (cfg_threshold),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_fail_limit  (cfg_fail_limit),
      .cfg_framer_write(cfg_framer_write),
      .fb_valid        (fb_valid),
      .fb_fail         (fb_fail),
      .fb_epoch        (fb_epoch),
      .frm_valid       (frm_valid),
      .frm_llr         (frm_llr),
      .frm_erase       (frm_erase),
      .frm_sob         (frm_sob),
      .frm_sob_lane    (frm_sob_lane),
      .frm_eob         (frm_eob),
      .frm_eob_lane    (frm_eob_lane),
      .frm_lock_lost   (frm_lock_lost),
      .frm_marker_miss (frm_marker_miss),
      .frm_epoch       (frm_epoch),
      .rx_lock         (rx_lock),
      .ev_lock_acq     (ev_lock_acq),
      .ev_lock_lost    (ev_lock_lost),
      .ev_erase_count  (ev_erase_count)
  );

  imt_llr_cond u_llr_cond (
      .clk                (clk),
      .rst_n              (rx_rst_sync_n),
      .frm_valid          (frm_valid),
      .frm_llr            (frm_llr),
      .frm_erase          (frm_erase),
      .frm_sob            (frm_sob),
      .frm_sob_lane       (frm_sob_lane),
      .frm_eob            (frm_eob),
      .frm_eob_lane       (frm_eob_lane),
      .frm_lock_lost      (frm_lock_lost),
      .frm_marker_miss    (frm_marker_miss),
      .frm_epoch          (frm_epoch),
      .cfg_gain           (cfg_gain),
      .cfg_floor          (cfg_floor),
      .cfg_erase_limit    (cfg_erase_limit),
      .cfg_mean_table     (cfg_mean_table),
      .cnd_valid          (cnd_valid),
      .cnd_c_sign         (cnd_c_sign),
      .cnd_c_mag          (cnd_c_mag),
      .cnd_sob            (cnd_sob),
      .cnd_sob_lane       (cnd_sob_lane),
      .cnd_eob            (cnd_eob),
      .cnd_eob_lane       (cnd_eob_lane),
      .cnd_blk_low_conf   (cnd_blk_low_conf),
      .cnd_blk_clip       (cnd_blk_clip),
      .cnd_blk_scale      (cnd_blk_scale),
      .cnd_blk_lock_lost  (cnd_blk_lock_lost),
      .cnd_blk_marker_miss(cnd_blk_marker_miss),
      .cnd_blk_epoch      (cnd_blk_epoch)
  );

  imt_iter_ctl u_iter_ctl (
      .clk                (clk),
      .rst_n              (rx_rst_sync_n),
      .frm_sob            (frm_sob),
      .cnd_eob            (cnd_eob),
      .cnd_blk_low_conf   (cnd_blk_low_conf),
      .cnd_blk_clip       (cnd_blk_clip),
      .cnd_blk_scale      (cnd_blk_scale),
      .cnd_blk_lock_lost  (cnd_blk_lock_lost),
      .cnd_blk_marker_miss(cnd_blk_marker_miss),
      .cnd_blk_epoch      (cnd_blk_epoch),
      .cfg_early_term     (cfg_early_term),
      .cfg_align          (cfg_align),
      .cfg_fail_dist      (cfg_fail_dist),
      .cfg_alpha          (cfg_alpha),
      .cfg_beta           (cfg_beta),
      .siso_in_valid      (siso_in_valid),
      .siso_in_ctx        (siso_in_ctx),
      .siso_in_col        (siso_in_col),
      .siso_in_group      (siso_in_group),
      .siso_in_pass       (siso_in_pass),
      .siso_in_alpha      (siso_in_alpha),
      .siso_in_beta       (siso_in_beta),
      .siso_in_clip       (siso_in_clip),
      .siso_out_valid     (siso_out_valid),
      .siso_out_ctx       (siso_out_ctx),
      .siso_out_col       (siso_out_col),
      .siso_out_group     (siso_out_group),
      .siso_out_pass      (siso_out_pass),
      .siso_out_dec       (siso_out_dec),
      .ro_start           (ro_start),
      .ro_ctx             (ro_ctx),
      .ro_oslot           (ro_oslot),
      .ro_passes          (ro_passes),
      .ro_align           (ro_align),
      .ro_fail_dist       (ro_fail_dist),
      .ro_lock_lost       (ro_lock_lost),
      .ro_marker_miss     (ro_marker_miss),
      .ro_low_conf        (ro_low_conf),
      .ro_epoch           (ro_epoch),
      .ro_seq             (ro_seq),
      .rel_start          (rel_start),
      .rel_oslot          (rel_oslot),
      .wb_rd_ctx          (wb_rd_ctx),
      .wb_rd_col          (wb_rd_col),
      .wb_rd_group        (wb_rd_group),
      .wb_rd_c_as_r       (wb_rd_c_as_r),
      .ld_free_ctx0       (ld_free_ctx0),
      .ld_free_ctx1       (ld_free_ctx1),
      .ld_done            (ld_done),
      .ld_done_ctx        (ld_done_ctx)
  );

  imt_blk_buf u_blk_buf (
      .clk            (clk),
      .rst_n          (rx_rst_sync_n),
      .cnd_valid      (cnd_valid),
      .cnd_c_sign     (cnd_c_sign),
      .cnd_c_mag      (cnd_c_mag),
      .cnd_sob        (cnd_sob),
      .cnd_sob_lane   (cnd_sob_lane),
      .cnd_eob        (cnd_eob),
      .cnd_eob_lane   (cnd_eob_lane),
      .siso_in_r_sign (siso_in_r_sign),
      .siso_in_r_mag  (siso_in_r_mag),
      .siso_in_c_sign (siso_in_c_sign),
      .siso_in_c_mag  (siso_in_c_mag),
      .siso_out_valid (siso_out_valid),
      .siso_out_ctx   (siso_out_ctx),
      .siso_out_col   (siso_out_col),
      .siso_out_group (siso_out_group),
      .siso_out_pass  (siso_out_pass),
      .siso_out_r_sign(siso_out_r_sign),
      .siso_out_r_mag (siso_out_r_mag),
      .siso_out_dec   (siso_out_dec),
      .siso_out_h     (siso_out_h),
      .ro_rd_en       (ro_rd_en),
      .ro_rd_ctx      (ro_rd_ctx),
      .ro_rd_pair     (ro_rd_pair),
      .ro_rd_dec      (ro_rd_dec),
      .ro_rd_h        (ro_rd_h),
      .obuf_wr_en     (obuf_wr_en),
      .obuf_wr_slot   (obuf_wr_slot),
      .obuf_wr_addr   (obuf_wr_addr),
      .obuf_wr_data   (obuf_wr_data),
      .obuf_rd_en     (obuf_rd_en),
      .obuf_rd_slot   (obuf_rd_slot),
      .obuf_rd_addr   (obuf_rd_addr),
      .obuf_rd_data   (obuf_rd_data),
      .wb_rd_ctx      (wb_rd_ctx),
      .wb_rd_col      (wb_rd_col),
      .wb_rd_group    (wb_rd_group),
      .wb_rd_c_as_r   (wb_rd_c_as_r),
      .ld_free_ctx0   (ld_free_ctx0),
      .ld_free_ctx1   (ld_free_ctx1),
      .ld_done        (ld_done),
      .ld_done_ctx    (ld_done_ctx)
  );

  imt_siso u_siso (
      .clk            (clk),
      .rst_n          (rx_rst_sync_n),
      .siso_in_valid  (siso_in_valid),
      .siso_in_ctx    (siso_in_ctx),
      .siso_in_col    (siso_in_col),
      .siso_in_group  (siso_in_group),
      .siso_in_pass   (siso_in_pass),
      .siso_in_alpha  (siso_in_alpha),
      .siso_in_beta   (siso_in_beta),
      .siso_in_clip   (siso_in_clip),
      .siso_in_r_sign (siso_in_r_sign),
      .siso_in_r_mag  (siso_in_r_mag),
      .siso_in_c_sign (siso_in_c_sign),
      .siso_in_c_mag  (siso_in_c_mag),
      .siso_out_valid (siso_out_valid),
      .siso_out_ctx   (siso_out_ctx),
      .siso_out_col   (siso_out_col),
      .siso_out_group (siso_out_group),
      .siso_out_pass  (siso_out_pass),
      .siso_out_r_sign(siso_out_r_sign),
      .siso_out_r_mag (siso_out_r_mag),
      .siso_out_dec   (siso_out_dec),
      .siso_out_h     (siso_out_h)
  );

  imt_out u_out (
      .clk           (clk),
      .rst_n         (rx_rst_sync_n),
      .ro_start      (ro_start),
      .ro_ctx        (ro_ctx),
      .ro_oslot      (ro_oslot),
      .ro_passes     (ro_passes),
      .ro_align      (ro_align),
      .ro_fail_dist  (ro_fail_dist),
      .ro_lock_lost  (ro_lock_lost),
      .ro_marker_miss(ro_marker_miss),
      .ro_low_conf   (ro_low_conf),
      .ro_epoch      (ro_epoch),
      .ro_seq        (ro_seq),
      .ro_rd_en      (ro_rd_en),
      .ro_rd_ctx     (ro_rd_ctx),
      .ro_rd_pair    (ro_rd_pair),
      .ro_rd_dec     (ro_rd_dec),
      .ro_rd_h       (ro_rd_h),
      .rel_start     (rel_start),
      .rel_oslot     (rel_oslot),
      .obuf_wr_en    (obuf_wr_en),
      .obuf_wr_slot  (obuf_wr_slot),
      .obuf_wr_addr  (obuf_wr_addr),
      .obuf_wr_data  (obuf_wr_data),
      .obuf_rd_en    (obuf_rd_en),
      .obuf_rd_slot  (obuf_rd_slot),
      .obuf_rd_addr  (obuf_rd_addr),
      .obuf_rd_data  (obuf_rd_data),
      .rx_out_valid  (rx_out_valid),
      .rx_out_data   (rx_out_data),
      .rx_out_sob    (rx_out_sob),
      .rx_out_eob    (rx_out_eob),
      .rx_out_status (rx_out_status),
      .fb_valid      (fb_valid),
      .fb_fail       (fb_fail),
      .fb_epoch      (fb_epoch),
      .ev_blk_out    (ev_blk_out),
      .ev_blk_status (ev_blk_status)
  );

  imt_tx u_tx (
      .clk           (clk),
      .rst_n         (tx_rst_sync_n),
      .tx_in_valid   (tx_in_valid),
      .tx_in_ready   (tx_in_ready),
      .tx_in_data    (tx_in_data),
      .tx_in_sob     (tx_in_sob),
      .tx_in_eob     (tx_in_eob),
      .tx_out_valid  (tx_out_valid),
      .tx_out_data   (tx_out_data),
      .cfg_align     (cfg_align),
      .ev_tx_block   (ev_tx_block),
      .ev_tx_underrun(ev_tx_underrun),
      .ev_tx_sync_err(ev_tx_sync_err),
      .st_tx_in_step (st_tx_in_step)
  );

endmodule
