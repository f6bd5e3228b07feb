// Receiver and FEC system testbench

`timescale 1ns/1ps

module tb_crx_system;
  import imt_crx_model_pkg::*;
  import imt_crx_chan_pkg::*;

  localparam int BLOCK_WORDS = 90;

  logic         clk;
  logic         presetn;
  logic         crx_rst_n;
  logic         fec_rx_rst_n;
  logic         fec_tx_rst_n;

  // Receiver APB
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         crx_irq;

  // FEC APB, idle
  logic [ 31:0] fec_prdata;
  logic         fec_pready;
  logic         fec_pslverr;
  logic         fec_irq;

  // Line: FEC transmit, channel, receiver, FEC receive
  logic         crx_in_valid;
  logic [671:0] crx_in_x;
  logic [671:0] crx_in_y;
  logic         crx_out_valid;
  logic [799:0] crx_out_llr;
  logic [  7:0] crx_out_erase;
  logic         crx_lock;
  logic         rx_lock;
  logic         rx_out_valid;
  logic [159:0] rx_out_data;
  logic         rx_out_sob;
  logic         rx_out_eob;
  logic [ 31:0] rx_out_status;
  logic         tx_in_valid;
  logic         tx_in_ready;
  logic [159:0] tx_in_data;
  logic         tx_in_sob;
  logic         tx_in_eob;
  logic         tx_out_valid;
  logic [159:0] tx_out_data;

  imt_crx_top u_crx (
      .clk          (clk),
      .presetn      (presetn),
      .crx_rst_n    (crx_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (crx_irq),
      .crx_in_valid (crx_in_valid),
      .crx_in_x     (crx_in_x),
      .crx_in_y     (crx_in_y),
      .crx_out_valid(crx_out_valid),
      .crx_out_llr  (crx_out_llr),
      .crx_out_erase(crx_out_erase),
      .crx_lock     (crx_lock)
  );

  imt_top u_fec (
      .clk          (clk),
      .presetn      (presetn),
      .rx_rst_n     (fec_rx_rst_n),
      .tx_rst_n     (fec_tx_rst_n),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (12'd0),
      .pwdata       (32'd0),
      .prdata       (fec_prdata),
      .pready       (fec_pready),
      .pslverr      (fec_pslverr),
      .irq          (fec_irq),
      .rx_in_valid  (crx_out_valid),
      .rx_in_llr    (crx_out_llr),
      .rx_in_erase  (crx_out_erase),
      .rx_lock      (rx_lock),
      .rx_out_valid (rx_out_valid),
      .rx_out_data  (rx_out_data),
      .rx_out_sob   (rx_out_sob),
      .rx_out_eob   (rx_out_eob),
      .rx_out_status(rx_out_status),
      .tx_in_valid  (tx_in_valid),
      .tx_in_ready  (tx_in_ready),
      .tx_in_data   (tx_in_data),
      .tx_in_sob    (tx_in_sob),
      .tx_in_eob    (tx_in_eob),
      .tx_out_valid (tx_out_valid),
      .tx_out_data  (tx_out_data)
  );

  initial begin
    imt_chk_pkg::startup_hold = 1'b1;
    repeat (4) @(posedge clk);
    imt_chk_pkg::startup_hold = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Transmitted payload blocks by their hash
  bit [159:0]         block[BLOCK_WORDS];
  int                 source_word = BLOCK_WORDS;
  int                 blocks_sent;
  int                 block_of_hash[longint];

  function automatic longint hash_block(bit [159:0] words[BLOCK_WORDS]);
    longint h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int w = 0; w < BLOCK_WORDS; w++)
      for (int i = 0; i < 160; i += 32) begin
        bit [31:0] part;
        part = words[w][i+:32];
        if (w == BLOCK_WORDS - 1 && i >= 96) part = 0;
        h = (h ^ part) * 64'h0000_0100_0000_01B3;
      end
    return h;
  endfunction

  // Received blocks
  bit [159:0]         received[BLOCK_WORDS];
  int                 received_word;
  int                 blocks_out;
  int                 blocks_clean;
  int                 blocks_exact;
  int                 blocks_checked;
  int                 block_errors;
  int                 last_block = -1;
  bit                 counting;

  imt_crx_channel_cfg chan_cfg;
  imt_crx_channel     ch;
  int                 errors;
  int                 blocks_wanted = 30;
  int                 target_cdb = 1500;
  int                 cycle;
  int                 words_in;
  int                 crx_lock_word = -1;
  int                 locked_cycles;

  task automatic apb_write(bit [11:0] address, bit [31:0] data);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1;
    do @(posedge clk); while (!pready);
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  initial begin
    bit [31:0] loop;
    void'($value$plusargs("blocks=%d", blocks_wanted));
    void'($value$plusargs("esn0_cdb=%d", target_cdb));
    chan_cfg = new();
    if (!chan_cfg.randomize() with {
          esn0_cdb == target_cdb;
          pol_mode == CRX_POL_RANDOM;
          rotation_krad_s == 0;
          dgd_dps == 300;
          linewidth_khz == 200;
          freq_khz == 0;
        })
      $fatal(1, "channel settings did not randomize");
    if ($test$plusargs("reference")) chan_cfg.freq_khz = 200000;
    ch = new(chan_cfg);
    ch.external_bits = 1;
    ch.configure();
    $display("system: %0d clean blocks wanted after lock, channel %s", blocks_wanted, chan_cfg.describe());

    // Resets, then the receiver settings before its first word
    presetn = 0;
    crx_rst_n = 0;
    fec_rx_rst_n = 0;
    fec_tx_rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    crx_in_valid = 0;
    tx_in_valid = 0;
    tx_in_sob = 0;
    tx_in_data = 0;
    repeat (6) @(negedge clk);
    presetn = 1;
    crx_rst_n = 1;
    fec_rx_rst_n = 1;
    fec_tx_rst_n = 1;
    repeat (4) @(negedge clk);
    if ($value$plusargs("freq_loop=%h", loop)) apb_write(12'h014, loop);
    if ($value$plusargs("bps_limit=%d", loop)) apb_write(12'h018, loop);
  end

  // Payload source, channel and result check, one step per cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Source: the word on the bus was taken when ready
    if (tx_in_valid && tx_in_ready) source_word <= source_word + 1;

    // Line: every coded word feeds the channel
    if (fec_tx_rst_n && tx_out_valid === 1'b1) ch.add_stream_word(tx_out_data);

    // Receiver lock
    if (crx_lock === 1'b1) locked_cycles <= locked_cycles + 1;
    if (crx_lock === 1'b1 && crx_lock_word < 0) begin
      crx_lock_word = words_in;
      $display("system: receiver locked at input word %0d", words_in);
    end

    // FEC output blocks against the transmitted payload
    if (rx_out_valid === 1'b1) begin
      if (rx_out_sob) received_word = 0;
      if (received_word < BLOCK_WORDS) received[received_word] = rx_out_data;
      received_word++;
      if (rx_out_eob) check_block(rx_out_status);
    end
  end

  function automatic void check_block(bit [31:0] status);
    longint h;
    int index;
    blocks_out++;
    h = hash_block(received);
    index = block_of_hash.exists(h) ? block_of_hash[h] : -1;
    if (status[0]) blocks_clean++;
    if (index >= 0) blocks_exact++;

    // From the first clean exact block on, every block must be clean, exact and the next one sent
    if (!counting && status[0] && index >= 0) begin
      counting = 1;
      $display("system: first clean exact block (transmitted block %0d) at cycle %0d", index, cycle);
    end
    if (counting) begin
      blocks_checked++;
      if (!status[0] || index < 0 || (last_block >= 0 && index != last_block + 1)) begin
        block_errors++;
        errors++;
        if (block_errors <= 10)
          $error("system: block %0d status %08h, payload %s", blocks_out, status,
                 index < 0 ? "matches no transmitted block" : $sformatf("is transmitted block %0d after %0d", index,
                                                                         last_block));
      end
      if (index >= 0) last_block = index;
    end
  endfunction

  // Drive the source and the receiver input at the falling edge
  always @(negedge clk) begin
    if (fec_tx_rst_n) begin
      if (source_word >= BLOCK_WORDS) begin
        for (int w = 0; w < BLOCK_WORDS; w++) block[w] = {$urandom, $urandom, $urandom, $urandom, $urandom};
        block_of_hash[hash_block(block)] = blocks_sent;
        blocks_sent++;
        source_word = 0;
      end
      tx_in_valid = 1;
      tx_in_sob = source_word == 0;
      tx_in_data = block[source_word];
    end

    // Start the receiver input once the channel holds two words of coded bits
    if (crx_rst_n && (words_in > 0 || ch.stream_bits.size() >= 320)) begin
      bit [671:0] x;
      bit [671:0] y;
      ch.next_word(x, y);
      crx_in_valid = 1;
      crx_in_x = x;
      crx_in_y = y;
      words_in++;
    end
  end

  // Finish after the wanted blocks, or at the word limit
  initial begin
    int limit;
    limit = 60000;
    void'($value$plusargs("words=%d", limit));
    wait (blocks_checked >= blocks_wanted || words_in >= limit);
    repeat (4) @(posedge clk);
    $display("system: %0d input words, %0d blocks out, %0d clean, %0d exact, %0d checked after the first clean one, %0d failed",
             words_in, blocks_out, blocks_clean, blocks_exact, blocks_checked, block_errors);
    $display("system: the receiver was locked in %0d cycles", locked_cycles);
    if (ch.stream_underruns > 0) begin
      errors++;
      $error("system: the channel ran out of coded bits %0d times", ch.stream_underruns);
    end
    if (blocks_checked < blocks_wanted) begin
      errors++;
      $error("system: only %0d blocks checked after the first clean one", blocks_checked);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d)", errors);
    $finish;
  end
endmodule
