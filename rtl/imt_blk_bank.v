// Working-block bank

module imt_blk_bank (
    input wire clk,

    input  wire [  3:0] bank_rd_entry,
    output wire [319:0] bank_rd_c,
    output wire [383:0] bank_rd_r,

    input wire         bank_c_wr_en,
    input wire         bank_c_wr_half,
    input wire [  3:0] bank_c_wr_entry,
    input wire [159:0] bank_c_wr_data,

    input wire         bank_r_wr_en,
    input wire         bank_dec_wr_en,
    input wire         bank_h_wr_en,
    input wire [  3:0] bank_wr_entry,
    input wire [383:0] bank_r_wr_data,
    input wire [ 63:0] bank_dec_wr_data,
    input wire [ 63:0] bank_h_wr_data,

    input  wire [ 3:0] bank_ro_entry,
    input  wire [ 1:0] bank_ro_pair,
    output wire [15:0] bank_ro_dec,
    output wire [15:0] bank_ro_h
);

  `include "imt_params.vh"

  localparam integer TILE_SIDE = 8;
  localparam integer TILE_POS = TILE_SIDE * TILE_SIDE;
  localparam integer PAIR_POS = 2 * TILE_SIDE;
  localparam integer ENTRIES = IMT_GROUPS;
  localparam integer C_W = 1 + IMT_CMAG_W;
  localparam integer R_W = 1 + IMT_RMAG_W;
  localparam integer TILE_C_W = TILE_POS * C_W;
  localparam integer HALF_C_W = TILE_C_W / 2;
  localparam integer TILE_R_W = TILE_POS * R_W;

  // Tile storage, one entry per row tile
  reg [HALF_C_W-1:0] c_lo_mem[0:ENTRIES-1];
  reg [HALF_C_W-1:0] c_hi_mem[0:ENTRIES-1];
  reg [TILE_R_W-1:0] r_mem   [0:ENTRIES-1];
  reg [TILE_POS-1:0] dec_mem [0:ENTRIES-1];
  reg [TILE_POS-1:0] h_mem   [0:ENTRIES-1];

  // Load writes half a tile of C
  always @(posedge clk) begin
    if (bank_c_wr_en && !bank_c_wr_half) begin
      c_lo_mem[bank_c_wr_entry] <= bank_c_wr_data;
    end
    if (bank_c_wr_en && bank_c_wr_half) begin
      c_hi_mem[bank_c_wr_entry] <= bank_c_wr_data;
    end
  end

  // Lane results write whole tiles
  always @(posedge clk) begin
    if (bank_r_wr_en) begin
      r_mem[bank_wr_entry] <= bank_r_wr_data;
    end
    if (bank_dec_wr_en) begin
      dec_mem[bank_wr_entry] <= bank_dec_wr_data;
    end
    if (bank_h_wr_en) begin
      h_mem[bank_wr_entry] <= bank_h_wr_data;
    end
  end

  // Lane read port
  assign bank_rd_c = {c_hi_mem[bank_rd_entry], c_lo_mem[bank_rd_entry]};
  assign bank_rd_r = r_mem[bank_rd_entry];

  // Readout port, two rows of one tile
  wire [TILE_POS-1:0] ro_dec_tile = dec_mem[bank_ro_entry];
  wire [TILE_POS-1:0] ro_h_tile = h_mem[bank_ro_entry];

  assign bank_ro_dec = ro_dec_tile[bank_ro_pair*PAIR_POS+:PAIR_POS];
  assign bank_ro_h   = ro_h_tile[bank_ro_pair*PAIR_POS+:PAIR_POS];

endmodule
