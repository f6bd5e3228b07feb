// Transmit path assertions

module imt_tx_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_in_valid,
    input logic         tx_in_ready,
    input logic         tx_in_sob,
    input logic         tx_in_eob,
    input logic         tx_out_valid,
    input logic [159:0] tx_out_data,
    input logic         ev_tx_block,
    input logic         ev_tx_underrun,
    input logic         ev_tx_sync_err,
    input logic         st_tx_in_step,
    input logic         tx_issue_word,
    input logic         tx_issue_pair,
    input logic         tx_slot_first,
    input logic [  1:0] tx_step_q,
    input logic         tx_sel_port,
    input logic         tx_sel_held,
    input logic         tx_sel_zero,
    input logic [  2:0] tx_phase_q,
    input logic         tx_data_s1,
    input logic         tx_parity_s1,
    input logic [  2:0] tx_phase_s1,
    input logic [  3:0] tx_pair_s1,
    input logic         tx_data_s2,
    input logic         tx_parity_s2,
    input logic [  3:0] tx_credit_q,
    input logic [  1:0] enc_push_rows,
    input logic [  1:0] gb_pop_rows,
    input logic         gb_run_q,
    input logic [  3:0] gb_state_q
);

  localparam int FIFO_ROWS = 12;
  localparam int START_LATENCY = 7;
  localparam int MIN_BLOCK_CYCLES = 94;
  localparam logic [1:0] STEP_HOLD = 2'd2;

  // Count failures so the testbench can end with its verdict
  int failures = 0;

  function automatic void report_failure(string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // Track the row FIFO level from pushes and pops
  int fifo_level;
  int block_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_level <= 0;
      block_gap  <= MIN_BLOCK_CYCLES;
    end else begin
      fifo_level <= fifo_level + int'(enc_push_rows) - int'(gb_pop_rows);
      block_gap  <= ev_tx_block ? 1 : block_gap + 1;
    end
  end

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) rst_n === 1'b0 |-> !tx_in_ready && !tx_out_valid && !ev_tx_block
                   && !ev_tx_underrun && !ev_tx_sync_err)
  else report_failure("a_ready_low_in_reset");

  a_valid_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   $rose(rst_n) |-> !tx_out_valid [* START_LATENCY] ##1 tx_out_valid)
  else report_failure("a_valid_after_reset");

  // Payload port
  a_ready_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !$isunknown({tx_in_ready, tx_in_eob}))
  else report_failure("a_ready_known");

  a_eob_with_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_in_eob |-> tx_in_ready)
  else report_failure("a_eob_with_ready");

  a_ready_only_in_word_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_in_ready |-> tx_issue_word)
  else report_failure("a_ready_only_in_word_slot");

  a_no_ready_while_holding :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_step_q == STEP_HOLD |-> !tx_in_ready)
  else report_failure("a_no_ready_while_holding");

  a_step_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_step_q != 2'd3)
  else report_failure("a_step_legal");

  a_in_step_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) st_tx_in_step == (tx_step_q == 2'd1))
  else report_failure("a_in_step_status");

  a_events_in_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   (ev_tx_underrun || ev_tx_sync_err) |-> st_tx_in_step && tx_in_ready)
  else report_failure("a_events_in_step");

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !(ev_tx_underrun && ev_tx_sync_err))
  else report_failure("a_events_exclusive");

  a_underrun_without_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ev_tx_underrun |-> !tx_in_valid)
  else report_failure("a_underrun_without_valid");

  a_sync_err_on_sob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ev_tx_sync_err |-> tx_in_valid && tx_in_sob != tx_slot_first)
  else report_failure("a_sync_err_on_sob");

  a_block_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ev_tx_block |-> block_gap >= MIN_BLOCK_CYCLES)
  else report_failure("a_block_spacing");

  // Line side
  a_out_valid_stays :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_out_valid |=> tx_out_valid)
  else report_failure("a_out_valid_stays");

  a_out_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !tx_out_valid |-> tx_out_data == '0)
  else report_failure("a_out_zero_when_idle");

  a_out_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_out_valid |-> !$isunknown(tx_out_data))
  else report_failure("a_out_known");

  // Row FIFO and pacing
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) int'(gb_pop_rows) <= fifo_level)
  else report_failure("a_fifo_no_underflow");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   fifo_level + int'(enc_push_rows) - int'(gb_pop_rows) <= FIFO_ROWS)
  else report_failure("a_fifo_no_overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) int'(tx_credit_q) <= FIFO_ROWS)
  else report_failure("a_credit_bound");

  a_credit_covers_fifo :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) fifo_level <= int'(tx_credit_q))
  else report_failure("a_credit_covers_fifo");

  a_push_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) enc_push_rows != 2'd3)
  else report_failure("a_push_count");

  a_pop_only_running :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) gb_pop_rows != 2'd0 |-> gb_run_q)
  else report_failure("a_pop_only_running");

  // Mux selects
  a_issue_onehot0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0({tx_issue_word, tx_issue_pair}))
  else report_failure("a_issue_onehot0");

  a_word_sel_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   tx_issue_word |-> $onehot({tx_sel_port, tx_sel_held, tx_sel_zero}))
  else report_failure("a_word_sel_onehot");

  a_word_sel_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   !tx_issue_word |-> {tx_sel_port, tx_sel_held, tx_sel_zero} == 3'b000)
  else report_failure("a_word_sel_idle");

  a_phase_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot(tx_phase_q))
  else report_failure("a_phase_onehot");

  a_phase_s1_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   tx_data_s1 ? $onehot(tx_phase_s1) : tx_phase_s1 == 3'b000)
  else report_failure("a_phase_s1_onehot");

  a_pair_s1_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   tx_parity_s1 ? $onehot(tx_pair_s1) : tx_pair_s1 == 4'b0000)
  else report_failure("a_pair_s1_onehot");

  a_stage1_kind_onehot0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0({tx_data_s1, tx_parity_s1}))
  else report_failure("a_stage1_kind_onehot0");

  a_stage2_kind_onehot0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0({tx_data_s2, tx_parity_s2}))
  else report_failure("a_stage2_kind_onehot0");

  a_gearbox_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot(gb_state_q))
  else report_failure("a_gearbox_onehot");

  a_partial_writes_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   tx_issue_word && tx_slot_first |-> !tx_data_s1)
  else report_failure("a_partial_writes_apart");

  // Coverage of the step keeping
  c_hold_then_step :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                  tx_step_q == STEP_HOLD ##[1:120] st_tx_in_step);

  c_sync_err : cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ev_tx_sync_err);

  c_underrun : cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ev_tx_underrun);

