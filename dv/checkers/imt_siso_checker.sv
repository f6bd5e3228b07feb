// SISO control pipeline checker

module imt_siso_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       siso_in_valid,
    input logic       siso_in_ctx,
    input logic       siso_in_col,
    input logic [3:0] siso_in_group,
    input logic [2:0] siso_in_pass,
    input logic [4:0] siso_in_alpha,
    input logic [4:0] siso_in_beta,
    input logic [4:0] siso_in_clip,
    input logic       siso_out_valid,
    input logic       siso_out_ctx,
    input logic       siso_out_col,
    input logic [3:0] siso_out_group,
    input logic [2:0] siso_out_pass,
    input logic [7:0] siso_lane_valid
);

  localparam int STAGES = 16;

  // Check the inputs of an accepted line
  a_in_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !$isunknown(siso_in_valid));
  a_in_tag_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_in_valid |-> !$isunknown(
      {
        siso_in_ctx,
        siso_in_col,
        siso_in_group,
        siso_in_pass,
        siso_in_alpha,
        siso_in_beta,
        siso_in_clip
      }
  ));
  a_in_pass_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid |-> siso_in_pass >= 3'd1 && siso_in_pass <= 3'd6);

  // Check that every line leaves exactly 16 cycles later
  a_valid_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_in_valid |-> ##STAGES siso_out_valid);
  a_no_extra_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !siso_in_valid |-> ##STAGES !siso_out_valid);
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_lane_valid == {8{siso_out_valid}});

  // Check that the tag travels with its line
  property p_tag_follows;
    logic [8:0] tag;
    @(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) (siso_in_valid,
    tag = {siso_in_ctx, siso_in_col, siso_in_group, siso_in_pass}
    ) |-> ##STAGES{siso_out_ctx, siso_out_col, siso_out_group, siso_out_pass} == tag;
  endproperty
  a_tag_follows :
  assert property (p_tag_follows);

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !$isunknown(siso_out_valid));
  a_out_tag_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_out_valid |-> !$isunknown(
      {siso_out_ctx, siso_out_col, siso_out_group, siso_out_pass}
  ));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_in_valid [* 16]);
  c_gap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid ##1 !siso_in_valid ##1 siso_in_valid);

endmodule
