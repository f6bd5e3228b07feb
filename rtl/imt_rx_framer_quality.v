// Framer quality drop

module imt_rx_framer_quality (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       fb_valid,
    input  wire       fb_fail,
    input  wire [2:0] fb_epoch,
    input  wire [1:0] frm_state_q,
    input  wire [2:0] frm_epoch_q,
    input  wire [3:0] frm_fail_lim_q,
    input  wire       sm_acq,
    input  wire       sm_loss,
    input  wire       mark_eob,
    input  wire       mark_rival,
    output reg        qd_drop_s3,
    output reg        rx_lock,
    output reg        ev_lock_acq,
    output reg        ev_lock_lost
);

  `include "imt_params.vh"

  localparam [1:0] ST_LOCKED = 2'd2;

  // Framed blocks between their end mark and their feedback, for a release up
  // to 480 cycles after the last input bit
  localparam integer RIVAL_DEPTH = 480 / IMT_BLK_MIN_GAP + 1;
  localparam integer RIVAL_CNT_W = 3;

  // Count failing blocks of the current lock
  reg                    fb_valid_q;
  reg                    fb_fail_q;
  reg  [IMT_EPOCH_W-1:0] fb_epoch_q;
  reg  [IMT_COUNT_W-1:0] qd_count_q;
  reg                    qd_drop_s1;
  reg                    qd_drop_s2;
  reg                    qd_hit;
  reg                    qd_req;
  reg  [IMT_COUNT_W-1:0] qd_count;
  wire                   qd_busy = qd_drop_s1 || qd_drop_s2 || qd_drop_s3;

  // Rival flags of the framed blocks still waiting for feedback, oldest in entry 0
  reg  [RIVAL_DEPTH-1:0] qd_rival_q;
  reg  [RIVAL_CNT_W-1:0] qd_rival_cnt_q;
  wire                   rival_pop = fb_valid_q && qd_rival_cnt_q != {RIVAL_CNT_W{1'b0}};
  wire [RIVAL_CNT_W-1:0] rival_slot = rival_pop ? qd_rival_cnt_q - 1'b1 : qd_rival_cnt_q;
  wire [RIVAL_DEPTH-1:0] rival_write = {{RIVAL_DEPTH - 1{1'b0}}, mark_eob} << rival_slot;
  wire [RIVAL_DEPTH-1:0] rival_next = {1'b0, qd_rival_q[RIVAL_DEPTH-1:1]};

  // Queue the rival flag of each framed block at its end mark. The output unit
  // releases every framed block once and in order, so the head always belongs
  // to the block whose feedback is registered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qd_rival_q     <= {RIVAL_DEPTH{1'b0}};
      qd_rival_cnt_q <= {RIVAL_CNT_W{1'b0}};
    end else begin
      qd_rival_q <= (rival_pop ? rival_next : qd_rival_q) & ~rival_write
          | ({RIVAL_DEPTH{mark_rival}} & rival_write);
      qd_rival_cnt_q <= qd_rival_cnt_q + {{RIVAL_CNT_W - 1{1'b0}}, mark_eob}
          - {{RIVAL_CNT_W - 1{1'b0}}, rival_pop};
    end
  end

  always @(*) begin
    qd_count = qd_count_q;
    qd_req = 1'b0;
    qd_hit   = fb_valid_q && frm_state_q == ST_LOCKED && fb_epoch_q == frm_epoch_q
               && !qd_busy && !sm_loss;
    if (sm_acq) begin
      qd_count = 4'd0;
    end else if (qd_hit) begin
      if (fb_fail_q && qd_rival_q[0]) begin
        qd_count = qd_count_q + 1'b1;
        if (frm_fail_lim_q != 4'd0 && qd_count >= frm_fail_lim_q) begin
          qd_req   = 1'b1;
          qd_count = 4'd0;
        end
      end else begin
        qd_count = 4'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q   <= 1'b0;
      fb_fail_q    <= 1'b0;
      fb_epoch_q   <= {IMT_EPOCH_W{1'b0}};
      qd_count_q   <= 4'd0;
      qd_drop_s1   <= 1'b0;
      qd_drop_s2   <= 1'b0;
      qd_drop_s3   <= 1'b0;
      rx_lock      <= 1'b0;
      ev_lock_acq  <= 1'b0;
      ev_lock_lost <= 1'b0;
    end else begin
      fb_valid_q   <= fb_valid;
      fb_fail_q    <= fb_fail;
      fb_epoch_q   <= fb_epoch;
      qd_count_q   <= qd_count;
      // A drop in flight belongs to the lock it was counted in, so any lock change cancels it
      qd_drop_s1   <= qd_req && !sm_acq;
      qd_drop_s2   <= qd_drop_s1 && !sm_acq && !sm_loss;
      qd_drop_s3   <= qd_drop_s2 && !sm_acq && !sm_loss;
      ev_lock_acq  <= sm_acq;
      // A miss that ends a lock already dropped by the decoder is not a second loss
      ev_lock_lost <= qd_req || (sm_loss && !qd_busy);
      if (sm_acq) begin
        rx_lock <= 1'b1;
      end else if (qd_req || sm_loss) begin
        rx_lock <= 1'b0;
      end
    end
  end

endmodule
