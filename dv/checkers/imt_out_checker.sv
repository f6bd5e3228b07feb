// Output unit assertions

module imt_out_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         ro_start,
    input logic         ro_oslot,
    input logic         ro_rd_en,
    input logic         rel_start,
    input logic         rel_oslot,
    input logic         obuf_wr_en,
    input logic         obuf_wr_slot,
    input logic         obuf_rd_en,
    input logic         obuf_rd_slot,
    input logic         rx_out_valid,
    input logic [159:0] rx_out_data,
    input logic         rx_out_sob,
    input logic         rx_out_eob,
    input logic [ 31:0] rx_out_status,
    input logic         fb_valid,
    input logic         ev_blk_out,
    input logic         chk_v_s4,
    input logic         chk_last_s4,
    input logic         chk_slot_q,
    input logic         rel_busy_q,
    input logic         rel_slot_q,
    input logic         rel_last_s0,
    input logic [  2:0] rel_phase_q,
    input logic         rel_v_s2,
    input logic [  2:0] rel_phase_s2
);

  localparam int BURST_MID = 88;
  localparam int READOUT_PAIRS = 64;

  // Track readouts in progress and slots whose status is final
  logic       readout_busy;
  logic [1:0] slot_ready;
  logic       valid_d;
  wire        status_write = chk_v_s4 && chk_last_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_busy <= 1'b0;
      slot_ready   <= 2'b00;
      valid_d      <= 1'b0;
    end else begin
      valid_d <= rx_out_valid;
      if (ro_start) begin
        readout_busy <= 1'b1;
      end else if (status_write) begin
        readout_busy <= 1'b0;
      end
      if (status_write) begin
        slot_ready[chk_slot_q] <= 1'b1;
      end
      if (ro_start) begin
        slot_ready[ro_oslot] <= 1'b0;
      end
    end
  end

  // Readout
  a_ro_start_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ro_start |-> !readout_busy);

  a_ro_rd_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ro_start |=> ro_rd_en [* READOUT_PAIRS] ##1 !ro_rd_en);

  // Output buffer
  a_obuf_slot_rw :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(obuf_wr_en && obuf_rd_en && obuf_wr_slot == obuf_rd_slot));

  a_obuf_wr_released :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      obuf_wr_en && rel_busy_q && rel_slot_q == obuf_wr_slot |-> rel_last_s0);

  // Release
  a_rel_no_overlap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_start |-> !rel_busy_q || rel_last_s0);

  a_rel_status_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_start |-> slot_ready[rel_oslot]);

  a_rel_phase_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot(rel_phase_q));

  a_rel_mux_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_v_s2 |-> $onehot(rel_phase_s2));

  // Bursts of 90 words
  a_burst :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      rx_out_sob |-> rx_out_valid && !rx_out_eob
      ##1 (rx_out_valid && !rx_out_sob && !rx_out_eob) [* BURST_MID]
      ##1 (rx_out_valid && rx_out_eob && !rx_out_sob));

  a_burst_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rx_out_valid && !valid_d |-> rx_out_sob);

  a_burst_after_eob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rx_out_eob |=> !rx_out_valid || rx_out_sob);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !rx_out_valid |-> rx_out_data == '0 && !rx_out_sob && !rx_out_eob
      && rx_out_status == '0);

  a_status_with_eob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rx_out_status != '0 |-> rx_out_eob);

  a_fb_with_sob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) fb_valid == rx_out_sob);

  a_event_with_eob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ev_blk_out == rx_out_eob);

endmodule

bind imt_out imt_out_checker u_out_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ro_start     (ro_start),
    .ro_oslot     (ro_oslot),
    .ro_rd_en     (ro_rd_en),
    .rel_start    (rel_start),
    .rel_oslot    (rel_oslot),
    .obuf_wr_en   (obuf_wr_en),
    .obuf_wr_slot (obuf_wr_slot),
    .obuf_rd_en   (obuf_rd_en),
    .obuf_rd_slot (obuf_rd_slot),
    .rx_out_valid (rx_out_valid),
    .rx_out_data  (rx_out_data),
    .rx_out_sob   (rx_out_sob),
    .rx_out_eob   (rx_out_eob),
    .rx_out_status(rx_out_status),
    .fb_valid     (fb_valid),
    .ev_blk_out   (ev_blk_out),
    .chk_v_s4     (chk_v_s4),
    .chk_last_s4  (chk_last_s4),
    .chk_slot_q   (chk_slot_q),
    .rel_busy_q   (rel_busy_q),
    .rel_slot_q   (rel_slot_q),
    .rel_last_s0  (rel_last_s0),
    .rel_phase_q  (rel_phase_q),
    .rel_v_s2     (rel_v_s2),
    .rel_phase_s2 (rel_phase_s2)
);
