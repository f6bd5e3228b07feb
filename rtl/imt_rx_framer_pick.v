// Framer first and second match above a bound

module imt_rx_framer_pick (
  input  wire [159:0] pick_match,
  input  wire         pick_lo_en,
  input  wire [7:0]   pick_lo,
  output wire         pick_first,
  output wire [7:0]   pick_first_off,
  output wire [7:0]   pick_first_sob,
  output wire         pick_second,
  output wire [7:0]   pick_second_off
);

  `include "imt_params.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer SOB_SHIFT = LANES - IMT_ALIGN_W + 1;

  integer lane;
  integer span;
  integer bit_index;

  reg  [LANES-1:0] above;
  reg  [LANES-1:0] masked;
  reg  [LANES-1:0] seen;
  reg  [LANES-1:0] rest;
  reg  [LANES-1:0] rest_seen;
  reg  [LANES-1:0] first_hot;
  reg  [LANES-1:0] second_hot;
  reg  [LANE_W-1:0] first_off;
  reg  [LANE_W-1:0] second_off;
  reg  [LANE_W-1:0] first_sob;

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
      first_off[bit_index]  = 1'b0;
      second_off[bit_index] = 1'b0;
      first_sob[bit_index]  = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (((lane >> bit_index) & 1) != 0) begin
          first_off[bit_index]  = first_off[bit_index] | first_hot[lane];
          second_off[bit_index] = second_off[bit_index] | second_hot[lane];
        end
        if ((((lane + SOB_SHIFT) % LANES >> bit_index) & 1) != 0) begin
          first_sob[bit_index] = first_sob[bit_index] | first_hot[lane];
        end
      end
    end
  end

  assign pick_first      = seen[LANES-1];
  assign pick_first_off  = first_off;
  assign pick_first_sob  = first_sob;
  assign pick_second     = rest_seen[LANES-1];
  assign pick_second_off = second_off;

endmodule
