// Phase search window, decision, unwrap and outlier flag of one polarization

module imt_crx_bps_decide (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] cfg_bps_limit,
    input  wire         valid_s4,
    input  wire [447:0] word_sum_s4,
    input  wire         release_s4,
    input  wire         valid_s5,
    input  wire         valid_s6,
    input  wire         valid_s7,
    input  wire         interval_start_s6,
    input  wire         interval_end_s6,
    output wire [  6:0] u_s7,
    output reg          outlier_s8
);

  `include "imt_crx_params.vh"
  `include "imt_crx_bps.vh"

  localparam integer PHASES = CRX_BPS_PHASES;
  localparam integer B_W = CRX_BPS_B_W;
  localparam integer IDX_W = CRX_BPS_IDX_W;
  localparam integer WORD_W = CRX_BPS_WORD_W;
  localparam integer WIN_W = CRX_BPS_WIN_W;
  localparam integer CAND = 8;
  localparam integer SUMS_W = PHASES * WORD_W;
  localparam integer MEAN_W = CRX_BPS_MEAN_W;
  localparam integer LIMIT_W = CRX_BPS_LIMIT_W;
  localparam integer PROD_W = LIMIT_W + MEAN_W;
  localparam integer SCALE = CRX_BPS_LIMIT_FRAC + CRX_BPS_MEAN_SHIFT;
  localparam integer FLOOR_INT = CRX_BPS_FLOOR << SCALE;
  localparam [LIMIT_W+MEAN_W-1:0] FLOOR = FLOOR_INT[LIMIT_W+MEAN_W-1:0];
  localparam [IDX_W-1:0] HALF_QUARTER = CRX_BPS_STEP_MAX[IDX_W-1:0];
  localparam integer ROWS = LIMIT_W;
  localparam integer ROWS_W = ROWS * PROD_W;
  localparam integer COMPRESS_W = PROD_W;
  localparam integer COMPRESS_ROWS = ROWS;

  reg     [    SUMS_W-1:0] bps_sum_prev_q;
  reg     [    SUMS_W-1:0] bps_sum_hold_q;
  reg                      bps_held_q;
  reg     [CAND*WIN_W-1:0] bps_cand_sum_s5;
  reg     [  CAND*B_W-1:0] bps_cand_idx_s5;
  reg     [    SUMS_W-1:0] bps_sum_s5;
  reg     [       B_W-1:0] bps_best_s6;
  reg     [      CAND-1:0] bps_winner_s5;
  reg     [       B_W-1:0] bps_best_s5;
  reg     [    SUMS_W-1:0] bps_sum_s6;
  reg     [     IDX_W-1:0] bps_u_q;
  reg     [    WORD_W-1:0] bps_min_s7;
  reg     [           1:0] bps_words_q;
  reg     [   LIMIT_W-1:0] bps_limit_q;
  reg     [    MEAN_W-1:0] bps_mean_q;
  reg     [    PROD_W-1:0] bps_bound_q;
  wire    [   LIMIT_W-1:0] bps_limit;
  wire    [   LIMIT_W-1:0] bps_limit_next;
  reg     [   LIMIT_W-1:0] bps_cfg_limit_q;
  reg     [   LIMIT_W-1:0] bps_limit_next_q;
  wire    [    PROD_W-1:0] bps_bound_next;
  wire    [    PROD_W-1:0] bps_scaled_min;
  wire                     bps_outlier;
  wire    [    WORD_W-1:0] bps_clipped;
  wire    [    MEAN_W-1:0] bps_mean_next;
  wire    [       B_W-1:0] bps_step;
  wire    [     IDX_W-1:0] bps_u_next;
  reg     [    ROWS_W-1:0] bps_rows;
  wire    [  2*PROD_W-1:0] bps_pair;

  integer                  phase;
  integer                  level;
  integer                  row;

  `include "imt_crx_compress.vh"

  // Hold the sums of the two previous words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bps_held_q <= 1'b0;
    end else if (valid_s4) begin
      bps_held_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (valid_s4) begin
      bps_sum_prev_q <= bps_held_q ? bps_sum_hold_q : {SUMS_W{1'b0}};
      bps_sum_hold_q <= word_sum_s4;
    end
  end

  // Window sums and the first two levels of the minimum, the lower index winning ties
  always @(posedge clk) begin
    if (release_s4) begin
      bps_sum_s5 <= bps_sum_hold_q;
      for (phase = 0; phase < CAND; phase = phase + 1) begin : first_levels
        reg [WIN_W-1:0] window[0:3];
        reg [WIN_W-1:0] best_sum, other_sum;
        reg [B_W-1:0] best_idx, other_idx;
        for (level = 0; level < 4; level = level + 1) begin
          window[level] = {{(WIN_W - WORD_W) {1'b0}}, bps_sum_prev_q[(4*phase+level)*WORD_W+:WORD_W]}
              + {{(WIN_W - WORD_W) {1'b0}}, bps_sum_hold_q[(4*phase+level)*WORD_W+:WORD_W]}
              + {{(WIN_W - WORD_W) {1'b0}}, word_sum_s4[(4*phase+level)*WORD_W+:WORD_W]};
        end
        best_sum = window[0];
        best_idx = 4 * phase[B_W-1:0];
        if (window[1] < best_sum) begin
          best_sum = window[1];
          best_idx = 4 * phase[B_W-1:0] + 1;
        end
        other_sum = window[2];
        other_idx = 4 * phase[B_W-1:0] + 2;
        if (window[3] < other_sum) begin
          other_sum = window[3];
          other_idx = 4 * phase[B_W-1:0] + 3;
        end
        if (other_sum < best_sum) begin
          best_sum = other_sum;
          best_idx = other_idx;
        end
        bps_cand_sum_s5[phase*WIN_W+:WIN_W] <= best_sum;
        bps_cand_idx_s5[phase*B_W+:B_W] <= best_idx;
      end
    end
  end

  // Last levels of the minimum: compare every pair of candidates at once. A candidate wins when
  // it is below every earlier one and not above any later one, so exactly one wins.
  always @(*) begin
    for (phase = 0; phase < CAND; phase = phase + 1) begin : winner
      integer other;
      bps_winner_s5[phase] = 1'b1;
      for (other = 0; other < CAND; other = other + 1) begin
        if (other < phase && !(bps_cand_sum_s5[phase*WIN_W+:WIN_W] < bps_cand_sum_s5[other*WIN_W+:WIN_W]))
          bps_winner_s5[phase] = 1'b0;
        if (other > phase && bps_cand_sum_s5[phase*WIN_W+:WIN_W] > bps_cand_sum_s5[other*WIN_W+:WIN_W])
          bps_winner_s5[phase] = 1'b0;
      end
    end
    bps_best_s5 = {B_W{1'b0}};
    for (phase = 0; phase < CAND; phase = phase + 1) begin
      bps_best_s5 = bps_best_s5 | ({B_W{bps_winner_s5[phase]}} & bps_cand_idx_s5[phase*B_W+:B_W]);
    end
  end

  always @(posedge clk) begin
    if (valid_s5) begin
      bps_best_s6 <= bps_best_s5;
      bps_sum_s6  <= bps_sum_s5;
    end
  end

  // Unwrap: the step from the previous index lies in -16..15
  assign bps_step   = bps_best_s6 - bps_u_q[B_W-1:0];
  assign bps_u_next = bps_u_q + {{(IDX_W - B_W) {1'b0}}, bps_step} - HALF_QUARTER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bps_u_q <= {IDX_W{1'b0}};
    end else if (valid_s6) begin
      bps_u_q <= bps_u_next;
    end
  end

  always @(posedge clk) begin
    if (valid_s6) begin
      bps_min_s7 <= bps_sum_s6[bps_best_s6*WORD_W+:WORD_W];
    end
  end

  assign u_s7 = bps_u_q;

  // Outlier flag against the mean after the word before the previous one. The bound of a word
  // is formed while the word before it is decided, so the multiply stays out of the mean loop.
  assign bps_limit = interval_start_s6 ? bps_cfg_limit_q : bps_limit_q;
  assign bps_limit_next = interval_end_s6 ? bps_cfg_limit_q : bps_limit;
  assign bps_scaled_min = {{(PROD_W - WORD_W - SCALE) {1'b0}}, bps_min_s7, {SCALE{1'b0}}};
  assign bps_outlier = bps_words_q[1] && bps_scaled_min > bps_bound_q;
  assign bps_clipped = bps_outlier ? bps_bound_q[SCALE+WORD_W-1:SCALE] : bps_min_s7;
  assign bps_mean_next = bps_words_q == 2'd0
      ? {bps_min_s7, {CRX_BPS_MEAN_SHIFT{1'b0}}}
      : bps_mean_q - (bps_mean_q >> CRX_BPS_MEAN_SHIFT) + {{(MEAN_W - WORD_W) {1'b0}}, bps_clipped};

  // Form the partial products of the bound
  // The product is written out because synthesis recoded the mean and put a slow select decode
  // on the path from the mean register. The limit is the multiplier here, so the mean reaches
  // the adder tree through AND gates alone. FLOOR has no bits below MEAN_W and fills the free
  // top of the first row.
  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      bps_rows[row*PROD_W+:PROD_W] = {{(PROD_W - MEAN_W) {1'b0}},
                                      {MEAN_W{bps_limit_next_q[row]}} & bps_mean_q} << row;
    end
    bps_rows[PROD_W-1:0] = bps_rows[PROD_W-1:0] | FLOOR;
  end

  // Reduce eight rows to two
  assign bps_pair = reduce(bps_rows);

  // Add the last two rows
  assign bps_bound_next = bps_pair[0+:PROD_W] + bps_pair[PROD_W+:PROD_W];

  // Register the setting once, and form the limit of the word after the one entering stage 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bps_cfg_limit_q  <= {LIMIT_W{1'b0}};
      bps_limit_q      <= {LIMIT_W{1'b0}};
      bps_limit_next_q <= {LIMIT_W{1'b0}};
    end else begin
      bps_cfg_limit_q <= cfg_bps_limit;
      if (valid_s6) begin
        bps_limit_q      <= bps_limit;
        bps_limit_next_q <= bps_limit_next;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bps_words_q <= 2'd0;
      bps_mean_q  <= {MEAN_W{1'b0}};
      bps_bound_q <= {PROD_W{1'b0}};
      outlier_s8  <= 1'b0;
    end else if (valid_s7) begin
      if (!bps_words_q[1]) bps_words_q <= bps_words_q + 2'd1;
      bps_mean_q  <= bps_mean_next;
      bps_bound_q <= bps_bound_next;
      outlier_s8  <= bps_outlier;
    end
  end

endmodule
