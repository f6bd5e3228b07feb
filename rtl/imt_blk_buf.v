// Block buffer

module imt_blk_buf (
    input wire clk,
    input wire rst_n,

    input wire         cnd_valid,
    input wire [159:0] cnd_c_sign,
    input wire [639:0] cnd_c_mag,
    input wire         cnd_sob,
    input wire [  7:0] cnd_sob_lane,
    input wire         cnd_eob,
    input wire [  7:0] cnd_eob_lane,

    output wire [1023:0] siso_in_r_sign,
    output wire [5119:0] siso_in_r_mag,
    output wire [1023:0] siso_in_c_sign,
    output wire [4095:0] siso_in_c_mag,
    input  wire          siso_out_valid,
    input  wire          siso_out_ctx,
    input  wire          siso_out_col,
    input  wire [   3:0] siso_out_group,
    input  wire [   2:0] siso_out_pass,
    input  wire [1023:0] siso_out_r_sign,
    input  wire [5119:0] siso_out_r_mag,
    input  wire [1023:0] siso_out_dec,
    input  wire [1023:0] siso_out_h,

    input  wire         ro_rd_en,
    input  wire         ro_rd_ctx,
    input  wire [  5:0] ro_rd_pair,
    output wire [255:0] ro_rd_dec,
    output wire [255:0] ro_rd_h,

    input  wire         obuf_wr_en,
    input  wire         obuf_wr_slot,
    input  wire [  5:0] obuf_wr_addr,
    input  wire [255:0] obuf_wr_data,
    input  wire         obuf_rd_en,
    input  wire         obuf_rd_slot,
    input  wire [  5:0] obuf_rd_addr,
    output wire [255:0] obuf_rd_data,

    input  wire       wb_rd_ctx,
    input  wire       wb_rd_col,
    input  wire [3:0] wb_rd_group,
    input  wire       wb_rd_c_as_r,
    input  wire [4:0] ld_free_ctx0,
    input  wire [4:0] ld_free_ctx1,
    output wire       ld_done,
    output wire       ld_done_ctx
);

  `include "imt_params.vh"

  localparam integer WORD_W = 4 * IMT_N * (1 + IMT_CMAG_W);

  // Row assembler
  wire              asm_wr_en;
  wire [       5:0] asm_wr_addr;
  wire [WORD_W-1:0] asm_wr_data;
  wire [       5:0] asm_words_slot0;
  wire [       5:0] asm_words_slot1;
  wire [       1:0] asm_blocks;

  imt_blk_asm u_asm (
      .clk            (clk),
      .rst_n          (rst_n),
      .cnd_valid      (cnd_valid),
      .cnd_c_sign     (cnd_c_sign),
      .cnd_c_mag      (cnd_c_mag),
      .cnd_sob        (cnd_sob),
      .cnd_sob_lane   (cnd_sob_lane),
      .cnd_eob        (cnd_eob),
      .cnd_eob_lane   (cnd_eob_lane),
      .asm_wr_en      (asm_wr_en),
      .asm_wr_addr    (asm_wr_addr),
      .asm_wr_data    (asm_wr_data),
      .asm_words_slot0(asm_words_slot0),
      .asm_words_slot1(asm_words_slot1),
      .asm_blocks     (asm_blocks)
  );

  // Input buffer and load
  wire              ld_wr_en;
  wire              ld_wr_ctx;
  wire [       4:0] ld_wr_word;
  wire [WORD_W-1:0] ld_wr_data;

  imt_blk_ibuf u_ibuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .asm_wr_en      (asm_wr_en),
      .asm_wr_addr    (asm_wr_addr),
      .asm_wr_data    (asm_wr_data),
      .asm_words_slot0(asm_words_slot0),
      .asm_words_slot1(asm_words_slot1),
      .asm_blocks     (asm_blocks),
      .ld_free_ctx0   (ld_free_ctx0),
      .ld_free_ctx1   (ld_free_ctx1),
      .ld_wr_en       (ld_wr_en),
      .ld_wr_ctx      (ld_wr_ctx),
      .ld_wr_word     (ld_wr_word),
      .ld_wr_data     (ld_wr_data),
      .ld_done        (ld_done),
      .ld_done_ctx    (ld_done_ctx)
  );

  // Working blocks
  imt_blk_work u_work (
      .clk            (clk),
      .rst_n          (rst_n),
      .wb_rd_ctx      (wb_rd_ctx),
      .wb_rd_col      (wb_rd_col),
      .wb_rd_group    (wb_rd_group),
      .wb_rd_c_as_r   (wb_rd_c_as_r),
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
      .ld_wr_en       (ld_wr_en),
      .ld_wr_ctx      (ld_wr_ctx),
      .ld_wr_word     (ld_wr_word),
      .ld_wr_data     (ld_wr_data),
      .ro_rd_en       (ro_rd_en),
      .ro_rd_ctx      (ro_rd_ctx),
      .ro_rd_pair     (ro_rd_pair),
      .ro_rd_dec      (ro_rd_dec),
      .ro_rd_h        (ro_rd_h)
  );

  // Output buffer, one RAM per slot
  wire [255:0] obuf_slot_rdata[0:1];
  reg          obuf_rd_slot_q;

  genvar slot;

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_obuf
      wire slot_wr = obuf_wr_en && (obuf_wr_slot == slot);
      wire slot_rd = obuf_rd_en && (obuf_rd_slot == slot);

      imt_ram_sp #(
          .RAM_DEPTH (64),
          .RAM_WIDTH (256),
          .RAM_ADDR_W(6)
      ) u_obuf_ram (
          .clk      (clk),
          .ram_ce   (slot_wr | slot_rd),
          .ram_we   (slot_wr),
          .ram_addr (slot_wr ? obuf_wr_addr : obuf_rd_addr),
          .ram_wdata(obuf_wr_data),
          .ram_rdata(obuf_slot_rdata[slot])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_rd_slot_q <= 1'b0;
    end else if (obuf_rd_en) begin
      obuf_rd_slot_q <= obuf_rd_slot;
    end
  end

  assign obuf_rd_data = obuf_slot_rdata[obuf_rd_slot_q];

endmodule
