// Iteration controller schedule proof

module imt_iter_ctl_props (
    input wire        clk,
    input wire        rst_n,
    input wire        frm_sob,
    input wire        cnd_eob,
    input wire        cnd_blk_low_conf,
    input wire [ 4:0] cnd_blk_clip,
    input wire [ 4:0] cnd_blk_scale,
    input wire        cnd_blk_lock_lost,
    input wire        cnd_blk_marker_miss,
    input wire [ 2:0] cnd_blk_epoch,
    input wire        cfg_early_term,
    input wire [63:0] cfg_align,
    input wire [ 6:0] cfg_fail_dist,
    input wire [24:0] cfg_alpha,
    input wire [24:0] cfg_beta,
    input wire        ld_done,
    input wire        ld_done_ctx
);

  `include "imt_params.vh"

  localparam integer LANE_DEPTH = IMT_LANE_STAGES;
  localparam integer TAG_W = 10;
  localparam [4:0] FREE_ALL = 5'd16;
  localparam [2:0] PASS_LAST = 3'd6;
  localparam [2:0] PASS_NONE = 3'd0;
  localparam [2:0] PASS_ENDED = 3'd7;
  localparam [7:0] RO_DELAY = 8'd190;
  localparam [7:0] WAIT_MAX = 8'd96;
  localparam [7:0] AGE_MAX = 8'd255;

  wire          siso_in_valid;
  wire          siso_in_ctx;
  wire          siso_in_col;
  wire [   3:0] siso_in_group;
  wire [   2:0] siso_in_pass;
  wire [   4:0] siso_in_alpha;
  wire [   4:0] siso_in_beta;
  wire [   4:0] siso_in_clip;
  wire          ro_start;
  wire          ro_ctx;
  wire          ro_oslot;
  wire [   2:0] ro_passes;
  wire [  63:0] ro_align;
  wire [   6:0] ro_fail_dist;
  wire          ro_lock_lost;
  wire          ro_marker_miss;
  wire          ro_low_conf;
  wire [   2:0] ro_epoch;
  wire [   7:0] ro_seq;
  wire          rel_start;
  wire          rel_oslot;
  wire          wb_rd_ctx;
  wire          wb_rd_col;
  wire [   3:0] wb_rd_group;
  wire          wb_rd_c_as_r;
  wire [   4:0] ld_free_ctx0;
  wire [   4:0] ld_free_ctx1;

  // Lanes as a tag delay line, the decisions left free
  reg  [TAG_W-1:0] lane_tag [0:LANE_DEPTH-1];
  wire [TAG_W-1:0] lane_out = lane_tag[LANE_DEPTH-1];
  wire [1023:0] siso_out_dec;
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < LANE_DEPTH; s = s + 1) lane_tag[s] <= {TAG_W{1'b0}};
    end else begin
      lane_tag[0] <= {siso_in_valid, siso_in_ctx, siso_in_col, siso_in_group, siso_in_pass};
      for (s = 1; s < LANE_DEPTH; s = s + 1) lane_tag[s] <= lane_tag[s-1];
    end
  end

  imt_iter_ctl u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_sob            (frm_sob),
      .cnd_eob            (cnd_eob),
      .cnd_blk_low_conf   (cnd_blk_low_conf),
      .cnd_blk_clip       (cnd_blk_clip),
      .cnd_blk_scale      (cnd_blk_scale),
      .cnd_blk_lock_lost  (cnd_blk_lock_lost),
      .cnd_blk_marker_miss(cnd_blk_marker_miss),
      .cnd_blk_epoch      (cnd_blk_epoch),
      .cfg_early_term     (cfg_early_term),
      .cfg_align          (cfg_align),
      .cfg_fail_dist      (cfg_fail_dist),
      .cfg_alpha          (cfg_alpha),
      .cfg_beta           (cfg_beta),
      .siso_in_valid      (siso_in_valid),
      .siso_in_ctx        (siso_in_ctx),
      .siso_in_col        (siso_in_col),
      .siso_in_group      (siso_in_group),
      .siso_in_pass       (siso_in_pass),
      .siso_in_alpha      (siso_in_alpha),
      .siso_in_beta       (siso_in_beta),
      .siso_in_clip       (siso_in_clip),
      .siso_out_valid     (lane_out[9]),
      .siso_out_ctx       (lane_out[8]),
      .siso_out_col       (lane_out[7]),
      .siso_out_group     (lane_out[6:3]),
      .siso_out_pass      (lane_out[2:0]),
      .siso_out_dec       (siso_out_dec),
      .ro_start           (ro_start),
      .ro_ctx             (ro_ctx),
      .ro_oslot           (ro_oslot),
      .ro_passes          (ro_passes),
      .ro_align           (ro_align),
      .ro_fail_dist       (ro_fail_dist),
      .ro_lock_lost       (ro_lock_lost),
      .ro_marker_miss     (ro_marker_miss),
      .ro_low_conf        (ro_low_conf),
      .ro_epoch           (ro_epoch),
      .ro_seq             (ro_seq),
      .rel_start          (rel_start),
      .rel_oslot          (rel_oslot),
      .wb_rd_ctx          (wb_rd_ctx),
      .wb_rd_col          (wb_rd_col),
      .wb_rd_group        (wb_rd_group),
      .wb_rd_c_as_r       (wb_rd_c_as_r),
      .ld_free_ctx0       (ld_free_ctx0),
      .ld_free_ctx1       (ld_free_ctx1),
      .ld_done            (ld_done),
      .ld_done_ctx        (ld_done_ctx)
  );

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Load handshake: alternate contexts, each into a free C
  reg       load_ctx;
  reg [1:0] c_free_seen;
  wire [1:0] c_free_now = {ld_free_ctx1 == FREE_ALL, ld_free_ctx0 == FREE_ALL};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ctx    <= 1'b0;
      c_free_seen <= 2'b11;
    end else begin
      c_free_seen <= c_free_seen | c_free_now;
      if (ld_done) begin
        load_ctx                 <= ~load_ctx;
        c_free_seen[ld_done_ctx] <= 1'b0;
      end
    end
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!ld_done);
    if (ld_done) begin
      assume (ld_done_ctx == load_ctx);
      assume (c_free_seen[ld_done_ctx] || c_free_now[ld_done_ctx]);
    end
  end

  // Follow each context: loads waiting, pass reached, cycles since pass 1
  wire       slot_head = siso_in_group == 4'd0;
  wire       issue_head = siso_in_valid && slot_head;
  wire       admit_seen = issue_head && siso_in_pass == 3'd1;
  reg  [1:0] load_wait;
  reg  [7:0] wait_age  [0:1];
  reg  [2:0] pass_seen [0:1];
  reg  [7:0] block_age [0:1];
  reg        ro_parity;
  reg  [3:0] group_q;
  reg        valid_q;
  reg        ctx_q;
  reg  [2:0] pass_q;
  integer    x;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_wait <= 2'b00;
      ro_parity <= 1'b0;
      for (x = 0; x < 2; x = x + 1) begin
        wait_age[x]  <= 8'd0;
        pass_seen[x] <= PASS_NONE;
        block_age[x] <= 8'd0;
      end
    end else begin
      for (x = 0; x < 2; x = x + 1) begin
        if (load_wait[x] && wait_age[x] != AGE_MAX) wait_age[x] <= wait_age[x] + 8'd1;
        if (pass_seen[x] != PASS_NONE && block_age[x] != AGE_MAX) block_age[x] <= block_age[x] + 8'd1;
        if (slot_head && siso_in_ctx == x[0] && !siso_in_valid && pass_seen[x] != PASS_NONE) begin
          pass_seen[x] <= PASS_ENDED;
        end
      end
      if (issue_head) begin
        pass_seen[siso_in_ctx] <= siso_in_pass;
      end
      if (admit_seen) begin
        load_wait[siso_in_ctx] <= 1'b0;
        block_age[siso_in_ctx] <= 8'd1;
      end
      if (ro_start) begin
        pass_seen[ro_ctx] <= PASS_NONE;
        ro_parity         <= ~ro_parity;
      end
      if (ld_done) begin
        load_wait[ld_done_ctx] <= 1'b1;
        wait_age[ld_done_ctx]  <= 8'd1;
      end
    end
    group_q <= siso_in_group;
    valid_q <= siso_in_valid;
    ctx_q   <= siso_in_ctx;
    pass_q  <= siso_in_pass;
  end

  reg past_run = 1'b0;

  always @(posedge clk) begin
    past_run <= rst_n && started;
  end

  // Check each property
  always @* begin
    if (rst_n && started) begin
      // a slot belongs to one context for all 16 groups, or is idle
      if (past_run) begin
        assert (siso_in_group == group_q + 4'd1);
        if (!slot_head) begin
          assert (siso_in_valid == valid_q);
          assert (siso_in_ctx == ctx_q);
          if (siso_in_valid) assert (siso_in_pass == pass_q);
        end else begin
          assert (siso_in_ctx != ctx_q);
        end
      end

      // pass 1 only after its own load, with the context's last block read out
      if (admit_seen) begin
        assert (load_wait[siso_in_ctx]);
        assert (pass_seen[siso_in_ctx] == PASS_NONE);
      end

      // passes follow in order in consecutive slots, none twice
      if (issue_head && siso_in_pass != 3'd1) begin
        assert (pass_seen[siso_in_ctx] != PASS_NONE && pass_seen[siso_in_ctx] != PASS_ENDED);
        assert (siso_in_pass == pass_seen[siso_in_ctx] + 3'd1);
      end

      // every block is read out once, at its fixed point, in order
      for (x = 0; x < 2; x = x + 1) begin
        if (pass_seen[x] != PASS_NONE && block_age[x] == RO_DELAY) assert (ro_start && ro_ctx == x[0]);
      end
      if (ro_start) begin
        assert (pass_seen[ro_ctx] != PASS_NONE && block_age[ro_ctx] == RO_DELAY);
        assert (ro_oslot == ro_parity);
      end

      // a finished load starts its pass 1 within the bound
      for (x = 0; x < 2; x = x + 1) begin
        if (load_wait[x]) assert (wait_age[x] <= WAIT_MAX);
      end
    end
  end

  // Induction helpers
  wire [4:0] slot_cnt = u_ctl.slot_cnt;
  wire [4:0] slot_prev = slot_cnt - 5'd1;
  reg  [4:0] period_pos;
  reg        head_own;
  reg  [7:0] age_expect;
  reg  [4:0] tag_slot;

  always @* begin
    if (rst_n && started) begin
      assert (siso_in_group == slot_cnt[3:0] && siso_in_ctx == slot_cnt[4]);
      if (past_run) assert (group_q == slot_prev[3:0] && ctx_q == slot_prev[4]);
      if (siso_in_valid) assert (u_ctl.ctx_busy[siso_in_ctx]);
      assert (u_ctl.ro_cnt[0] == (ro_parity ^ ro_start));
      if (ro_start) assert (!u_ctl.ctx_busy[ro_ctx]);

      // lane tags follow the issue, with the pass still current
      for (s = 0; s < LANE_DEPTH; s = s + 1) begin
        tag_slot = slot_cnt - 5'd1 - s[4:0];
        if (lane_tag[s][9]) begin
          assert (lane_tag[s][8] == tag_slot[4] && lane_tag[s][6:3] == tag_slot[3:0]);
          if (lane_tag[s][2:0] != PASS_LAST || u_ctl.ctx_busy[lane_tag[s][8]]) begin
            assert (u_ctl.ctx_busy[lane_tag[s][8]] && lane_tag[s][2:0] == u_ctl.ctx_pass[lane_tag[s][8]]);
          end
        end
      end
      for (x = 0; x < 2; x = x + 1) begin
        if (u_ctl.ctx_term[x]) assert (u_ctl.ctx_run[x] >= 3'd3);
      end

      for (x = 0; x < 2; x = x + 1) begin
        period_pos = slot_cnt - {x[0], 4'd0};
        head_own   = slot_head && siso_in_ctx == x[0];
        age_expect = {u_ctl.ctx_pass[x] - 3'd1, 5'd0} + {3'd0, period_pos};

        // loads waiting match the pending flags
        assert (load_wait[x] == (u_ctl.ctx_pend[x] || (admit_seen && siso_in_ctx == x[0])));
        if (load_wait[x]) assert (!c_free_seen[x]);
        if (u_ctl.ctx_busy[x] && !u_ctl.ctx_c_free[x]) assert (!c_free_seen[x]);

        // pass reached against the context state
        if (!u_ctl.ctx_busy[x]) begin
          if (ro_start && ro_ctx == x[0]) begin
            assert (pass_seen[x] != PASS_NONE && block_age[x] == RO_DELAY);
          end else begin
            assert (pass_seen[x] == PASS_NONE);
          end
          if (load_wait[x] && !(admit_seen && siso_in_ctx == x[0])) begin
            assert (wait_age[x] <= {3'd0, period_pos} + 8'd1
                    || ({3'd0, period_pos} + RO_DELAY - 8'd30 == block_age[x] && period_pos >= 5'd30
                        && wait_age[x] + WAIT_MAX <= block_age[x]));
          end
        end else begin
          assert (u_ctl.ctx_pass[x] != 3'd0 && u_ctl.ctx_pass[x] != 3'd7);
          if (admit_seen && siso_in_ctx == x[0]) begin
            assert (pass_seen[x] == PASS_NONE && u_ctl.ctx_pass[x] == 3'd1);
          end else begin
            assert (block_age[x] == age_expect);
            assert (age_expect < RO_DELAY);
            if (load_wait[x]) assert (wait_age[x] + WAIT_MAX <= block_age[x] && u_ctl.ctx_c_free[x]);
            if (u_ctl.ctx_term[x]) assert (u_ctl.ctx_c_free[x] && u_ctl.ctx_pass[x] > u_ctl.ctx_run[x]);
            if (!u_ctl.ctx_term[x] && (u_ctl.ctx_pass[x] < 3'd5 || (u_ctl.ctx_pass[x] == 3'd5 && siso_in_ctx == x[0]))) begin
              assert (!u_ctl.ctx_c_free[x]);
            end
            if (!u_ctl.ctx_term[x]) begin
              if (head_own) begin
                assert (siso_in_valid && siso_in_pass == u_ctl.ctx_pass[x]);
                assert (pass_seen[x] == u_ctl.ctx_pass[x] - 3'd1);
              end else begin
                assert (pass_seen[x] == u_ctl.ctx_pass[x]);
                if (siso_in_ctx == x[0]) assert (siso_in_valid && siso_in_pass == u_ctl.ctx_pass[x]);
              end
            end else begin
              if (siso_in_ctx == x[0]) assert (!siso_in_valid);
              assert (pass_seen[x] == PASS_ENDED || (head_own && pass_seen[x] == u_ctl.ctx_pass[x] - 3'd1));
            end
          end
        end
      end
    end
  end

endmodule
