// Formal properties in simulation

module imt_rel_props_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cnd_eob,
    input logic       rel_start,
    input logic       rel_oslot,
    input logic [3:0] rel_active,
    input logic [1:0] rel_next
);

  `include "imt_params.vh"

  localparam int REL_DELAY = IMT_L_REL - IMT_OUT_REL_LAT - IMT_FRM_DELAY - IMT_COND_DELAY;
  localparam int BLK_MIN_GAP = 102;

  logic eob_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eob_parity <= 1'b0;
    end else if (cnd_eob) begin
      eob_parity <= ~eob_parity;
    end
  end

  // Assumed by the proof
  a_eob_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) cnd_eob |=> !cnd_eob [* BLK_MIN_GAP - 1]);

  // Release properties
  a_rel_at_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   cnd_eob |-> ##REL_DELAY rel_start && rel_oslot == $past(eob_parity, REL_DELAY));

  a_rel_from_eob :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_start |-> $past(cnd_eob, REL_DELAY));

  a_rel_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_start |=> !rel_start [* BLK_MIN_GAP - 1]);

  a_rel_timer_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) cnd_eob |-> !rel_active[rel_next]);

endmodule

module imt_ctl_props_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       siso_in_valid,
    input logic       siso_in_ctx,
    input logic [3:0] siso_in_group,
    input logic [2:0] siso_in_pass,
    input logic       ro_start,
    input logic       ro_ctx,
    input logic       ro_oslot,
    input logic [4:0] ld_free_ctx0,
    input logic [4:0] ld_free_ctx1,
    input logic       ld_done,
    input logic       ld_done_ctx
);

  localparam int RO_DELAY = 190;
  localparam int WAIT_MAX = 96;
  localparam logic [4:0] FREE_ALL = 5'd16;
  localparam logic [2:0] PASS_NONE = 3'd0;
  localparam logic [2:0] PASS_ENDED = 3'd7;

  wire       slot_head = siso_in_group == 4'd0;
  wire       issue_head = siso_in_valid && slot_head;
  wire       admit_seen = issue_head && siso_in_pass == 3'd1;
  wire [1:0] c_free_now = {ld_free_ctx1 == FREE_ALL, ld_free_ctx0 == FREE_ALL};

  // Track loads, passes and readouts per context
  logic       load_ctx;
  logic [1:0] c_free_seen;
  logic [1:0] load_wait;
  logic [2:0] pass_seen[2];
  logic       ro_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ctx    <= 1'b0;
      c_free_seen <= 2'b11;
      load_wait   <= 2'b00;
      pass_seen   <= '{PASS_NONE, PASS_NONE};
      ro_parity   <= 1'b0;
    end else begin
      c_free_seen <= c_free_seen | c_free_now;
      for (int x = 0; x < 2; x++) begin
        if (slot_head && siso_in_ctx == x[0] && !siso_in_valid && pass_seen[x] != PASS_NONE) begin
          pass_seen[x] <= PASS_ENDED;
        end
      end
      if (issue_head) pass_seen[siso_in_ctx] <= siso_in_pass;
      if (admit_seen) load_wait[siso_in_ctx] <= 1'b0;
      if (ro_start) begin
        pass_seen[ro_ctx] <= PASS_NONE;
        ro_parity         <= ~ro_parity;
      end
      if (ld_done) begin
        load_ctx                 <= ~load_ctx;
        c_free_seen[ld_done_ctx] <= 1'b0;
        load_wait[ld_done_ctx]   <= 1'b1;
      end
    end
  end

  // Assumed by the proof
  a_load_alternates :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ld_done |-> ld_done_ctx == load_ctx);

  a_load_into_free_c :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ld_done |-> c_free_seen[ld_done_ctx] || c_free_now[ld_done_ctx]);

  // Slot ownership, against the previous cycle
  logic       past_run;
  logic [3:0] group_q;
  logic       valid_q;
  logic       ctx_q;
  logic [2:0] pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_run <= 1'b0;
    end else begin
      past_run <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    group_q <= siso_in_group;
    valid_q <= siso_in_valid;
    ctx_q   <= siso_in_ctx;
    pass_q  <= siso_in_pass;
  end

  a_slot_group_steps :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) past_run |-> siso_in_group == group_q + 4'd1);

  a_slot_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   past_run && !slot_head |-> siso_in_valid == valid_q && siso_in_ctx == ctx_q
                   && (!siso_in_valid || siso_in_pass == pass_q));

  a_slot_alternates :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) past_run && slot_head |-> siso_in_ctx != ctx_q);

  // Admission and pass order
  a_pass1_after_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) admit_seen |-> load_wait[siso_in_ctx]);

  a_pass1_after_readout :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) admit_seen |-> pass_seen[siso_in_ctx] == PASS_NONE);

  a_pass_in_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   issue_head && siso_in_pass != 3'd1 |-> pass_seen[siso_in_ctx] != PASS_NONE
                   && pass_seen[siso_in_ctx] != PASS_ENDED && siso_in_pass == pass_seen[siso_in_ctx] + 3'd1);

  // Readout and progress
  a_readout_at_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   admit_seen |-> ##RO_DELAY ro_start && ro_ctx == $past(siso_in_ctx, RO_DELAY));

  a_readout_from_block :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ro_start |-> $past(admit_seen, RO_DELAY) && $past(siso_in_ctx, RO_DELAY) == ro_ctx);

  a_readout_slot_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ro_start |-> ro_oslot == ro_parity);

  a_load_admitted_0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ld_done && !ld_done_ctx |-> ##[1:WAIT_MAX] admit_seen && !siso_in_ctx);

  a_load_admitted_1 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ld_done && ld_done_ctx |-> ##[1:WAIT_MAX] admit_seen && siso_in_ctx);

endmodule

module imt_tx_props_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_out_valid,
    input logic [  1:0] enc_push_rows,
    input logic [127:0] enc_push_a,
    input logic [127:0] enc_push_b,
    input logic [  1:0] gb_pop_rows,
    input logic [127:0] fifo_rd_a,
    input logic [127:0] fifo_rd_b,
    input logic [  3:0] fifo_wr_q,
    input logic [  3:0] fifo_rd_q,
    input logic [  3:0] tx_credit_q
);

  localparam int FIFO_ROWS = 12;

  // Model the row FIFO as a queue
  logic [127:0] rows[$];
  int           level;
  logic         data_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows.delete();
      level   <= 0;
      data_ok <= 1'b1;
    end else begin
      data_ok <= 1'b1;
      if (gb_pop_rows != 2'd0 && rows.size() > 0) begin
        if (rows.pop_front() !== fifo_rd_a) data_ok <= 1'b0;
      end
      if (gb_pop_rows == 2'd2 && rows.size() > 0) begin
        if (rows.pop_front() !== fifo_rd_b) data_ok <= 1'b0;
      end
      if (enc_push_rows != 2'd0) rows.push_back(enc_push_a);
      if (enc_push_rows == 2'd2) rows.push_back(enc_push_b);
      level <= level + int'(enc_push_rows) - int'(gb_pop_rows);
    end
  end

  wire [4:0] ptr_span = (fifo_wr_q >= fifo_rd_q) ? 5'(fifo_wr_q - fifo_rd_q)
                                                 : 5'(fifo_wr_q + FIFO_ROWS - fifo_rd_q);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) int'(gb_pop_rows) <= level);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   level + int'(enc_push_rows) - int'(gb_pop_rows) <= FIFO_ROWS);

  a_fifo_pointers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   int'(ptr_span) == level || (ptr_span == 5'd0 && level == FIFO_ROWS));

  a_fifo_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) data_ok);

  a_line_no_gap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) tx_out_valid |=> tx_out_valid);

  a_credit_covers_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   int'(tx_credit_q) <= FIFO_ROWS && level <= int'(tx_credit_q));

endmodule

module imt_regs_props_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic [323:0] cfg_all,
    input logic         cfg_framer_write,
    input logic [  5:0] irq_status_q,
    input logic [  5:0] irq_mask_q,
    input logic [  5:0] irq_set,
    input logic [ 31:0] snap_0
);

  wire [9:0] word = paddr[11:2];
  wire read_only = word == 10'h000 || word == 10'h006 || (word >= 10'h010 && word < 10'h01B);
  wire writable = (word >= 10'h001 && word <= 10'h005) || (word >= 10'h007 && word <= 10'h009)
      || (word >= 10'h040 && word < 10'h050) || (word >= 10'h050 && word < 10'h055)
      || (word >= 10'h058 && word < 10'h05D);
  wire access = rst_n && psel && penable;
  wire no_effect_write = access && pwrite && !writable;
  wire clear_write = access && pwrite && word == 10'h007;

  // Assumed by the proof
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   psel && penable |-> $past(psel && !penable) && $stable(paddr) && $stable(pwrite));

  // Responses
  a_ready_in_access : assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pready == access);

  a_error_with_ready : assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) pslverr |-> pready);

  a_rdata_idle : assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) !access |-> prdata == 32'd0);

  a_error_decode :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) access |-> pslverr == (!(read_only || writable) || (pwrite && read_only)));

  a_rdata_unmapped :
  assert property (@(posedge clk) disable iff (imt_chk_pkg::startup_hold) access && !pwrite && !(read_only || writable) |-> prdata == 32'd0);

  // A rejected write changes nothing
  a_rejected_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   no_effect_write |=> $stable(cfg_all) && !cfg_framer_write && $stable(irq_mask_q)
                   && $stable(snap_0) && ((irq_status_q & $past(irq_status_q)) == $past(irq_status_q)));

  // An event wins over a clear of its own bit
  a_event_wins :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ##1 (irq_status_q & $past(irq_set)) == $past(irq_set));

  a_clear_alone :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ##1 $past(clear_write) |-> (irq_status_q & $past(pwdata[5:0] & ~irq_set)) == 6'd0);

  a_status_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
                   ##1 !$past(clear_write) |-> (irq_status_q & ~$past(irq_set)) == ($past(irq_status_q) & ~$past(irq_set)));

endmodule

bind imt_iter_rel imt_rel_props_checker u_rel_props_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .cnd_eob   (cnd_eob),
    .rel_start (rel_start),
    .rel_oslot (rel_oslot),
    .rel_active(rel_active),
    .rel_next  (rel_next)
);

bind imt_iter_ctl imt_ctl_props_checker u_ctl_props_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .siso_in_valid(siso_in_valid),
    .siso_in_ctx  (siso_in_ctx),
    .siso_in_group(siso_in_group),
    .siso_in_pass (siso_in_pass),
    .ro_start     (ro_start),
    .ro_ctx       (ro_ctx),
    .ro_oslot     (ro_oslot),
    .ld_free_ctx0 (ld_free_ctx0),
    .ld_free_ctx1 (ld_free_ctx1),
    .ld_done      (ld_done),
    .ld_done_ctx  (ld_done_ctx)
);

bind imt_tx imt_tx_props_checker u_tx_props_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_out_valid (tx_out_valid),
    .enc_push_rows(enc_push_rows),
    .enc_push_a   (enc_push_a),
    .enc_push_b   (enc_push_b),
    .gb_pop_rows  (gb_pop_rows),
    .fifo_rd_a    (fifo_rd_a),
    .fifo_rd_b    (fifo_rd_b),
    .fifo_wr_q    (fifo_wr_q),
    .fifo_rd_q    (fifo_rd_q),
    .tx_credit_q  (tx_credit_q)
);

bind imt_regs imt_regs_props_checker u_regs_props_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .cfg_all         ({
      cfg_early_term,
      cfg_align,
      cfg_threshold,
      cfg_lock_count,
      cfg_unlock_count,
      cfg_fail_limit,
      cfg_fail_dist,
      cfg_gain,
      cfg_floor,
      cfg_erase_limit,
      cfg_mean_table,
      cfg_alpha,
      cfg_beta
    }),
    .cfg_framer_write(cfg_framer_write),
    .irq_status_q    (irq_status_q),
    .irq_mask_q      (irq_mask_q),
    .irq_set         (irq_set),
    .snap_0          (g_count[0].snap_q)
);
