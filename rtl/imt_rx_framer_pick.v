// Framer first and second match above a bound

module imt_rx_framer_pick (
  input  wire [159:0] pick_match,
  input  wire         pick_lo_en,
  input  wire [7:0]   pick_lo,
  output wire         pick_first,
  output wire [159:0] pick_first_hot,
  output wire [7:0]   pick_first_off,
  output wire [7:0]   pick_first_sob,
  output wire [14:0]  pick_first_next,
  output wire         pick_second,
  output wire [14:0]  pick_second_next
);

  `include "imt_params.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer SOB_SHIFT = LANES - IMT_ALIGN_W + 1;
  localparam integer GRID_W = 7;
  localparam integer NEXT_W = GRID_W + LANE_W;
  localparam integer BLOCK_SHIFT = 64;
  localparam integer BLOCK_WRAP = 96;
  localparam integer GRID_SKIP_NEAR = 101;
  localparam integer GRID_SKIP_FAR = 102;

  integer lane;
  integer span;
  integer bit_index;
  integer next_code;

  reg  [LANES-1:0] above;
  reg  [LANES-1:0] masked;
  reg  [LANES-1:0] seen;
  reg  [LANES-1:0] rest;
  reg  [LANES-1:0] rest_seen;
  reg  [LANES-1:0] first_hot;
  reg  [LANES-1:0] second_hot;
  reg  [LANE_W-1:0] first_off;
  reg  [LANE_W-1:0] first_sob;
  reg  [NEXT_W-1:0] first_next;
  reg  [NEXT_W-1:0] second_next;

  // Keep offsets above the bound
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      above[lane] = !pick_lo_en || (lane > pick_lo);
    end
    masked = pick_match & above;
  end

  // Prefix OR in log steps, then isolate the lowest and the next set offset
  always @(*) begin
    seen = masked;
    for (span = 1; span < LANES; span = span * 2) begin
      seen = seen | (seen << span);
    end
    first_hot = masked & ~(seen << 1);
    rest      = masked & (seen << 1);
    rest_seen = rest;
    for (span = 1; span < LANES; span = span * 2) begin
      rest_seen = rest_seen | (rest_seen << span);
    end
    second_hot = rest & ~(rest_seen << 1);
  end

  // Encode the one-hot offsets, and the lane of the block start that the first one marks
  always @(*) begin
    for (bit_index = 0; bit_index < LANE_W; bit_index = bit_index + 1) begin
      first_off[bit_index] = 1'b0;
      first_sob[bit_index] = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (((lane >> bit_index) & 1) != 0) begin
          first_off[bit_index] = first_off[bit_index] | first_hot[lane];
        end
        if ((((lane + SOB_SHIFT) % LANES >> bit_index) & 1) != 0) begin
          first_sob[bit_index] = first_sob[bit_index] | first_hot[lane];
        end
      end
    end
  end

  // Encode the marker position one block on, 16,384 positions later, straight
  // from the one-hot offsets, to keep the adder off the record path. Without a
  // match the code of offset 0 is given, as the encoded offset would yield.
  always @(*) begin
    for (bit_index = 0; bit_index < NEXT_W; bit_index = bit_index + 1) begin
      next_code              = (GRID_SKIP_NEAR << LANE_W) + BLOCK_SHIFT;
      first_next[bit_index]  = ((next_code >> bit_index) & 1) != 0 && !seen[LANES-1];
      second_next[bit_index] = ((next_code >> bit_index) & 1) != 0 && !rest_seen[LANES-1];
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane < BLOCK_WRAP) begin
          next_code = (GRID_SKIP_NEAR << LANE_W) + lane + BLOCK_SHIFT;
        end else begin
          next_code = (GRID_SKIP_FAR << LANE_W) + lane - BLOCK_WRAP;
        end
        if (((next_code >> bit_index) & 1) != 0) begin
          first_next[bit_index]  = first_next[bit_index] | first_hot[lane];
          second_next[bit_index] = second_next[bit_index] | second_hot[lane];
        end
      end
    end
  end

  assign pick_first       = seen[LANES-1];
  assign pick_first_hot   = first_hot;
  assign pick_first_off   = first_off;
  assign pick_first_sob   = first_sob;
  assign pick_first_next  = first_next;
  assign pick_second      = rest_seen[LANES-1];
  assign pick_second_next = second_next;

endmodule
