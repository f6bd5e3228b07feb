// Block buffer assertions

module imt_blk_buf_checker (
    input logic clk,
    input logic rst_n,

    input logic       ld_wr_en,
    input logic       ld_wr_ctx,
    input logic [4:0] ld_wr_word,
    input logic [4:0] ld_free_ctx0,
    input logic [4:0] ld_free_ctx1,
    input logic [1:0] c_wr_en,
    input logic [1:0] c_wr_half,

    input logic       siso_out_valid,
    input logic       siso_out_ctx,
    input logic [2:0] siso_out_pass,
    input logic [1:0] r_wr_en,
    input logic [1:0] dec_wr_en,
    input logic [1:0] h_wr_en,

    input logic       ro_rd_en,
    input logic       ro_rd_ctx,
    input logic [5:0] ro_rd_pair,
    input logic       ro_ctx_q,
    input logic [5:0] ro_pair_q,

    input logic       asm_wr_en,
    input logic [5:0] asm_wr_addr,
    input logic       ld_go,
    input logic [5:0] ld_rd_addr,
    input logic       ibuf_ce,
    input logic       ibuf_we,
    input logic [5:0] ibuf_addr,

    input logic [1:0] obuf_slot_wr,
    input logic [5:0] obuf_wr_addr,
    input logic [1:0] obuf_slot_rd,
    input logic [5:0] obuf_rd_addr
);

  localparam int OBUF_WORDS = 64;

  // Decode the C write selects of both contexts
  wire [3:0] c_half_wr = {
    c_wr_en[1] && c_wr_half[1],
    c_wr_en[1] && !c_wr_half[1],
    c_wr_en[0] && c_wr_half[0],
    c_wr_en[0] && !c_wr_half[0]
  };
  wire [1:0] ld_ctx_sel = ld_wr_en ? (2'b01 << ld_wr_ctx) : 2'b00;
  wire [3:0] ld_half_sel = ld_wr_en ? (4'b0001 << {ld_wr_ctx, ld_wr_word[0]}) : 4'b0000;

  // Expect the written fields from the pass, as the lane port table gives them
  wire [1:0] lane_ctx_sel = siso_out_valid ? (2'b01 << siso_out_ctx) : 2'b00;
  wire       pass_writes_r = siso_out_pass >= 3'd1 && siso_out_pass <= 3'd5;
  wire       pass_writes_h = siso_out_pass >= 3'd3 && siso_out_pass <= 3'd5;
  wire       pass_writes_dec = siso_out_pass >= 3'd3 && siso_out_pass <= 3'd6;

  // Load selects
  a_ld_sel_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      $onehot0(c_half_wr))
  else $error("blk_buf: load writes more than one half tile select");

  a_ld_sel_target :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      c_wr_en == ld_ctx_sel && c_half_wr == ld_half_sel)
  else $error("blk_buf: load write select %b, expected %b", c_half_wr, ld_half_sel);

  // Lane write selects
  a_lane_wr_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      $onehot0(r_wr_en) && $onehot0(dec_wr_en) && $onehot0(h_wr_en))
  else $error("blk_buf: lane write selects both contexts");

  a_lane_wr_pass :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      r_wr_en == (pass_writes_r ? lane_ctx_sel : 2'b00)
      && h_wr_en == (pass_writes_h ? lane_ctx_sel : 2'b00)
      && dec_wr_en == (pass_writes_dec ? lane_ctx_sel : 2'b00))
  else
    $error(
        "blk_buf: pass %0d of context %0d writes R %b h %b dec %b",
        siso_out_pass,
        siso_out_ctx,
        r_wr_en,
        h_wr_en,
        dec_wr_en
    );

  // Readout select follows the request
  a_ro_sel :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ro_rd_en |=> ro_ctx_q == $past(ro_rd_ctx) && ro_pair_q == $past(ro_rd_pair))
  else $error("blk_buf: readout select differs from the request");

  // A load write reaches only row groups that its context had freed when the word was read
  a_ld_rows_free0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ld_wr_en && !ld_wr_ctx |-> {1'b0, ld_wr_word[4:1]} < $past(ld_free_ctx0))
  else $error("blk_buf: load writes row group %0d of context 0, not freed", ld_wr_word[4:1]);

  a_ld_rows_free1 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ld_wr_en && ld_wr_ctx |-> {1'b0, ld_wr_word[4:1]} < $past(ld_free_ctx1))
  else $error("blk_buf: load writes row group %0d of context 1, not freed", ld_wr_word[4:1]);

  // Input-buffer port, reception writes win and the load reads only in the other cycles
  a_ibuf_one_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(asm_wr_en && ld_go))
  else $error("blk_buf: input buffer asked to read and write in one cycle");

  a_ibuf_write_wins :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      asm_wr_en |-> ibuf_ce && ibuf_we && ibuf_addr == asm_wr_addr)
  else $error("blk_buf: reception write held back from the input buffer");

  a_ibuf_load_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ld_go |-> ibuf_ce && !ibuf_we && ibuf_addr == ld_rd_addr)
  else $error("blk_buf: load read not on the input-buffer port");

  a_ibuf_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      ibuf_ce |-> asm_wr_en || ld_go)
  else $error("blk_buf: input buffer enabled without a request");

  // Output-buffer selects, one slot per port and one access per slot
  a_obuf_sel_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      $onehot0(obuf_slot_wr) && $onehot0(obuf_slot_rd) && (obuf_slot_wr & obuf_slot_rd) == 2'b00)
  else $error("blk_buf: output-buffer selects write %b read %b", obuf_slot_wr, obuf_slot_rd);

  // Track the words of each output slot written and not yet read, and whether a stream runs.
  // A stream starts with the first read of a filled slot and ends when its last word is read.
  logic [OBUF_WORDS-1:0] obuf_unread  [2];
  logic [           1:0] obuf_streams;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_unread  <= '{default: '0};
      obuf_streams <= 2'b00;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        logic [OBUF_WORDS-1:0] unread;
        unread = obuf_unread[slot];
        if (obuf_slot_rd[slot]) unread[obuf_rd_addr] = 1'b0;
        if (obuf_slot_wr[slot]) unread[obuf_wr_addr] = 1'b1;
        obuf_unread[slot] <= unread;
        if (unread == '0) obuf_streams[slot] <= 1'b0;
        else if (obuf_slot_rd[slot]) obuf_streams[slot] <= 1'b1;
      end
    end
  end

  // An output slot is rewritten only after its previous block has streamed out
  a_obuf_reuse_stream :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      (obuf_slot_wr & obuf_streams) == 2'b00)
  else $error("blk_buf: output slot %b rewritten while it streams", obuf_slot_wr);

  a_obuf_reuse_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(obuf_slot_wr[0] && obuf_unread[0][obuf_wr_addr])
      && !(obuf_slot_wr[1] && obuf_unread[1][obuf_wr_addr]))
  else $error("blk_buf: output word %0d rewritten before it was read", obuf_wr_addr);

  a_obuf_read_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || imt_chk_pkg::startup_hold)
      !(obuf_slot_rd[0] && !obuf_unread[0][obuf_rd_addr])
      && !(obuf_slot_rd[1] && !obuf_unread[1][obuf_rd_addr]))
  else $error("blk_buf: output word %0d read without a write since its last read", obuf_rd_addr);

