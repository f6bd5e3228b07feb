// Receive output unit

module imt_out (
    input wire clk,
    input wire rst_n,

    input  wire         ro_start,
    input  wire         ro_ctx,
    input  wire         ro_oslot,
    input  wire [  2:0] ro_passes,
    input  wire [ 63:0] ro_align,
    input  wire [  6:0] ro_fail_dist,
    input  wire         ro_lock_lost,
    input  wire         ro_marker_miss,
    input  wire         ro_low_conf,
    input  wire [  2:0] ro_epoch,
    input  wire [  7:0] ro_seq,
    output wire         ro_rd_en,
    output wire         ro_rd_ctx,
    output wire [  5:0] ro_rd_pair,
    input  wire [255:0] ro_rd_dec,
    input  wire [255:0] ro_rd_h,

    input wire rel_start,
    input wire rel_oslot,

    output wire         obuf_wr_en,
    output wire         obuf_wr_slot,
    output wire [  5:0] obuf_wr_addr,
    output wire [255:0] obuf_wr_data,
    output wire         obuf_rd_en,
    output wire         obuf_rd_slot,
    output wire [  5:0] obuf_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 255..240 of a buffer word are always zero
    input  wire [255:0] obuf_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg         rx_out_valid,
    output reg [159:0] rx_out_data,
    output reg         rx_out_sob,
    output reg         rx_out_eob,
    output reg [ 31:0] rx_out_status,

    output reg         fb_valid,
    output reg         fb_fail,
    output reg  [ 2:0] fb_epoch,
    output wire        ev_blk_out,
    output wire [31:0] ev_blk_status
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer N = IMT_N;
  localparam integer K = IMT_K;
  localparam integer SYN_W = IMT_SYN_W;
  localparam integer ROW_SYN_W = SYN_W + 1;
  localparam integer PAIR_W = 6;
  localparam integer PAIR_LAST = IMT_ROWS / 2 - 1;
  localparam integer INFO_PAIRS = IMT_K / 2;
  localparam integer OBUF_W = 256;
  localparam integer INFO_PAIR_W = 2 * IMT_K;
  localparam integer WORD_W = IMT_BUS_LANES;
  localparam integer WORD_LAST = IMT_PAYLOAD_WORDS - 1;
  localparam integer ALIGN_W = IMT_ALIGN_W;
  localparam integer STATUS_W = 32;
  localparam integer BYTES = 2 * IMT_N / 8;
  localparam integer BYTE_CNT_W = 4;
  localparam integer PAIR_CNT_W = 9;
  localparam integer CORR_W = IMT_ST_CORR_W;
  localparam integer COL_ACC_W = IMT_N * ROW_SYN_W;
  localparam integer COL_OR_W = 32;
  localparam integer COL_OR_SPAN = COL_ACC_W / COL_OR_W;
  localparam integer DIST_W = IMT_FAIL_DIST_W;
  localparam integer ALIGN_BYTES = ALIGN_W / 8;

  // Payload word w starts 64 bits into the information stream
  localparam integer HEAD_W = IMT_ALIGN_W;
  localparam integer TAIL_W = INFO_PAIR_W - HEAD_W - WORD_W;
  localparam integer MID_W = WORD_W - TAIL_W;
  localparam integer PREV_W = WORD_W - HEAD_W;

  function [SYN_W-1:0] h_column;
    input integer position;
    begin
      h_column = IMT_H_COLUMNS[position*SYN_W+:SYN_W];
    end
  endfunction

  // Syndrome and overall parity of one row
  function [ROW_SYN_W-1:0] row_syndrome;
    input [N-1:0] row;
    integer j;
    reg [SYN_W-1:0] syn;
    begin
      syn = {SYN_W{1'b0}};
      for (j = 0; j < N; j = j + 1) begin
        syn = syn ^ ({SYN_W{row[j]}} & h_column(j));
      end
      row_syndrome = {^row, syn};
    end
  endfunction

  function [BYTE_CNT_W-1:0] byte_count;
    input [7:0] bits;
    integer j;
    begin
      byte_count = {BYTE_CNT_W{1'b0}};
      for (j = 0; j < 8; j = j + 1) begin
        byte_count = byte_count + {{(BYTE_CNT_W - 1) {1'b0}}, bits[j]};
      end
    end
  endfunction

  genvar i;

  // ---------------------------------------------------------------------------
  // Readout requests

  reg               chk_rd_en_q;
  reg [ PAIR_W-1:0] chk_rd_pair_q;
  reg               chk_ctx_q;
  reg               chk_slot_q;
  reg [        2:0] chk_passes_q;
  reg [ALIGN_W-1:0] chk_align_q;
  reg [ DIST_W-1:0] chk_fail_dist_q;
  reg               chk_lock_lost_q;
  reg               chk_marker_miss_q;
  reg               chk_low_conf_q;
  reg [        2:0] chk_epoch_q;
  reg [        7:0] chk_seq_q;
  // Latch the block fields, valid in the ro_start cycle only
  always @(posedge clk) begin
    if (ro_start) begin
      chk_ctx_q         <= ro_ctx;
      chk_slot_q        <= ro_oslot;
      chk_passes_q      <= ro_passes;
      chk_align_q       <= ro_align;
      chk_fail_dist_q   <= ro_fail_dist;
      chk_lock_lost_q   <= ro_lock_lost;
      chk_marker_miss_q <= ro_marker_miss;
      chk_low_conf_q    <= ro_low_conf;
      chk_epoch_q       <= ro_epoch;
      chk_seq_q         <= ro_seq;
    end
  end

  // Step through the 64 row pairs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rd_en_q   <= 1'b0;
      chk_rd_pair_q <= {PAIR_W{1'b0}};
    end else begin
      if (ro_start) begin
        chk_rd_en_q   <= 1'b1;
        chk_rd_pair_q <= {PAIR_W{1'b0}};
      end else if (chk_rd_en_q) begin
        chk_rd_en_q   <= (chk_rd_pair_q != PAIR_LAST[PAIR_W-1:0]);
        chk_rd_pair_q <= chk_rd_pair_q + 1'b1;
      end
    end
  end

  assign ro_rd_en   = chk_rd_en_q;
  assign ro_rd_ctx  = chk_ctx_q;
  assign ro_rd_pair = chk_rd_pair_q;

  // ---------------------------------------------------------------------------
  // Check pipeline, stage r1 is the cycle that returns the pair

  reg               chk_v_r1;
  reg [ PAIR_W-1:0] chk_pair_r1;
  reg               chk_v_s1;
  reg [ PAIR_W-1:0] chk_pair_s1;
  reg               chk_first_s1;
  reg               chk_last_s1;
  reg [2*SYN_W-1:0] chk_hpair_s1;
  reg [    2*N-1:0] chk_dec_s1;
  reg [    2*N-1:0] chk_h_s1;
  reg               chk_v_s2;
  reg               chk_first_s2;
  reg               chk_last_s2;
  reg               chk_v_s3;
  reg               chk_first_s3;
  reg               chk_last_s3;
  reg               chk_v_s4;
  reg               chk_last_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_v_r1 <= 1'b0;
      chk_v_s1 <= 1'b0;
      chk_v_s2 <= 1'b0;
      chk_v_s3 <= 1'b0;
      chk_v_s4 <= 1'b0;
    end else begin
      chk_v_r1 <= chk_rd_en_q;
      chk_v_s1 <= chk_v_r1;
      chk_v_s2 <= chk_v_s1;
      chk_v_s3 <= chk_v_s2;
      chk_v_s4 <= chk_v_s3;
    end
  end

  always @(posedge clk) begin
    chk_pair_r1  <= chk_rd_pair_q;
    chk_pair_s1  <= chk_pair_r1;
    chk_first_s1 <= (chk_pair_r1 == {PAIR_W{1'b0}});
    chk_last_s1  <= (chk_pair_r1 == PAIR_LAST[PAIR_W-1:0]);
    chk_hpair_s1 <= {h_column(2 * chk_pair_r1 + 1), h_column(2 * chk_pair_r1)};
    chk_dec_s1   <= ro_rd_dec;
    chk_h_s1     <= ro_rd_h;
    chk_first_s2 <= chk_first_s1;
    chk_last_s2  <= chk_last_s1;
    chk_first_s3 <= chk_first_s2;
    chk_last_s3  <= chk_last_s2;
    chk_last_s4  <= chk_last_s3;
  end

  // Write the information bits of the pair to the output buffer
  assign obuf_wr_en   = chk_v_s1 && (chk_pair_s1 < INFO_PAIRS[PAIR_W-1:0]);
  assign obuf_wr_slot = chk_slot_q;
  assign obuf_wr_addr = chk_pair_s1;
  assign obuf_wr_data = {{(OBUF_W - INFO_PAIR_W) {1'b0}}, chk_dec_s1[N+:K], chk_dec_s1[0+:K]};

  // Row syndromes
  reg [2*ROW_SYN_W-1:0] chk_row_syn_s2;
  reg                   chk_row_fail_q;

  always @(posedge clk) begin
    chk_row_syn_s2 <= {row_syndrome(chk_dec_s1[N+:N]), row_syndrome(chk_dec_s1[0+:N])};
  end

  always @(posedge clk) begin
    if (chk_v_s2) begin
      chk_row_fail_q <= (|chk_row_syn_s2) || (chk_row_fail_q && !chk_first_s2);
    end
  end

  // Accumulate column syndromes, two rows per cycle
  reg [COL_ACC_W-1:0] chk_col_acc_q;
  reg [ COL_OR_W-1:0] chk_col_or_s3;
  reg                 chk_col_fail_s4;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_col
      wire [ROW_SYN_W-1:0] col_term_s1;
      assign col_term_s1 = ({ROW_SYN_W{chk_dec_s1[i]}} & {1'b1, chk_hpair_s1[0+:SYN_W]})
          ^ ({ROW_SYN_W{chk_dec_s1[N+i]}} & {1'b1, chk_hpair_s1[SYN_W+:SYN_W]});

      always @(posedge clk) begin
        if (chk_v_s1) begin
          if (chk_first_s1) begin
            chk_col_acc_q[i*ROW_SYN_W+:ROW_SYN_W] <= col_term_s1;
          end else begin
            chk_col_acc_q[i*ROW_SYN_W+:ROW_SYN_W] <= chk_col_acc_q[i*ROW_SYN_W+:ROW_SYN_W]
                ^ col_term_s1;
          end
        end
      end
    end

    // Reduce the 1,024 accumulator bits over two cycles
    for (i = 0; i < COL_OR_W; i = i + 1) begin : g_col_or
      always @(posedge clk) begin
        chk_col_or_s3[i] <= |chk_col_acc_q[i*COL_OR_SPAN+:COL_OR_SPAN];
      end
    end
  endgenerate

  always @(posedge clk) begin
    chk_col_fail_s4 <= |chk_col_or_s3;
  end

  // Count corrected positions
  wire [             2*N-1:0] chk_diff_s1 = chk_dec_s1 ^ chk_h_s1;
  reg  [BYTES*BYTE_CNT_W-1:0] chk_byte_cnt_s2;
  reg  [      PAIR_CNT_W-1:0] chk_pair_cnt_s3;
  reg  [          CORR_W-1:0] chk_corr_q;

  generate
    for (i = 0; i < BYTES; i = i + 1) begin : g_byte_cnt
      always @(posedge clk) begin
        chk_byte_cnt_s2[i*BYTE_CNT_W+:BYTE_CNT_W] <= byte_count(chk_diff_s1[i*8+:8]);
      end
    end
  endgenerate

  // Add the 32 byte counts as a tree of five levels
  wire [16*5-1:0] chk_sum_l1;
  wire [ 8*6-1:0] chk_sum_l2;
  wire [ 4*7-1:0] chk_sum_l3;
  wire [ 2*8-1:0] chk_sum_l4;

  generate
    for (i = 0; i < 16; i = i + 1) begin : g_sum_l1
      assign chk_sum_l1[i*5+:5] = chk_byte_cnt_s2[(2*i)*4+:4] + chk_byte_cnt_s2[(2*i+1)*4+:4];
    end
    for (i = 0; i < 8; i = i + 1) begin : g_sum_l2
      assign chk_sum_l2[i*6+:6] = chk_sum_l1[(2*i)*5+:5] + chk_sum_l1[(2*i+1)*5+:5];
    end
    for (i = 0; i < 4; i = i + 1) begin : g_sum_l3
      assign chk_sum_l3[i*7+:7] = chk_sum_l2[(2*i)*6+:6] + chk_sum_l2[(2*i+1)*6+:6];
    end
    for (i = 0; i < 2; i = i + 1) begin : g_sum_l4
      assign chk_sum_l4[i*8+:8] = chk_sum_l3[(2*i)*7+:7] + chk_sum_l3[(2*i+1)*7+:7];
    end
  endgenerate

  always @(posedge clk) begin
    chk_pair_cnt_s3 <= chk_sum_l4[0+:8] + chk_sum_l4[8+:8];
  end

  always @(posedge clk) begin
    if (chk_v_s3) begin
      if (chk_first_s3) begin
        chk_corr_q <= {{(CORR_W - PAIR_CNT_W) {1'b0}}, chk_pair_cnt_s3};
      end else begin
        chk_corr_q <= chk_corr_q + {{(CORR_W - PAIR_CNT_W) {1'b0}}, chk_pair_cnt_s3};
      end
    end
  end

  // Compare the decoded alignment field
  reg               chk_align_err_q;
  reg [ALIGN_W-1:0] chk_align_diff_s2;

  always @(posedge clk) begin
    if (chk_v_s1 && chk_first_s1) begin
      chk_align_err_q   <= (chk_dec_s1[0+:ALIGN_W] != chk_align_q);
      chk_align_diff_s2 <= chk_dec_s1[0+:ALIGN_W] ^ chk_align_q;
    end
  end

  // Count the differing bits over four stages. The difference holds for the whole readout,
  // so the stages run free and settle long before the status is composed after the last pair.
  reg [ALIGN_BYTES*BYTE_CNT_W-1:0] chk_align_byte_s3;
  reg [                   4*5-1:0] chk_align_pair_s4;
  reg [                DIST_W-1:0] chk_align_dist_s5;
  reg                              chk_align_dist_over_s6;

  generate
    for (i = 0; i < ALIGN_BYTES; i = i + 1) begin : g_align_byte
      always @(posedge clk) begin
        chk_align_byte_s3[i*BYTE_CNT_W+:BYTE_CNT_W] <= byte_count(chk_align_diff_s2[i*8+:8]);
      end
    end
    for (i = 0; i < 4; i = i + 1) begin : g_align_pair
      always @(posedge clk) begin
        chk_align_pair_s4[i*5+:5] <= chk_align_byte_s3[(2*i)*BYTE_CNT_W+:BYTE_CNT_W]
            + chk_align_byte_s3[(2*i+1)*BYTE_CNT_W+:BYTE_CNT_W];
      end
    end
  endgenerate

  wire [5:0] chk_align_low_s4 = chk_align_pair_s4[0+:5] + chk_align_pair_s4[5+:5];
  wire [5:0] chk_align_high_s4 = chk_align_pair_s4[10+:5] + chk_align_pair_s4[15+:5];

  always @(posedge clk) begin
    chk_align_dist_s5      <= {1'b0, chk_align_low_s4} + {1'b0, chk_align_high_s4};
    chk_align_dist_over_s6 <= (chk_align_dist_s5 > chk_fail_dist_q);
  end

  // Compose the status word after the last pair
  wire chk_uncorr_s4 = chk_row_fail_q || chk_col_fail_s4;
  wire chk_clean_s4 = !chk_uncorr_s4 && !chk_align_err_q && !chk_lock_lost_q && !chk_low_conf_q;
  wire [STATUS_W-1:0] chk_status_s4;

  assign chk_status_s4[IMT_ST_CLEAN]                  = chk_clean_s4;
  assign chk_status_s4[IMT_ST_UNCORR]                 = chk_uncorr_s4;
  assign chk_status_s4[IMT_ST_LOCK_LOST]              = chk_lock_lost_q;
  assign chk_status_s4[IMT_ST_MARK_MISS]              = chk_marker_miss_q;
  assign chk_status_s4[IMT_ST_LOW_CONF]               = chk_low_conf_q;
  assign chk_status_s4[IMT_ST_ALIGN_ERR]              = chk_align_err_q;
  assign chk_status_s4[IMT_ST_PASSES_LO+:IMT_PASS_W]  = chk_passes_q;
  assign chk_status_s4[IMT_ST_CORR_LO+:IMT_ST_CORR_W] = chk_corr_q;
  assign chk_status_s4[IMT_ST_SEQ_LO+:IMT_ST_SEQ_W]   = chk_seq_q;

  // Keep one status, epoch and quality verdict per output slot
  reg [   2*STATUS_W-1:0] chk_status_q;
  reg [2*IMT_EPOCH_W-1:0] chk_epoch_slot_q;
  reg [              1:0] chk_dist_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_status_q     <= {2 * STATUS_W{1'b0}};
      chk_epoch_slot_q <= {2 * IMT_EPOCH_W{1'b0}};
      chk_dist_slot_q  <= 2'b00;
    end else if (chk_v_s4 && chk_last_s4) begin
      chk_status_q[chk_slot_q*STATUS_W+:STATUS_W]           <= chk_status_s4;
      chk_epoch_slot_q[chk_slot_q*IMT_EPOCH_W+:IMT_EPOCH_W] <= chk_epoch_q;
      chk_dist_slot_q[chk_slot_q]                           <= chk_align_dist_over_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // Release

  reg                       rel_busy_q;
  reg  [IMT_WORD_IDX_W-1:0] rel_word_q;
  reg  [               2:0] rel_phase_q;
  reg  [               5:0] rel_addr_q;
  reg                       rel_slot_q;
  reg  [      STATUS_W-1:0] rel_status_q;
  reg  [   IMT_EPOCH_W-1:0] rel_epoch_q;
  reg                       rel_align_dist_over_q;

  // Word w needs a new buffer word unless w is a nonzero multiple of three.
  // Word 89 would need word 60, which does not exist, so zeros are shifted in.
  wire                      rel_first_s0 = (rel_word_q == {IMT_WORD_IDX_W{1'b0}});
  wire                      rel_last_s0 = (rel_word_q == WORD_LAST[IMT_WORD_IDX_W-1:0]);
  wire                      rel_shift_s0 = rel_busy_q && (rel_first_s0 || !rel_phase_q[0]);
  wire                      rel_read_s0 = rel_shift_s0 && !rel_last_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_busy_q  <= 1'b0;
      rel_word_q  <= {IMT_WORD_IDX_W{1'b0}};
      rel_phase_q <= 3'b001;
      rel_addr_q  <= 6'd0;
      rel_slot_q  <= 1'b0;
    end else if (rel_start) begin
      rel_busy_q  <= 1'b1;
      rel_word_q  <= {IMT_WORD_IDX_W{1'b0}};
      rel_phase_q <= 3'b001;
      rel_addr_q  <= 6'd0;
      rel_slot_q  <= rel_oslot;
    end else if (rel_busy_q) begin
      rel_busy_q  <= !rel_last_s0;
      rel_word_q  <= rel_word_q + 1'b1;
      rel_phase_q <= {rel_phase_q[1:0], rel_phase_q[2]};
      if (rel_read_s0) begin
        rel_addr_q <= rel_addr_q + 1'b1;
      end
    end
  end

  // Take the block's status when the release starts
  always @(posedge clk) begin
    if (rel_start) begin
      rel_status_q          <= chk_status_q[rel_oslot*STATUS_W+:STATUS_W];
      rel_epoch_q           <= chk_epoch_slot_q[rel_oslot*IMT_EPOCH_W+:IMT_EPOCH_W];
      rel_align_dist_over_q <= chk_dist_slot_q[rel_oslot];
    end
  end

  assign obuf_rd_en   = rel_read_s0;
  assign obuf_rd_slot = rel_slot_q;
  assign obuf_rd_addr = rel_addr_q;

  // Stage s1 holds the read cycle, s2 the word assembly
  reg                   rel_v_s1;
  reg                   rel_shift_s1;
  reg                   rel_read_s1;
  reg [            2:0] rel_phase_s1;
  reg                   rel_first_s1;
  reg                   rel_last_s1;
  reg                   rel_v_s2;
  reg [            2:0] rel_phase_s2;
  reg                   rel_first_s2;
  reg                   rel_last_s2;
  reg [   STATUS_W-1:0] rel_status_s2;
  reg [IMT_EPOCH_W-1:0] rel_epoch_s2;
  reg                   rel_align_dist_over_s2;
  reg [INFO_PAIR_W-1:0] rel_cur_q;
  reg [     PREV_W-1:0] rel_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_v_s1 <= 1'b0;
      rel_v_s2 <= 1'b0;
    end else begin
      rel_v_s1 <= rel_busy_q;
      rel_v_s2 <= rel_v_s1;
    end
  end

  always @(posedge clk) begin
    rel_shift_s1 <= rel_shift_s0;
    rel_read_s1  <= rel_read_s0;
    rel_phase_s1 <= rel_phase_q;
    rel_first_s1 <= rel_first_s0;
    rel_last_s1  <= rel_last_s0;
    rel_phase_s2 <= rel_phase_s1;
    rel_first_s2 <= rel_first_s1;
    rel_last_s2  <= rel_last_s1;
  end

  // Move the status along with word 0, because the next release can start before word 89 is out
  always @(posedge clk) begin
    if (rel_v_s1 && rel_first_s1) begin
      rel_status_s2          <= rel_status_q;
      rel_epoch_s2           <= rel_epoch_q;
      rel_align_dist_over_s2 <= rel_align_dist_over_q;
    end
  end

  // Shift the buffer word into a window, keeping what later words need of the previous one
  always @(posedge clk) begin
    if (rel_v_s1 && rel_shift_s1) begin
      rel_prev_q <= rel_cur_q[INFO_PAIR_W-PREV_W+:PREV_W];
      rel_cur_q  <= rel_read_s1 ? obuf_rd_data[INFO_PAIR_W-1:0] : {INFO_PAIR_W{1'b0}};
    end
  end

  // Select the payload word by its phase
  wire [WORD_W-1:0] rel_word_s2 =
      ({WORD_W{rel_phase_s2[0]}} & rel_cur_q[HEAD_W+:WORD_W])
      | ({WORD_W{rel_phase_s2[1]}} & {rel_cur_q[0+:MID_W], rel_prev_q[PREV_W-TAIL_W+:TAIL_W]})
      | ({WORD_W{rel_phase_s2[2]}} & {rel_cur_q[0+:HEAD_W], rel_prev_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_out_valid  <= 1'b0;
      rx_out_data   <= {WORD_W{1'b0}};
      rx_out_sob    <= 1'b0;
      rx_out_eob    <= 1'b0;
      rx_out_status <= {STATUS_W{1'b0}};
      fb_valid      <= 1'b0;
      fb_fail       <= 1'b0;
      fb_epoch      <= {IMT_EPOCH_W{1'b0}};
    end else begin
      rx_out_valid <= rel_v_s2;
      rx_out_data <= rel_v_s2 ? rel_word_s2 : {WORD_W{1'b0}};
      rx_out_sob <= rel_v_s2 && rel_first_s2;
      rx_out_eob <= rel_v_s2 && rel_last_s2;
      rx_out_status <= (rel_v_s2 && rel_last_s2) ? rel_status_s2 : {STATUS_W{1'b0}};
      fb_valid <= rel_v_s2 && rel_first_s2;
      fb_fail <= rel_v_s2 && rel_first_s2
          && (rel_status_s2[IMT_ST_UNCORR] || rel_align_dist_over_s2)
          && !rel_status_s2[IMT_ST_MARK_MISS];
      fb_epoch <= (rel_v_s2 && rel_first_s2) ? rel_epoch_s2 : {IMT_EPOCH_W{1'b0}};
    end
  end

  assign ev_blk_out    = rx_out_eob;
  assign ev_blk_status = rx_out_status;

endmodule
