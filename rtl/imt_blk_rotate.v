// Tile rotator

module imt_blk_rotate #(
    parameter integer TILE_W = 64,
    parameter integer ROTATE_UP = 0
) (
    input  wire [16*TILE_W-1:0] rot_in,
    input  wire [          3:0] rot_amount,
    output wire [16*TILE_W-1:0] rot_out
);

  localparam integer TILES = 16;
  localparam integer STAGES = 4;
  localparam integer WIDTH = TILES * TILE_W;

  wire [WIDTH-1:0] stage_data[0:STAGES];

  genvar s;

  assign stage_data[0] = rot_in;

  // Barrel stages, tile k of the output takes tile k + amount (up: k - amount)
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      localparam integer SHIFT = (1 << s) * TILE_W;
      wire [WIDTH-1:0] moved;
      if (ROTATE_UP != 0) begin : g_up
        assign moved = {stage_data[s][WIDTH-SHIFT-1:0], stage_data[s][WIDTH-1:WIDTH-SHIFT]};
      end else begin : g_down
        assign moved = {stage_data[s][SHIFT-1:0], stage_data[s][WIDTH-1:SHIFT]};
      end
      assign stage_data[s+1] = rot_amount[s] ? moved : stage_data[s];
    end
  endgenerate

  assign rot_out = stage_data[STAGES];

endmodule