endmodule

// Every bank of a context shares the enables of its bank 0
bind imt_blk_buf imt_blk_buf_checker u_blk_buf_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ld_wr_en      (ld_wr_en),
    .ld_wr_ctx     (ld_wr_ctx),
    .ld_wr_word    (ld_wr_word),
    .ld_free_ctx0  (ld_free_ctx0),
    .ld_free_ctx1  (ld_free_ctx1),
    .c_wr_en       ({
      u_work.g_ctx[1].g_bank[0].u_bank.bank_c_wr_en, u_work.g_ctx[0].g_bank[0].u_bank.bank_c_wr_en
    }),
    .c_wr_half     ({
      u_work.g_ctx[1].g_bank[0].u_bank.bank_c_wr_half,
      u_work.g_ctx[0].g_bank[0].u_bank.bank_c_wr_half
    }),
    .siso_out_valid(siso_out_valid),
    .siso_out_ctx  (siso_out_ctx),
    .siso_out_pass (siso_out_pass),
    .r_wr_en       ({
      u_work.g_ctx[1].g_bank[0].u_bank.bank_r_wr_en, u_work.g_ctx[0].g_bank[0].u_bank.bank_r_wr_en
    }),
    .dec_wr_en     ({
      u_work.g_ctx[1].g_bank[0].u_bank.bank_dec_wr_en,
      u_work.g_ctx[0].g_bank[0].u_bank.bank_dec_wr_en
    }),
    .h_wr_en       ({
      u_work.g_ctx[1].g_bank[0].u_bank.bank_h_wr_en, u_work.g_ctx[0].g_bank[0].u_bank.bank_h_wr_en
    }),
    .ro_rd_en      (ro_rd_en),
    .ro_rd_ctx     (ro_rd_ctx),
    .ro_rd_pair    (ro_rd_pair),
    .ro_ctx_q      (u_work.ro_ctx_q),
    .ro_pair_q     (u_work.ro_pair_q),
    .asm_wr_en     (asm_wr_en),
    .asm_wr_addr   (asm_wr_addr),
    .ld_go         (u_ibuf.ld_go),
    .ld_rd_addr    ({u_ibuf.ld_slot, u_ibuf.ld_word}),
    .ibuf_ce       (u_ibuf.u_ibuf_ram.ram_ce),
    .ibuf_we       (u_ibuf.u_ibuf_ram.ram_we),
    .ibuf_addr     (u_ibuf.u_ibuf_ram.ram_addr),
    .obuf_slot_wr  ({g_obuf[1].slot_wr, g_obuf[0].slot_wr}),
    .obuf_wr_addr  (obuf_wr_addr),
    .obuf_slot_rd  ({g_obuf[1].slot_rd, g_obuf[0].slot_rd}),
    .obuf_rd_addr  (obuf_rd_addr)
);
