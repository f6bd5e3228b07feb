// Register unit assertions

module imt_regs_checker #(
    parameter int SELS = 47,
    parameter int COUNTERS = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [           11:0] paddr,
    input logic [           31:0] prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,
    input logic                   cfg_framer_write,
    input logic [       SELS-1:0] reg_sel_q,
    input logic [            5:0] irq_status_q,
    input logic [            5:0] irq_mask_q,
    input logic [            5:0] irq_set,
    input logic                   cnt_clear,
    input logic [COUNTERS*32-1:0] cnt_value
);

  // Values of the previous cycle, valid once the unit has run for a cycle
  logic                   past_valid;
  logic                   write_done_d;
  logic [            5:0] irq_set_d;
  logic [            5:0] irq_enabled_d;
  logic                   cnt_clear_d;
  logic [COUNTERS*32-1:0] cnt_value_d;

  wire framer_access = paddr[11:2] inside {10'h002, 10'h003, 10'h004};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    write_done_d  <= pready && pwrite && !pslverr && framer_access;
    irq_set_d     <= irq_set;
    irq_enabled_d <= irq_status_q & irq_mask_q;
    cnt_clear_d   <= cnt_clear;
    cnt_value_d   <= cnt_value;
  end

  // APB responses
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pready |-> psel && penable && rst_n);

  a_pready_zero_wait :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) psel && penable && rst_n |-> pready);

  a_pslverr_with_ready :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pslverr |-> pready);

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) !(pready && !pwrite) |-> prdata == '0);

  a_prdata_known :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pready && !pwrite |-> !$isunknown(prdata));

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) psel && !penable |=> psel && penable);

  a_access_ends :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) psel && penable && pready |=> !penable);

  a_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) psel && penable |-> $onehot0(reg_sel_q));

  // Framer write pulse follows a completed write to ALIGN_LO, ALIGN_HI or FRAMER
  a_framer_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      past_valid |-> cfg_framer_write == write_done_d);

  // Sticky bits and interrupt
  a_event_wins_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      past_valid |-> (irq_set_d & ~irq_status_q) == '0);

  a_irq_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) past_valid |-> irq == |irq_enabled_d);

  // Counters never wrap
  for (genvar n = 0; n < COUNTERS; n++) begin : g_count
    a_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
        past_valid && !cnt_clear_d |-> cnt_value[n*32+:32] >= cnt_value_d[n*32+:32]);
  end

endmodule

bind imt_regs imt_regs_checker #(
    .SELS    (SELS),
    .COUNTERS(IMT_COUNTERS)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .cfg_framer_write(cfg_framer_write),
    .reg_sel_q(reg_sel_q),
    .irq_status_q(irq_status_q),
    .irq_mask_q(irq_mask_q),
    .irq_set(irq_set),
    .cnt_clear(cnt_clear),
    .cnt_value({
      g_count[10].cnt_q,
      g_count[9].cnt_q,
      g_count[8].cnt_q,
      g_count[7].cnt_q,
      g_count[6].cnt_q,
      g_count[5].cnt_q,
      g_count[4].cnt_q,
      g_count[3].cnt_q,
      g_count[2].cnt_q,
      g_count[1].cnt_q,
      g_count[0].cnt_q
    })
);
