// Phase search assertions

module imt_crx_bps_checker (
  input logic         clk,
  input logic         rst_n,
  input logic         nco_valid,
  input logic [15:0]  nco_tag,
  input logic [1:0]   nco_flags,
  input logic         bps_valid,
  input logic [15:0]  bps_tag,
  input logic [419:0] bps_x,
  input logic [419:0] bps_y,
  input logic [6:0]   bps_u_x,
  input logic [6:0]   bps_u_y,
  input logic [1:0]   bps_flags
);

  localparam int LATENCY = 10;

  logic        has_minus_full;
  logic        seen_word;
  logic [LATENCY:1] release_due;
  logic [1:0]  flags_of_tag [16];
  logic [15:0] out_next_tag;
  logic [6:0]  last_u_x;
  logic [6:0]  last_u_y;
  logic        has_output;
  int          words_in;
  int          words_out;
  logic [6:0]  step_x;
  logic [6:0]  step_y;

  always_comb begin
    has_minus_full = 1'b0;
    for (int k = 0; k < 42; k++) begin
      if (bps_x[10*k+:10] == 10'h200 || bps_y[10*k+:10] == 10'h200) has_minus_full = 1'b1;
    end
    step_x = bps_u_x - last_u_x;
    step_y = bps_u_y - last_u_y;
  end

  // Follow the words in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_word <= 1'b0;
      release_due <= '0;
      out_next_tag <= 16'd0;
      has_output <= 1'b0;
      words_in <= 0;
      words_out <= 0;
      last_u_x <= 7'd0;
      last_u_y <= 7'd0;
    end else begin
      release_due <= {release_due[LATENCY-1:1], nco_valid && seen_word};
      if (nco_valid) begin
        seen_word <= 1'b1;
        words_in <= words_in + 1;
        flags_of_tag[nco_tag[3:0]] <= nco_flags;
      end
      if (bps_valid) begin
        words_out <= words_out + 1;
        out_next_tag <= bps_tag + 16'd1;
        has_output <= 1'b1;
        last_u_x <= bps_u_x;
        last_u_y <= bps_u_y;
      end
    end
  end

  // Saturation is symmetric
  a_symmetric: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    bps_valid |-> !has_minus_full);

  // A held word leaves exactly LATENCY cycles after the next word arrives
  a_latency: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    bps_valid == release_due[LATENCY]);

  // Words leave in tag order with their flags, one fewer than arrived
  a_order: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    bps_valid |-> bps_tag == out_next_tag && bps_flags == flags_of_tag[bps_tag[3:0]]);

  a_count: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    words_out <= words_in - 1 || words_in == 0);

  // The unwrap moves by at most 16 steps a word
  a_unwrap_step: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    bps_valid && has_output |->
      ($signed(step_x) >= -16 && $signed(step_x) <= 15 && $signed(step_y) >= -16 && $signed(step_y) <= 15));

endmodule

module imt_crx_bps_derot_checker (
  input logic       clk,
  input logic       rst_n,
  input logic       valid_s7,
  input logic [3:0] bps_quarter_sel_s7
);

  // The quarter select of the swap and negate is one-hot
  a_quarter_onehot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    valid_s7 |-> $onehot(bps_quarter_sel_s7));

endmodule

bind imt_crx_bps imt_crx_bps_checker u_bps_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .nco_valid(nco_valid),
  .nco_tag  (nco_tag),
  .nco_flags(nco_flags),
  .bps_valid(bps_valid),
  .bps_tag  (bps_tag),
  .bps_x    (bps_x),
  .bps_y    (bps_y),
  .bps_u_x  (bps_u_x),
  .bps_u_y  (bps_u_y),
  .bps_flags(bps_flags)
);

bind imt_crx_bps_derot imt_crx_bps_derot_checker u_derot_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .valid_s7          (valid_s7),
  .bps_quarter_sel_s7(bps_quarter_sel_s7)
);

module imt_crx_bps_decide_checker (
  input logic       clk,
  input logic       rst_n,
  input logic       valid_s5,
  input logic [7:0] bps_winner_s5
);

  // Exactly one candidate wins the minimum search
  a_winner_onehot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    valid_s5 |-> $onehot(bps_winner_s5));

endmodule

bind imt_crx_bps_decide imt_crx_bps_decide_checker u_decide_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .valid_s5     (valid_s5),
  .bps_winner_s5(bps_winner_s5)
);
