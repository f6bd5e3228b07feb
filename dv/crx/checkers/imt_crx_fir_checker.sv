// Equalizer assertions

module imt_crx_fir_checker (
  input logic         clk,
  input logic         rst_n,
  input logic         in_valid,
  input logic [15:0]  in_tag,
  input logic [799:0] in_x_ext,
  input logic [799:0] in_y_ext,
  input logic [1:0]   in_flags,
  input logic [863:0] taps,
  input logic         fir_valid,
  input logic [15:0]  fir_tag,
  input logic [419:0] fir_x,
  input logic [419:0] fir_y,
  input logic [1:0]   fir_flags
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam logic [CRX_ADC_W-1:0] ADC_MIN = 8'h80;
  localparam logic [CRX_TAP_W-1:0] TAP_MIN = 12'h800;
  localparam logic [CRX_SYM_W-1:0] SYM_MIN = 10'h200;

  logic [CRX_FIR_STAGES-1:0] chk_valid;
  logic [CRX_TAG_W-1:0] chk_in_tag;
  logic [CRX_TAG_W-1:0] chk_out_tag;
  logic                 ext_has_min;
  logic                 taps_have_min;
  logic                 out_has_min;

  // Follow the words and count them in and out apart from the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid <= '0;
      chk_in_tag <= '0;
      chk_out_tag <= '0;
    end else begin
      chk_valid <= {chk_valid[CRX_FIR_STAGES-2:0], in_valid};
      if (in_valid) chk_in_tag <= in_tag + 1'b1;
      if (fir_valid) chk_out_tag <= fir_tag + 1'b1;
    end
  end

  always_comb begin
    ext_has_min = 1'b0;
    for (int c = 0; c < 2 * CRX_EXT; c++) begin
      if (in_x_ext[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN || in_y_ext[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN)
        ext_has_min = 1'b1;
    end
    taps_have_min = 1'b0;
    for (int c = 0; c < 2 * CRX_FILTERS * CRX_TAPS; c++) begin
      if (taps[c*CRX_TAP_W+:CRX_TAP_W] == TAP_MIN) taps_have_min = 1'b1;
    end
    out_has_min = 1'b0;
    for (int c = 0; c < 2 * CRX_SYMS; c++) begin
      if (fir_x[c*CRX_SYM_W+:CRX_SYM_W] == SYM_MIN || fir_y[c*CRX_SYM_W+:CRX_SYM_W] == SYM_MIN)
        out_has_min = 1'b1;
    end
  end

  // One word out per word in, at the stated latency, with its tag and flags
  // The expected valid bits run in a shift register that the reset clears, because words
  // inside the unit are lost when the reset is asserted, also at a clock edge.
  a_fir_latency: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid == chk_valid[CRX_FIR_STAGES-1]);
  a_fir_tag_flags: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid |-> fir_tag == $past(in_tag, CRX_FIR_STAGES) && fir_flags == $past(in_flags, CRX_FIR_STAGES));

  // Nothing leaves while the datapath is in reset
  a_fir_quiet_in_reset: assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
    rst_n === 1'b0 |-> fir_valid === 1'b0);

  // Tags arrive and leave in order, from 0 after the reset
  a_fir_in_order: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> in_tag == chk_in_tag);
  a_fir_out_order: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid |-> fir_tag == chk_out_tag);

  // Symmetric ranges on every bus
  a_fir_in_no_min: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> !ext_has_min);
  a_fir_taps_no_min: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> !taps_have_min);
  a_fir_out_no_min: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid |-> !out_has_min);

  a_fir_known: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !$isunknown(fir_valid) && (!fir_valid || !$isunknown({fir_tag, fir_flags, fir_x, fir_y})));

  c_fir_back_to_back: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid ##1 fir_valid);
  c_fir_gap: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fir_valid ##1 !fir_valid ##1 fir_valid);

endmodule

bind imt_crx_fir imt_crx_fir_checker u_fir_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_tag   (in_tag),
  .in_x_ext (in_x_ext),
  .in_y_ext (in_y_ext),
  .in_flags (in_flags),
  .taps     (taps),
  .fir_valid(fir_valid),
  .fir_tag  (fir_tag),
  .fir_x    (fir_x),
  .fir_y    (fir_y),
  .fir_flags(fir_flags)
);
