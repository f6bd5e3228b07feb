// Transmit row and column encoders

module imt_tx_enc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enc_data_s2,
    input  wire         enc_parity_s2,
    input  wire         enc_two_s2,
    input  wire [119:0] enc_row_a_s2,
    input  wire [119:0] enc_row_b_s2,
    input  wire [  6:0] enc_row_idx_s2,
    input  wire [  3:0] enc_pair_s2,
    output wire [  1:0] enc_push_rows,
    output wire [127:0] enc_push_a,
    output wire [127:0] enc_push_b
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer CHECK_W = IMT_N - IMT_K;
  localparam integer PARITY_BIT = CHECK_W - 1;
  localparam integer PAIRS = CHECK_W / 2;

  genvar i;
  genvar c;

  // Coefficients of one message position: bits 6..0 its syndrome column,
  // bit 7 its share of the overall parity, which is the parity of the
  // message bit itself and of the check bits it sets.
  function [CHECK_W-1:0] position_coef;
    input integer position;
    reg [IMT_SYN_W-1:0] column;
    begin
      column = IMT_H_COLUMNS[position*IMT_SYN_W+:IMT_SYN_W];
      position_coef = {~^column, column};
    end
  endfunction

  function [IMT_K-1:0] check_mask;
    input [2:0] check_bit;
    integer j;
    reg [CHECK_W-1:0] coef;
    begin
      for (j = 0; j < IMT_K; j = j + 1) begin
        coef = position_coef(j);
        check_mask[j] = coef[check_bit];
      end
    end
  endfunction

  // Two parity matrices
  wire [CHECK_W-1:0] enc_check_a_s2;
  wire [CHECK_W-1:0] enc_check_b_s2;

  generate
    for (i = 0; i < CHECK_W; i = i + 1) begin : g_check
      localparam [IMT_K-1:0] MASK = check_mask(i);
      assign enc_check_a_s2[i] = ^(enc_row_a_s2 & MASK);
      assign enc_check_b_s2[i] = ^(enc_row_b_s2 & MASK);
    end
  endgenerate

  // Place check bits, x^6 first after the message
  wire [IMT_N-1:0] enc_word_a_s2;
  wire [IMT_N-1:0] enc_word_b_s2;

  assign enc_word_a_s2[IMT_K-1:0] = enc_row_a_s2;
  assign enc_word_b_s2[IMT_K-1:0] = enc_row_b_s2;
  assign enc_word_a_s2[IMT_N-1]   = enc_check_a_s2[PARITY_BIT];
  assign enc_word_b_s2[IMT_N-1]   = enc_check_b_s2[PARITY_BIT];

  generate
    for (i = 0; i < IMT_SYN_W; i = i + 1) begin : g_place
      assign enc_word_a_s2[IMT_K+i] = enc_check_a_s2[IMT_SYN_W-1-i];
      assign enc_word_b_s2[IMT_K+i] = enc_check_b_s2[IMT_SYN_W-1-i];
    end
  endgenerate

  // Look up the column coefficients of both rows
  wire [CHECK_W-1:0] enc_coef_a_s2;
  wire [CHECK_W-1:0] enc_coef_b_s2;
  wire [6:0] enc_row_idx_b_s2;

  assign enc_row_idx_b_s2 = enc_row_idx_s2 + 7'd1;
  assign enc_coef_a_s2 = {
    ~^IMT_H_COLUMNS[enc_row_idx_s2*IMT_SYN_W+:IMT_SYN_W],
    IMT_H_COLUMNS[enc_row_idx_s2*IMT_SYN_W+:IMT_SYN_W]
  };
  assign enc_coef_b_s2 = {
    ~^IMT_H_COLUMNS[enc_row_idx_b_s2*IMT_SYN_W+:IMT_SYN_W],
    IMT_H_COLUMNS[enc_row_idx_b_s2*IMT_SYN_W+:IMT_SYN_W]
  };

  // Stage 3 registers
  reg               enc_data_s3;
  reg               enc_parity_s3;
  reg               enc_two_s3;
  reg [  PAIRS-1:0] enc_pair_s3;
  reg [  IMT_N-1:0] enc_word_a_s3;
  reg [  IMT_N-1:0] enc_word_b_s3;
  reg [CHECK_W-1:0] enc_coef_a_s3;
  reg [CHECK_W-1:0] enc_coef_b_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_data_s3   <= 1'b0;
      enc_parity_s3 <= 1'b0;
      enc_two_s3    <= 1'b0;
      enc_pair_s3   <= {PAIRS{1'b0}};
    end else begin
      enc_data_s3   <= enc_data_s2;
      enc_parity_s3 <= enc_parity_s2;
      enc_two_s3    <= enc_two_s2;
      enc_pair_s3   <= enc_pair_s2;
    end
  end

  always @(posedge clk) begin
    if (enc_data_s2) begin
      enc_word_a_s3 <= enc_word_a_s2;
      enc_word_b_s3 <= enc_word_b_s2;
      enc_coef_a_s3 <= enc_coef_a_s2;
      enc_coef_b_s3 <= enc_two_s2 ? enc_coef_b_s2 : {CHECK_W{1'b0}};
    end
  end

  // Column encoders, two rows per cycle
  reg  [IMT_N*CHECK_W-1:0] enc_col_q;
  wire [IMT_N*CHECK_W-1:0] enc_col_next;

  generate
    for (c = 0; c < IMT_N; c = c + 1) begin : g_column
      assign enc_col_next[c*CHECK_W+:CHECK_W] =
          enc_col_q[c*CHECK_W+:CHECK_W]
          ^ ({CHECK_W{enc_word_a_s3[c]}} & enc_coef_a_s3)
          ^ ({CHECK_W{enc_word_b_s3[c]}} & enc_coef_b_s3);
    end
  endgenerate

  // Clear the columns with the last parity pair, which frees them for row 0
  // of the next block in the following cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_col_q <= {IMT_N * CHECK_W{1'b0}};
    end else if (enc_parity_s3 && enc_pair_s3[PAIRS-1]) begin
      enc_col_q <= {IMT_N * CHECK_W{1'b0}};
    end else if (enc_data_s3) begin
      enc_col_q <= enc_col_next;
    end
  end

  // Select the parity pair, rows 120 + 2k and 121 + 2k
  wire [IMT_N-1:0] enc_parity_a;
  wire [IMT_N-1:0] enc_parity_b;

  generate
    for (c = 0; c < IMT_N; c = c + 1) begin : g_pair
      wire [CHECK_W-1:0] column = enc_col_q[c*CHECK_W+:CHECK_W];
      assign enc_parity_a[c] = |(enc_pair_s3 &{column[0], column[2], column[4], column[6]});
      assign enc_parity_b[c] = |(enc_pair_s3 &{column[7], column[1], column[3], column[5]});
    end
  endgenerate

  // Push data rows or a parity pair
  assign enc_push_a = ({IMT_N{enc_data_s3}} & enc_word_a_s3)
                    | ({IMT_N{enc_parity_s3}} & enc_parity_a);
  assign enc_push_b = ({IMT_N{enc_data_s3}} & enc_word_b_s3)
                    | ({IMT_N{enc_parity_s3}} & enc_parity_b);
  assign enc_push_rows = {enc_parity_s3 | (enc_data_s3 & enc_two_s3), enc_data_s3 & ~enc_two_s3};

endmodule
