// Row assembler

module imt_blk_asm (
    input wire clk,
    input wire rst_n,

    input wire         cnd_valid,
    input wire [159:0] cnd_c_sign,
    input wire [639:0] cnd_c_mag,
    input wire         cnd_sob,
    input wire [  7:0] cnd_sob_lane,
    input wire         cnd_eob,
    input wire [  7:0] cnd_eob_lane,

    output reg          asm_wr_en,
    output reg [   5:0] asm_wr_addr,
    output reg [2559:0] asm_wr_data,
    output reg [   5:0] asm_words_slot0,
    output reg [   5:0] asm_words_slot1,
    output reg [   1:0] asm_blocks
);

  `include "imt_params.vh"

  localparam integer LANES = IMT_BUS_LANES;
  localparam integer C_W = 1 + IMT_CMAG_W;
  localparam integer WORD_POS = 4 * IMT_N;
  localparam integer WORD_W = WORD_POS * C_W;
  localparam integer FILL_W = 9;
  localparam integer TOTAL_W = 10;
  localparam integer ROTATE_STEPS = 9;
  localparam integer SHIFT_STEPS = 8;
  localparam [TOTAL_W-1:0] WORD_POS_T = 10'd512;
  localparam [TOTAL_W-1:0] LANES_T = 10'd160;
  localparam [5:0] BLOCK_WORDS = 6'd32;

  integer              q;
  integer              k;

  // Assembly state
  reg                  asm_in_block;
  reg                  asm_slot;
  reg     [       4:0] asm_word;
  reg     [FILL_W-1:0] asm_fill;
  reg     [WORD_W-1:0] asm_stage;

  // Gather lanes as sign and magnitude
  reg     [WORD_W-1:0] lane_ext;

  always @* begin
    lane_ext = {WORD_W{1'b0}};
    for (q = 0; q < LANES; q = q + 1) begin
      lane_ext[q*C_W+:C_W] = {cnd_c_sign[q], cnd_c_mag[q*IMT_CMAG_W+:IMT_CMAG_W]};
    end
  end

  // Rotate the word up to the fill point
  reg [WORD_W-1:0] rot_data;

  always @* begin
    rot_data = lane_ext;
    for (k = 0; k < ROTATE_STEPS; k = k + 1) begin
      if (asm_fill[k]) begin
        rot_data = (rot_data << ((1 << k) * C_W)) | (rot_data >> (WORD_W - (1 << k) * C_W));
      end
    end
  end

  // Shift a starting block down to position 0
  reg [WORD_W-1:0] start_data;

  always @* begin
    start_data = lane_ext;
    for (k = 0; k < SHIFT_STEPS; k = k + 1) begin
      if (cnd_sob_lane[k]) begin
        start_data = start_data >> ((1 << k) * C_W);
      end
    end
  end

  // Keep staged positions below the fill point
  reg [WORD_W-1:0] merged_data;

  always @* begin
    for (q = 0; q < WORD_POS; q = q + 1) begin
      merged_data[q*C_W+:C_W] = (q < asm_fill) ? asm_stage[q*C_W+:C_W] : rot_data[q*C_W+:C_W];
    end
  end

  // Count positions of the running block
  wire [TOTAL_W-1:0] run_lanes = cnd_eob ? ({2'b00, cnd_eob_lane} + 1'b1) : LANES_T;
  wire [TOTAL_W-1:0] run_total = {1'b0, asm_fill} + run_lanes;
  wire               run_step = cnd_valid && asm_in_block;
  wire               run_done = run_step && (run_total >= WORD_POS_T);
  wire [ FILL_W-1:0] run_rest = run_total[FILL_W-1:0];
  wire [ FILL_W-1:0] start_fill = LANES_T[FILL_W-1:0] - {1'b0, cnd_sob_lane};
  wire               start_blk = cnd_valid && cnd_sob;

  // Track the block and fill point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_in_block <= 1'b0;
      asm_slot     <= 1'b0;
      asm_word     <= 5'd0;
      asm_fill     <= {FILL_W{1'b0}};
      asm_blocks   <= 2'd0;
    end else begin
      if (run_step) begin
        asm_fill <= run_done ? run_rest : run_total[FILL_W-1:0];
        if (run_done) begin
          asm_word <= asm_word + 5'd1;
        end
        if (cnd_eob) begin
          asm_in_block <= 1'b0;
        end
      end
      if (start_blk) begin
        asm_in_block <= 1'b1;
        asm_slot     <= asm_blocks[0];
        asm_blocks   <= asm_blocks + 2'd1;
        asm_word     <= 5'd0;
        asm_fill     <= start_fill;
      end
    end
  end

  // Stage data has no reset
  always @(posedge clk) begin
    if (start_blk) begin
      asm_stage <= start_data;
    end else if (run_step) begin
      asm_stage <= run_done ? rot_data : merged_data;
    end
  end

  // Register a completed row word for the input buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_wr_en   <= 1'b0;
      asm_wr_addr <= 6'd0;
    end else begin
      asm_wr_en <= run_done;
      if (run_done) begin
        asm_wr_addr <= {asm_slot, asm_word};
      end
    end
  end

  always @(posedge clk) begin
    if (run_done) begin
      asm_wr_data <= merged_data;
    end
  end

  // Count row words written per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_words_slot0 <= 6'd0;
      asm_words_slot1 <= 6'd0;
    end else begin
      if (asm_wr_en && !asm_wr_addr[5] && asm_words_slot0 != BLOCK_WORDS) begin
        asm_words_slot0 <= asm_words_slot0 + 6'd1;
      end
      if (asm_wr_en && asm_wr_addr[5] && asm_words_slot1 != BLOCK_WORDS) begin
        asm_words_slot1 <= asm_words_slot1 + 6'd1;
      end
      if (start_blk && !asm_blocks[0]) begin
        asm_words_slot0 <= 6'd0;
      end
      if (start_blk && asm_blocks[0]) begin
        asm_words_slot1 <= 6'd0;
      end
    end
  end

endmodule
