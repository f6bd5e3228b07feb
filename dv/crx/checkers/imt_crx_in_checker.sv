// Input unit assertions

module imt_crx_in_checker (
  input logic          clk,
  input logic          rst_n,
  input logic          crx_in_valid,
  input logic          in_valid,
  input logic [15:0]   in_tag,
  input logic [799:0]  in_x_ext,
  input logic [799:0]  in_y_ext,
  input logic [1:0]    in_flags,
  input logic [6:0]    in_sat_count,
  input logic [1151:0] in_grad_samples
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam int HIST_W = CRX_HIST * CRX_SAMPLE_W;
  localparam logic [CRX_ADC_W-1:0] ADC_MIN = 8'h80;

  logic [CRX_IN_STAGES-1:0] chk_valid;
  logic [CRX_TAG_W-1:0] chk_tag;
  logic [HIST_W-1:0]    chk_hist_x;
  logic [HIST_W-1:0]    chk_hist_y;
  logic                 ext_has_min;
  logic                 grad_ok;

  // Follow the accepted words apart from the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_valid <= '0;
    else chk_valid <= {chk_valid[CRX_IN_STAGES-2:0], crx_in_valid};
  end

  // Follow the word index and the history apart from the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tag <= '0;
      chk_hist_x <= '0;
      chk_hist_y <= '0;
    end else if (in_valid) begin
      chk_tag <= chk_tag + 1'b1;
      chk_hist_x <= in_x_ext[CRX_EXT_W-1-:HIST_W];
      chk_hist_y <= in_y_ext[CRX_EXT_W-1-:HIST_W];
    end
  end

  // Find -128 anywhere in the extended words and rebuild the gradient bus from its layout
  always_comb begin
    ext_has_min = 1'b0;
    for (int c = 0; c < 2 * CRX_EXT; c++) begin
      if (in_x_ext[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN || in_y_ext[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN)
        ext_has_min = 1'b1;
    end
    grad_ok = 1'b1;
    for (int g = 0; g < CRX_GRAD_LANES; g++) begin
      int lane;
      lane = g == 0 ? CRX_GRAD_LANE_0 : g == 1 ? CRX_GRAD_LANE_1 : g == 2 ? CRX_GRAD_LANE_2 : CRX_GRAD_LANE_3;
      for (int k = 0; k < CRX_TAPS; k++) begin
        if (in_grad_samples[(18*g+k)*CRX_SAMPLE_W+:CRX_SAMPLE_W] !=
            in_x_ext[(2*lane+CRX_HIST-k)*CRX_SAMPLE_W+:CRX_SAMPLE_W])
          grad_ok = 1'b0;
        if (in_grad_samples[(18*g+9+k)*CRX_SAMPLE_W+:CRX_SAMPLE_W] !=
            in_y_ext[(2*lane+CRX_HIST-k)*CRX_SAMPLE_W+:CRX_SAMPLE_W])
          grad_ok = 1'b0;
      end
    end
  end

  // One word out per word in, at the stated latency
  // The expected valid bits run in a shift register that the reset clears, because words
  // inside the unit are lost when the reset is asserted, also at a clock edge.
  a_in_latency: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid == chk_valid[CRX_IN_STAGES-1]);

  // Nothing leaves while the datapath is in reset
  a_in_quiet_in_reset: assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
    rst_n === 1'b0 |-> in_valid === 1'b0);

  // Tags count the words from the reset
  a_in_tag_order: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> in_tag == chk_tag);

  // The history is the end of the previous word, zero after the reset
  a_in_history: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> in_x_ext[HIST_W-1:0] == chk_hist_x && in_y_ext[HIST_W-1:0] == chk_hist_y);

  // No -128 passes the input, and the count stays in its range
  a_in_no_min: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> !ext_has_min);
  a_in_count_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> in_sat_count <= 2 * CRX_SAMPLES);

  // The gradient bus follows the extended words
  a_in_grad_layout: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid |-> grad_ok);

  a_in_known: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !$isunknown(in_valid) && (!in_valid || !$isunknown({in_tag, in_flags, in_sat_count})));

  c_in_all_saturated: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid && in_sat_count == 2 * CRX_SAMPLES);
  c_in_sat_flag: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid && in_flags[CRX_WFLAG_SAT]);
  c_in_los_flag: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid && in_flags[CRX_WFLAG_LOS]);
  c_in_back_to_back: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    in_valid ##1 in_valid);

endmodule

bind imt_crx_in imt_crx_in_checker u_in_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .crx_in_valid   (crx_in_valid),
  .in_valid       (in_valid),
  .in_tag         (in_tag),
  .in_x_ext       (in_x_ext),
  .in_y_ext       (in_y_ext),
  .in_flags       (in_flags),
  .in_sat_count   (in_sat_count),
  .in_grad_samples(in_grad_samples)
);

// ---------------------------------------------------------------------------
// Formal properties in simulation (crx_in proof)

module imt_crx_in_formal_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         crx_in_valid,
    input logic [671:0] crx_in_x,
    input logic [671:0] crx_in_y,
    input logic         in_valid,
    input logic [ 15:0] in_tag,
    input logic [799:0] in_x_ext,
    input logic [799:0] in_y_ext,
    input logic [ 15:0] in_count_q
);

  `include "imt_crx_params.vh"

  localparam int HIST_W = CRX_HIST * CRX_SAMPLE_W;
  localparam logic [CRX_ADC_W-1:0] ADC_MIN = 8'h80;
  localparam logic [CRX_ADC_W-1:0] ADC_NEG_MAX = 8'h81;

  logic [CRX_WORD_W-1:0] clip_x;
  logic [CRX_WORD_W-1:0] clip_y;
  logic [CRX_WORD_W-1:0] word_x[3];
  logic [CRX_WORD_W-1:0] word_y[3];

  // Clip every component of the offered word
  always_comb begin
    for (int c = 0; c < 2 * CRX_SAMPLES; c++) begin
      clip_x[c*CRX_ADC_W+:CRX_ADC_W] = crx_in_x[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN ?
          ADC_NEG_MAX : crx_in_x[c*CRX_ADC_W+:CRX_ADC_W];
      clip_y[c*CRX_ADC_W+:CRX_ADC_W] = crx_in_y[c*CRX_ADC_W+:CRX_ADC_W] == ADC_MIN ?
          ADC_NEG_MAX : crx_in_y[c*CRX_ADC_W+:CRX_ADC_W];
    end
  end

  // Delay the clipped words with the unit's three stages
  always_ff @(posedge clk) begin
    word_x[0] <= clip_x;
    word_y[0] <= clip_y;
    for (int s = 1; s < 3; s++) begin
      word_x[s] <= word_x[s-1];
      word_y[s] <= word_y[s-1];
    end
  end

  // Every word leaves with its own clipped samples, all of them
  a_in_formal_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      in_valid |-> in_x_ext[CRX_EXT_W-1:HIST_W] == word_x[2]
      && in_y_ext[CRX_EXT_W-1:HIST_W] == word_y[2]);

  // The next tag follows the one on the output
  a_in_formal_next_tag :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      in_valid |-> in_count_q == in_tag + 1'b1);

endmodule

bind imt_crx_in imt_crx_in_formal_checker u_in_formal_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .crx_in_valid(crx_in_valid),
    .crx_in_x    (crx_in_x),
    .crx_in_y    (crx_in_y),
    .in_valid    (in_valid),
    .in_tag      (in_tag),
    .in_x_ext    (in_x_ext),
    .in_y_ext    (in_y_ext),
    .in_count_q  (in_count_q)
);
