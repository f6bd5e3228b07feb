// Conditioner assertions

module imt_cond_checker #(
  parameter int COL_CNT_W = 2
) (
  input logic         clk,
  input logic         rst_n,
  input logic         frm_valid,
  input logic [799:0] frm_llr,
  input logic         cnd_valid_c1,
  input logic [159:0] cnd_sign_c1,
  input logic [639:0] cnd_mag_c1,
  input logic [7:0]   cnd_erase_c1,
  input logic         cnd_open_q,
  input logic         cnd_sob_c1,
  input logic [7:0]   cnd_sob_lane_c1,
  input logic         cnd_eob_c1,
  input logic [7:0]   cnd_eob_lane_c1,
  input logic [159:0] cnd_end_mask_c1,
  input logic [159:0] cnd_start_mask_c1,
  input logic         cnd_valid_c2,
  input logic         cnd_sob_c2,
  input logic         cnd_eob_c2,
  input logic [6:0]   cnd_phase_q,
  input logic [128*COL_CNT_W-1:0] cnd_col_cnt_q,
  input logic         block_cols_full,
  input logic [17:0]  block_sum,
  input logic [14:0]  block_erased,
  input logic         cnd_eob,
  input logic         cnd_sob
);

  `include "imt_params.vh"

  localparam int LANES = 160;
  localparam int MAX_SUM = 15 * 16384;
  localparam int MAX_ERASED = 16384;
  localparam int COLS = 128;
  localparam int COL_DEPTH = IMT_ERASE_COL_DEPTH;
  localparam int COL_COUNT = IMT_ERASE_COL_COUNT;
  localparam int SPEC_CNT_W = $clog2(COL_DEPTH + 1);

  typedef logic [COLS*COL_CNT_W-1:0] counts_t;

  logic [159:0] frm_sign;
  logic         erased_nonzero;
  logic [159:0] end_owner;
  logic [159:0] start_owner;
  logic         count_over;
  int           phase_at_start;
  int           phase_at_end;
  int           chk_phase;
  int           hits_end [COLS];
  int           hits_start [COLS];
  int           hits_end_c2 [COLS];
  int           hits_start_c2 [COLS];
  counts_t      counts_next;
  int           full_next;

  // Check the stored count width against the depth
  initial begin
    if (COL_CNT_W != SPEC_CNT_W)
      $error("column counts are %0d bits wide, depth %0d needs %0d", COL_CNT_W, COL_DEPTH, SPEC_CNT_W);
  end

  // Follow the block position of lane 0 apart from the unit's own phase register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_phase <= 0;
    else if (cnd_sob_c1) chk_phase <= (LANES - int'(cnd_sob_lane_c1)) % COLS;
    else if (cnd_valid_c1) chk_phase <= (chk_phase + LANES) % COLS;
  end

  always_comb begin
    erased_nonzero = 1'b0;
    hits_end = '{default: 0};
    hits_start = '{default: 0};
    for (int i = 0; i < LANES; i++) begin
      frm_sign[i] = frm_llr[i*5+4];
      end_owner[i] = cnd_open_q && (!cnd_eob_c1 || i <= cnd_eob_lane_c1);
      start_owner[i] = cnd_sob_c1 && i >= cnd_sob_lane_c1;
      if (cnd_erase_c1[i/20] && cnd_mag_c1[i*4 +: 4] != 4'd0) erased_nonzero = 1'b1;
      if (cnd_erase_c1[i/20] && cnd_valid_c1 && end_owner[i]) hits_end[(chk_phase + i) % COLS]++;
      if (cnd_erase_c1[i/20] && start_owner[i]) hits_start[(i - int'(cnd_sob_lane_c1)) % COLS]++;
    end
    count_over = 1'b0;
    for (int c = 0; c < COLS; c++) begin
      if (cnd_col_cnt_q[c*COL_CNT_W +: COL_CNT_W] > COL_DEPTH) count_over = 1'b1;
    end
    phase_at_start = (LANES - int'(cnd_sob_lane_c1)) % COLS;
    phase_at_end = (2 * COLS - 1 - int'(cnd_eob_lane_c1)) % COLS;
  end

  // Carry the column hits of each word to the stage that counts them
  always_ff @(posedge clk) begin
    hits_end_c2 <= hits_end;
    hits_start_c2 <= hits_start;
  end

  // Predict the column counts after the word in stage two
  always_comb begin
    counts_next = cnd_col_cnt_q;
    full_next = 0;
    for (int c = 0; c < COLS; c++) begin
      int depth_end;
      int depth_start;
      depth_end = int'(cnd_col_cnt_q[c*COL_CNT_W +: COL_CNT_W]) + hits_end_c2[c];
      if (depth_end > COL_DEPTH) depth_end = COL_DEPTH;
      depth_start = hits_start_c2[c] > COL_DEPTH ? COL_DEPTH : hits_start_c2[c];
      if (depth_end >= COL_DEPTH) full_next++;
      if (cnd_sob_c2) counts_next[c*COL_CNT_W +: COL_CNT_W] = COL_CNT_W'(depth_start);
      else if (cnd_valid_c2) counts_next[c*COL_CNT_W +: COL_CNT_W] = COL_CNT_W'(depth_end);
    end
  end

  // Erased lanes carry magnitude zero
  a_erased_zero: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_valid_c1 |-> !erased_nonzero);

  // The conditioned sign is the raw input sign
  a_sign_kept: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_valid_c1 |-> cnd_sign_c1 == $past(frm_sign));

  // A lane belongs to the ending block or the starting block, never both
  a_lane_owner_onehot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !(cnd_open_q && cnd_sob_c1 && (!cnd_eob_c1 || cnd_eob_lane_c1 >= cnd_sob_lane_c1)));

  // The lane masks registered a stage early match the block marks of their word
  a_end_mask: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_end_mask_c1 == end_owner);
  a_start_mask: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_start_mask_c1 == start_owner);

  // Block starts and ends alternate
  a_sob_when_closed: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_sob_c1 |-> (!cnd_open_q || cnd_eob_c1));
  a_eob_when_open: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_eob_c1 |-> cnd_open_q);

  // Block totals stay inside their symmetric ranges
  a_sum_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_eob_c2 |-> (block_sum <= MAX_SUM && block_erased <= MAX_ERASED));

  // Column counts saturate at the depth, restart with the starting part and add the ending part
  a_col_count_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !count_over);
  a_col_count_restart: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_sob_c2 |=> cnd_col_cnt_q == $past(counts_next));
  a_col_count_add: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    !cnd_sob_c2 |=> cnd_col_cnt_q == $past(counts_next));

  // The column rule counts the erasure-full columns of the block that ends
  a_cols_full: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_eob_c2 |-> block_cols_full == (full_next >= COL_COUNT));

  // Lane 0 of the word after a block start lies 160 positions past it, and the last lane of a
  // block lies in column 127
  a_phase_after_start: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_sob_c1 |=> int'(cnd_phase_q) == $past(phase_at_start));
  a_phase_at_end: assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_eob_c1 |-> int'(cnd_phase_q) == phase_at_end);

  c_cols_full: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
    cnd_eob_c2 && block_cols_full);
  c_end_and_start: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) cnd_sob && cnd_eob);
  c_valid_in: cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold) frm_valid);

endmodule

bind imt_llr_cond imt_cond_checker #(
  .COL_CNT_W(COL_CNT_W)
) u_cond_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .frm_valid         (frm_valid),
  .frm_llr           (frm_llr),
  .cnd_valid_c1      (cnd_valid_c1),
  .cnd_sign_c1       (cnd_sign_c1),
  .cnd_mag_c1        (cnd_mag_c1),
  .cnd_erase_c1      (cnd_erase_c1),
  .cnd_open_q        (cnd_open_q),
  .cnd_sob_c1        (cnd_sob_c1),
  .cnd_sob_lane_c1   (cnd_sob_lane_c1),
  .cnd_eob_c1        (cnd_eob_c1),
  .cnd_eob_lane_c1   (cnd_eob_lane_c1),
  .cnd_end_mask_c1   (cnd_end_mask_c1),
  .cnd_start_mask_c1 (cnd_start_mask_c1),
  .cnd_valid_c2      (cnd_valid_c2),
  .cnd_sob_c2        (cnd_sob_c2),
  .cnd_eob_c2        (cnd_eob_c2),
  .cnd_phase_q       (cnd_phase_q),
  .cnd_col_cnt_q     (cnd_col_cnt_q),
  .block_cols_full   (block_cols_full),
  .block_sum         (block_sum),
  .block_erased      (block_erased),
  .cnd_eob           (cnd_eob),
  .cnd_sob           (cnd_sob)
);
