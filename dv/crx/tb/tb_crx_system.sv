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
    if (fec_tx_rst_n && tx_out_valid === 1'b1) begin
      ch.add_stream_word(tx_out_data);
      sent_words.push_back(tx_out_data);
    end

    // Receiver output words and pilot events for the block report
    if (crx_out_valid === 1'b1) begin
      out_llr.push_back(crx_out_llr);
      out_erase.push_back(crx_out_erase);
    end
    if (u_crx.bps_valid === 1'b1) note_pilots(u_crx.bps_tag, u_crx.bps_x, u_crx.bps_y);
    if (u_crx.pil_ev_valid === 1'b1) note_events();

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
    // Blocks leave in order, so a wrong payload belongs to the block after the last one placed
    if (index >= 0) block_placed = index;
    else if (block_placed >= 0) block_placed++;
    if (block_placed >= 0) begin
      fec_status[block_placed] = status;
      fec_wrong[block_placed] = index < 0;
    end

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

  // Block report: what the receiver erased and got wrong in each FEC block of the line
  localparam int BLOCK_BITS = 16384;
  localparam int ROW_BITS = 128;
  localparam int WEAK_LEVEL = 48;

  bit [159:0]         sent_words[$];
  bit [799:0]         out_llr[$];
  bit [7:0]           out_erase[$];
  bit [31:0]          fec_status[int];
  bit                 fec_wrong[int];
  int                 block_placed = -1;
  int                 pilot_min_x[int];
  int                 pilot_min_y[int];
  bit                 ev_locked[int];
  bit                 ev_dis[int];
  bit                 ev_slip[int];
  bit                 ev_bad[int];
  bit [1:0]           ev_rot_x[int];
  bit [1:0]           ev_rot_y[int];
  bit                 word_outlier[int];

  function automatic int component_min(bit [419:0] word, int lane);
    int i;
    int q;
    i = $signed(word[20*lane+:10]);
    q = $signed(word[20*lane+10+:10]);
    if (i < 0) i = -i;
    if (q < 0) q = -q;
    return i < q ? i : q;
  endfunction

  // Keep the smaller pilot component of each raw output and the outlier flags by word tag
  function automatic void note_pilots(int tag, bit [419:0] x, bit [419:0] y);
    pilot_min_x[tag] = component_min(x, u_crx.pil_lane_x);
    pilot_min_y[tag] = component_min(y, u_crx.pil_lane_y);
    word_outlier[tag] = u_crx.bps_outlier_x || u_crx.bps_outlier_y;
  endfunction

  function automatic void note_events();
    int w;
    w = u_crx.pil_ev_tag;
    ev_locked[w] = u_crx.acq_state == 2'd3;
    ev_dis[w] = u_crx.pil_ev_disagree;
    ev_slip[w] = u_crx.pil_ev_slip;
    ev_bad[w] = u_crx.pil_ev_flags != 0 || (word_outlier.exists(w) && word_outlier[w]);
    ev_rot_x[w] = u_crx.pil_rot_x;
    ev_rot_y[w] = u_crx.pil_rot_y;
  endfunction

  function automatic bit sent_bit(longint p);
    return sent_words[p/160][p%160];
  endfunction

  // Data offset of the output words: output word o carries data symbols 20 o + offset onwards
  function automatic int find_offset(int first_word);
    int best;
    int best_agree;
    int nominal;
    best = 0;
    best_agree = -1;
    nominal = ch.data_index_at(ch.sample_of(first_word, 0)) - 20 * first_word;
    for (int delta = -45; delta <= 45; delta++) begin
      int agree;
      agree = 0;
      for (int o = first_word; o < first_word + 16; o++)
        for (int lane = 0; lane < 160; lane++) begin
          longint p;
          p = 8 * (20 * longint'(o) + nominal + delta) + lane;
          if (p < 0 || p >= 160 * sent_words.size()) continue;
          if (($signed(out_llr[o][5*lane+:5]) < 0) == sent_bit(p)) agree++;
        end
      if (agree > best_agree) begin
        best_agree = agree;
        best = nominal + delta;
      end
    end
    $display("system: output word %0d aligned to data offset %0d (%0d of %0d signs agree)", first_word, best,
             best_agree, 16 * 160);
    return best;
  endfunction

  // Tally erasures, errors and events per FEC block, then report the blocks that were not clean and exact
  function automatic void block_report();
    int first_locked;
    int offset;
    int blocks;
    int erased[int];
    int longest[int];
    int run[int];
    int columns[int];
    int errors_hard[int];
    int errors_sure[int];
    int unlocked[int];
    int col_count[int][int];
    string causes[int];
    int n_weak;
    int n_dis_weak;
    int n_dis_rot;
    int n_slip;
    int n_bad;
    int n_fail;

    first_locked = -1;
    foreach (out_erase[o])
      if (out_erase[o] == 0 && first_locked < 0 && o > 100) first_locked = o;
    if (first_locked < 0) begin
      $display("system: block report skipped, no unerased output word");
      return;
    end
    offset = find_offset(first_locked);

    // Check the alignment word at the start of every transmitted block
    for (longint k = 0; BLOCK_BITS * (k + 1) <= 160 * sent_words.size(); k++) begin
      bit [63:0] align;
      for (int b = 0; b < 64; b++) align[b] = sent_bit(BLOCK_BITS * k + b);
      if (align != 64'hB5D38A1E_6C47F902 && k < 3)
        $display("system: transmitted block %0d starts with %016h, not the alignment word", k, align);
    end

    // Positions of every output lane
    foreach (out_llr[o]) begin
      for (int lane = 0; lane < 160; lane++) begin
        longint p;
        int k;
        int pos;
        int v;
        p = 8 * (20 * longint'(o) + offset) + lane;
        if (p < 0 || p >= 160 * sent_words.size()) continue;
        k = p / BLOCK_BITS;
        pos = p % BLOCK_BITS;
        if (!erased.exists(k)) begin
          erased[k] = 0;
          longest[k] = 0;
          run[k] = 0;
          errors_hard[k] = 0;
          errors_sure[k] = 0;
          unlocked[k] = 0;
          causes[k] = "";
        end
        if (out_erase[o][lane/20]) begin
          erased[k]++;
          run[k]++;
          if (run[k] > longest[k]) longest[k] = run[k];
          if (!col_count[k].exists(pos % ROW_BITS)) col_count[k][pos%ROW_BITS] = 0;
          col_count[k][pos%ROW_BITS]++;
        end else begin
          run[k] = 0;
          v = $signed(out_llr[o][5*lane+:5]);
          if (v != 0 && (v < 0) != sent_bit(p)) begin
            errors_hard[k]++;
            if (v >= 8 || v <= -8) errors_sure[k]++;
          end
        end
        if (lane == 0 && out_erase[o] == 8'hFF && !(ev_locked.exists(o) && ev_locked[o])) unlocked[k]++;
      end
    end

    // Pilot events by the words whose regions they erase
    foreach (ev_locked[w]) begin
      string text;
      int k;
      if (!ev_locked[w]) continue;
      if ((pilot_min_x.exists(w + 1) && pilot_min_x[w+1] < WEAK_LEVEL) ||
          (pilot_min_y.exists(w + 1) && pilot_min_y[w+1] < WEAK_LEVEL))
        n_weak++;
      text = "";
      if (ev_dis[w]) begin
        bit is_weak;
        is_weak = (pilot_min_x.exists(w + 1) && pilot_min_x[w+1] < WEAK_LEVEL) ||
            (pilot_min_y.exists(w + 1) && pilot_min_y[w+1] < WEAK_LEVEL);
        text = $sformatf(" dis@%0d(%s x%0d y%0d)", w, is_weak ? "weak" : "turned",
                         pilot_min_x.exists(w + 1) ? pilot_min_x[w+1] : -1,
                         pilot_min_y.exists(w + 1) ? pilot_min_y[w+1] : -1);
        if (is_weak) n_dis_weak++;
        else n_dis_rot++;
      end
      if (ev_slip[w]) begin
        text = {text, $sformatf(" slip@%0d(x%0d>%0d y%0d>%0d)", w, ev_rot_x.exists(w - 1) ? ev_rot_x[w-1] : 0,
                                ev_rot_x.exists(w + 1) ? ev_rot_x[w+1] : 0, ev_rot_y.exists(w - 1) ? ev_rot_y[w-1] : 0,
                                ev_rot_y.exists(w + 1) ? ev_rot_y[w+1] : 0)};
        n_slip++;
      end
      if (ev_bad[w]) begin
        text = {text, $sformatf(" flagged@%0d", w)};
        n_bad++;
      end
      if (text == "") continue;
      k = (8 * (20 * longint'(w) + offset)) / BLOCK_BITS;
      if (erased.exists(k)) causes[k] = {causes[k], text};
      if (erased.exists(k + 1) && (8 * (20 * longint'(w + 3) + offset)) / BLOCK_BITS != k)
        causes[k+1] = {causes[k+1], text};
    end

    // Column rule count per block
    foreach (erased[k]) begin
      columns[k] = 0;
      if (col_count.exists(k)) foreach (col_count[k][c]) if (col_count[k][c] >= 2) columns[k]++;
    end

    $display("system: block report, per transmitted block: FEC status, erased positions, longest run, columns with 2 or more, hard errors (|LLR| >= 8), pilot events");
    foreach (fec_status[k]) begin
      bit [31:0] status;
      status = fec_status[k];
      blocks++;
      if (!erased.exists(k)) continue;
      if (status[0] && !fec_wrong[k] && erased[k] == 0 && causes[k] == "") continue;
      if (!status[0] || fec_wrong[k]) n_fail++;
      $display("system: block %0d%s %s status %08h erased %0d run %0d columns %0d errors %0d (%0d) unlocked %0d%s", k,
               fec_wrong[k] ? " wrong payload," : "",
               status[0] ? "clean" : (status[4] ? "low-confidence" : (status[1] ? "uncorrectable" : "not clean")),
               status, erased[k], longest[k], columns[k], errors_hard[k], errors_sure[k], unlocked[k], causes[k]);
    end
    $display("system: %0d blocks out, %0d of them not clean or not exact; over the locked words %0d weak pilots, %0d disagreements at a weak pilot, %0d at a turned pilot, %0d confirmed slips, %0d flagged words",
             blocks, n_fail, n_weak, n_dis_weak, n_dis_rot, n_slip, n_bad);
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
    block_report();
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
