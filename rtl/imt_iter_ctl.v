// Iteration controller

module imt_iter_ctl (
    input wire clk,
    input wire rst_n,

    input wire       frm_sob,
    input wire       cnd_eob,
    input wire       cnd_blk_low_conf,
    input wire [4:0] cnd_blk_clip,
    input wire [4:0] cnd_blk_scale,
    input wire       cnd_blk_lock_lost,
    input wire       cnd_blk_marker_miss,
    input wire [2:0] cnd_blk_epoch,

    input wire        cfg_early_term,
    input wire [63:0] cfg_align,
    input wire [ 6:0] cfg_fail_dist,
    input wire [24:0] cfg_alpha,
    input wire [24:0] cfg_beta,

    output reg           siso_in_valid,
    output reg           siso_in_ctx,
    output reg           siso_in_col,
    output reg  [   3:0] siso_in_group,
    output reg  [   2:0] siso_in_pass,
    output reg  [   4:0] siso_in_alpha,
    output reg  [   4:0] siso_in_beta,
    output reg  [   4:0] siso_in_clip,
    input  wire          siso_out_valid,
    input  wire          siso_out_ctx,
    input  wire          siso_out_col,
    input  wire [   3:0] siso_out_group,
    input  wire [   2:0] siso_out_pass,
    input  wire [1023:0] siso_out_dec,

    output reg         ro_start,
    output reg         ro_ctx,
    output reg         ro_oslot,
    output reg  [ 2:0] ro_passes,
    output reg  [63:0] ro_align,
    output reg  [ 6:0] ro_fail_dist,
    output reg         ro_lock_lost,
    output reg         ro_marker_miss,
    output reg         ro_low_conf,
    output reg  [ 2:0] ro_epoch,
    output reg  [ 7:0] ro_seq,
    output wire        rel_start,
    output wire        rel_oslot,

    output wire       wb_rd_ctx,
    output wire       wb_rd_col,
    output wire [3:0] wb_rd_group,
    output reg        wb_rd_c_as_r,
    output reg  [4:0] ld_free_ctx0,
    output reg  [4:0] ld_free_ctx1,
    input  wire       ld_done,
    input  wire       ld_done_ctx
);

  `include "imt_params.vh"

  localparam integer RECORDS = 4;
  localparam integer PW = IMT_PARAM_W;
  localparam integer TABLE_W = IMT_TABLE_PASSES * PW;
  localparam [2:0] PASS_FIRST = 3'd1;
  localparam [2:0] PASS_FIRST_ET = 3'd3;
  localparam [2:0] PASS_LAST_C = 3'd5;
  localparam [2:0] PASS_LAST = 3'd6;
  localparam [3:0] GROUP_LAST = 4'd15;
  localparam [3:0] GROUP_RO = 4'd14;
  localparam [4:0] FREE_ALL = 5'd16;
  localparam [9:0] BETA_ROUND = 10'd8;
  localparam [5:0] BETA_MAX = 6'd31;

  integer               i;
  integer               m;

  // Block records, written at the block start and at the block end
  reg                   rec_et       [0:RECORDS-1];
  reg     [       63:0] rec_align    [0:RECORDS-1];
  reg     [        6:0] rec_fail_dist[0:RECORDS-1];
  reg     [TABLE_W-1:0] rec_alpha    [0:RECORDS-1];
  reg     [TABLE_W-1:0] rec_beta     [0:RECORDS-1];
  reg     [TABLE_W-1:0] rec_beta_eff [0:RECORDS-1];
  reg     [     PW-1:0] rec_clip     [0:RECORDS-1];
  reg                   rec_low_conf [0:RECORDS-1];
  reg                   rec_lock_lost[0:RECORDS-1];
  reg                   rec_miss     [0:RECORDS-1];
  reg     [        2:0] rec_epoch    [0:RECORDS-1];

  reg     [        1:0] sob_cnt;
  reg     [        1:0] eob_cnt;
  reg     [        1:0] ld_cnt;
  reg     [        7:0] ro_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sob_cnt <= 2'd0;
      eob_cnt <= 2'd0;
      ld_cnt  <= 2'd0;
    end else begin
      if (frm_sob) begin
        sob_cnt <= sob_cnt + 2'd1;
      end
      if (cnd_eob) begin
        eob_cnt <= eob_cnt + 2'd1;
      end
      if (ld_done) begin
        ld_cnt <= ld_cnt + 2'd1;
      end
    end
  end

  // Scale each pass beta by the block's beta scale
  reg [TABLE_W-1:0] beta_scaled;
  reg [        9:0] beta_product;
  // The four fraction bits of the sum are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  reg [        9:0] beta_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    beta_scaled = {TABLE_W{1'b0}};
    for (m = 0; m < IMT_TABLE_PASSES; m = m + 1) begin
      beta_product = rec_beta[eob_cnt][m*PW+:PW] * cnd_blk_scale;
      beta_sum = beta_product + BETA_ROUND;
      beta_scaled[m*PW+:PW] = (beta_sum[9:4] > BETA_MAX) ? BETA_MAX[PW-1:0] : beta_sum[8:4];
    end
  end

  always @(posedge clk) begin
    if (frm_sob) begin
      rec_et[sob_cnt]    <= cfg_early_term;
      rec_align[sob_cnt] <= cfg_align;
      rec_fail_dist[sob_cnt] <= cfg_fail_dist;
      rec_alpha[sob_cnt] <= cfg_alpha;
      rec_beta[sob_cnt]  <= cfg_beta;
    end
    if (cnd_eob) begin
      rec_beta_eff[eob_cnt]  <= beta_scaled;
      rec_clip[eob_cnt]      <= cnd_blk_clip;
      rec_low_conf[eob_cnt]  <= cnd_blk_low_conf;
      rec_lock_lost[eob_cnt] <= cnd_blk_lock_lost;
      rec_miss[eob_cnt]      <= cnd_blk_marker_miss;
      rec_epoch[eob_cnt]     <= cnd_blk_epoch;
    end
  end

  // Slot grid, the next cycle's slot owner and group
  reg  [4:0] slot_cnt;
  wire [4:0] slot_next = slot_cnt + 5'd1;
  wire       next_ctx = slot_next[4];
  wire [3:0] next_group = slot_next[3:0];
  wire       slot_start = (next_group == 4'd0);
  wire       ro_point = (next_group == GROUP_RO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cnt <= 5'd0;
    end else begin
      slot_cnt <= slot_next;
    end
  end

  // Context state
  reg  [1:0] ctx_busy;
  reg  [1:0] ctx_pend;
  reg  [1:0] ctx_term;
  reg  [1:0] ctx_c_free;
  reg  [2:0] ctx_pass                      [0:1];
  reg  [2:0] ctx_run                       [0:1];
  reg  [1:0] ctx_blk                       [0:1];
  reg  [1:0] ctx_pend_blk                  [0:1];

  // The pass tag gives the orientation, so the column tag is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire       unused_out_col = siso_out_col;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cross syndromes of the decisions
  wire       term_zero;

  imt_iter_term u_term (
      .clk           (clk),
      .siso_out_valid(siso_out_valid),
      .siso_out_group(siso_out_group),
      .siso_out_dec  (siso_out_dec),
      .term_zero     (term_zero)
  );

  // Decide the slot that starts next cycle
  wire own_busy = ctx_busy[next_ctx];
  wire [2:0] own_pass = ctx_pass[next_ctx];
  wire [1:0] own_blk = ctx_blk[next_ctx];
  wire own_ld = ld_done && (ld_done_ctx == next_ctx);
  wire own_pend = ctx_pend[next_ctx] || own_ld;
  wire [1:0] own_new = ctx_pend[next_ctx] ? ctx_pend_blk[next_ctx] : ld_cnt;
  wire       term_check = siso_out_valid && (siso_out_ctx == next_ctx) && (siso_out_group == GROUP_LAST) &&
                          (siso_out_pass >= PASS_FIRST_ET) && (siso_out_pass <= PASS_LAST_C);
  wire term_hit = own_busy && rec_et[own_blk] && term_check && term_zero;
  wire step_pass = slot_start && own_busy && (own_pass != PASS_LAST);
  wire admit = slot_start && !own_busy && own_pend;
  wire step_term = ctx_term[next_ctx] || term_hit;
  wire [2:0] slot_pass = admit ? PASS_FIRST : own_pass + 3'd1;
  wire [1:0] slot_blk = admit ? own_new : own_blk;
  wire slot_issue = admit || (step_pass && !step_term);

  // Readout starts two cycles before the slot after pass 6
  wire ro_ctx_sel = ~next_ctx;
  wire ro_fire = ro_point && ctx_busy[ro_ctx_sel] && (ctx_pass[ro_ctx_sel] == PASS_LAST);
  wire [1:0] ro_blk = ctx_blk[ro_ctx_sel];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy   <= 2'b00;
      ctx_pend   <= 2'b00;
      ctx_term   <= 2'b00;
      ctx_c_free <= 2'b11;
      for (i = 0; i < 2; i = i + 1) begin
        ctx_pass[i]     <= 3'd0;
        ctx_run[i]      <= 3'd0;
        ctx_blk[i]      <= 2'd0;
        ctx_pend_blk[i] <= 2'd0;
      end
    end else begin
      if (ld_done && !(admit && own_ld)) begin
        ctx_pend[ld_done_ctx]     <= 1'b1;
        ctx_pend_blk[ld_done_ctx] <= ld_cnt;
      end
      if (admit) begin
        ctx_busy[next_ctx]   <= 1'b1;
        ctx_pend[next_ctx]   <= 1'b0;
        ctx_term[next_ctx]   <= 1'b0;
        ctx_c_free[next_ctx] <= 1'b0;
        ctx_pass[next_ctx]   <= PASS_FIRST;
        ctx_run[next_ctx]    <= PASS_LAST;
        ctx_blk[next_ctx]    <= own_new;
      end
      if (step_pass) begin
        ctx_pass[next_ctx] <= own_pass + 3'd1;
      end
      if (step_pass && term_hit) begin
        ctx_term[next_ctx]   <= 1'b1;
        ctx_run[next_ctx]    <= own_pass;
        ctx_c_free[next_ctx] <= 1'b1;
      end
      if (siso_in_valid && (siso_in_pass == PASS_LAST_C) && (siso_in_group == GROUP_LAST)) begin
        ctx_c_free[siso_in_ctx] <= 1'b1;
      end
      if (ro_fire) begin
        ctx_busy[ro_ctx_sel] <= 1'b0;
      end
    end
  end

  // Lane controls, held for the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      siso_in_valid <= 1'b0;
      siso_in_ctx   <= 1'b0;
      siso_in_col   <= 1'b0;
      siso_in_group <= 4'd0;
      siso_in_pass  <= 3'd0;
      siso_in_alpha <= {PW{1'b0}};
      siso_in_beta  <= {PW{1'b0}};
      siso_in_clip  <= {PW{1'b0}};
      wb_rd_c_as_r  <= 1'b0;
    end else begin
      siso_in_ctx   <= next_ctx;
      siso_in_group <= next_group;
      if (slot_start) begin
        siso_in_valid <= slot_issue;
        siso_in_pass  <= slot_pass;
        siso_in_col   <= ~slot_pass[0];
        wb_rd_c_as_r  <= (slot_pass == PASS_FIRST);
        siso_in_alpha <= {PW{1'b0}};
        siso_in_beta  <= {PW{1'b0}};
        siso_in_clip  <= slot_issue ? rec_clip[slot_blk] : {PW{1'b0}};
        for (m = 0; m < IMT_TABLE_PASSES; m = m + 1) begin
          if (slot_issue && slot_pass == m[2:0] + 3'd1) begin
            siso_in_alpha <= rec_alpha[slot_blk][m*PW+:PW];
            siso_in_beta  <= rec_beta_eff[slot_blk][m*PW+:PW];
          end
        end
      end
    end
  end

  assign wb_rd_ctx   = siso_in_ctx;
  assign wb_rd_col   = siso_in_col;
  assign wb_rd_group = siso_in_group;

  // Rows of C the load may overwrite, per context
  always @* begin
    ld_free_ctx0 = 5'd0;
    ld_free_ctx1 = 5'd0;
    if (ctx_c_free[0]) begin
      ld_free_ctx0 = FREE_ALL;
    end else if (siso_in_valid && !siso_in_ctx && siso_in_pass == PASS_LAST_C) begin
      ld_free_ctx0 = {1'b0, siso_in_group};
    end
    if (ctx_c_free[1]) begin
      ld_free_ctx1 = FREE_ALL;
    end else if (siso_in_valid && siso_in_ctx && siso_in_pass == PASS_LAST_C) begin
      ld_free_ctx1 = {1'b0, siso_in_group};
    end
    if (ctx_pend[0]) begin
      ld_free_ctx0 = 5'd0;
    end
    if (ctx_pend[1]) begin
      ld_free_ctx1 = 5'd0;
    end
  end

  // Readout trigger with the block's status fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_cnt         <= 8'd0;
      ro_start       <= 1'b0;
      ro_ctx         <= 1'b0;
      ro_oslot       <= 1'b0;
      ro_passes      <= 3'd0;
      ro_align       <= 64'd0;
      ro_fail_dist   <= 7'd0;
      ro_lock_lost   <= 1'b0;
      ro_marker_miss <= 1'b0;
      ro_low_conf    <= 1'b0;
      ro_epoch       <= 3'd0;
      ro_seq         <= 8'd0;
    end else begin
      ro_start <= ro_fire;
      if (ro_fire) begin
        ro_cnt         <= ro_cnt + 8'd1;
        ro_ctx         <= ro_ctx_sel;
        ro_oslot       <= ro_cnt[0];
        ro_passes      <= ctx_run[ro_ctx_sel];
        ro_align       <= rec_align[ro_blk];
        ro_fail_dist   <= rec_fail_dist[ro_blk];
        ro_lock_lost   <= rec_lock_lost[ro_blk];
        ro_marker_miss <= rec_miss[ro_blk];
        ro_low_conf    <= rec_low_conf[ro_blk];
        ro_epoch       <= rec_epoch[ro_blk];
        ro_seq         <= ro_cnt;
      end
    end
  end

  // Fixed release after the block's last bit
  imt_iter_rel u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnd_eob  (cnd_eob),
      .rel_start(rel_start),
      .rel_oslot(rel_oslot)
  );

endmodule
