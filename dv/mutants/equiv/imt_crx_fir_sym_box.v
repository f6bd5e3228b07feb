// Equalizer output symbol as a black box

(* blackbox *)
module imt_crx_fir_sym (
    input  wire         clk,
    input  wire         fir_valid_f4,
    input  wire [224:0] sym_x_f1,
    input  wire [224:0] sym_y_f1,
    input  wire [341:0] sym_taps_x_f1,
    input  wire [341:0] sym_taps_y_f1,
    output wire [ 19:0] sym_out
);
endmodule
