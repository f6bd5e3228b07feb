// SISO extrinsic update checker

module imt_siso_ext_checker (
    input logic          clk,
    input logic          ext_load_s10,
    input logic          ext_load_s11,
    input logic          ext_load_s12,
    input logic          ext_load_s14,
    input logic          ext_load_s15,
    input logic [  15:0] ext_dsel,
    input logic [ 319:0] ext_csel,
    input logic [  19:0] ext_has,
    input logic [   7:0] ext_md_s11,
    input logic [ 159:0] ext_mc_s11,
    input logic [  19:0] ext_has_s11,
    input logic [ 159:0] ext_wmag,
    input logic [ 179:0] ext_amag_s13,
    input logic [  99:0] ext_xmag,
    input logic [   4:0] ext_xdef_s13,
    input logic [   4:0] ext_clip_s13,
    input logic [2559:0] ext_hit
);

  // Check the decision select
  a_decision_onehot :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s10 |-> $onehot(ext_dsel));

  for (genvar s = 0; s < 20; s++) begin : g_slot
    logic [15:0] column;
    for (genvar t = 0; t < 16; t++) begin : g_pattern
      assign column[t] = ext_csel[t*20+s];
    end

    // Check the competitor select of every slot
    a_competitor_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s11 |-> $onehot0(column));
    a_competitor_found :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s11 |-> ext_has[s] == |column);
    a_competitor_worse :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
        ext_load_s12 && ext_has_s11[s] |-> ext_mc_s11[s*8+:8] >= ext_md_s11);

    // Check the value ranges
    a_w_range :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s12 |-> ext_wmag[s*8+:8] <= 8'd186);
    a_a_range :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s14 |-> ext_amag_s13[s*9+:9] <= 9'd360);
    a_clip :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s14 |-> ext_xmag[s*5+:5] <= ext_clip_s13);
  end

  a_default_clip :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s14 |-> ext_xdef_s13 <= ext_clip_s13);

  // Check that each position takes at most one slot
  for (genvar j = 0; j < 128; j++) begin : g_position
    a_scatter_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) ext_load_s15 |-> $onehot0(ext_hit[j*20+:20]));
  end

  c_no_competitor :
  cover property (@(posedge clk) ext_load_s12 && ext_has_s11 == '0);
  c_clipped :
  cover property (@(posedge clk) ext_load_s14 && ext_amag_s13[8:0] > {4'd0, ext_clip_s13});

endmodule
