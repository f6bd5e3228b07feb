// Pilot lane search

module imt_crx_pilot_lane (
    input wire clk,
    input wire rst_n,

    input wire lane_run,
    input wire lane_clear,
    input wire [7:0] margin,
    input wire [21*20-1:0] pow_x,
    input wire [21*20-1:0] pow_y,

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
  localparam integer SEQ_MUL_BEGIN = CRX_SYMS + 1;
  localparam integer SEQ_MUL_STEPS = PIL_MARGIN_W / 2;
  localparam integer SEQ_PASS = SEQ_MUL_BEGIN + SEQ_MUL_STEPS;
  localparam integer SEQ_DONE = SEQ_PASS + 1;
  localparam [PIL_LANE_CNT_W-1:0] CNT_WORDS = CRX_LANE_WORDS[PIL_LANE_CNT_W-1:0];
  localparam [PIL_LANE_CNT_W-1:0] CNT_LAST_SUM = CNT_WORDS - 1'b1;
  localparam [PIL_LANE_CNT_W-1:0] CNT_REPORT = PIL_LANE_REPORT[PIL_LANE_CNT_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_SCAN_END_C = SEQ_SCAN_END[PIL_SEQ_W-1:0];
  localparam [PIL_SEQ_W-1:0] SEQ_MUL_BEGIN_C = SEQ_MUL_BEGIN[PIL_SEQ_W-1:0];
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

  // Sum the lane powers of the arriving words
  integer j;
  always @(posedge clk) begin
    if (lane_run && lane_add) begin
      for (j = 0; j < CRX_SYMS; j = j + 1) begin
        if (lane_first) begin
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
    end else if (lane_run && lane_last_sum) begin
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

  always @(posedge clk) begin
    if (seq_scan) begin
      cand_x    <= sum_x[seq_cnt];
      cand_y    <= sum_y[seq_cnt];
      cand_lane <= seq_cnt;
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

  // Multiply the second power by the margin, two bits per cycle
  reg [PIL_PROD_W-1:0] prod_x;
  reg [PIL_PROD_W-1:0] prod_y;

  wire seq_mul = seq_busy && seq_cnt >= SEQ_MUL_BEGIN_C && seq_cnt < SEQ_PASS_C;
  wire [1:0] mul_step = seq_cnt[1:0] - SEQ_MUL_BEGIN[1:0];
  wire [1:0] mul_bits = margin[{mul_step, 1'b0}+:2];
  wire [4:0] mul_shift = {2'b00, mul_step, 1'b0};
  wire [PIL_PROD_W-1:0] second_x_ext = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, second_x};
  wire [PIL_PROD_W-1:0] second_y_ext = {{(PIL_PROD_W - PIL_SUM_W) {1'b0}}, second_y};
  wire [PIL_PROD_W-1:0] part_x = (mul_bits[0] ? (second_x_ext << mul_shift) : {PIL_PROD_W{1'b0}})
      + (mul_bits[1] ? (second_x_ext << (mul_shift + 5'd1)) : {PIL_PROD_W{1'b0}});
  wire [PIL_PROD_W-1:0] part_y = (mul_bits[0] ? (second_y_ext << mul_shift) : {PIL_PROD_W{1'b0}})
      + (mul_bits[1] ? (second_y_ext << (mul_shift + 5'd1)) : {PIL_PROD_W{1'b0}});

  always @(posedge clk) begin
    if (seq_mul) begin
      if (seq_cnt == SEQ_MUL_BEGIN_C) begin
        prod_x <= (second_x_ext << 6) + part_x;
        prod_y <= (second_y_ext << 6) + part_y;
      end else begin
        prod_x <= prod_x + part_x;
        prod_y <= prod_y + part_y;
      end
    end
  end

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
