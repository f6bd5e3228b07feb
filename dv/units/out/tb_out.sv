// Output unit testbench

module tb_out;

  localparam int N = 128;
  localparam int K = 120;
  localparam int WORDS = 90;
  localparam int PAYLOAD_BITS = 14336;
  localparam int REL_LAT = 4;
  localparam int CHECK_LAT = 70;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam bit [7:0] GEN_POLY = 8'h89;
  localparam bit [63:0] ALIGN_WORD = 64'hB5D3_8A1E_6C47_F902;

  // ---------------------------------------------------------------------------
  // Block descriptor and reference model

  class out_block;
    string         name;
    bit    [127:0] dec           [    N];
    bit    [127:0] h             [    N];
    bit            ctx;
    bit            oslot;
    bit    [  2:0] passes;
    bit    [ 63:0] align;
    bit    [  6:0] fail_dist;
    bit            lock_lost;
    bit            marker_miss;
    bit            low_conf;
    bit    [  2:0] epoch;
    bit    [  7:0] seq;
    int            start_cycle;
    int            release_cycle;
    bit            dropped;
    int            drop_cycle;
    bit    [ 31:0] status;
    int            align_dist;
    bit            quality_fail;
    bit    [159:0] words         [WORDS];

    // Syndrome of one line by polynomial division, highest power first
    static function bit [7:0] line_syndrome(bit [127:0] line);
      bit [7:0] rem;
      rem = 0;
      for (int j = 0; j < 127; j++) begin
        rem = {rem[6:0], line[j]};
        if (rem[7]) rem = rem ^ GEN_POLY;
      end
      return {^line, rem[6:0]};
    endfunction

    static function bit [127:0] column(const ref bit [127:0] rows[N], input int c);
      bit [127:0] col;
      for (int r = 0; r < N; r++) col[r] = rows[r][c];
      return col;
    endfunction

    // Predict the status word and payload words from the decisions
    function void predict();
      bit uncorr;
      bit align_err;
      bit clean;
      int corrected;
      int k;
      uncorr = 0;
      corrected = 0;
      for (int i = 0; i < N; i++) begin
        if (line_syndrome(dec[i]) != 0) uncorr = 1;
        if (line_syndrome(column(dec, i)) != 0) uncorr = 1;
        corrected += $countones(dec[i] ^ h[i]);
      end
      align_err = (dec[0][63:0] != align);

      // A block without a marker miss fails when uncorrectable or when its decoded
      // alignment field is more than FAIL_DIST bits off
      align_dist = $countones(dec[0][63:0] ^ align);
      quality_fail = !marker_miss && (uncorr || align_dist > int'(fail_dist));
      clean = !uncorr && !align_err && !lock_lost && !low_conf;
      status = {
        seq, corrected[14:0], passes, align_err, low_conf, marker_miss, lock_lost, uncorr, clean
      };
      for (int w = 0; w < WORDS; w++) begin
        words[w] = '0;
        for (int b = 0; b < 160; b++) begin
          if (160 * w + b < PAYLOAD_BITS) begin
            k = 64 + 160 * w + b;
            words[w][b] = dec[k/K][k%K];
          end
        end
      end
    endfunction
  endclass

  // Systematic row encoder: message first, then the remainder, then overall parity
  function automatic bit [127:0] encode_line(bit [119:0] message);
    bit [  7:0] rem;
    bit [127:0] line;
    rem = 0;
    for (int j = 0; j < 127; j++) begin
      rem = {rem[6:0], (j < K) ? message[j] : 1'b0};
      if (rem[7]) rem = rem ^ GEN_POLY;
    end
    line = '0;
    line[119:0] = message;
    for (int i = 0; i < 7; i++) line[120+i] = rem[6-i];
    line[127] = ^line[126:0];
    return line;
  endfunction

  // Fill a block with a product codeword carrying a random payload
  function automatic void make_codeword(out_block blk, bit [63:0] align);
    bit [119:0] message;
    bit [127:0] col;
    for (int r = 0; r < K; r++) begin
      for (int c = 0; c < K; c++) message[c] = $urandom_range(1);
      if (r == 0) message[63:0] = align;
      blk.dec[r] = encode_line(message);
    end
    for (int c = 0; c < N; c++) begin
      for (int r = 0; r < K; r++) message[r] = blk.dec[r][c];
      col = encode_line(message);
      for (int r = K; r < N; r++) blk.dec[r][c] = col[r];
    end
    for (int i = 0; i < N; i++) begin
      if (out_block::line_syndrome(
              blk.dec[i]
          ) != 0 || out_block::line_syndrome(
              out_block::column(blk.dec, i)
          ) != 0) begin
        $fatal(1, "testbench encoder produced a non-codeword");
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test

  logic         clk;
  logic         rst_n;
  logic         ro_start;
  logic         ro_ctx;
  logic         ro_oslot;
  logic [  2:0] ro_passes;
  logic [ 63:0] ro_align;
  logic [  6:0] ro_fail_dist;
  logic         ro_lock_lost;
  logic         ro_marker_miss;
  logic         ro_low_conf;
  logic [  2:0] ro_epoch;
  logic [  7:0] ro_seq;
  logic         ro_rd_en;
  logic         ro_rd_ctx;
  logic [  5:0] ro_rd_pair;
  logic [255:0] ro_rd_dec;
  logic [255:0] ro_rd_h;
  logic         rel_start;
  logic         rel_oslot;
  logic         obuf_wr_en;
  logic         obuf_wr_slot;
  logic [  5:0] obuf_wr_addr;
  logic [255:0] obuf_wr_data;
  logic         obuf_rd_en;
  logic         obuf_rd_slot;
  logic [  5:0] obuf_rd_addr;
  logic [255:0] obuf_rd_data;
  logic         rx_out_valid;
  logic [159:0] rx_out_data;
  logic         rx_out_sob;
  logic         rx_out_eob;
  logic [ 31:0] rx_out_status;
  logic         fb_valid;
  logic         fb_fail;
  logic [  2:0] fb_epoch;
  logic         ev_blk_out;
  logic [ 31:0] ev_blk_status;

  imt_out dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ro_start      (ro_start),
      .ro_ctx        (ro_ctx),
      .ro_oslot      (ro_oslot),
      .ro_passes     (ro_passes),
      .ro_align      (ro_align),
      .ro_fail_dist  (ro_fail_dist),
      .ro_lock_lost  (ro_lock_lost),
      .ro_marker_miss(ro_marker_miss),
      .ro_low_conf   (ro_low_conf),
      .ro_epoch      (ro_epoch),
      .ro_seq        (ro_seq),
      .ro_rd_en      (ro_rd_en),
      .ro_rd_ctx     (ro_rd_ctx),
      .ro_rd_pair    (ro_rd_pair),
      .ro_rd_dec     (ro_rd_dec),
      .ro_rd_h       (ro_rd_h),
      .rel_start     (rel_start),
      .rel_oslot     (rel_oslot),
      .obuf_wr_en    (obuf_wr_en),
      .obuf_wr_slot  (obuf_wr_slot),
      .obuf_wr_addr  (obuf_wr_addr),
      .obuf_wr_data  (obuf_wr_data),
      .obuf_rd_en    (obuf_rd_en),
      .obuf_rd_slot  (obuf_rd_slot),
      .obuf_rd_addr  (obuf_rd_addr),
      .obuf_rd_data  (obuf_rd_data),
      .rx_out_valid  (rx_out_valid),
      .rx_out_data   (rx_out_data),
      .rx_out_sob    (rx_out_sob),
      .rx_out_eob    (rx_out_eob),
      .rx_out_status (rx_out_status),
      .fb_valid      (fb_valid),
      .fb_fail       (fb_fail),
      .fb_epoch      (fb_epoch),
      .ev_blk_out    (ev_blk_out),
      .ev_blk_status (ev_blk_status)
  );

  // Output buffer through the project's RAM wrapper, one instance per slot
  logic [255:0] ram_rdata     [2];
  logic         ram_rd_slot_q;

  for (genvar slot = 0; slot < 2; slot++) begin : g_obuf
    wire slot_wr = obuf_wr_en && obuf_wr_slot == slot;
    wire slot_rd = obuf_rd_en && obuf_rd_slot == slot;

    imt_ram_sp #(
        .RAM_DEPTH (64),
        .RAM_WIDTH (256),
        .RAM_ADDR_W(6)
    ) u_ram (
        .clk      (clk),
        .ram_ce   (slot_wr || slot_rd),
        .ram_we   (slot_wr),
        .ram_addr (slot_wr ? obuf_wr_addr : obuf_rd_addr),
        .ram_wdata(obuf_wr_data),
        .ram_rdata(ram_rdata[slot])
    );
  end

  always @(posedge clk) if (obuf_rd_en) ram_rd_slot_q <= obuf_rd_slot;
  assign obuf_rd_data = ram_rdata[ram_rd_slot_q];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Schedule and scoreboard state

  out_block         blocks            [$];
  out_block         ctx_block         [2];
  bit       [255:0] obuf_mem          [2] [64];
  bit       [255:0] obuf_expected;
  bit               obuf_read_pending;
  int               cyc;
  int               errors;
  int               released;
  int               next_start;
  int               next_release;
  bit               run;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, msg);
  endfunction

  // Find the block whose burst covers the cycle
  int reset_from[$];
  int reset_to  [$];

  function automatic bit in_reset(int c);
    foreach (reset_from[i]) begin
      if (c >= reset_from[i] && c < reset_to[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drop the blocks that a reset catches between their readout and their last word
  function automatic void mark_dropped();
    foreach (blocks[i]) begin
      foreach (reset_from[j]) begin
        if (reset_from[j] <= blocks[i].release_cycle + REL_LAT + WORDS - 1
            && reset_to[j] > blocks[i].start_cycle && !blocks[i].dropped) begin
          blocks[i].dropped = 1'b1;
          blocks[i].drop_cycle = reset_from[j];
        end
      end
    end
  endfunction

  function automatic int burst_block(int c);
    foreach (blocks[i]) begin
      if (blocks[i].dropped && c >= blocks[i].drop_cycle) continue;
      if (c >= blocks[i].release_cycle + REL_LAT && c < blocks[i].release_cycle + REL_LAT + WORDS)
        return i;
    end
    return -1;
  endfunction

  function automatic int readout_block(int c);
    foreach (blocks[i]) begin
      if (blocks[i].dropped && c >= blocks[i].drop_cycle) continue;
      if (c > blocks[i].start_cycle && c <= blocks[i].start_cycle + 64) return i;
    end
    return -1;
  endfunction

  // One process per clock edge: check the cycle that ends, then drive the next one
  always @(posedge clk) begin
    int b;
    int w;
    out_block blk;
    if (run) begin
      // Check the readout requests
      b = readout_block(cyc);
      if (b < 0) begin
        if (ro_rd_en) fail("ro_rd_en outside a readout");
      end else begin
        blk = blocks[b];
        if (!ro_rd_en || ro_rd_pair != cyc - blk.start_cycle - 1 || ro_rd_ctx != blk.ctx)
          fail($sformatf("%s: readout request en %0b pair %0d ctx %0b", blk.name, ro_rd_en,
                         ro_rd_pair, ro_rd_ctx));
      end

      // Serve the decision port from the context's block
      if (ro_rd_en) begin
        blk = ctx_block[ro_rd_ctx];
        ro_rd_dec <= {blk.dec[2*ro_rd_pair+1], blk.dec[2*ro_rd_pair]};
        ro_rd_h   <= {blk.h[2*ro_rd_pair+1], blk.h[2*ro_rd_pair]};
      end else begin
        ro_rd_dec <= 'x;
        ro_rd_h   <= 'x;
      end

      // Compare the RAM read data with a plain memory model
      if (obuf_read_pending && obuf_rd_data !== obuf_expected)
        fail("output-buffer read data differs from the memory model");
      obuf_read_pending = obuf_rd_en;
      if (obuf_rd_en) begin
        if (obuf_wr_en && obuf_wr_slot == obuf_rd_slot) fail("slot read and written");
        obuf_expected = obuf_mem[obuf_rd_slot][obuf_rd_addr];
      end
      if (obuf_wr_en) begin
        if (obuf_wr_addr >= 60 || obuf_wr_data[255:240] != 0)
          fail($sformatf("bad output-buffer write, address %0d", obuf_wr_addr));
        obuf_mem[obuf_wr_slot][obuf_wr_addr] = obuf_wr_data;
      end

      // Check the release outputs cycle by cycle
      b = burst_block(cyc);
      if (b < 0) begin
        if (rx_out_valid || rx_out_data != 0 || rx_out_sob || rx_out_eob || rx_out_status != 0
            || fb_valid || fb_fail || fb_epoch != 0 || ev_blk_out)
          fail("rx_out or feedback active outside a burst");
      end else begin
        blk = blocks[b];
        w   = cyc - blk.release_cycle - REL_LAT;
        if (!rx_out_valid) fail($sformatf("%s word %0d: rx_out_valid low", blk.name, w));
        if (rx_out_data !== blk.words[w])
          fail($sformatf("%s word %0d: data %h, expected %h", blk.name, w, rx_out_data,
                         blk.words[w]));
        if (rx_out_sob != (w == 0) || rx_out_eob != (w == WORDS - 1))
          fail($sformatf("%s word %0d: sob %0b eob %0b", blk.name, w, rx_out_sob, rx_out_eob));
        if (rx_out_status !== ((w == WORDS - 1) ? blk.status : 32'd0))
          fail($sformatf("%s word %0d: status %h, expected %h", blk.name, w, rx_out_status,
                         blk.status));
        if (fb_valid != (w == 0)
            || fb_fail != ((w == 0) && blk.quality_fail)
            || fb_epoch != ((w == 0) ? blk.epoch : 3'd0))
          fail($sformatf("%s word %0d: feedback %0b %0b %0d", blk.name, w, fb_valid, fb_fail,
                         fb_epoch));
        if (ev_blk_out != (w == WORDS - 1) || (ev_blk_out && ev_blk_status !== blk.status))
          fail($sformatf("%s word %0d: event %0b status %h", blk.name, w, ev_blk_out,
                         ev_blk_status));
        if (w == WORDS - 1) begin
          released++;
          $display(
              "cycle %0d: released %s, status %h (clean %0b uncorr %0b corrected %0d, alignment distance %0d of %0d)",
              cyc, blk.name, rx_out_status, rx_out_status[0], rx_out_status[1],
              rx_out_status[23:9], blk.align_dist, blk.fail_dist);
        end
      end

      // Drive the next cycle
      if (in_reset(cyc + 1) && !in_reset(cyc)) $display("cycle %0d: reset asserted", cyc + 1);
      rst_n     <= !in_reset(cyc + 1);
      ro_start  <= 1'b0;
      rel_start <= 1'b0;
      while (next_start < blocks.size() && blocks[next_start].dropped
             && blocks[next_start].drop_cycle <= blocks[next_start].start_cycle)
      next_start++;
      while (next_release < blocks.size() && blocks[next_release].dropped
             && blocks[next_release].drop_cycle <= blocks[next_release].release_cycle)
      next_release++;
      if (next_start < blocks.size() && blocks[next_start].start_cycle == cyc + 1) begin
        blk = blocks[next_start];
        ctx_block[blk.ctx] = blk;
        ro_start       <= 1'b1;
        ro_ctx         <= blk.ctx;
        ro_oslot       <= blk.oslot;
        ro_passes      <= blk.passes;
        ro_align       <= blk.align;
        ro_fail_dist   <= blk.fail_dist;
        ro_lock_lost   <= blk.lock_lost;
        ro_marker_miss <= blk.marker_miss;
        ro_low_conf    <= blk.low_conf;
        ro_epoch       <= blk.epoch;
        ro_seq         <= blk.seq;
        next_start++;
      end else begin
        ro_ctx         <= 1'bx;
        ro_oslot       <= 1'bx;
        ro_passes      <= 'x;
        ro_align       <= 'x;
        ro_fail_dist   <= 'x;
        ro_lock_lost   <= 1'bx;
        ro_marker_miss <= 1'bx;
        ro_low_conf    <= 1'bx;
        ro_epoch       <= 'x;
        ro_seq         <= 'x;
      end
      if (next_release < blocks.size() && blocks[next_release].release_cycle == cyc + 1) begin
        rel_start <= 1'b1;
        rel_oslot <= blocks[next_release].oslot;
        next_release++;
      end else begin
        rel_oslot <= 1'bx;
      end
      cyc <= cyc + 1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog expired at cycle %0d", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Cases

  int seq_count;

  // Quality cases as FAIL_DIST, distance, marker miss and uncorrectable
  localparam int QUALITY_CASES = 22;
  int quality_cases[QUALITY_CASES][4] = '{
      '{4, 0, 0, 0},
      '{4, 1, 0, 0},
      '{4, 4, 0, 0},
      '{4, 5, 0, 0},
      '{4, 64, 0, 0},
      '{16, 0, 0, 0},
      '{16, 1, 0, 0},
      '{16, 16, 0, 0},
      '{16, 17, 0, 0},
      '{16, 64, 0, 0},
      '{0, 0, 0, 0},
      '{0, 1, 0, 0},
      '{63, 64, 0, 0},
      '{64, 64, 0, 0},
      '{127, 64, 0, 0},
      '{16, 17, 1, 0},
      '{16, 64, 1, 0},
      '{0, 1, 1, 0},
      '{16, 0, 0, 1},
      '{16, 16, 0, 1},
      '{16, 17, 0, 1},
      '{0, 3, 1, 1}
  };

  function automatic out_block new_block(string name, int start_cycle, int delay);
    out_block blk;
    blk = new();
    blk.name = name;
    blk.seq = seq_count[7:0];
    blk.ctx = seq_count[0];
    blk.oslot = seq_count[0];
    blk.passes = 3'($urandom_range(6, 3));
    blk.epoch = 3'($urandom);
    blk.align = ALIGN_WORD;
    blk.fail_dist = 7'd4;
    blk.start_cycle = start_cycle;
    blk.release_cycle = start_cycle + delay;
    seq_count++;
    return blk;
  endfunction

  // Flip a few random positions of h, the corrected count of a clean block
  function automatic void add_input_errors(out_block blk, int count);
    for (int r = 0; r < N; r++) blk.h[r] = blk.dec[r];
    for (int i = 0; i < count; i++) begin
      int r;
      int c;
      r = $urandom_range(N - 1);
      c = $urandom_range(N - 1);
      blk.h[r][c] = ~blk.h[r][c];
    end
  endfunction

  function automatic void flip(out_block blk, int r, int c);
    blk.dec[r][c] = ~blk.dec[r][c];
  endfunction

  function automatic out_block clean_block(string name, int start_cycle, int delay);
    out_block blk;
    blk = new_block(name, start_cycle, delay);
    make_codeword(blk, blk.align);
    add_input_errors(blk, $urandom_range(200));
    return blk;
  endfunction

  function automatic void add_directed(int start_cycle, int delay);
    out_block blk;
    bit [127:0] weight_line;
    int r;

    blk = clean_block("clean", start_cycle, delay);
    blocks.push_back(blk);

    blk = clean_block("clean, 0 corrected", start_cycle + 160, delay);
    for (int i = 0; i < N; i++) blk.h[i] = blk.dec[i];
    blocks.push_back(blk);

    blk = clean_block("clean, 16384 corrected", start_cycle + 320, delay);
    for (int i = 0; i < N; i++) blk.h[i] = ~blk.dec[i];
    blocks.push_back(blk);

    blk = clean_block("residual errors", start_cycle + 480, delay);
    for (int i = 0; i < 3; i++) flip(blk, $urandom_range(N - 1), $urandom_range(N - 1));
    blocks.push_back(blk);

    // A codeword added along one column leaves every column a codeword
    weight_line = encode_line(120'd1 << $urandom_range(K - 1));
    blk = clean_block("row syndromes only", start_cycle + 640, delay);
    r = $urandom_range(N - 1);
    for (int i = 0; i < N; i++) blk.dec[i][r] ^= weight_line[i];
    blocks.push_back(blk);

    blk = clean_block("column syndromes only", start_cycle + 800, delay);
    r   = $urandom_range(N - 1);
    blk.dec[r] ^= weight_line;
    blocks.push_back(blk);

    blk = new_block("all-zero, low confidence", start_cycle + 960, delay);
    blk.align = '0;
    blk.low_conf = 1'b1;
    for (int i = 0; i < N; i++) begin
      blk.dec[i] = '0;
      blk.h[i]   = '0;
    end
    blocks.push_back(blk);

    blk = new_block("wholly erased, low confidence", start_cycle + 1120, delay);
    blk.low_conf = 1'b1;
    make_codeword(blk, blk.align);
    for (int i = 0; i < N; i++) begin
      blk.h[i]   = blk.dec[i];
      blk.dec[i] = '0;
    end
    blocks.push_back(blk);

    blk = clean_block("alignment mismatch", start_cycle + 1280, delay);
    r = $urandom_range(63);
    blk.align[r] = ~blk.align[r];
    blocks.push_back(blk);

    blk = clean_block("lock lost", start_cycle + 1440, delay);
    blk.lock_lost = 1'b1;
    blocks.push_back(blk);

    blk = clean_block("marker miss", start_cycle + 1600, delay);
    blk.marker_miss = 1'b1;
    blocks.push_back(blk);

    blk = clean_block("marker miss, residual errors", start_cycle + 1760, delay);
    blk.marker_miss = 1'b1;
    flip(blk, 5, 7);
    blocks.push_back(blk);
  endfunction

  // Move the block's alignment word off its decoded field by the given number of bits
  function automatic void set_align_distance(out_block blk, int distance);
    int order[64];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    blk.align = blk.dec[0][63:0];
    for (int i = 0; i < distance; i++) blk.align[order[i]] = ~blk.align[order[i]];
  endfunction

  // One quality case: FAIL_DIST, distance, marker miss, and residual errors outside the field
  function automatic void add_quality_case(int start_cycle, int delay, int fail_dist,
                                           int distance, bit miss, bit uncorr);
    out_block blk;
    blk = clean_block($sformatf("quality: FAIL_DIST %0d, distance %0d%s%s", fail_dist, distance,
                                miss ? ", marker miss" : "", uncorr ? ", uncorrectable" : ""),
                      start_cycle, delay);
    blk.fail_dist = 7'(fail_dist);
    blk.marker_miss = miss;
    if (uncorr) flip(blk, $urandom_range(N - 1, 1), $urandom_range(N - 1));
    set_align_distance(blk, distance);
    blocks.push_back(blk);
  endfunction

  function automatic void add_quality(int start_cycle, int delay);
    int step;
    out_block blk;
    step = 0;
    foreach (quality_cases[i]) begin
      add_quality_case(start_cycle + 160 * step, delay, quality_cases[i][0], quality_cases[i][1],
                       quality_cases[i][2], quality_cases[i][3]);
      step++;
    end

    // Residual errors inside the alignment field move the decoded field itself
    blk = clean_block("quality: 20 decoded field errors", start_cycle + 160 * step, delay);
    for (int c = 0; c < 20; c++) flip(blk, 0, 3 * c);
    blocks.push_back(blk);
    step++;

    // Random FAIL_DIST and distance around the boundary
    for (int i = 0; i < 6; i++) begin
      int fail_dist;
      fail_dist = $urandom_range(70);
      add_quality_case(start_cycle + 160 * step, delay, fail_dist,
                       (fail_dist > 63) ? $urandom_range(64) : fail_dist + $urandom_range(1),
                       $urandom_range(3) == 0, $urandom_range(3) == 0);
      step++;
    end
  endfunction

  // Releases at the closest spacing, each burst right after the last
  function automatic void add_back_to_back(int start_cycle, int count);
    out_block blk;
    for (int i = 0; i < count; i++) begin
      blk = clean_block($sformatf("back-to-back %0d", i), start_cycle + WORDS * i, 90);
      if (i % 3 == 2) flip(blk, $urandom_range(N - 1), $urandom_range(N - 1));
      blocks.push_back(blk);
    end
  endfunction

  // Resets in mid-release and mid-readout, each followed by a block in its first cycle after
  function automatic void add_resets(int start_cycle);
    blocks.push_back(clean_block("reset in release", start_cycle, CHECK_LAT));
    reset_from.push_back(start_cycle + 100);
    reset_to.push_back(start_cycle + 110);
    blocks.push_back(clean_block("first after reset", start_cycle + 110, CHECK_LAT));
    blocks.push_back(clean_block("reset in readout", start_cycle + 300, CHECK_LAT));
    reset_from.push_back(start_cycle + 320);
    reset_to.push_back(start_cycle + 325);
    blocks.push_back(clean_block("first after second reset", start_cycle + 325, CHECK_LAT));
  endfunction

  initial begin
    int last;
    int expected;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_out: seed %0d", seed);

    errors = 0;
    released = 0;
    next_start = 0;
    next_release = 0;
    seq_count = 0;
    cyc = 0;
    run = 1'b0;
    rst_n = 1'b0;
    ro_start = 1'b0;
    rel_start = 1'b0;

    $display("tb_out: building directed blocks");
    add_directed(20, CHECK_LAT);
    add_directed(20 + 1920, CHECK_LAT + 25);
    add_back_to_back(20 + 2 * 1920, 10);
    add_resets(5000);
    add_quality(5600, CHECK_LAT);
    mark_dropped();
    foreach (blocks[i]) blocks[i].predict();
    last = blocks[blocks.size()-1].release_cycle + REL_LAT + WORDS + 20;
    $display("tb_out: %0d blocks scheduled over %0d cycles", blocks.size(), last);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    wait (cyc == last);
    @(posedge clk);

    expected = 0;
    foreach (blocks[i]) if (!blocks[i].dropped) expected++;
    if (released != expected) fail($sformatf("%0d of %0d blocks released", released, expected));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
