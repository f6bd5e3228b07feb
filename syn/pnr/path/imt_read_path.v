// Lane read path across units

module imt_read_path (
    input wire clk,
    input wire rst_n,

    input wire        frm_sob,
    input wire        cnd_eob,
    input wire        cnd_blk_low_conf,
    input wire [ 4:0] cnd_blk_clip,
    input wire [ 4:0] cnd_blk_scale,
    input wire        cnd_blk_lock_lost,
    input wire        cnd_blk_marker_miss,
    input wire [ 2:0] cnd_blk_epoch,
    input wire        cfg_early_term,
    input wire [63:0] cfg_align,
    input wire [ 6:0] cfg_fail_dist,
    input wire [24:0] cfg_alpha,
    input wire [24:0] cfg_beta,
    input wire        ld_done,
    input wire        ld_done_ctx,
    input wire        lane_first,

    input wire          siso_out_valid,
    input wire          siso_out_ctx,
    input wire          siso_out_col,
    input wire [   3:0] siso_out_group,
    input wire [   2:0] siso_out_pass,
    input wire [1023:128] lines_out_r_sign,
    input wire [5119:640] lines_out_r_mag,
    input wire [1023:128] lines_out_dec,
    input wire [1023:128] lines_out_h,

    input wire          ld_wr_en,
    input wire          ld_wr_ctx,
    input wire [   4:0] ld_wr_word,
    input wire [2559:0] ld_wr_data,

    output wire lane_out_valid
);

  // Iteration control drives the read address and the lane controls
  wire          siso_in_valid;
  wire          siso_in_ctx;
  wire          siso_in_col;
  wire [   3:0] siso_in_group;
  wire [   2:0] siso_in_pass;
  wire [   4:0] siso_in_alpha;
  wire [   4:0] siso_in_beta;
  wire [   4:0] siso_in_clip;
  wire          wb_rd_ctx;
  wire          wb_rd_col;
  wire [   3:0] wb_rd_group;
  wire          wb_rd_c_as_r;
  wire [1023:0] siso_in_r_sign;
  wire [5119:0] siso_in_r_mag;
  wire [1023:0] siso_in_c_sign;
  wire [4095:0] siso_in_c_mag;
  wire [ 127:0] lane_out_r_sign;
  wire [ 639:0] lane_out_r_mag;
  wire [ 127:0] lane_out_dec;
  wire [ 127:0] lane_out_h;

  imt_iter_ctl u_iter_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .siso_out_dec       ({lines_out_dec, lane_out_dec}),
      .ro_start           (),
      .ro_ctx             (),
      .ro_oslot           (),
      .ro_passes          (),
      .ro_align           (),
      .ro_fail_dist       (),
      .ro_lock_lost       (),
      .ro_marker_miss     (),
      .ro_low_conf        (),
      .ro_epoch           (),
      .ro_seq             (),
      .rel_start          (),
      .rel_oslot          (),
      .wb_rd_ctx          (wb_rd_ctx),
      .wb_rd_col          (wb_rd_col),
      .wb_rd_group        (wb_rd_group),
      .wb_rd_c_as_r       (wb_rd_c_as_r),
      .ld_free_ctx0       (),
      .ld_free_ctx1       (),
      .ld_done            (ld_done),
      .ld_done_ctx        (ld_done_ctx)
  );

  // Working blocks, lane 0 writing back line 0
  imt_blk_work u_work (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_rd_ctx       (wb_rd_ctx),
      .wb_rd_col       (wb_rd_col),
      .wb_rd_group     (wb_rd_group),
      .wb_rd_c_as_r    (wb_rd_c_as_r),
      .siso_in_r_sign  (siso_in_r_sign),
      .siso_in_r_mag   (siso_in_r_mag),
      .siso_in_c_sign  (siso_in_c_sign),
      .siso_in_c_mag   (siso_in_c_mag),
      .siso_out_valid  (siso_out_valid),
      .siso_out_ctx    (siso_out_ctx),
      .siso_out_col    (siso_out_col),
      .siso_out_group  (siso_out_group),
      .siso_out_pass   (siso_out_pass),
      .siso_out_r_sign ({lines_out_r_sign, lane_out_r_sign}),
      .siso_out_r_mag  ({lines_out_r_mag, lane_out_r_mag}),
      .siso_out_dec    ({lines_out_dec, lane_out_dec}),
      .siso_out_h      ({lines_out_h, lane_out_h}),
      .ld_wr_en        (ld_wr_en),
      .ld_wr_ctx       (ld_wr_ctx),
      .ld_wr_word      (ld_wr_word),
      .ld_wr_data      (ld_wr_data),
      .ro_rd_en        (1'b0),
      .ro_rd_ctx       (1'b0),
      .ro_rd_pair      (6'd0),
      .ro_rd_dec       (),
      .ro_rd_h         ()
  );

  // Lane 0 takes line 0 of every group
  imt_siso_lane u_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_in_valid  (siso_in_valid),
      .lane_in_first  (lane_first),
      .lane_in_alpha  (siso_in_alpha),
      .lane_in_beta   (siso_in_beta),
      .lane_in_clip   (siso_in_clip),
      .lane_in_r_sign (siso_in_r_sign[127:0]),
      .lane_in_r_mag  (siso_in_r_mag[639:0]),
      .lane_in_c_sign (siso_in_c_sign[127:0]),
      .lane_in_c_mag  (siso_in_c_mag[511:0]),
      .lane_out_valid (lane_out_valid),
      .lane_out_r_sign(lane_out_r_sign),
      .lane_out_r_mag (lane_out_r_mag),
      .lane_out_dec   (lane_out_dec),
      .lane_out_h     (lane_out_h)
  );

endmodule
