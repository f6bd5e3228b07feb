// Equalizer symbol assertions

module imt_crx_fir_sym_checker (
  input logic       clk,
  input logic       fir_valid_f4,
  input logic [2:0] sel_re_f4,
  input logic [2:0] sel_im_f4
);

  // The saturation selects are one-hot whenever the stage holds a word
  a_sym_sel_re_onehot: assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
    fir_valid_f4 === 1'b1 |-> $onehot(sel_re_f4));
  a_sym_sel_im_onehot: assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
    fir_valid_f4 === 1'b1 |-> $onehot(sel_im_f4));

  c_sym_pos_sat: cover property (@(posedge clk) fir_valid_f4 && sel_re_f4[2]);
  c_sym_neg_sat: cover property (@(posedge clk) fir_valid_f4 && sel_im_f4[1]);

endmodule

bind imt_crx_fir_sym imt_crx_fir_sym_checker u_sym_checker (
  .clk         (clk),
  .fir_valid_f4(fir_valid_f4),
  .sel_re_f4   (sel_re_f4),
  .sel_im_f4   (sel_im_f4)
);
