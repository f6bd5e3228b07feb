// Working blocks and lane networks

module imt_blk_work (
    input wire clk,
    input wire rst_n,

    input  wire          wb_rd_ctx,
    input  wire          wb_rd_col,
    input  wire [   3:0] wb_rd_group,
    input  wire          wb_rd_c_as_r,
    output reg  [1023:0] siso_in_r_sign,
    output reg  [5119:0] siso_in_r_mag,
    output reg  [1023:0] siso_in_c_sign,
    output reg  [4095:0] siso_in_c_mag,

    input wire          siso_out_valid,
    input wire          siso_out_ctx,
    input wire          siso_out_col,
    input wire [   3:0] siso_out_group,
    input wire [   2:0] siso_out_pass,
    input wire [1023:0] siso_out_r_sign,
    input wire [5119:0] siso_out_r_mag,
    input wire [1023:0] siso_out_dec,
    input wire [1023:0] siso_out_h,

    input wire          ld_wr_en,
    input wire          ld_wr_ctx,
    input wire [   4:0] ld_wr_word,
    input wire [2559:0] ld_wr_data,

    input  wire         ro_rd_en,
    input  wire         ro_rd_ctx,
    input  wire [  5:0] ro_rd_pair,
    output reg  [255:0] ro_rd_dec,
    output reg  [255:0] ro_rd_h
);

  `include "imt_params.vh"

  localparam integer BANKS = IMT_GROUPS;
  localparam integer SIDE = 8;
  localparam integer TILE_POS = SIDE * SIDE;
  localparam integer HALF_POS = TILE_POS / 2;
  localparam integer PAIR_POS = 2 * SIDE;
  localparam integer LINE = IMT_N;
  localparam integer LANES = IMT_SISO_LANES;
  localparam integer CMAG_W = IMT_CMAG_W;
  localparam integer RMAG_W = IMT_RMAG_W;
  localparam integer C_W = 1 + CMAG_W;
  localparam integer R_W = 1 + RMAG_W;
  localparam integer TC_W = TILE_POS * C_W;
  localparam integer TR_W = TILE_POS * R_W;
  localparam integer HC_W = HALF_POS * C_W;
  localparam integer RD_W = TC_W + TR_W;
  localparam integer WR_W = TR_W + 2 * TILE_POS;
  localparam [2:0] PASS_FIRST_H = 3'd3;
  localparam [2:0] PASS_LAST_R = 3'd5;
  localparam [2:0] PASS_DEC_ONLY = 3'd6;

  genvar bank;
  genvar ctx;
  integer t;
  integer l;
  integer u;
  integer rr;
  integer rd_bit;
  integer wr_bit;

  // Bank ports of both contexts
  wire [BANKS*TC_W-1:0] bank_rd_c[0:1];
  wire [BANKS*TR_W-1:0] bank_rd_r[0:1];
  wire [BANKS*PAIR_POS-1:0] bank_ro_dec[0:1];
  wire [BANKS*PAIR_POS-1:0] bank_ro_h[0:1];
  wire [BANKS*4-1:0] rd_entry;
  wire [BANKS*4-1:0] wr_entry;
  wire [BANKS*HC_W-1:0] ld_bank_data;
  wire [BANKS*WR_W-1:0] wr_bank_data;

  // Lane write enables by pass
  wire lane_r_wr = siso_out_valid && (siso_out_pass <= PASS_LAST_R);
  wire lane_h_wr   = siso_out_valid && (siso_out_pass >= PASS_FIRST_H) && (siso_out_pass <= PASS_LAST_R);
  wire lane_dec_wr = siso_out_valid && (siso_out_pass >= PASS_FIRST_H) && (siso_out_pass <= PASS_DEC_ONLY);

  // Readout request, data returns in the next cycle
  reg ro_ctx_q;
  reg [5:0] ro_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_ctx_q  <= 1'b0;
      ro_pair_q <= 6'd0;
    end else if (ro_rd_en) begin
      ro_ctx_q  <= ro_rd_ctx;
      ro_pair_q <= ro_rd_pair;
    end
  end

  // Row groups use one entry in every bank, column groups one tile row per bank
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_entry
      localparam [3:0] BANK_ID = bank;
      assign rd_entry[bank*4+:4] = wb_rd_col ? (BANK_ID - wb_rd_group) : wb_rd_group;
      assign wr_entry[bank*4+:4] = siso_out_col ? (BANK_ID - siso_out_group) : siso_out_group;
    end
  endgenerate

  generate
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin : g_ctx
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        imt_blk_bank u_bank (
            .clk             (clk),
            .bank_rd_entry   (rd_entry[bank*4+:4]),
            .bank_rd_c       (bank_rd_c[ctx][bank*TC_W+:TC_W]),
            .bank_rd_r       (bank_rd_r[ctx][bank*TR_W+:TR_W]),
            .bank_c_wr_en    (ld_wr_en && (ld_wr_ctx == ctx)),
            .bank_c_wr_half  (ld_wr_word[0]),
            .bank_c_wr_entry (ld_wr_word[4:1]),
            .bank_c_wr_data  (ld_bank_data[bank*HC_W+:HC_W]),
            .bank_r_wr_en    (lane_r_wr && (siso_out_ctx == ctx)),
            .bank_dec_wr_en  (lane_dec_wr && (siso_out_ctx == ctx)),
            .bank_h_wr_en    (lane_h_wr && (siso_out_ctx == ctx)),
            .bank_wr_entry   (wr_entry[bank*4+:4]),
            .bank_r_wr_data  (wr_bank_data[bank*WR_W+:TR_W]),
            .bank_dec_wr_data(wr_bank_data[bank*WR_W+TR_W+:TILE_POS]),
            .bank_h_wr_data  (wr_bank_data[bank*WR_W+TR_W+TILE_POS+:TILE_POS]),
            .bank_ro_entry   (ro_pair_q[5:2]),
            .bank_ro_pair    (ro_pair_q[1:0]),
            .bank_ro_dec     (bank_ro_dec[ctx][bank*PAIR_POS+:PAIR_POS]),
            .bank_ro_h       (bank_ro_h[ctx][bank*PAIR_POS+:PAIR_POS])
        );
      end
    end
  endgenerate

  // Lane read, select the context then put tiles in line order
  reg  [BANKS*RD_W-1:0] rd_banks;
  wire [BANKS*RD_W-1:0] rd_tiles;

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      rd_banks[t*RD_W+:TC_W] = bank_rd_c[wb_rd_ctx][t*TC_W+:TC_W];
      rd_banks[t*RD_W+TC_W+:TR_W] = bank_rd_r[wb_rd_ctx][t*TR_W+:TR_W];
    end
  end

  imt_blk_rotate #(
      .TILE_W   (RD_W),
      .ROTATE_UP(0)
  ) u_rd_rotate (
      .rot_in    (rd_banks),
      .rot_amount(wb_rd_group),
      .rot_out   (rd_tiles)
  );

  // Spread tiles over the lanes, transposed for a column group
  reg [C_W-1:0] rd_c_pos;
  reg [R_W-1:0] rd_r_pos;

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        for (u = 0; u < SIDE; u = u + 1) begin
          rd_bit = l * LINE + t * SIDE + u;
          if (wb_rd_col) begin
            rd_c_pos = rd_tiles[t*RD_W+(u*SIDE+l)*C_W+:C_W];
            rd_r_pos = rd_tiles[t*RD_W+TC_W+(u*SIDE+l)*R_W+:R_W];
          end else begin
            rd_c_pos = rd_tiles[t*RD_W+(l*SIDE+u)*C_W+:C_W];
            rd_r_pos = rd_tiles[t*RD_W+TC_W+(l*SIDE+u)*R_W+:R_W];
          end
          siso_in_c_sign[rd_bit] = rd_c_pos[CMAG_W];
          siso_in_c_mag[rd_bit*CMAG_W+:CMAG_W] = rd_c_pos[CMAG_W-1:0];
          if (wb_rd_c_as_r) begin
            siso_in_r_sign[rd_bit] = rd_c_pos[CMAG_W];
            siso_in_r_mag[rd_bit*RMAG_W+:RMAG_W] = {1'b0, rd_c_pos[CMAG_W-1:0]};
          end else begin
            siso_in_r_sign[rd_bit] = rd_r_pos[RMAG_W];
            siso_in_r_mag[rd_bit*RMAG_W+:RMAG_W] = rd_r_pos[RMAG_W-1:0];
          end
        end
      end
    end
  end

  // Gather lane results into tiles, transposed for a column group
  reg [BANKS*WR_W-1:0] wr_tiles;

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        for (u = 0; u < SIDE; u = u + 1) begin
          wr_bit = l * LINE + t * SIDE + u;

          // Use constant indices per orientation to keep the gather a plain mux
          if (siso_out_col) begin
            wr_tiles[t*WR_W+(u*SIDE+l)*R_W+:R_W] = {
              siso_out_r_sign[wr_bit], siso_out_r_mag[wr_bit*RMAG_W+:RMAG_W]
            };
            wr_tiles[t*WR_W+TR_W+(u*SIDE+l)] = siso_out_dec[wr_bit];
            wr_tiles[t*WR_W+TR_W+TILE_POS+(u*SIDE+l)] = siso_out_h[wr_bit];
          end else begin
            wr_tiles[t*WR_W+(l*SIDE+u)*R_W+:R_W] = {
              siso_out_r_sign[wr_bit], siso_out_r_mag[wr_bit*RMAG_W+:RMAG_W]
            };
            wr_tiles[t*WR_W+TR_W+(l*SIDE+u)] = siso_out_dec[wr_bit];
            wr_tiles[t*WR_W+TR_W+TILE_POS+(l*SIDE+u)] = siso_out_h[wr_bit];
          end
        end
      end
    end
  end

  imt_blk_rotate #(
      .TILE_W   (WR_W),
      .ROTATE_UP(1)
  ) u_wr_rotate (
      .rot_in    (wr_tiles),
      .rot_amount(siso_out_group),
      .rot_out   (wr_bank_data)
  );

  // Cut a row word of the load into half tiles
  reg [BANKS*HC_W-1:0] ld_tiles;

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      for (rr = 0; rr < 4; rr = rr + 1) begin
        for (u = 0; u < SIDE; u = u + 1) begin
          ld_tiles[t*HC_W+(rr*SIDE+u)*C_W+:C_W] = ld_wr_data[(rr*LINE+t*SIDE+u)*C_W+:C_W];
        end
      end
    end
  end

  imt_blk_rotate #(
      .TILE_W   (HC_W),
      .ROTATE_UP(1)
  ) u_ld_rotate (
      .rot_in    (ld_tiles),
      .rot_amount(ld_wr_word[4:1]),
      .rot_out   (ld_bank_data)
  );

  // Readout, two rows in column order
  reg  [BANKS*2*PAIR_POS-1:0] ro_banks;
  wire [BANKS*2*PAIR_POS-1:0] ro_tiles;

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      ro_banks[t*2*PAIR_POS+:PAIR_POS] = bank_ro_dec[ro_ctx_q][t*PAIR_POS+:PAIR_POS];
      ro_banks[t*2*PAIR_POS+PAIR_POS+:PAIR_POS] = bank_ro_h[ro_ctx_q][t*PAIR_POS+:PAIR_POS];
    end
  end

  imt_blk_rotate #(
      .TILE_W   (2 * PAIR_POS),
      .ROTATE_UP(0)
  ) u_ro_rotate (
      .rot_in    (ro_banks),
      .rot_amount(ro_pair_q[5:2]),
      .rot_out   (ro_tiles)
  );

  always @* begin
    for (t = 0; t < BANKS; t = t + 1) begin
      for (rr = 0; rr < 2; rr = rr + 1) begin
        for (u = 0; u < SIDE; u = u + 1) begin
          ro_rd_dec[rr*LINE+t*SIDE+u] = ro_tiles[t*2*PAIR_POS+rr*SIDE+u];
          ro_rd_h[rr*LINE+t*SIDE+u]   = ro_tiles[t*2*PAIR_POS+PAIR_POS+rr*SIDE+u];
        end
      end
    end
  end

endmodule
