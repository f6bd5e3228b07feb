// Frequency unit assertions

module imt_crx_nco_checker (
  input logic         clk,
  input logic         rst_n,
  input logic         fir_valid,
  input logic [15:0]  fir_tag,
  input logic [1:0]   fir_flags,
  input logic         pil_fb_valid,
  input logic [15:0]  pil_fb_tag,
  input logic         acq_freq_reload,
  input logic         nco_valid,
  input logic [15:0]  nco_tag,
  input logic [419:0] nco_x,
  input logic [419:0] nco_y,
  input logic [1:0]   nco_flags,
  input logic [23:0]  nco_freq,
  input logic [2:0]   loop_source_sel,
  input logic         loop_word_start,
  input logic         loop_result_seen,
  input logic         loop_reload_pending,
  input logic [15:0]  loop_reload_target,
  input logic [15:0]  loop_reload_new,
  input logic         fd_done,
  input logic         cordic_busy,
  input logic [6:0]   loop_fast_count
);

  localparam int LATENCY = 5;
  localparam int LIMIT = 2097152;
  localparam int FAST_UPDATES = 64;

  logic       has_minus_full;
  logic [2:0] cycles_since_reset;
  int         words_started;
  logic [15:0] fb_next_tag;

  always_comb begin
    has_minus_full = 1'b0;
    for (int k = 0; k < 42; k++) begin
      if (nco_x[10*k+:10] == 10'h200 || nco_y[10*k+:10] == 10'h200) has_minus_full = 1'b1;
    end
  end

  // Count cycles and interval starts since the reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 3'd0;
      words_started <= 0;
      fb_next_tag <= 16'd0;
    end else begin
      if (cycles_since_reset != 3'd7) cycles_since_reset <= cycles_since_reset + 3'd1;
      if (loop_word_start) words_started <= words_started + 1;
      if (pil_fb_valid) fb_next_tag <= pil_fb_tag + 16'd1;
    end
  end

  // The increment stays within the limit
  a_freq_limit: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $signed(nco_freq) <= LIMIT && $signed(nco_freq) >= -LIMIT);

  // Saturation is symmetric
  a_symmetric: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    nco_valid |-> !has_minus_full);

  // Every word leaves exactly LATENCY cycles later with its tag and flags
  a_latency: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cycles_since_reset >= 3'(LATENCY) |-> nco_valid == $past(fir_valid, LATENCY));

  a_tag: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    nco_valid && cycles_since_reset >= 3'(LATENCY) |->
      nco_tag == $past(fir_tag, LATENCY) && nco_flags == $past(fir_flags, LATENCY));

  // The increment source of an interval start is one-hot
  a_source_onehot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    loop_word_start |-> $onehot(loop_source_sel));

  // An update is ready before the interval start it applies to
  a_update_ready: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    loop_word_start && words_started >= 2 && !loop_source_sel[0] |-> loop_result_seen);

  // Released words arrive in tag order
  a_fb_order: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    pil_fb_valid |-> pil_fb_tag == fb_next_tag);

  // Pending reloads are at most one interval apart
  a_reload_span: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_freq_reload && loop_reload_pending |->
      loop_reload_new == loop_reload_target || loop_reload_new == loop_reload_target + 16'd64);

  // The count of fast updates stops at its limit
  a_fast_count_bound: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    loop_fast_count <= 7'(FAST_UPDATES));

  // The CORDIC is free when an interval ends
  a_cordic_free: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    fd_done |-> !cordic_busy);

endmodule

module imt_crx_nco_derot_checker (
  input logic       clk,
  input logic       rst_n,
  input logic       valid_s2,
  input logic [3:0] nco_quarter_sel
);

  // The quarter select of the table is one-hot
  a_quarter_onehot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    valid_s2 |-> $onehot(nco_quarter_sel));

endmodule

bind imt_crx_nco imt_crx_nco_checker u_nco_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .fir_valid          (fir_valid),
  .fir_tag            (fir_tag),
  .fir_flags          (fir_flags),
  .pil_fb_valid       (pil_fb_valid),
  .pil_fb_tag         (pil_fb_tag),
  .acq_freq_reload    (acq_freq_reload),
  .nco_valid          (nco_valid),
  .nco_tag            (nco_tag),
  .nco_x              (nco_x),
  .nco_y              (nco_y),
  .nco_flags          (nco_flags),
  .nco_freq           (nco_freq),
  .loop_source_sel    (u_loop.loop_source_sel),
  .loop_word_start    (u_loop.loop_word_start),
  .loop_result_seen   (u_loop.loop_result_seen_q),
  .loop_reload_pending(u_loop.loop_reload_pending_q),
  .loop_reload_target (u_loop.loop_reload_target_q),
  .loop_reload_new    (u_loop.loop_reload_new),
  .fd_done            (fd_done),
  .cordic_busy        (cordic_busy),
  .loop_fast_count    (u_loop.loop_fast_count_q)
);

bind imt_crx_nco_derot imt_crx_nco_derot_checker u_derot_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .valid_s2       (valid_s2),
  .nco_quarter_sel(nco_quarter_sel)
);
