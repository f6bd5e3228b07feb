// Least-reliable list merge

module imt_siso_merge #(
    parameter integer LEN_A   = 4,
    parameter integer LEN_B   = 4,
    parameter integer LEN_OUT = 4
) (
    input  wire [              LEN_A*5-1:0] merge_a_rel,
    input  wire [              LEN_A*7-1:0] merge_a_pos,
    input  wire [              LEN_B*5-1:0] merge_b_rel,
    input  wire [              LEN_B*7-1:0] merge_b_pos,
    output reg  [            LEN_OUT*5-1:0] merge_out_rel,
    output reg  [            LEN_OUT*7-1:0] merge_out_pos,
    output reg  [LEN_OUT*(LEN_A+LEN_B)-1:0] merge_sel
);

  `include "imt_params.vh"

  localparam integer REL_W = IMT_RMAG_W;
  localparam integer POS_W = IMT_ROW_IDX_W;
  localparam integer LEN_IN = LEN_A + LEN_B;


  // Compare every pair across the two lists
  // List A holds the lower positions, so an entry of A wins a tie in reliability.
  reg [LEN_A*LEN_B-1:0] b_first;

  always @* begin : c_compare
    integer a;
    integer b;
    for (a = 0; a < LEN_A; a = a + 1) begin
      for (b = 0; b < LEN_B; b = b + 1) begin
        b_first[a*LEN_B+b] = merge_b_rel[b*REL_W+:REL_W] < merge_a_rel[a*REL_W+:REL_W];
      end
    end
  end

  // Place each entry by the step in its row of comparisons
  // Both lists arrive sorted, so each row of comparisons is a thermometer code
  // and an entry lands at output m when the code steps exactly there.
  always @* begin : c_place
    integer a;
    integer b;
    integer m;
    reg below;
    reg above;
    merge_sel = {LEN_OUT * LEN_IN{1'b0}};
    for (m = 0; m < LEN_OUT; m = m + 1) begin
      for (a = 0; a < LEN_A; a = a + 1) begin
        if (m >= a && m - a <= LEN_B) begin
          below = (m == a) ? 1'b1 : b_first[a*LEN_B+m-a-1];
          above = (m - a == LEN_B) ? 1'b0 : b_first[a*LEN_B+m-a];
          merge_sel[m*LEN_IN+a] = below & ~above;
        end
      end
      for (b = 0; b < LEN_B; b = b + 1) begin
        if (m >= b && m - b <= LEN_A) begin
          below = (m == b) ? 1'b1 : ~b_first[(m-b-1)*LEN_B+b];
          above = (m - b == LEN_A) ? 1'b0 : ~b_first[(m-b)*LEN_B+b];
          merge_sel[m*LEN_IN+LEN_A+b] = below & ~above;
        end
      end
    end
  end

  // Select the first LEN_OUT entries
  always @* begin : c_select_entries
    integer m;
    integer a;
    integer b;
    merge_out_rel = {LEN_OUT * REL_W{1'b0}};
    merge_out_pos = {LEN_OUT * POS_W{1'b0}};
    for (m = 0; m < LEN_OUT; m = m + 1) begin
      for (a = 0; a < LEN_A; a = a + 1) begin
        merge_out_rel[m*REL_W+:REL_W] = merge_out_rel[m*REL_W+:REL_W]
            | ({REL_W{merge_sel[m*LEN_IN+a]}} & merge_a_rel[a*REL_W+:REL_W]);
        merge_out_pos[m*POS_W+:POS_W] = merge_out_pos[m*POS_W+:POS_W]
            | ({POS_W{merge_sel[m*LEN_IN+a]}} & merge_a_pos[a*POS_W+:POS_W]);
      end
      for (b = 0; b < LEN_B; b = b + 1) begin
        merge_out_rel[m*REL_W+:REL_W] = merge_out_rel[m*REL_W+:REL_W]
            | ({REL_W{merge_sel[m*LEN_IN+LEN_A+b]}} & merge_b_rel[b*REL_W+:REL_W]);
        merge_out_pos[m*POS_W+:POS_W] = merge_out_pos[m*POS_W+:POS_W]
            | ({POS_W{merge_sel[m*LEN_IN+LEN_A+b]}} & merge_b_pos[b*POS_W+:POS_W]);
      end
    end
  end

endmodule
