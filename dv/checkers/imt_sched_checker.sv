// Schedule and storage assertions

module imt_sched_checker #(
    parameter int TA_MIN     = 17,
    parameter int TA_MAX     = 48,
    parameter int OUT_WR_LAT = 1
) (
    input logic clk,
    input logic rst_n,

    input logic frm_sob,
    input logic cnd_eob,

    input logic       siso_in_valid,
    input logic       siso_in_ctx,
    input logic       siso_in_col,
    input logic [3:0] siso_in_group,
    input logic [2:0] siso_in_pass,
    input logic       siso_out_valid,
    input logic       siso_out_ctx,
    input logic [3:0] siso_out_group,
    input logic [2:0] siso_out_pass,

    input logic        ibuf_wr,
    input logic        ibuf_rd,
    input logic        ld_wr_en,
    input logic        ld_wr_ctx,
    input logic [ 4:0] ld_wr_word,
    input logic        ld_done,
    input logic        ld_done_ctx,
    input logic [63:0] rd_entry,
    input logic [63:0] wr_entry,
    input logic        ctl_admit,
    input logic        ctl_step,

    input logic       ro_start,
    input logic       ro_ctx,
    input logic       ro_oslot,
    input logic       ro_rd_en,
    input logic       ro_rd_ctx,
    input logic [5:0] ro_rd_pair,
    input logic       rel_start,
    input logic       rel_oslot,
    input logic       obuf_wr_en,
    input logic       obuf_wr_slot,
    input logic       obuf_rd_en,
    input logic       obuf_rd_slot
);

  `include "imt_params.vh"

  localparam int A_TO_EOB = IMT_FRM_DELAY + IMT_COND_DELAY;
  localparam int RO_OFFSET = IMT_DECODE_CYCLES - 2;
  localparam int STREAM_END = IMT_OUT_REL_LAT + IMT_PAYLOAD_WORDS - 1;
  localparam int OBUF_WORDS = 60;
  // Last output-buffer write of a block, counted from its T
  localparam int LAST_WRITE = IMT_DECODE_CYCLES + OBUF_WORDS - 1 + OUT_WR_LAT;
  // The slot is written before the release cycle, with T - A at its largest
  localparam int L_LOWER = TA_MAX + LAST_WRITE + IMT_OUT_REL_LAT + 1;
  // Word 89 leaves before block b + 2 writes the slot, at 204 cycles and T - A at its smallest
  localparam int L_UPPER    = 2 * IMT_BLK_MIN_GAP + TA_MIN + IMT_DECODE_CYCLES + OUT_WR_LAT - STREAM_END + IMT_OUT_REL_LAT - 1;

  int unsigned cycle;
  logic        run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      run_q <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      run_q <= 1'b1;
    end
  end

  // L_REL lies between its two bounds
  initial begin
    assert (IMT_L_REL >= L_LOWER && IMT_L_REL <= L_UPPER)
    else $error("sched: L_REL %0d outside %0d..%0d", IMT_L_REL, L_LOWER, L_UPPER);
  end

  // Framed blocks are at least 102 cycles apart
  property p_gap(logic ev);
    @(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ev |=> !ev [* IMT_BLK_MIN_GAP - 1];
  endproperty

  a_sob_gap :
  assert property (p_gap(frm_sob))
  else $error("sched: block starts closer than 102 cycles");
  a_eob_gap :
  assert property (p_gap(cnd_eob))
  else $error("sched: block ends closer than 102 cycles");

  // A slot is owned by one context or idle, and holds for 16 cycles
  a_slot_group :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) run_q |=> siso_in_group == 4'($past(
      siso_in_group
  ) + 1))
  else $error("sched: slot group skipped");
  a_slot_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_in_group != 4'd15 |=> $stable(
      siso_in_ctx
  ) && $stable(
      siso_in_valid
  ) && $stable(
      siso_in_pass
  ))
  else $error("sched: slot owner changed inside a slot");
  a_slot_swap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_group == 4'd15 |=> siso_in_ctx != $past(
      siso_in_ctx
  ))
  else $error("sched: slots do not alternate");
  a_slot_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0(
      {siso_in_valid && !siso_in_ctx, siso_in_valid && siso_in_ctx}
  ))
  else $error("sched: slot owned twice");
  a_ctl_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0({ctl_admit, ctl_step}))
  else $error("sched: admission and pass step in one slot");
  a_col_orient :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid |-> siso_in_col == !siso_in_pass[0])
  else $error("sched: orientation does not match the pass");

  // Passes of a context run in consecutive slots of that context
  logic [2:0] last_pass [2];
  logic       last_issue[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pass  <= '{3'd0, 3'd0};
      last_issue <= '{1'b0, 1'b0};
    end else if (siso_in_group == 4'd0) begin
      last_pass[siso_in_ctx]  <= siso_in_pass;
      last_issue[siso_in_ctx] <= siso_in_valid;
    end
  end

  a_pass_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid && siso_in_group == 4'd0 && siso_in_pass != 3'd1 |->
      last_issue[siso_in_ctx] && last_pass[siso_in_ctx] == siso_in_pass - 3'd1)
  else
    $error("sched: pass %0d of context %0d not after its previous pass", siso_in_pass, siso_in_ctx);

  // Input-buffer port and output-buffer slots take one access per cycle
  a_ibuf_port :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) $onehot0({ibuf_wr, ibuf_rd}))
  else $error("sched: input buffer read and written in one cycle");
  a_obuf_port :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(obuf_wr_en && obuf_rd_en && obuf_wr_slot == obuf_rd_slot))
  else $error("sched: output-buffer slot read and written in one cycle");

  // Bank entries of a group cover every tile once
  function automatic logic [15:0] entry_cover(logic [63:0] entries);
    logic [15:0] tiles;
    tiles = '0;
    for (int k = 0; k < 16; k++) tiles |= 16'd1 << entries[k*4+:4];
    return tiles;
  endfunction

  a_rd_skew :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) siso_in_valid && siso_in_col |-> entry_cover(
      rd_entry
  ) == 16'hFFFF)
  else $error("sched: column read misses a tile");
  a_rd_row :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid && !siso_in_col |-> entry_cover(
      rd_entry
  ) == (16'd1 << siso_in_group))
  else $error("sched: row read spreads over tiles");
  a_wr_skew :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_out_valid && !siso_out_pass[0] |-> entry_cover(
      wr_entry
  ) == 16'hFFFF)
  else $error("sched: column write misses a tile");
  a_wr_row :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_out_valid && siso_out_pass[0] |-> entry_cover(
      wr_entry
  ) == (16'd1 << siso_out_group))
  else $error("sched: row write spreads over tiles");

  // Rows of C written by the load since the context's last admission
  logic [15:0] loaded_half[2] [2];
  logic        load_seen  [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_half <= '{'{16'd0, 16'd0}, '{16'd0, 16'd0}};
      load_seen   <= '{1'b0, 1'b0};
    end else begin
      if (ld_wr_en) loaded_half[ld_wr_ctx][ld_wr_word[0]][ld_wr_word[4:1]] <= 1'b1;
      if (ld_done) load_seen[ld_done_ctx] <= 1'b1;
      if (siso_in_valid && siso_in_pass == 3'd1 && siso_in_group == 4'd15) begin
        loaded_half[siso_in_ctx] <= '{16'd0, 16'd0};
        load_seen[siso_in_ctx]   <= 1'b0;
      end
    end
  end

  // A load write never reaches rows that the departing block still reads
  wire [15:0] loaded_rows_rd = loaded_half[siso_in_ctx][0] | loaded_half[siso_in_ctx][1];

  a_load_rows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid && siso_in_pass inside {3'd2, 3'd3, 3'd4, 3'd5} |->
      (siso_in_col ? loaded_rows_rd == 16'd0 : !loaded_rows_rd[siso_in_group]))
  else
    $error(
        "sched: pass %0d of context %0d reads rows the load overwrote", siso_in_pass, siso_in_ctx
    );

  // Pass 1 never starts before its load finishes
  a_load_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_in_valid && siso_in_pass == 3'd1 && siso_in_group == 4'd0 |->
      load_seen[siso_in_ctx] && loaded_half[siso_in_ctx][0] == 16'hFFFF && loaded_half[siso_in_ctx][1] == 16'hFFFF)
  else $error("sched: pass 1 of context %0d before its load finished", siso_in_ctx);

  // Readout of block b ends before block b + 2 writes dec. Pair 0 reflects the writes of
  // its own request cycle, so the guarded window opens one cycle after that request.
  logic       ro_armed [2];
  logic       ro_active[2];
  logic [5:0] ro_next  [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_armed  <= '{1'b0, 1'b0};
      ro_active <= '{1'b0, 1'b0};
      ro_next   <= '{6'd0, 6'd0};
    end else begin
      if (ro_start) begin
        ro_armed[ro_ctx] <= 1'b1;
        ro_next[ro_ctx]  <= 6'd0;
      end
      if (ro_rd_en) begin
        ro_next[ro_rd_ctx] <= ro_rd_pair + 6'd1;
        if (ro_rd_pair == 6'd0) ro_active[ro_rd_ctx] <= 1'b1;
        if (ro_rd_pair == 6'd63) begin
          ro_armed[ro_rd_ctx]  <= 1'b0;
          ro_active[ro_rd_ctx] <= 1'b0;
        end
      end
    end
  end

  a_ro_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ro_rd_en |-> ro_armed[ro_rd_ctx] && ro_rd_pair == ro_next[ro_rd_ctx])
  else $error("sched: readout request out of order");
  a_ro_dec :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      siso_out_valid && siso_out_pass >= 3'd3 |-> !ro_active[siso_out_ctx])
  else $error("sched: dec of context %0d written during its readout", siso_out_ctx);
  a_ro_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) ro_start |-> ro_oslot == ro_ctx)
  else $error("sched: readout slot differs from its context");

  // Each block's T - A, matched in block order
  int unsigned eob_time    [$];
  int          ta_seen_min;
  int          ta_seen_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eob_time.delete();
      ta_seen_min <= 1 << 30;
      ta_seen_max <= -1;
    end else begin
      if (cnd_eob) eob_time.push_back(cycle);
      if (siso_in_valid && siso_in_pass == 3'd1 && siso_in_group == 4'd0) begin
        int ta;
        if (eob_time.size() == 0) begin
          $error("sched: pass 1 without a block end");
        end else begin
          ta = int'(cycle) - (int'(eob_time.pop_front()) - A_TO_EOB);
          if (ta < ta_seen_min) ta_seen_min <= ta;
          if (ta > ta_seen_max) ta_seen_max <= ta;
          a_ta_range :
          assert (ta >= TA_MIN && ta <= TA_MAX)
          else $error("sched: T - A = %0d outside %0d..%0d", ta, TA_MIN, TA_MAX);
        end
      end
    end
  end

  // Output-buffer slot use around each release
  int unsigned rel_time   [2];
  logic        rel_seen   [2];
  int          obuf_writes[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_seen    <= '{1'b0, 1'b0};
      obuf_writes <= '{0, 0};
    end else begin
      if (obuf_wr_en) obuf_writes[obuf_wr_slot] <= obuf_writes[obuf_wr_slot] + 1;
      if (rel_start) begin
        rel_time[rel_oslot]    <= cycle;
        rel_seen[rel_oslot]    <= 1'b1;
        obuf_writes[rel_oslot] <= 0;
      end
    end
  end

  wire wr_in_stream = obuf_wr_en && rel_seen[obuf_wr_slot] &&
                      (cycle - rel_time[obuf_wr_slot] <= STREAM_END);

  a_obuf_reuse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) !wr_in_stream)
  else $error("sched: output-buffer slot %0d rewritten while it streams", obuf_wr_slot);
  a_obuf_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      rel_start |-> obuf_writes[rel_oslot] == OBUF_WORDS && !(obuf_wr_en && obuf_wr_slot == rel_oslot))
  else $error("sched: output-buffer slot %0d released before it was written", rel_oslot);

  // Releases are in order and never overlap
  a_rel_gap :
  assert property (p_gap(rel_start))
  else $error("sched: releases closer than 102 cycles");
  logic rel_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_last <= 1'b1;
    end else if (rel_start) begin
      rel_last <= rel_oslot;
    end
  end

  a_rel_alternate :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) rel_start |-> rel_oslot == !rel_last)
  else $error("sched: release slots out of order");

  final begin
    if (ta_seen_max >= 0)
      $display(
          "sched: T - A seen %0d..%0d, bounds give L_REL %0d..%0d",
          ta_seen_min,
          ta_seen_max,
          L_LOWER,
          L_UPPER
      );
  end

endmodule
