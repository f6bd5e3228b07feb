// SISO test pattern checker

module imt_siso_cand_checker (
    input logic         clk,
    input logic         cand_load_s7,
    input logic         cand_load_s9,
    input logic [ 15:0] cand_valid_s6,
    input logic [ 15:0] cand_corr_s6,
    input logic [127:0] cand_base_s8,
    input logic [127:0] cand_metric
);

  // Check that at least eight patterns decode
  a_eight_decode :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) cand_load_s7 |-> $countones(cand_valid_s6) >= 8);
  a_odd_decode :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) cand_load_s7 |-> (cand_corr_s6 & ~cand_valid_s6) == '0);

  // Check the metric ranges
  for (genvar t = 0; t < 16; t++) begin : g_pattern
    a_base_range :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) cand_load_s9 |-> cand_base_s8[t*8+:8] <= 8'd124);
    a_metric_range :
    assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) cand_load_s9 |-> cand_metric[t*8+:8] <= 8'd155);
  end

  c_no_valid_correction :
  cover property (@(posedge clk) cand_load_s7 && cand_corr_s6 == '0);
  c_all_decode :
  cover property (@(posedge clk) cand_load_s7 && cand_valid_s6 == '1);

endmodule
