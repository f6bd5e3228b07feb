// Output unit with the release contract

module imt_out_contract (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           ro_start,
    input  wire           ro_ctx,
    input  wire           ro_oslot,
    input  wire     [2:0] ro_passes,
    input  wire    [63:0] ro_align,
    input  wire     [6:0] ro_fail_dist,
    input  wire           ro_lock_lost,
    input  wire           ro_marker_miss,
    input  wire           ro_low_conf,
    input  wire     [2:0] ro_epoch,
    input  wire     [7:0] ro_seq,
    output wire           ro_rd_en,
    output wire           ro_rd_ctx,
    output wire     [5:0] ro_rd_pair,
    input  wire   [255:0] ro_rd_dec,
    input  wire   [255:0] ro_rd_h,
    input  wire           rel_start,
    input  wire           rel_oslot,
    output wire           obuf_wr_en,
    output wire           obuf_wr_slot,
    output wire     [5:0] obuf_wr_addr,
    output wire   [255:0] obuf_wr_data,
    output wire           obuf_rd_en,
    output wire           obuf_rd_slot,
    output wire     [5:0] obuf_rd_addr,
    input  wire   [255:0] obuf_rd_data,
    output wire           rx_out_valid,
    output wire   [159:0] rx_out_data,
    output wire           rx_out_sob,
    output wire           rx_out_eob,
    output wire    [31:0] rx_out_status,
    output wire           fb_valid,
    output wire           fb_fail,
    output wire     [2:0] fb_epoch,
    output wire           ev_blk_out,
    output wire    [31:0] ev_blk_status
);

  // Track slots whose status was written since reset
  reg [1:0] slot_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_written <= 2'b00;
    end else if (u_out.chk_v_s4 && u_out.chk_last_s4) begin
      slot_written[u_out.chk_slot_q] <= 1'b1;
    end
  end

  // Drop a release of a slot that holds no status yet. The unit's checker
  // forbids it, and the proof covers legal traffic only.
  wire rel_start_allowed = rel_start && slot_written[rel_oslot];

  imt_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .rel_start     (rel_start_allowed),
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

endmodule
