// Pilot lane search

module imt_crx_pilot_lane (
    input wire clk,
    input wire rst_n,

    input wire lane_run,
    input wire lane_clear,
    input wire [7:0] margin,
    input wire [419:0] pow_x,
    input wire [419:0] pow_y,

    output wire       lane_report,
    output reg        res_ok,
    output reg  [4:0] res_lane_x,
    output reg  [4:0] res_lane_y,
    output reg  [4:0] res_lane,
    output reg  [1:0] res_delay,
    output reg        res_delay_y
);

  `include "imt_crx_params.vh"
  `include "imt_crx_pilot.vh"

  localparam integer SEQ_SCAN_END = CRX_SYMS;
  localparam integer SEQ_MUL_LOAD = CRX_SYMS + 1;
  localparam integer SEQ_ABSORB = SEQ_MUL_LOAD + PIL_MARGIN_W + 1;
  localparam integer SEQ_PASS = SEQ_ABSORB + 1;
  localparam integer SEQ_DONE = SEQ_PASS + 1;
  localparam integer PROD_LO_W = PIL_PROD_W / 2;
  localparam integer PROD_HI_W = PIL_PROD_W - PROD_LO_W;
  localparam [PIL_LANE_CNT_W-1:0] CNT_WORDS = CRX_LANE_WORDS[PIL_LANE_CNT_W-1:0];
  localparam [PIL_LANE_CNT_W-1:0] CNT_LAST_SUM = CNT_WORDS - 1'b1;
  localparam [PIL_LANE_CNT_W-1:0] CNT_REPORT = PIL_LANE_REPORT[PIL_LANE_CNT_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_SCAN_END_C = SEQ_SCAN_END[PIL_SEQ_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_MUL_LOAD_C = SEQ_MUL_LOAD[PIL_SEQ_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_ABSORB_C = SEQ_ABSORB[PIL_SEQ_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_PASS_C = SEQ_PASS[PIL_SEQ_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_DONE_C = SEQ_DONE[PIL_SEQ_W-1:0];
  localparam [4:0] LANE_LAST = CRX_SYMS[4:0] - 5'd1;
  localparam [4:0] LANE_BEFORE_LAST = CRX_SYMS[4:0] - 5'd2;

  // Release counter and sums
  reg  [PIL_LANE_CNT_W-1:0] lane_cnt;
  reg  [     PIL_SUM_W-1:0] sum_x                                           [0:CRX_SYMS-1];
  reg  [     PIL_SUM_W-1:0] sum_y                                           [0:CRX_SYMS-1];

  wire                      lane_first = lane_cnt == {PIL_LANE_CNT_W{1'b0}};
  wire                      lane_add = lane_cnt < CNT_WORDS;
  wire                      lane_last_sum = lane_cnt == CNT_LAST_SUM;

  assign lane_report = lane_run && lane_cnt == CNT_REPORT;

  // Count the releases in LANE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_cnt <= {PIL_LANE_CNT_W{1'b0}};
    end else if (lane_clear || lane_report) begin
      lane_cnt <= {PIL_LANE_CNT_W{1'b0}};
    end else if (lane_run) begin
      lane_cnt <= lane_cnt + 1'b1;
    end
  end

  // Add one cycle after the release, so the state decode does not meet the adders
  reg add_en;
  reg add_first;
  reg add_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_en    <= 1'b0;
      add_first <= 1'b0;
      add_last  <= 1'b0;
    end else begin
      add_en    <= lane_run && lane_add;
      add_first <= lane_first;
      add_last  <= lane_last_sum;
    end
  end

  // Sum the lane powers of the arriving words
  integer j;
  always @(posedge clk) begin
    if (add_en) begin
      for (j = 0; j < CRX_SYMS; j = j + 1) begin
        if (add_first) begin
          sum_x[j] <= {{(PIL_SUM_W - PIL_POW_W) {1'b0}}, pow_x[j*PIL_POW_W+:PIL_POW_W]};
          sum_y[j] <= {{(PIL_SUM_W - PIL_POW_W) {1'b0}}, pow_y[j*PIL_POW_W+:PIL_POW_W]};
        end else begin
          sum_x[j] <= sum_x[j] + {{(PIL_SUM_W - PIL_POW_W) {1'b0}}, pow_x[j*PIL_POW_W+:PIL_POW_W]};
          sum_y[j] <= sum_y[j] + {{(PIL_SUM_W - PIL_POW_W) {1'b0}}, pow_y[j*PIL_POW_W+:PIL_POW_W]};
        end
      end
    end
  end

  // Sequencer after the last sum
  reg [PIL_SEQ_W-1:0] seq_cnt;
  reg                 seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cnt  <= {PIL_SEQ_W{1'b0}};
      seq_busy <= 1'b0;
    end else if (add_en && add_last) begin
      seq_cnt  <= {PIL_SEQ_W{1'b0}};
      seq_busy <= 1'b1;
    end else if (seq_busy) begin
      seq_cnt  <= seq_cnt + 1'b1;
      seq_busy <= seq_cnt != SEQ_DONE_C;
    end
  end

  // Read one lane per cycle
  reg  [PIL_SUM_W-1:0] cand_x;
  reg  [PIL_SUM_W-1:0] cand_y;
  reg  [          4:0] cand_lane;
  reg                  cand_valid;

  wire                 seq_scan = seq_busy && seq_cnt < SEQ_SCAN_END_C;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= seq_scan;
    end
  end

  integer k;
  always @(posedge clk) begin
    if (seq_scan) begin
      for (k = 0; k < CRX_SYMS; k = k + 1) begin
        if (seq_cnt == k[PIL_SEQ_W-1:0]) begin
          cand_x <= sum_x[k];
          cand_y <= sum_y[k];
        end
      end
      cand_lane <= seq_cnt[4:0];
    end
  end

  // Keep the margin of the release that made the last sum
  reg [PIL_MARGIN_W-1:0] seq_margin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_margin <= {PIL_MARGIN_W{1'b0}};
    end else if (lane_run && lane_last_sum) begin
      seq_margin <= margin;
    end
  end

  // Keep the best and the second lane power
  reg  [PIL_SUM_W-1:0] best_x;
  reg  [PIL_SUM_W-1:0] best_y;
  reg  [PIL_SUM_W-1:0] second_x;
  reg  [PIL_SUM_W-1:0] second_y;
  reg  [          4:0] best_lane_x;
  reg  [          4:0] best_lane_y;

  wire                 cand_first = cand_lane == 5'd0;

  always @(posedge clk) begin
    if (cand_valid) begin
      if (cand_first) begin
        best_x      <= cand_x;
        best_lane_x <= cand_lane;
        second_x    <= {PIL_SUM_W{1'b0}};
      end else if (cand_x > best_x) begin
        best_x      <= cand_x;
        best_lane_x <= cand_lane;
        second_x    <= best_x;
      end else if (cand_x > second_x) begin
        second_x <= cand_x;
      end

      if (cand_first) begin
        best_y      <= cand_y;
        best_lane_y <= cand_lane;
        second_y    <= {PIL_SUM_W{1'b0}};
      end else if (cand_y > best_y) begin
        best_y      <= cand_y;
        best_lane_y <= cand_lane;
        second_y    <= best_y;
      end else if (cand_y > second_y) begin
        second_y <= cand_y;
      end
    end
  end

  // Multiply the second power by the margin, one bit per cycle
  // The product is kept as two halves with the carry between them taken one
  // cycle late, so no cycle holds a full-width adder. A last cycle adds the
  // final carry.
  reg                     mul_load;
  reg                     mul_step;
  reg                     mul_absorb;
  reg  [  PIL_PROD_W-1:0] mul_base_x;
  reg  [  PIL_PROD_W-1:0] mul_base_y;
  reg  [PIL_MARGIN_W-1:0] mul_bits;
  reg  [   PROD_LO_W-1:0] prod_lo_x;
  reg  [   PROD_LO_W-1:0] prod_lo_y;
  reg  [   PROD_HI_W-1:0] prod_hi_x;
  reg  [   PROD_HI_W-1:0] prod_hi_y;
  reg                     carry_x;
  reg                     carry_y;

  wire [   PIL_SEQ_W-1:0] seq_next = seq_cnt + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_load   <= 1'b0;
      mul_step   <= 1'b0;
      mul_absorb <= 1'b0;
    end else begin
      mul_load   <= seq_busy && seq_next == SEQ_MUL_LOAD_C;
      mul_step   <= seq_busy && seq_next > SEQ_MUL_LOAD_C && seq_next < SEQ_ABSORB_C;
      mul_absorb <= seq_busy && seq_next == SEQ_ABSORB_C;
    end
  end

  wire [PIL_PROD_W-1:0] second_x_ext = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, second_x};
  wire [PIL_PROD_W-1:0] second_y_ext = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, second_y};
  wire [PIL_PROD_W-1:0] second_x_scaled = second_x_ext << 6;
  wire [PIL_PROD_W-1:0] second_y_scaled = second_y_ext << 6;
  wire [PIL_PROD_W-1:0] part_x = mul_bits[0] ? mul_base_x : {PIL_PROD_W{1'b0}};
  wire [PIL_PROD_W-1:0] part_y = mul_bits[0] ? mul_base_y : {PIL_PROD_W{1'b0}};
  wire [PROD_LO_W:0] sum_lo_x = {1'b0, prod_lo_x} + {1'b0, part_x[PROD_LO_W-1:0]};
  wire [PROD_LO_W:0] sum_lo_y = {1'b0, prod_lo_y} + {1'b0, part_y[PROD_LO_W-1:0]};

  always @(posedge clk) begin
    if (mul_load) begin
      mul_base_x <= second_x_ext;
      mul_base_y <= second_y_ext;
      mul_bits   <= seq_margin;
      prod_lo_x  <= second_x_scaled[PROD_LO_W-1:0];
      prod_lo_y  <= second_y_scaled[PROD_LO_W-1:0];
      prod_hi_x  <= second_x_scaled[PIL_PROD_W-1:PROD_LO_W];
      prod_hi_y  <= second_y_scaled[PIL_PROD_W-1:PROD_LO_W];
      carry_x    <= 1'b0;
      carry_y    <= 1'b0;
    end else if (mul_step) begin
      mul_base_x <= mul_base_x << 1;
      mul_base_y <= mul_base_y << 1;
      mul_bits <= mul_bits >> 1;
      prod_lo_x <= sum_lo_x[PROD_LO_W-1:0];
      prod_lo_y <= sum_lo_y[PROD_LO_W-1:0];
      carry_x <= sum_lo_x[PROD_LO_W];
      carry_y <= sum_lo_y[PROD_LO_W];
      prod_hi_x <= prod_hi_x + part_x[PIL_PROD_W-1:PROD_LO_W] + {{(PROD_HI_W - 1) {1'b0}}, carry_x};
      prod_hi_y <= prod_hi_y + part_y[PIL_PROD_W-1:PROD_LO_W] + {{(PROD_HI_W - 1) {1'b0}}, carry_y};
    end else if (mul_absorb) begin
      carry_x   <= 1'b0;
      carry_y   <= 1'b0;
      prod_hi_x <= prod_hi_x + {{(PROD_HI_W - 1) {1'b0}}, carry_x};
      prod_hi_y <= prod_hi_y + {{(PROD_HI_W - 1) {1'b0}}, carry_y};
    end
  end

  wire [PIL_PROD_W-1:0] prod_x = {prod_hi_x, prod_lo_x};
  wire [PIL_PROD_W-1:0] prod_y = {prod_hi_y, prod_lo_y};

  // Apply the margin and the alignment rule
  wire [PIL_PROD_W-1:0] best_x_scaled = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, best_x} << 6;
  wire [PIL_PROD_W-1:0] best_y_scaled = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, best_y} << 6;
  wire                  pass_x = best_x_scaled > prod_x;
  wire                  pass_y = best_y_scaled > prod_y;
  wire [           5:0] lane_diff = {1'b0, best_lane_y} - {1'b0, best_lane_x};
  wire [           4:0] skew = lane_diff[5] ? lane_diff[4:0] + CRX_SYMS[4:0] : lane_diff[4:0];
  wire                  skew_none = skew == 5'd0;
  wire                  skew_x = skew == 5'd1 || skew == 5'd2;
  wire                  skew_y = skew == LANE_LAST || skew == LANE_BEFORE_LAST;
  wire [           1:0] skew_back = CRX_SYMS[1:0] - skew[1:0];
  wire                  seq_pass = seq_busy && seq_cnt == SEQ_PASS_C;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ok      <= 1'b0;
      res_lane_x  <= 5'd0;
      res_lane_y  <= 5'd0;
      res_lane    <= 5'd0;
      res_delay   <= 2'd0;
      res_delay_y <= 1'b0;
    end else if (seq_pass) begin
      res_ok      <= pass_x && pass_y && (skew_none || skew_x || skew_y);
      res_lane_x  <= best_lane_x;
      res_lane_y  <= best_lane_y;
      res_lane    <= skew_x ? best_lane_y : best_lane_x;
      res_delay   <= skew_x ? skew[1:0] : (skew_y ? skew_back : 2'd0);
      res_delay_y <= skew_y;
    end
  end

endmodule
