// Acquisition control

module imt_crx_acq (
    input wire clk,
    input wire rst_n,

    input wire [15:0] cfg_cma_words,
    input wire [15:0] cfg_sync_timeout,
    input wire [15:0] cfg_acq_timeout,
    input wire [ 3:0] cfg_loss_limit,
    input wire        cfg_hold_cma,
    input wire        cfg_restart,

    input wire        pil_ev_valid,
    input wire [15:0] pil_ev_tag,
    input wire [ 1:0] pil_ev_flags,
    input wire        pil_ev_lane_ok,
    input wire        pil_ev_lane_fail,
    input wire        pil_ev_sync_ok,
    input wire        pil_ev_singular,
    input wire        pil_ev_disagree,
    input wire        pil_ev_slip,

    output reg  [1:0] acq_state,
    output reg        acq_locked,
    output wire       acq_out_locked,
    output reg        acq_restart,
    output reg        acq_reinit_all,
    output reg        acq_reinit_y,
    output reg        acq_freq_reload,
    output reg        acq_ev_lock_gain,
    output reg        acq_ev_lock_loss
);

  `include "imt_crx_params.vh"
  `include "imt_crx_pilot.vh"
  `include "imt_crx_demap.vh"

  localparam integer CNT_W = 16;
  localparam integer WIN_CNT_W = 7;
  localparam [CRX_ST_W-1:0] ST_CMA = CRX_ST_CMA[CRX_ST_W-1:0];
  localparam [CRX_ST_W-1:0] ST_LANE = CRX_ST_LANE[CRX_ST_W-1:0];
  localparam [CRX_ST_W-1:0] ST_SYNC = CRX_ST_SYNC[CRX_ST_W-1:0];
  localparam [CRX_ST_W-1:0] ST_LOCKED = CRX_ST_LOCKED[CRX_ST_W-1:0];
  localparam integer OUT_DELAY = CRX_DEM_LAT + 1;

  // Local settings, taken at commit words
  reg [CNT_W-1:0] cma_words_local;
  reg [CNT_W-1:0] sync_timeout_local;
  reg [CNT_W-1:0] acq_timeout_local;
  reg [3:0] loss_limit_local;
  reg hold_local;

  wire cfg_take = pil_ev_valid && pil_ev_tag[PIL_COMMIT_LOG2-1:0] == {PIL_COMMIT_LOG2{1'b0}};
  wire hold = cfg_take ? cfg_hold_cma : hold_local;
  wire restart = cfg_take && cfg_restart;

  // A failed lane search needs no action, and the tag serves the commit words only
  wire unused_inputs = &{1'b0, pil_ev_lane_fail, pil_ev_tag[CRX_TAG_W-1:PIL_COMMIT_LOG2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_words_local    <= {CNT_W{1'b0}};
      sync_timeout_local <= {CNT_W{1'b0}};
      acq_timeout_local  <= {CNT_W{1'b0}};
      loss_limit_local   <= 4'd0;
      hold_local         <= 1'b0;
    end else if (cfg_take) begin
      cma_words_local    <= cfg_cma_words;
      sync_timeout_local <= cfg_sync_timeout;
      acq_timeout_local  <= cfg_acq_timeout;
      loss_limit_local   <= cfg_loss_limit;
      hold_local         <= cfg_hold_cma;
    end
  end

  // Counts including the current release
  reg [CNT_W-1:0] state_cnt;
  reg [CNT_W-1:0] acq_cnt;
  reg [CRX_LOSS_WINDOW-1:0] loss_win;
  reg [WIN_CNT_W-1:0] loss_cnt;

  wire st_cma = acq_state == ST_CMA;
  wire st_lane = acq_state == ST_LANE;
  wire st_sync = acq_state == ST_SYNC;
  wire st_locked = acq_state == ST_LOCKED;

  wire [CNT_W-1:0] state_cnt_inc = &state_cnt ? state_cnt : state_cnt + 1'b1;
  wire [CNT_W-1:0] acq_cnt_inc = &acq_cnt ? acq_cnt : acq_cnt + 1'b1;
  wire loss_event = pil_ev_disagree || pil_ev_slip;
  wire [WIN_CNT_W-1:0] loss_cnt_keep = loss_cnt - {{(WIN_CNT_W - 1) {1'b0}}, loss_win[CRX_LOSS_WINDOW-1]};
  wire [WIN_CNT_W-1:0] loss_cnt_event = loss_cnt_keep + 1'b1;
  wire [WIN_CNT_W-1:0] loss_cnt_inc = loss_event ? loss_cnt_event : loss_cnt_keep;

  // Compare the counts with the new and the held settings, and with both outcomes of the
  // loss event, ahead of the release, so that the late inputs only select
  wire timeout_cfg = cfg_acq_timeout != {CNT_W{1'b0}} && acq_cnt_inc >= cfg_acq_timeout;
  wire timeout_local = acq_timeout_local != {CNT_W{1'b0}} && acq_cnt_inc >= acq_timeout_local;
  wire cma_cfg = state_cnt_inc >= cfg_cma_words && state_cnt_inc != {CNT_W{1'b0}};
  wire cma_local = state_cnt_inc >= cma_words_local && state_cnt_inc != {CNT_W{1'b0}};
  wire sync_cfg = cfg_sync_timeout != {CNT_W{1'b0}} && state_cnt_inc >= cfg_sync_timeout;
  wire sync_local = sync_timeout_local != {CNT_W{1'b0}} && state_cnt_inc >= sync_timeout_local;
  wire loss_keep_cfg = cfg_loss_limit != 4'd0 && loss_cnt_keep >= {3'd0, cfg_loss_limit};
  wire loss_event_cfg = cfg_loss_limit != 4'd0 && loss_cnt_event >= {3'd0, cfg_loss_limit};
  wire loss_keep_local = loss_limit_local != 4'd0 && loss_cnt_keep >= {3'd0, loss_limit_local};
  wire loss_event_local = loss_limit_local != 4'd0 && loss_cnt_event >= {3'd0, loss_limit_local};
  wire loss_hit_cfg = loss_event ? loss_event_cfg : loss_keep_cfg;
  wire loss_hit_local = loss_event ? loss_event_local : loss_keep_local;

  // Acquisition needs signal, so a loss-of-signal word neither counts toward
  // CMA_WORDS or ACQ_TIMEOUT nor ends CMA or the acquisition
  wire los_word = pil_ev_flags[CRX_WFLAG_LOS];

  // Rules in their order
  wire rule_timeout = !st_locked && !los_word && (cfg_take ? timeout_cfg : timeout_local);
  wire rule_los = st_locked && los_word;
  wire rule_loss = st_locked && (cfg_take ? loss_hit_cfg : loss_hit_local);
  wire rule_cma = st_cma && !los_word && (cfg_take ? cma_cfg : cma_local);
  wire rule_lane = st_lane && pil_ev_lane_ok;
  wire rule_sync = st_sync && pil_ev_sync_ok;
  wire rule_singular = st_sync && pil_ev_singular;
  wire rule_sync_timeout = st_sync && (cfg_take ? sync_cfg : sync_local);

  reg [CRX_ST_W-1:0] state_next;
  reg reinit_all_next;
  reg reinit_y_next;

  always @(*) begin
    state_next      = acq_state;
    reinit_all_next = 1'b0;
    reinit_y_next   = 1'b0;
    if (restart) begin
      state_next      = ST_CMA;
      reinit_all_next = 1'b1;
    end else if (hold) begin
      state_next = ST_CMA;
    end else if (rule_timeout) begin
      state_next      = ST_CMA;
      reinit_all_next = 1'b1;
    end else if (rule_los || rule_loss) begin
      state_next = ST_CMA;
    end else if (rule_cma) begin
      state_next = ST_LANE;
    end else if (rule_lane) begin
      state_next = ST_SYNC;
    end else if (rule_sync) begin
      state_next = ST_LOCKED;
    end else if (rule_singular) begin
      state_next    = ST_CMA;
      reinit_y_next = 1'b1;
    end else if (rule_sync_timeout) begin
      state_next = ST_LANE;
    end
  end

  wire state_change = state_next != acq_state;
  wire enter_locked = state_change && state_next == ST_LOCKED;

  // State and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_state  <= ST_CMA;
      acq_locked <= 1'b0;
      state_cnt  <= {CNT_W{1'b0}};
      acq_cnt    <= {CNT_W{1'b0}};
      loss_win   <= {CRX_LOSS_WINDOW{1'b0}};
      loss_cnt   <= {WIN_CNT_W{1'b0}};
    end else if (pil_ev_valid) begin
      acq_state  <= state_next;
      acq_locked <= state_next == ST_LOCKED;

      if (restart || hold || reinit_all_next || state_change) begin
        state_cnt <= {CNT_W{1'b0}};
      end else if (!(st_cma && los_word)) begin
        state_cnt <= state_cnt_inc;
      end

      // A LOCKED release holds the count at 0, the same as a clear on entering LOCKED
      if (restart || hold || reinit_all_next || st_locked) begin
        acq_cnt <= {CNT_W{1'b0}};
      end else if (!los_word) begin
        acq_cnt <= acq_cnt_inc;
      end

      // Clear the window at every release outside LOCKED, which leaves it empty on entry
      if (!st_locked) begin
        loss_win <= {CRX_LOSS_WINDOW{1'b0}};
        loss_cnt <= {WIN_CNT_W{1'b0}};
      end else begin
        loss_win <= {loss_win[CRX_LOSS_WINDOW-2:0], loss_event};
        loss_cnt <= loss_cnt_inc;
      end
    end
  end

  // One-cycle decisions and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_restart      <= 1'b0;
      acq_reinit_all   <= 1'b0;
      acq_reinit_y     <= 1'b0;
      acq_freq_reload  <= 1'b0;
      acq_ev_lock_gain <= 1'b0;
      acq_ev_lock_loss <= 1'b0;
    end else begin
      acq_restart      <= pil_ev_valid && restart;
      acq_reinit_all   <= pil_ev_valid && reinit_all_next;
      acq_reinit_y     <= pil_ev_valid && reinit_y_next;
      acq_freq_reload  <= pil_ev_valid && reinit_all_next;
      acq_ev_lock_gain <= pil_ev_valid && enter_locked;
      acq_ev_lock_loss <= pil_ev_valid && st_locked && state_next != ST_LOCKED;
    end
  end

  // Delay the lock state to the output word released in it: the word leaves the pilot unit
  // one cycle after its release and then spends the demapper's latency
  reg [OUT_DELAY-1:0] acq_out_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_out_line <= {OUT_DELAY{1'b0}};
    end else begin
      acq_out_line <= {acq_out_line[OUT_DELAY-2:0], acq_locked};
    end
  end

  assign acq_out_locked = acq_out_line[OUT_DELAY-1];

endmodule
