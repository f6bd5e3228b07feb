// Receiver register unit assertions

module imt_crx_regs_checker #(
    parameter int SELS = 64,
    parameter int COUNTERS = 7,
    parameter int TAPS = 36,
    parameter int SET_W = 182
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_rst_n,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [           11:0] paddr,
    input logic [           31:0] pwdata,
    input logic [           31:0] prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,
    input logic [       SELS-1:0] reg_sel_q,
    input logic [       TAPS-1:0] tap_sel_q,
    input logic [            4:0] irq_status_q,
    input logic [            4:0] irq_mask_q,
    input logic [            4:0] irq_set,
    input logic                   cnt_clear,
    input logic [COUNTERS*32-1:0] cnt_value,
    input logic                   commit_follow,
    input logic                   commit_word,
    input logic                   dp_started_q,
    input logic [      SET_W-1:0] set_pend_q,
    input logic [      SET_W-1:0] set_cfg_q,
    input logic [            1:0] cmd_pend_q,
    input logic                   pend_freeze,
    input logic [          863:0] tap_pend,
    input logic [          863:0] cfg_tap_values,
    input logic                   cfg_freeze,
    input logic                   cfg_restart,
    input logic                   cfg_tap_load,
    input logic [            1:0] cfg_slip_confirm,
    input logic [            3:0] cfg_loss_limit,
    input logic [            3:0] cfg_slope_gain,
    input logic [            2:0] cfg_u_log2
);

  // Values of the previous cycle, valid once the unit has run for a cycle
  logic                   past_valid;
  logic [            4:0] irq_set_d;
  logic [            4:0] irq_enabled_d;
  logic                   cnt_clear_d;
  logic [COUNTERS*32-1:0] cnt_value_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // The committed copy lives in the datapath's reset domain, so its checks keep running through presetn
  logic dp_past_valid;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_past_valid <= 1'b0;
    end else begin
      dp_past_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    irq_set_d     <= irq_set;
    irq_enabled_d <= irq_status_q & irq_mask_q;
    cnt_clear_d   <= cnt_clear;
    cnt_value_d   <= cnt_value;
  end

  // APB protocol seen at the port
  a_setup_before_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      psel && !penable |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      psel && !penable |=> $stable(paddr) && $stable(pwrite) && (!pwrite || $stable(pwdata)));

  a_access_ends :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      psel && penable && pready |=> !penable);

  // Responses
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      pready |-> psel && penable && rst_n);

  a_pready_zero_wait :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      psel && penable && rst_n |-> pready);

  a_pslverr_with_ready :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pslverr |-> pready);

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      pready && reg_sel_q == '0 |-> pslverr);

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      !(pready && !pwrite) |-> prdata == '0);

  a_prdata_error_zero :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      pslverr |-> prdata == '0);

  a_prdata_known :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      pready && !pwrite |-> !$isunknown(prdata));

  // Mux selects
  a_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      psel && penable |-> $onehot0(reg_sel_q));

  a_tap_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      $onehot(tap_sel_q));

  // Commit: the committed copy changes only at a commit edge, also while presetn holds the
  // register domain in reset
  a_settings_hold :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      dp_past_valid && !$past(commit_follow || commit_word) |-> $stable(set_cfg_q)
      && $stable(cfg_tap_values) && $stable({cfg_restart, cfg_tap_load}));

  // Take the sampled dp_rst_n into the antecedent: the synchronized reset rises right after the
  // edge that ends its last cycle, so disable iff no longer covers an attempt started at that edge
  a_settings_commit :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      dp_rst_n && (commit_follow || commit_word) |=> set_cfg_q == $past(set_pend_q)
      && cfg_tap_values == $past(tap_pend));

  a_commands_commit :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      dp_rst_n && commit_word |=> cfg_restart == $past(cmd_pend_q[0])
      && cfg_tap_load == $past(cmd_pend_q[1] && pend_freeze));

  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(commit_follow && commit_word));

  a_commands_after_start :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      cfg_restart || cfg_tap_load |-> dp_started_q);

  a_commands_idle_in_reset :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold)
      dp_rst_n === 1'b0 |-> !cfg_restart && !cfg_tap_load);

  a_load_frozen :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      cfg_tap_load |-> cfg_freeze);

  // Stored-as rules keep every committed field in its range; SLOPE_GAIN below 2 makes the locked
  // frequency loop unstable
  a_field_ranges :
  assert property (@(posedge clk) disable iff (dp_rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      cfg_slip_confirm != 2'd0 && cfg_loss_limit != 4'd0 && cfg_u_log2 <= 3'd4
      && cfg_slope_gain >= 4'd2);

  // Sticky bits and interrupt
  a_event_wins_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      past_valid |-> (irq_set_d & ~irq_status_q) == '0);

  a_irq_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      past_valid |-> irq == |irq_enabled_d);

  // Counters never wrap
  for (genvar n = 0; n < COUNTERS; n++) begin : g_count
    a_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
        past_valid && !cnt_clear_d |-> cnt_value[n*32+:32] >= cnt_value_d[n*32+:32]);
  end

endmodule

bind imt_crx_regs imt_crx_regs_checker #(
    .SELS    (SELS),
    .COUNTERS(CRX_COUNTERS),
    .TAPS    (TAPS),
    .SET_W   (SET_W)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dp_rst_n(dp_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .reg_sel_q(reg_sel_q),
    .tap_sel_q(tap_sel_q),
    .irq_status_q(irq_status_q),
    .irq_mask_q(irq_mask_q),
    .irq_set(irq_set),
    .cnt_clear(cnt_clear),
    .cnt_value({
      g_count[6].cnt_q,
      g_count[5].cnt_q,
      g_count[4].cnt_q,
      g_count[3].cnt_q,
      g_count[2].cnt_q,
      g_count[1].cnt_q,
      g_count[0].cnt_q
    }),
    .commit_follow(commit_follow),
    .commit_word(commit_word),
    .dp_started_q(dp_started_q),
    .set_pend_q(set_pend_q),
    .set_cfg_q(set_cfg_q),
    .cmd_pend_q(cmd_pend_q),
    .pend_freeze(pend_freeze),
    .tap_pend(tap_pend),
    .cfg_tap_values(cfg_tap_values),
    .cfg_freeze(cfg_freeze),
    .cfg_restart(cfg_restart),
    .cfg_tap_load(cfg_tap_load),
    .cfg_slip_confirm(cfg_slip_confirm),
    .cfg_loss_limit(cfg_loss_limit),
    .cfg_slope_gain(cfg_slope_gain),
    .cfg_u_log2(cfg_u_log2)
);
