// SISO least reliable search checker

module imt_siso_lrp_checker (
    input logic         clk,
    input logic         lrp_load_s2,
    input logic         lrp_load_s3,
    input logic         lrp_load_s4,
    input logic [255:0] lrp_sel_l1,
    input logic [511:0] lrp_sel_l2,
    input logic [511:0] lrp_sel_l3,
    input logic [255:0] lrp_sel_l4,
    input logic [127:0] lrp_sel_l5,
    input logic [ 63:0] lrp_sel_l6,
    input logic [ 31:0] lrp_sel_l7
);

  // Check that every merge output takes exactly one entry
  for (genvar g = 0; g < 128; g++) begin : g_l1
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s2 |-> $onehot(lrp_sel_l1[g*2+:2]));
  end
  for (genvar g = 0; g < 128; g++) begin : g_l2
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s2 |-> $onehot(lrp_sel_l2[g*4+:4]));
  end
  for (genvar g = 0; g < 64; g++) begin : g_l3
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s3 |-> $onehot(lrp_sel_l3[g*8+:8]));
  end
  for (genvar g = 0; g < 32; g++) begin : g_l4
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s3 |-> $onehot(lrp_sel_l4[g*8+:8]));
  end
  for (genvar g = 0; g < 16; g++) begin : g_l5
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s4 |-> $onehot(lrp_sel_l5[g*8+:8]));
  end
  for (genvar g = 0; g < 8; g++) begin : g_l6
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s4 |-> $onehot(lrp_sel_l6[g*8+:8]));
  end
  // The last level reads the stage 4 registers one cycle after they load.
  for (genvar g = 0; g < 4; g++) begin : g_l7
    a_onehot :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) lrp_load_s4 |=> $onehot(lrp_sel_l7[g*8+:8]));
  end

endmodule
