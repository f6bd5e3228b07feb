// Adaptation unit checkers

module imt_crx_adapt_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic [  15:0] in_tag,
    input logic          pil_fb_valid,
    input logic [  15:0] pil_fb_tag,
    input logic [   2:0] fb_mode_x,
    input logic [   2:0] fb_mode_y,
    input logic          fb_end,
    input logic          fb_fresh,
    input logic          up_exists,
    input logic          up_ready,
    input logic [  40:0] samp_slot,
    input logic [   5:1] err_valid,
    input logic [   4:1] up_valid,
    input logic [ 863:0] adapt_taps
);

  localparam int D_A = 48;
  localparam int TAP_MAX = 2047;

  // Every component of a tap bus within the symmetric range
  function automatic bit taps_in_range(logic [863:0] bus);
    for (int t = 0; t < 72; t++) begin
      if ($signed(bus[12*t+:12]) < -TAP_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the mode select of each output
  a_mode_x_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pil_fb_valid |-> $onehot(fb_mode_x));
  a_mode_y_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pil_fb_valid |-> $onehot(fb_mode_y));

  // Check the sample ring's slot select
  a_slot_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot(samp_slot));

  // Check that each valid bit of the error part follows the stage before it
  a_err_valid_s1 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) err_valid[1] == $past(pil_fb_valid));
  generate
    for (genvar n = 2; n <= 5; n++) begin : g_err_valid
      a_err_valid :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) err_valid[n] == $past(err_valid[n-1]));
    end
  endgenerate

  // Check that each valid bit of the update part moves only with a delivered word
  generate
    for (genvar n = 2; n <= 4; n++) begin : g_up_valid
      a_up_valid_moves :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(in_valid) |-> up_valid[n] == $past(up_valid[n-1]));
      a_up_valid_holds :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(in_valid) |-> $stable(up_valid[n]));
    end
  endgenerate

  // Check that every multiple of the largest window ends one
  a_end_at_16 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pil_fb_valid && pil_fb_tag[3:0] == 4'd0 |-> fb_end);

  // Check that each word is released while its stored data is still there
  a_released_in_time :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pil_fb_valid |-> fb_fresh);

  // Check that each error is written before the update part reads it
  a_update_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid && up_exists |-> up_ready);

  // Check the range and the known value of the applied taps
  a_taps_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(adapt_taps));
  a_taps_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) taps_in_range(adapt_taps));

  // Track the input and release order and the update boundaries
  logic [15:0] next_in_tag;
  logic [15:0] next_fb_tag;
  logic [15:0] boundaries[$];
  logic        boundary_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_in_tag <= 16'd0;
      next_fb_tag <= 16'd0;
      boundaries.delete();
    end else begin
      if (in_valid) next_in_tag <= in_tag + 16'd1;
      if (pil_fb_valid) next_fb_tag <= pil_fb_tag + 16'd1;
      if (pil_fb_valid && fb_end) boundaries.push_back(pil_fb_tag + 16'(D_A));
      if (boundary_edge) void'(boundaries.pop_front());
    end
  end

  always @(*) begin
    boundary_edge = 1'b0;
    if (in_valid && boundaries.size() > 0) boundary_edge = (in_tag + 16'd1 == boundaries[0]);
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid |-> in_tag == next_in_tag);
  a_release_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pil_fb_valid |-> pil_fb_tag == next_fb_tag);

  // Check that the tap bus changes only at the edge before an update boundary
  logic boundary_edge_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) boundary_edge_q <= 1'b0;
    else boundary_edge_q <= boundary_edge;
  end

  a_taps_at_boundary :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$stable(adapt_taps) |-> boundary_edge_q);

endmodule

module imt_crx_adapt_bank_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          bank_en,
    input logic          valid_u5,
    input logic          end_u5,
    input logic [   3:0] acc_sel_u5,
    input logic          update_u6,
    input logic [1727:0] acc_u6,
    input logic [ 863:0] taps_u7
);

  localparam int ACC_MAX = 8388607;

  // Every accumulator component within the symmetric range
  function automatic bit acc_in_range(logic [1727:0] bus);
    for (int t = 0; t < 72; t++) begin
      if ($signed(bus[24*t+:24]) < -ACC_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the accumulator select of every window end
  a_acc_sel_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_u5 && end_u5 |-> $onehot(acc_sel_u5));

  // Check the accumulator range
  a_acc_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(acc_u6));
  a_acc_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) acc_in_range(acc_u6));

  // Check that the taps change only at an update stage with a word delivered
  a_taps_on_update :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$stable(taps_u7) |-> $past(bank_en && update_u6));

  // Check that the accumulators change only at a window end
  a_acc_on_end :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$stable(acc_u6) |-> $past(bank_en && valid_u5 && end_u5));

endmodule

bind imt_crx_adapt imt_crx_adapt_checker u_imt_crx_adapt_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_tag      (in_tag),
    .pil_fb_valid(pil_fb_valid),
    .pil_fb_tag  (pil_fb_tag),
    .fb_mode_x   (fb_mode_x),
    .fb_mode_y   (fb_mode_y),
    .fb_end      (fb_end),
    .fb_fresh    (fb_fresh),
    .up_exists   (up_exists),
    .up_ready    (up_ready),
    .samp_slot   (samp_slot),
    .err_valid   ({err_valid_s5, err_valid_s4, err_valid_s3, err_valid_s2, err_valid_s1}),
    .up_valid    ({up_valid_u4, up_valid_u3, up_valid_u2, up_valid_u1}),
    .adapt_taps  (adapt_taps)
);

bind imt_crx_adapt_bank imt_crx_adapt_bank_checker u_imt_crx_adapt_bank_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_en   (bank_en),
    .valid_u5  (valid_u5),
    .end_u5    (end_u5),
    .acc_sel_u5(acc_sel_u5),
    .update_u6 (update_u6),
    .acc_u6    (acc_u6),
    .taps_u7   (taps_u7)
);
