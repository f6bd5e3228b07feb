// Framer candidate search and shadow record

module imt_rx_framer_cand (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [159:0] srch_match_s3,
    input  wire         qd_drop_s3,
    input  wire [159:0] frm_grid_above_q,
    input  wire         frm_shadow_q,
    input  wire [  6:0] frm_shadow_cnt_q,
    input  wire [  7:0] frm_shadow_off_q,
    input  wire [159:0] frm_shadow_above_q,
    input  wire [  7:0] frm_eob_lane_q,
    input  wire         frm_last_eob_q,
    input  wire [  7:0] frm_last_eob_lane_q,
    input  wire         record_en,
    input  wire [  3:0] record_sel,
    output wire         shadow_in,
    output wire [  6:0] shadow_cnt_in,
    output wire [  7:0] shadow_off_in,
    output wire [159:0] shadow_above_in,
    output wire         take_shadow_early,
    output wire         bound_first,
    output wire [  7:0] bound_first_off,
    output wire         bound_first_here,
    output wire         bound_first_fired,
    output wire         bound_first_last,
    output wire [ 14:0] bound_first_next,
    output wire [159:0] bound_first_next_above,
    output wire         bound_second,
    output wire         any_first,
    output wire [  7:0] any_first_off,
    output wire         any_first_here,
    output wire         any_first_fired,
    output wire         any_first_last,
    output wire [ 14:0] any_first_next,
    output wire [159:0] any_first_next_above,
    output wire         any_second
);

  `include "imt_params.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer LANE_W = IMT_LANE_IDX_W;
  localparam integer GRID_W = 7;
  localparam integer NEXT_W = GRID_W + LANE_W;
  localparam [LANE_W-1:0] SOB_PREV_SHIFT = 8'd97;
  localparam [LANE_W-1:0] EOB_SHIFT = 8'd63;

  // Shadow record sources, in the bit order of record_sel: bound first, bound
  // second, any first, any second
  localparam integer SOURCES = 4;

  integer              offset;
  integer              source;

  // Offsets whose block would start at or before the last framed bit
  wire    [  LANE_W:0] fired_limit = {1'b0, frm_eob_lane_q} + {1'b0, EOB_SHIFT};
  wire                 last_reach = frm_last_eob_q && frm_last_eob_lane_q >= SOB_PREV_SHIFT;
  wire    [LANE_W-1:0] last_limit = frm_last_eob_lane_q - SOB_PREV_SHIFT;

  // Build the lock rule masks, thermometers from offset 0
  reg     [ LANES-1:0] fired_mask;
  reg     [ LANES-1:0] last_mask;

  always @(*) begin
    for (offset = 0; offset < LANES; offset = offset + 1) begin
      fired_mask[offset] = offset <= fired_limit;
      last_mask[offset]  = last_reach && offset <= last_limit;
    end
  end

  // Merge the match recorded in the previous cycle into the shadow candidate
  reg                       frm_rec_en_q;
  reg  [       SOURCES-1:0] frm_rec_sel_q;
  reg                       frm_rec_found_q;
  reg  [SOURCES*NEXT_W-1:0] frm_rec_next_q;
  reg  [ SOURCES*LANES-1:0] frm_rec_above_q;
  reg  [        NEXT_W-1:0] rec_held_next;
  reg  [         LANES-1:0] rec_held_above;
  wire                      rec_late = frm_rec_en_q && frm_rec_found_q;

  assign shadow_in         = frm_shadow_q || rec_late;
  assign shadow_cnt_in     = frm_shadow_q ? frm_shadow_cnt_q : rec_held_next[LANE_W+:GRID_W];
  assign shadow_off_in     = frm_shadow_q ? frm_shadow_off_q : rec_held_next[LANE_W-1:0];
  assign shadow_above_in   = frm_shadow_q ? frm_shadow_above_q : rec_held_above;
  // A settings write in the same word does not stop the shadow from being
  // taken. The lock count then decides: a verify is cleared by the write, and a
  // lock at once stands because the write arrives while locked.
  assign take_shadow_early = qd_drop_s3 && shadow_in;

  // Candidate offsets, above the tracked position and anywhere in the word
  wire              grid_first;
  wire [LANE_W-1:0] grid_first_off;
  wire              grid_first_here;
  wire              grid_first_fired;
  wire              grid_first_last;
  wire [NEXT_W-1:0] grid_first_next;
  wire [ LANES-1:0] grid_first_next_above;
  wire              grid_second;
  wire [NEXT_W-1:0] grid_second_next;
  wire [ LANES-1:0] grid_second_next_above;
  wire              shadow_first;
  wire [LANE_W-1:0] shadow_first_off;
  wire              shadow_first_here;
  wire              shadow_first_fired;
  wire              shadow_first_last;
  wire [NEXT_W-1:0] shadow_first_next;
  wire [ LANES-1:0] shadow_first_next_above;
  wire              shadow_second;
  wire [NEXT_W-1:0] shadow_second_next;
  wire [ LANES-1:0] shadow_second_next_above;
  wire [NEXT_W-1:0] any_second_next;
  wire [ LANES-1:0] any_second_next_above;

  // Search above the grid position and above the shadow candidate, held or
  // recorded in the previous cycle, and select among the results. The quality
  // drop then acts at the tail of the search and never at its bound.
  imt_rx_framer_pick u_pick_bound (
      .pick_match            (srch_match_s3),
      .pick_above            (frm_grid_above_q),
      .pick_fired_mask       (fired_mask),
      .pick_last_mask        (last_mask),
      .pick_first            (grid_first),
      .pick_first_off        (grid_first_off),
      .pick_first_here       (grid_first_here),
      .pick_first_fired      (grid_first_fired),
      .pick_first_last       (grid_first_last),
      .pick_first_next       (grid_first_next),
      .pick_first_next_above (grid_first_next_above),
      .pick_second           (grid_second),
      .pick_second_next      (grid_second_next),
      .pick_second_next_above(grid_second_next_above)
  );

  imt_rx_framer_pick u_pick_shadow (
      .pick_match            (srch_match_s3),
      .pick_above            (shadow_above_in),
      .pick_fired_mask       (fired_mask),
      .pick_last_mask        (last_mask),
      .pick_first            (shadow_first),
      .pick_first_off        (shadow_first_off),
      .pick_first_here       (shadow_first_here),
      .pick_first_fired      (shadow_first_fired),
      .pick_first_last       (shadow_first_last),
      .pick_first_next       (shadow_first_next),
      .pick_first_next_above (shadow_first_next_above),
      .pick_second           (shadow_second),
      .pick_second_next      (shadow_second_next),
      .pick_second_next_above(shadow_second_next_above)
  );

  imt_rx_framer_pick u_pick_any (
      .pick_match            (srch_match_s3),
      .pick_above            ({LANES{1'b1}}),
      .pick_fired_mask       (fired_mask),
      .pick_last_mask        (last_mask),
      .pick_first            (any_first),
      .pick_first_off        (any_first_off),
      .pick_first_here       (any_first_here),
      .pick_first_fired      (any_first_fired),
      .pick_first_last       (any_first_last),
      .pick_first_next       (any_first_next),
      .pick_first_next_above (any_first_next_above),
      .pick_second           (any_second),
      .pick_second_next      (any_second_next),
      .pick_second_next_above(any_second_next_above)
  );

  // Select the shadow search while a quality drop takes the shadow
  assign bound_second = take_shadow_early ? shadow_second : grid_second;
  wire [NEXT_W-1:0] bound_second_next = take_shadow_early ? shadow_second_next : grid_second_next;
  wire [LANES-1:0]  bound_second_next_above = take_shadow_early ? shadow_second_next_above : grid_second_next_above;

  assign bound_first = take_shadow_early ? shadow_first : grid_first;
  assign bound_first_off = take_shadow_early ? shadow_first_off : grid_first_off;
  assign bound_first_here = take_shadow_early ? shadow_first_here : grid_first_here;
  assign bound_first_fired = take_shadow_early ? shadow_first_fired : grid_first_fired;
  assign bound_first_last = take_shadow_early ? shadow_first_last : grid_first_last;
  assign bound_first_next = take_shadow_early ? shadow_first_next : grid_first_next;
  assign bound_first_next_above = take_shadow_early ? shadow_first_next_above : grid_first_next_above;

  // Record the selected match one cycle late, off the decision path
  // The select comes from the lock decision at the end of the cycle, so only
  // the found flag is merged before the register. The wide sources are
  // registered as they are and merged in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_rec_en_q  <= 1'b0;
      frm_rec_sel_q <= {SOURCES{1'b0}};
    end else begin
      frm_rec_en_q  <= record_en;
      frm_rec_sel_q <= record_sel;
    end
  end

  always @(posedge clk) begin
    frm_rec_found_q <= |(record_sel &{any_second, any_first, bound_second, bound_first});
    frm_rec_next_q <= {any_second_next, any_first_next, bound_second_next, bound_first_next};
    frm_rec_above_q <= {
      any_second_next_above, any_first_next_above, bound_second_next_above, bound_first_next_above
    };
  end

  // Merge the recorded sources
  always @(*) begin
    rec_held_next  = {NEXT_W{1'b0}};
    rec_held_above = {LANES{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      rec_held_next = rec_held_next
          | ({NEXT_W{frm_rec_sel_q[source]}} & frm_rec_next_q[source*NEXT_W+:NEXT_W]);
      rec_held_above = rec_held_above
          | ({LANES{frm_rec_sel_q[source]}} & frm_rec_above_q[source*LANES+:LANES]);
    end
  end

endmodule
