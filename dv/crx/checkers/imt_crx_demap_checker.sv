// Demapper assertions

module imt_crx_demap_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         pil_valid,
    input logic [  4:0] pil_lane,
    input logic [419:0] pil_x,
    input logic [419:0] pil_y,
    input logic         d0_valid,
    input logic [ 19:0] take_same,
    input logic [ 19:0] take_next,
    input logic         d4_valid,
    input logic [ 19:0] d4_erase,
    input logic         crx_out_valid,
    input logic [799:0] crx_out_llr,
    input logic [  7:0] crx_out_erase,
    input logic         dem_ev_word,
    input logic         dem_ev_erased,
    input logic         lead_new,
    input logic         pend_valid,
    input logic [ 10:0] win_count_q
);

  localparam int LAT = 6;

  // Per-symbol erasure of the word now on the output
  logic        past_valid;
  logic [19:0] out_erase_syms;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (d4_valid) out_erase_syms <= d4_erase;
  end

  function automatic bit has_min_code(logic [799:0] llr);
    for (int i = 0; i < 160; i++) if (llr[i*5+:5] == 5'b10000) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit has_min_symbol(logic [419:0] bus);
    for (int i = 0; i < 42; i++) if (bus[i*10+:10] == 10'b10_0000_0000) return 1'b1;
    return 1'b0;
  endfunction

  // Erased symbols are zero and raise the flags over their lanes
  function automatic bit erasure_ok(logic [799:0] llr, logic [7:0] flags, logic [19:0] erased);
    logic [7:0] expect_flags;
    expect_flags = '0;
    for (int s = 0; s < 20; s++) begin
      if (erased[s]) begin
        if (llr[s*40+:40] != '0) return 1'b0;
        expect_flags[(8*s)/20] = 1'b1;
        expect_flags[(8*s+7)/20] = 1'b1;
      end
    end
    return flags == expect_flags;
  endfunction

  // Input contract
  a_lane_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pil_valid |-> pil_lane <= 5'd20);

  a_symbol_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pil_valid |-> !has_min_symbol(pil_x) && !has_min_symbol(pil_y));

  // Pilot-removal selects
  for (genvar s = 0; s < 20; s++) begin : g_pick
    a_pick_onehot :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
        d0_valid |-> $onehot({take_same[s], take_next[s]}));
  end

  // Output values
  a_no_min_llr :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      crx_out_valid |-> !has_min_code(crx_out_llr));

  a_erased_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      crx_out_valid |-> erasure_ok(crx_out_llr, crx_out_erase, out_erase_syms));

  a_output_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      crx_out_valid |-> !$isunknown({crx_out_llr, crx_out_erase}));

  a_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      dem_ev_word == crx_out_valid && dem_ev_erased == (crx_out_valid && (|crx_out_erase)));

  // Constant latency
  a_latency_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pil_valid |-> ##LAT crx_out_valid);

  a_latency_in :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      past_valid && crx_out_valid |-> $past(pil_valid, LAT));

  // Noise window
  a_one_waiting_estimate :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      lead_new |-> !pend_valid);

  a_window_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      win_count_q < 11'd1024);

endmodule

bind imt_crx_demap imt_crx_demap_checker u_demap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pil_valid(pil_valid),
    .pil_lane(pil_lane),
    .pil_x(pil_x),
    .pil_y(pil_y),
    .d0_valid(d0_valid),
    .take_same(take_same),
    .take_next(take_next),
    .d4_valid(d4_valid),
    .d4_erase(d4_erase),
    .crx_out_valid(crx_out_valid),
    .crx_out_llr(crx_out_llr),
    .crx_out_erase(crx_out_erase),
    .dem_ev_word(dem_ev_word),
    .dem_ev_erased(dem_ev_erased),
    .lead_new(u_noise.lead_new),
    .pend_valid(u_noise.pend_valid),
    .win_count_q(u_noise.win_count_q)
);

// Assertions of one dimension's LLR pair
module imt_crx_demap_dim_checker (
    input logic              clk,
    input logic              d3_valid,
    input logic signed [6:0] sign_value,
    input logic signed [6:0] amp_value,
    input logic        [4:0] d4_llr_sign,
    input logic        [4:0] d4_llr_amp
);

  // Saturation selects: above, below or inside the LLR range
  a_sign_sat_onehot :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      d3_valid |-> $onehot({sign_value > 7'sd15, sign_value < -7'sd15,
                            sign_value >= -7'sd15 && sign_value <= 7'sd15}));

  a_amp_sat_onehot :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      d3_valid |-> $onehot({amp_value > 7'sd15, amp_value < -7'sd15,
                            amp_value >= -7'sd15 && amp_value <= 7'sd15}));

  a_sign_range :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      d3_valid |-> sign_value >= -7'sd31 && sign_value <= 7'sd31);

  a_llr_not_min :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      $past(d3_valid) |-> d4_llr_sign != 5'b10000 && d4_llr_amp != 5'b10000);

endmodule

bind imt_crx_demap_dim imt_crx_demap_dim_checker u_dim_checker (
    .clk(clk),
    .d3_valid(d3_valid),
    .sign_value(sign_value),
    .amp_value(amp_value),
    .d4_llr_sign(d4_llr_sign),
    .d4_llr_amp(d4_llr_amp)
);