endmodule

bind imt_tx imt_tx_checker u_imt_tx_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .tx_in_valid   (tx_in_valid),
    .tx_in_ready   (tx_in_ready),
    .tx_in_sob     (tx_in_sob),
    .tx_in_eob     (tx_in_eob),
    .tx_out_valid  (tx_out_valid),
    .tx_out_data   (tx_out_data),
    .ev_tx_block   (ev_tx_block),
    .ev_tx_underrun(ev_tx_underrun),
    .ev_tx_sync_err(ev_tx_sync_err),
    .st_tx_in_step (st_tx_in_step),
    .tx_issue_word (tx_issue_word),
    .tx_issue_pair (tx_issue_pair),
    .tx_slot_first (tx_slot_first),
    .tx_step_q     (tx_step_q),
    .tx_sel_port   (tx_sel_port),
    .tx_sel_held   (tx_sel_held),
    .tx_sel_zero   (tx_sel_zero),
    .tx_phase_q    (tx_phase_q),
    .tx_data_s1    (tx_data_s1),
    .tx_parity_s1  (tx_parity_s1),
    .tx_phase_s1   (tx_phase_s1),
    .tx_pair_s1    (tx_pair_s1),
    .tx_data_s2    (tx_data_s2),
    .tx_parity_s2  (tx_parity_s2),
    .tx_credit_q   (tx_credit_q),
    .enc_push_rows (enc_push_rows),
    .gb_pop_rows   (gb_pop_rows),
    .gb_run_q      (gb_run_q),
    .gb_state_q    (gb_state_q)
);
