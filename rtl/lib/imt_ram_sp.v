// Single-port RAM wrapper

module imt_ram_sp #(
    parameter integer RAM_DEPTH  = 64,
    parameter integer RAM_WIDTH  = 256,
    parameter integer RAM_ADDR_W = 6
) (
    input  wire                  clk,
    input  wire                  ram_ce,
    input  wire                  ram_we,
    input  wire [RAM_ADDR_W-1:0] ram_addr,
    input  wire [ RAM_WIDTH-1:0] ram_wdata,
    output wire [ RAM_WIDTH-1:0] ram_rdata
);

  localparam integer FLOP_LIMIT = 4096;
  localparam integer MACRO_DEPTH = 64;
  localparam integer MACRO_WIDTH = 256;
  localparam integer MACRO_ADDR_W = 6;
  localparam integer MACRO_COLS = (RAM_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer MACRO_ROWS = (RAM_DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer PADDED_WIDTH = MACRO_COLS * MACRO_WIDTH;

  genvar row;
  genvar col;

  generate
    if (RAM_DEPTH * RAM_WIDTH > FLOP_LIMIT) begin : g_macro
      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH*MACRO_ROWS-1:0] rdata_rows;
      wire [MACRO_ROWS-1:0] row_sel;
      wire [MACRO_ADDR_W-1:0] macro_addr;

      assign wdata_padded = {{(PADDED_WIDTH - RAM_WIDTH) {1'b0}}, ram_wdata};
      assign macro_addr   = ram_addr[MACRO_ADDR_W-1:0];

      // Decode the macro row
      if (MACRO_ROWS == 1) begin : g_one_row
        assign row_sel   = 1'b1;
        assign ram_rdata = rdata_rows[RAM_WIDTH-1:0];
      end else begin : g_rows
        reg [RAM_ADDR_W-MACRO_ADDR_W-1:0] row_q;

        assign row_sel = {{(MACRO_ROWS - 1) {1'b0}}, 1'b1} << ram_addr[RAM_ADDR_W-1:MACRO_ADDR_W];

        always @(posedge clk) begin
          if (ram_ce && !ram_we) begin
            row_q <= ram_addr[RAM_ADDR_W-1:MACRO_ADDR_W];
          end
        end

        // Select the row that was read
        wire [RAM_WIDTH-1:0] rdata_mux = rdata_rows[row_q*PADDED_WIDTH+:RAM_WIDTH];

        assign ram_rdata = rdata_mux;
      end

      // Tile the macros
      for (row = 0; row < MACRO_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < MACRO_COLS; col = col + 1) begin : g_col
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_ce & row_sel[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_rows[row*PADDED_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : g_flops
      reg [RAM_WIDTH-1:0] mem[0:RAM_DEPTH-1];
      reg [RAM_WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_ce) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            rdata_q <= mem[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

endmodule
