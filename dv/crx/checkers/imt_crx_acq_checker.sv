// Acquisition control assertions

module imt_crx_acq_checker (
    input logic clk,
    input logic rst_n,

    input logic       pil_ev_valid,
    input logic       pil_ev_lane_ok,
    input logic       pil_ev_sync_ok,
    input logic       pil_ev_singular,
    input logic       reinit_all_next,
    input logic       reinit_y_next,
    input logic [1:0] acq_state,
    input logic       acq_locked,
    input logic       acq_out_locked,
    input logic       acq_restart,
    input logic       acq_reinit_all,
    input logic       acq_reinit_y,
    input logic       acq_freq_reload,
    input logic       acq_ev_lock_gain,
    input logic       acq_ev_lock_loss
);

  localparam logic [1:0] ST_CMA = 2'd0;
  localparam logic [1:0] ST_LANE = 2'd1;
  localparam logic [1:0] ST_SYNC = 2'd2;
  `include "imt_crx_demap.vh"

  localparam logic [1:0] ST_LOCKED = 2'd3;
  localparam int OUT_DELAY = CRX_DEM_LAT + 1;

  wire any_pulse = acq_restart || acq_reinit_all || acq_reinit_y || acq_freq_reload
      || acq_ev_lock_gain || acq_ev_lock_loss;

  // Outputs change only in the cycle after a release
  a_change_after_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && (acq_state != $past(acq_state) || any_pulse) |-> $past(pil_ev_valid));
  a_locked_output :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_locked == (acq_state == ST_LOCKED));

  // Legal transitions only
  a_cma_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_CMA |-> acq_state inside {ST_CMA, ST_LANE});
  a_lane_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LANE |-> acq_state inside {ST_LANE, ST_SYNC, ST_CMA});
  a_lane_to_sync :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LANE && acq_state == ST_SYNC |-> $past(pil_ev_lane_ok));
  a_sync_to_locked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) != ST_LOCKED && acq_state == ST_LOCKED
    |-> $past(acq_state) == ST_SYNC && $past(pil_ev_sync_ok));
  a_locked_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) && $past(acq_state) == ST_LOCKED |-> acq_state inside {ST_LOCKED, ST_CMA});

  // Lock events match the state changes
  a_lock_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $past(rst_n) |-> acq_ev_lock_gain == (acq_state == ST_LOCKED && $past(acq_state) != ST_LOCKED)
    && acq_ev_lock_loss == (acq_state != ST_LOCKED && $past(acq_state) == ST_LOCKED));

  // Re-initializations: one kind at a time, each back to CMA
  a_reinit_select_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    $onehot0(
      {reinit_all_next, reinit_y_next}
  ));
  a_reinit_to_cma :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    (acq_reinit_all || acq_reinit_y) |-> acq_state == ST_CMA);
  a_reinit_y_from_singular :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_reinit_y |-> $past(pil_ev_singular) && $past(acq_state) == ST_SYNC);
  a_restart_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_restart |-> acq_reinit_all && acq_freq_reload);
  a_reload_with_reinit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_freq_reload == acq_reinit_all);

  // The output copy of the lock state is the state of OUT_DELAY cycles before, and 0 until then
  int out_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_cycles <= 0;
    else if (out_cycles < OUT_DELAY) out_cycles <= out_cycles + 1;
  end

  a_out_locked_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_out_locked == (out_cycles >= OUT_DELAY && $past(acq_locked, OUT_DELAY)));

  c_lock_gain :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_ev_lock_gain);
  c_lock_loss :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_ev_lock_loss);
  c_reinit_all :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    acq_reinit_all && !acq_restart);

endmodule

bind imt_crx_acq imt_crx_acq_checker u_crx_acq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pil_ev_valid    (pil_ev_valid),
    .pil_ev_lane_ok  (pil_ev_lane_ok),
    .pil_ev_sync_ok  (pil_ev_sync_ok),
    .pil_ev_singular (pil_ev_singular),
    .reinit_all_next (reinit_all_next),
    .reinit_y_next   (reinit_y_next),
    .acq_state       (acq_state),
    .acq_locked      (acq_locked),
    .acq_out_locked  (acq_out_locked),
    .acq_restart     (acq_restart),
    .acq_reinit_all  (acq_reinit_all),
    .acq_reinit_y    (acq_reinit_y),
    .acq_freq_reload (acq_freq_reload),
    .acq_ev_lock_gain(acq_ev_lock_gain),
    .acq_ev_lock_loss(acq_ev_lock_loss)
);
