// Framer first and second match above a bound

module imt_rx_framer_pick (
    input  wire [159:0] pick_match,
    input  wire [159:0] pick_above,
    input  wire [159:0] pick_fired_mask,
    input  wire [159:0] pick_last_mask,
    output wire         pick_first,
    output wire [  7:0] pick_first_off,
    output wire [ 14:0] pick_first_next,
    output wire [159:0] pick_first_next_above,
    output wire         pick_first_here,
    output wire         pick_first_fired,
    output wire         pick_first_last,
    output wire         pick_second,
    output wire [ 14:0] pick_second_next,
    output wire [159:0] pick_second_next_above
);

  `include "imt_params.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer GRID_W = 7;
  localparam integer NEXT_W = GRID_W + LANE_W;
  localparam integer BLOCK_SHIFT = 64;
  localparam integer BLOCK_WRAP = 96;
  localparam integer GRID_SKIP_NEAR = 101;
  localparam integer GRID_SKIP_FAR = 102;
  localparam integer SOB_PREV_MAX = 62;

  integer lane;
  integer span;
  integer bit_index;
  integer next_code;

  reg [LANES-1:0] masked;
  reg [LANES-1:0] seen;
  reg [LANES-1:0] twice;
  reg [LANES-1:0] first_hot;
  reg [LANES-1:0] second_hot;
  reg [LANE_W-1:0] first_off;
  reg [NEXT_W-1:0] first_next;
  reg [NEXT_W-1:0] second_next;

  // Keep offsets above the bound
  always @(*) begin
    masked = pick_match & pick_above;
  end

  // Prefix OR and prefix at-least-two in log steps, then isolate the lowest and
  // the next set offset. Both prefixes run side by side, to keep the second
  // match off a second chain.
  always @(*) begin
    seen  = masked;
    twice = {LANES{1'b0}};
    for (span = 1; span < LANES; span = span * 2) begin
      twice = twice | (twice << span) | (seen & (seen << span));
      seen  = seen | (seen << span);
    end
    first_hot  = masked & ~(seen << 1);
    second_hot = masked & (seen << 1) & ~(twice << 1);
  end

  // Encode the one-hot first offset
  always @(*) begin
    for (bit_index = 0; bit_index < LANE_W; bit_index = bit_index + 1) begin
      first_off[bit_index] = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (((lane >> bit_index) & 1) != 0) begin
          first_off[bit_index] = first_off[bit_index] | first_hot[lane];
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
      second_next[bit_index] = ((next_code >> bit_index) & 1) != 0 && !twice[LANES-1];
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

  // Test the lock rules on the masked matches, beside the prefix OR. The masks
  // are thermometers from offset 0, so the first match lies inside one exactly
  // when some match does.
  assign pick_first_here  = |masked[LANES-1:SOB_PREV_MAX+1] && !(|masked[SOB_PREV_MAX:0]);
  assign pick_first_fired = |(masked & pick_fired_mask);
  assign pick_first_last  = |(masked & pick_last_mask);

  // Thermometer of the next marker after an offset, from the prefix OR of that
  // offset (bit i set for every i at or above it)
  function [LANES-1:0] next_above;
    input [LANES-1:0] from;
    integer l;
    begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (from[BLOCK_WRAP-1]) begin
          next_above[l] = l > BLOCK_SHIFT && from[(l-BLOCK_SHIFT-1+LANES)%LANES];
        end else begin
          next_above[l] = l + BLOCK_WRAP > LANES || from[(l+BLOCK_WRAP-1)%LANES];
        end
      end
    end
  endfunction

  assign pick_first_next_above  = next_above(seen);
  assign pick_second_next_above = next_above(twice);

  assign pick_first             = |masked;
  assign pick_first_off         = first_off;
  assign pick_first_next        = first_next;
  assign pick_second            = twice[LANES-1];
  assign pick_second_next       = second_next;

endmodule
