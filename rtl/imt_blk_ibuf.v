// Input buffer and load engine

module imt_blk_ibuf (
    input wire clk,
    input wire rst_n,

    input wire          asm_wr_en,
    input wire [   5:0] asm_wr_addr,
    input wire [2559:0] asm_wr_data,
    input wire [   5:0] asm_words_slot0,
    input wire [   5:0] asm_words_slot1,
    input wire [   1:0] asm_blocks,

    input wire [4:0] ld_free_ctx0,
    input wire [4:0] ld_free_ctx1,

    output wire          ld_wr_en,
    output wire          ld_wr_ctx,
    output wire [   4:0] ld_wr_word,
    output wire [2559:0] ld_wr_data,
    output reg           ld_done,
    output reg           ld_done_ctx
);

  `include "imt_params.vh"

  localparam integer WORD_W = 4 * IMT_N * (1 + IMT_CMAG_W);
  localparam [4:0] LAST_WORD = 5'd31;

  // Load progress
  reg [1:0] ld_blocks;
  reg [4:0] ld_word;
  reg ld_rd_q;
  reg ld_rd_slot_q;
  reg [4:0] ld_rd_word_q;

  // Pick the block, its received words and the rows its context has freed
  wire ld_slot = ld_blocks[0];
  wire ld_pending = (asm_blocks != ld_blocks);
  wire [5:0] ld_avail = ld_slot ? asm_words_slot1 : asm_words_slot0;
  wire [4:0] ld_free = ld_slot ? ld_free_ctx1 : ld_free_ctx0;
  wire       ld_go      = ld_pending && !asm_wr_en && ({1'b0, ld_word} < ld_avail) &&
                          ({1'b0, ld_word[4:1]} < ld_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_blocks    <= 2'd0;
      ld_word      <= 5'd0;
      ld_rd_q      <= 1'b0;
      ld_rd_slot_q <= 1'b0;
      ld_rd_word_q <= 5'd0;
      ld_done      <= 1'b0;
      ld_done_ctx  <= 1'b0;
    end else begin
      ld_rd_q <= ld_go;
      if (ld_go) begin
        ld_rd_slot_q <= ld_slot;
        ld_rd_word_q <= ld_word;
        ld_word      <= ld_word + 5'd1;
        if (ld_word == LAST_WORD) begin
          ld_blocks <= ld_blocks + 2'd1;
        end
      end
      ld_done <= ld_rd_q && (ld_rd_word_q == LAST_WORD);
      if (ld_rd_q) begin
        ld_done_ctx <= ld_rd_slot_q;
      end
    end
  end

  // Reception writes win the port, the load reads in the other cycles
  wire [5:0] ibuf_addr = asm_wr_en ? asm_wr_addr : {ld_slot, ld_word};

  imt_ram_sp #(
      .RAM_DEPTH (64),
      .RAM_WIDTH (WORD_W),
      .RAM_ADDR_W(6)
  ) u_ibuf_ram (
      .clk      (clk),
      .ram_ce   (asm_wr_en | ld_go),
      .ram_we   (asm_wr_en),
      .ram_addr (ibuf_addr),
      .ram_wdata(asm_wr_data),
      .ram_rdata(ld_wr_data)
  );

  // Read data goes to C in the cycle after the read
  assign ld_wr_en   = ld_rd_q;
  assign ld_wr_ctx  = ld_rd_slot_q;
  assign ld_wr_word = ld_rd_word_q;

endmodule
