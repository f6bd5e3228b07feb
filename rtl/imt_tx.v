// Transmit path

module imt_tx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         tx_in_valid,
    output wire         tx_in_ready,
    input  wire [159:0] tx_in_data,
    input  wire         tx_in_sob,
    output wire         tx_in_eob,
    output wire         tx_out_valid,
    output wire [159:0] tx_out_data,
    input  wire [ 63:0] cfg_align,
    output wire         ev_tx_block,
    output wire         ev_tx_underrun,
    output wire         ev_tx_sync_err,
    output wire         st_tx_in_step
);

  `include "imt_params.vh"

  localparam integer WORD_W = IMT_BUS_LANES;
  localparam integer PARTIAL_W = 104;
  localparam integer RESIDUE_W = 96;
  localparam [6:0] LAST_SLOT = 7'd89;
  localparam integer PAIRS = 4;
  localparam [1:0] LAST_PAIR = 2'd3;

  // Step keeping states
  localparam [1:0] STEP_OUT = 2'd0;
  localparam [1:0] STEP_IN = 2'd1;
  localparam [1:0] STEP_HOLD = 2'd2;

  // Row FIFO and pacing
  localparam integer FIFO_ROWS = 12;
  localparam [3:0] FIFO_WRAP = 4'd12;
  localparam [3:0] FIFO_LAST = 4'd11;
  localparam [3:0] ISSUE_LIMIT = 4'd10;

  // Start the gearbox in cycle 6 after reset, when the row FIFO holds 4 rows.
  // Row production does not depend on the source, so the FIFO never runs dry.
  localparam [2:0] START_CYCLES = 3'd5;

  // Word phases within a group of three words, which fill four rows
  localparam integer PH_0 = 0;
  localparam integer PH_1 = 1;
  localparam integer PH_2 = 2;

  // Gearbox states by the bits left over from the last line word
  localparam integer GB_0 = 0;
  localparam integer GB_96 = 1;
  localparam integer GB_64 = 2;
  localparam integer GB_32 = 3;

  integer                   e;

  // Operation sequence: 90 word slots, then 4 parity pairs
  reg                       tx_issue_q;
  reg                       tx_word_op_q;
  reg     [            6:0] tx_slot_q;
  reg     [            1:0] tx_pair_q;
  reg     [            2:0] tx_phase_q;
  reg     [            6:0] tx_row_q;
  reg     [            3:0] tx_credit_q;
  reg     [            1:0] tx_step_q;
  reg     [     WORD_W-1:0] tx_hold_q;
  reg     [IMT_ALIGN_W-1:0] tx_hold_align_q;

  wire                      tx_issue_word;
  wire                      tx_issue_pair;
  wire                      tx_slot_first;
  wire                      tx_slot_last;
  wire                      tx_in_step;
  wire                      tx_holding;

  assign tx_issue_word = rst_n & tx_issue_q & tx_word_op_q;
  assign tx_issue_pair = rst_n & tx_issue_q & ~tx_word_op_q;
  assign tx_slot_first = tx_slot_q == 7'd0;
  assign tx_slot_last = tx_slot_q == LAST_SLOT;
  assign tx_in_step = tx_step_q == STEP_IN;
  assign tx_holding = tx_step_q == STEP_HOLD;

  // Payload port
  wire tx_sob_agrees;
  wire tx_sel_port;
  wire tx_sel_held;

  // The zero select is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire tx_sel_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tx_hold_load;

  assign tx_in_ready = tx_issue_word & ~tx_holding;
  assign tx_in_eob = tx_in_ready & tx_slot_last;
  assign tx_sob_agrees = tx_in_sob == tx_slot_first;

  assign tx_sel_port = tx_issue_word & tx_in_valid & tx_in_sob & tx_slot_first & ~tx_holding
                     | tx_issue_word & tx_in_valid & ~tx_in_sob & ~tx_slot_first & tx_in_step;
  assign tx_sel_held = tx_issue_word & tx_holding & tx_slot_first;
  assign tx_sel_zero = tx_issue_word & ~tx_sel_port & ~tx_sel_held;
  assign tx_hold_load = tx_issue_word & ~tx_holding & tx_in_valid & tx_in_sob & ~tx_slot_first;

  assign ev_tx_block = tx_issue_word & tx_slot_last;
  assign ev_tx_underrun = tx_issue_word & tx_in_step & ~tx_in_valid;
  assign ev_tx_sync_err = tx_issue_word & tx_in_step & tx_in_valid & ~tx_sob_agrees;
  assign st_tx_in_step = tx_in_step;

  // Step keeping
  reg [1:0] tx_step_next;

  always @(*) begin
    tx_step_next = tx_step_q;
    if (tx_issue_word) begin
      case (tx_step_q)
        STEP_IN: begin
          if (!tx_in_valid || !tx_sob_agrees) begin
            tx_step_next = tx_hold_load ? STEP_HOLD : STEP_OUT;
          end
        end
        STEP_OUT: begin
          if (tx_in_valid && tx_in_sob) begin
            tx_step_next = tx_slot_first ? STEP_IN : STEP_HOLD;
          end
        end
        STEP_HOLD: begin
          if (tx_slot_first) begin
            tx_step_next = STEP_IN;
          end
        end
        default: tx_step_next = STEP_OUT;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_step_q <= STEP_OUT;
    end else begin
      tx_step_q <= tx_step_next;
    end
  end

  // Keep the alignment word of the cycle that takes a held word 0 for its block
  always @(posedge clk) begin
    if (tx_hold_load) begin
      tx_hold_q       <= tx_in_data;
      tx_hold_align_q <= cfg_align;
    end
  end

  // Pacing by rows issued and not yet popped
  wire [1:0] tx_issue_rows;
  wire [1:0] gb_pop_rows;
  wire [3:0] tx_credit_next;

  assign tx_issue_rows = tx_issue_pair ? 2'd2
                       : tx_issue_word ? (tx_phase_q[PH_1] ? 2'd2 : 2'd1)
                       : 2'd0;
  assign tx_credit_next = tx_credit_q + {2'b00, tx_issue_rows} - {2'b00, gb_pop_rows};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_issue_q  <= 1'b1;
      tx_credit_q <= 4'd0;
    end else begin
      tx_issue_q  <= tx_credit_next <= ISSUE_LIMIT;
      tx_credit_q <= tx_credit_next;
    end
  end

  // Advance slot, phase and row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_word_op_q <= 1'b1;
      tx_slot_q    <= 7'd0;
      tx_pair_q    <= 2'd0;
      tx_phase_q   <= 3'b001;
      tx_row_q     <= 7'd0;
    end else if (tx_issue_word) begin
      tx_word_op_q <= ~tx_slot_last;
      tx_slot_q    <= tx_slot_last ? 7'd0 : tx_slot_q + 7'd1;
      tx_phase_q   <= {tx_phase_q[1:0], tx_phase_q[2]};
      tx_row_q     <= tx_slot_last ? 7'd0 : tx_row_q + {5'd0, tx_issue_rows};
    end else if (tx_issue_pair) begin
      tx_word_op_q <= tx_pair_q == LAST_PAIR;
      tx_pair_q    <= tx_pair_q + 2'd1;
    end
  end

  // Stage 1, the word of this slot
  reg              tx_data_s1;
  reg              tx_parity_s1;
  reg [       2:0] tx_phase_s1;
  reg [       6:0] tx_row_s1;
  reg [ PAIRS-1:0] tx_pair_s1;
  reg [WORD_W-1:0] tx_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_data_s1   <= 1'b0;
      tx_parity_s1 <= 1'b0;
      tx_phase_s1  <= 3'b000;
      tx_pair_s1   <= {PAIRS{1'b0}};
    end else begin
      tx_data_s1   <= tx_issue_word;
      tx_parity_s1 <= tx_issue_pair;
      tx_phase_s1  <= {3{tx_issue_word}} & tx_phase_q;
      tx_pair_s1   <= {PAIRS{tx_issue_pair}} & (4'b0001 << tx_pair_q);
    end
  end

  always @(posedge clk) begin
    if (tx_issue_word) begin
      tx_row_s1  <= tx_row_q;
      tx_word_s1 <= ({WORD_W{tx_sel_port}} & tx_in_data) | ({WORD_W{tx_sel_held}} & tx_hold_q);
    end
  end

  // Assemble information rows from the word and the bits left from the last one
  reg  [PARTIAL_W-1:0] tx_partial_q;
  wire [    IMT_K-1:0] tx_row_a_s1;
  wire [    IMT_K-1:0] tx_row_b_s1;
  wire [PARTIAL_W-1:0] tx_partial_next;

  assign tx_row_a_s1 = ({IMT_K{tx_phase_s1[PH_0]}} & {tx_word_s1[55:0], tx_partial_q[63:0]})
                     | ({IMT_K{tx_phase_s1[PH_1]}} & {tx_word_s1[15:0], tx_partial_q[103:0]})
                     | ({IMT_K{tx_phase_s1[PH_2]}} & {tx_word_s1[95:0], tx_partial_q[23:0]});
  assign tx_row_b_s1 = tx_word_s1[135:16];
  assign tx_partial_next = ({PARTIAL_W{tx_phase_s1[PH_0]}} & tx_word_s1[159:56])
                         | ({PARTIAL_W{tx_phase_s1[PH_1]}} & {80'd0, tx_word_s1[159:136]})
                         | ({PARTIAL_W{tx_phase_s1[PH_2]}} & {40'd0, tx_word_s1[159:96]});

  // Load the alignment word as the start of row 0 in the cycle of slot 0,
  // the one taken with a held word 0 otherwise. Stage 1 then holds a parity
  // pair or nothing, never a word, so the two writes cannot meet.
  always @(posedge clk) begin
    if (tx_issue_word && tx_slot_first) begin
      tx_partial_q <= {
        {(PARTIAL_W - IMT_ALIGN_W) {1'b0}}, tx_sel_held ? tx_hold_align_q : cfg_align
      };
    end else if (tx_data_s1) begin
      tx_partial_q <= tx_partial_next;
    end
  end

  // Stage 2, information rows
  reg             tx_data_s2;
  reg             tx_parity_s2;
  reg             tx_two_s2;
  reg [      6:0] tx_row_s2;
  reg [PAIRS-1:0] tx_pair_s2;
  reg [IMT_K-1:0] tx_row_a_s2;
  reg [IMT_K-1:0] tx_row_b_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_data_s2   <= 1'b0;
      tx_parity_s2 <= 1'b0;
      tx_two_s2    <= 1'b0;
      tx_pair_s2   <= {PAIRS{1'b0}};
    end else begin
      tx_data_s2   <= tx_data_s1;
      tx_parity_s2 <= tx_parity_s1;
      tx_two_s2    <= tx_parity_s1 | tx_phase_s1[PH_1];
      tx_pair_s2   <= tx_pair_s1;
    end
  end

  always @(posedge clk) begin
    if (tx_data_s1) begin
      tx_row_s2   <= tx_row_s1;
      tx_row_a_s2 <= tx_row_a_s1;
      tx_row_b_s2 <= tx_row_b_s1;
    end
  end

  // Row and column encoders
  wire [      1:0] enc_push_rows;
  wire [IMT_N-1:0] enc_push_a;
  wire [IMT_N-1:0] enc_push_b;

  imt_tx_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_data_s2   (tx_data_s2),
      .enc_parity_s2 (tx_parity_s2),
      .enc_two_s2    (tx_two_s2),
      .enc_row_a_s2  (tx_row_a_s2),
      .enc_row_b_s2  (tx_row_b_s2),
      .enc_row_idx_s2(tx_row_s2),
      .enc_pair_s2   (tx_pair_s2),
      .enc_push_rows (enc_push_rows),
      .enc_push_a    (enc_push_a),
      .enc_push_b    (enc_push_b)
  );

  // Row FIFO, up to two rows in and two out per cycle
  reg  [IMT_N-1:0] fifo_mem     [0:FIFO_ROWS-1];
  reg  [      3:0] fifo_wr_q;
  reg  [      3:0] fifo_rd_q;
  wire [      3:0] fifo_wr_next;
  wire [      3:0] fifo_rd_next;
  reg  [IMT_N-1:0] fifo_rd_a;
  reg  [IMT_N-1:0] fifo_rd_b;

  assign fifo_wr_next = (fifo_wr_q == FIFO_LAST) ? 4'd0 : fifo_wr_q + 4'd1;
  assign fifo_rd_next = (fifo_rd_q == FIFO_LAST) ? 4'd0 : fifo_rd_q + 4'd1;

  // Read the two head rows through decoded selects, so that no pointer value
  // past the last entry reads outside the array
  always @(*) begin
    fifo_rd_a = {IMT_N{1'b0}};
    fifo_rd_b = {IMT_N{1'b0}};
    for (e = 0; e < FIFO_ROWS; e = e + 1) begin
      if (fifo_rd_q == e[3:0]) fifo_rd_a = fifo_mem[e];
      if (fifo_rd_next == e[3:0]) fifo_rd_b = fifo_mem[e];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < FIFO_ROWS; e = e + 1) begin
      if (enc_push_rows != 2'd0 && fifo_wr_q == e[3:0]) begin
        fifo_mem[e] <= enc_push_a;
      end else if (enc_push_rows == 2'd2 && fifo_wr_next == e[3:0]) begin
        fifo_mem[e] <= enc_push_b;
      end
    end
  end

  // Step the pointers, wrapping at the FIFO depth
  wire [3:0] fifo_wr_step;
  wire [3:0] fifo_rd_step;

  assign fifo_wr_step = fifo_wr_q + {2'b00, enc_push_rows};
  assign fifo_rd_step = fifo_rd_q + {2'b00, gb_pop_rows};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= 4'd0;
      fifo_rd_q <= 4'd0;
    end else begin
      fifo_wr_q <= (fifo_wr_step > FIFO_LAST) ? fifo_wr_step - FIFO_WRAP : fifo_wr_step;
      fifo_rd_q <= (fifo_rd_step > FIFO_LAST) ? fifo_rd_step - FIFO_WRAP : fifo_rd_step;
    end
  end

  // Line gearbox, five rows every four cycles
  reg  [          2:0] gb_start_q;
  reg                  gb_run_q;
  reg  [          3:0] gb_state_q;
  reg  [RESIDUE_W-1:0] gb_residue_q;
  reg                  tx_out_valid_q;
  reg  [   WORD_W-1:0] tx_out_data_q;
  wire [   WORD_W-1:0] gb_word;
  wire [RESIDUE_W-1:0] gb_residue_next;

  assign gb_pop_rows = {gb_run_q & gb_state_q[GB_0], gb_run_q & ~gb_state_q[GB_0]};

  assign gb_word = ({WORD_W{gb_state_q[GB_0]}} & {fifo_rd_b[31:0], fifo_rd_a})
                 | ({WORD_W{gb_state_q[GB_96]}} & {fifo_rd_a[63:0], gb_residue_q})
                 | ({WORD_W{gb_state_q[GB_64]}} & {fifo_rd_a[95:0], gb_residue_q[63:0]})
                 | ({WORD_W{gb_state_q[GB_32]}} & {fifo_rd_a, gb_residue_q[31:0]});
  assign gb_residue_next = ({RESIDUE_W{gb_state_q[GB_0]}} & fifo_rd_b[127:32])
                         | ({RESIDUE_W{gb_state_q[GB_96]}} & {32'd0, fifo_rd_a[127:64]})
                         | ({RESIDUE_W{gb_state_q[GB_64]}} & {64'd0, fifo_rd_a[127:96]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gb_start_q <= 3'd0;
      gb_run_q   <= 1'b0;
      gb_state_q <= 4'b0001;
    end else begin
      if (!gb_run_q) begin
        gb_start_q <= gb_start_q + 3'd1;
        gb_run_q   <= gb_start_q == START_CYCLES;
      end else begin
        gb_state_q <= {gb_state_q[2:0], gb_state_q[3]};
      end
    end
  end

  always @(posedge clk) begin
    if (gb_run_q) begin
      gb_residue_q <= gb_residue_next;
    end
  end

  // Register the line word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_out_valid_q <= 1'b0;
      tx_out_data_q  <= {WORD_W{1'b0}};
    end else begin
      tx_out_valid_q <= gb_run_q;
      tx_out_data_q  <= {WORD_W{gb_run_q}} & gb_word;
    end
  end

  assign tx_out_valid = tx_out_valid_q;
  assign tx_out_data  = tx_out_data_q;

endmodule
