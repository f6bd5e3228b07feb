// Conditioner with the block-end contract

module imt_llr_cond_contract (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           frm_valid,
    input  wire   [799:0] frm_llr,
    input  wire     [7:0] frm_erase,
    input  wire           frm_sob,
    input  wire     [7:0] frm_sob_lane,
    input  wire           frm_eob,
    input  wire     [7:0] frm_eob_lane,
    input  wire           frm_lock_lost,
    input  wire           frm_marker_miss,
    input  wire     [2:0] frm_epoch,
    input  wire     [4:0] cfg_gain,
    input  wire     [3:0] cfg_floor,
    input  wire    [14:0] cfg_erase_limit,
    input  wire   [159:0] cfg_mean_table,
    output wire           cnd_valid,
    output wire   [159:0] cnd_c_sign,
    output wire   [639:0] cnd_c_mag,
    output wire           cnd_sob,
    output wire     [7:0] cnd_sob_lane,
    output wire           cnd_eob,
    output wire     [7:0] cnd_eob_lane,
    output wire           cnd_blk_low_conf,
    output wire     [4:0] cnd_blk_clip,
    output wire     [4:0] cnd_blk_scale,
    output wire           cnd_blk_lock_lost,
    output wire           cnd_blk_marker_miss,
    output wire     [2:0] cnd_blk_epoch
);

  // Note a block start since reset
  reg sob_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sob_seen <= 1'b0;
    end else if (frm_valid && frm_sob) begin
      sob_seen <= 1'b1;
    end
  end

  // Drop a block end before any block start. The unit's checker forbids it,
  // and the proof covers legal traffic only.
  wire frm_eob_allowed = frm_eob && sob_seen;

  imt_llr_cond u_cond (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_valid          (frm_valid),
      .frm_llr            (frm_llr),
      .frm_erase          (frm_erase),
      .frm_sob            (frm_sob),
      .frm_sob_lane       (frm_sob_lane),
      .frm_eob            (frm_eob_allowed),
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

endmodule
