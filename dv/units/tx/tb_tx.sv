// Transmitter unit testbench

interface imt_tx_if (input logic clk);
  logic         rst_pin_n;
  logic         rst_n;
  logic         in_valid;
  logic         in_ready;
  logic [159:0] in_data;
  logic         in_sob;
  logic         in_eob;
  logic         out_valid;
  logic [159:0] out_data;
  logic [ 63:0] align;
  logic         ev_block;
  logic         ev_underrun;
  logic         ev_sync_err;
  logic         st_in_step;
endinterface

localparam int WORDS = 90;
localparam int ROWS = 128;
localparam int INFO_ROWS = 120;
localparam int BLOCK_BITS = 16384;
localparam int LINE_BITS = 160;

// Cycles from the first cycle out of reset to tx_out_valid
localparam int START_LATENCY = 7;

typedef bit [159:0] word_t;
typedef bit [127:0] line_t;

// Reference encoder, bit serial by polynomial division
class tx_ref;
  static function line_t encode_line(bit [119:0] message);
    bit [6:0] remainder;
    bit feedback;
    line_t line;
    remainder = '0;
    for (int j = 0; j < 120; j++) begin
      feedback = message[j] ^ remainder[6];
      remainder = {remainder[5:0], 1'b0};
      if (feedback) remainder ^= 7'b000_1001;
    end
    line[119:0] = message;
    for (int i = 0; i < 7; i++) line[126-i] = remainder[i];
    line[127] = ^line[126:0];
    return line;
  endfunction

  // Rows of the coded block for an alignment word and 90 payload words
  static function void encode_block(bit [63:0] align, word_t words[WORDS], output line_t rows[ROWS]);
    bit info[14400];
    bit [119:0] message;
    for (int k = 0; k < 64; k++) info[k] = align[k];
    for (int i = 0; i < 14336; i++) info[64+i] = words[i/160][i%160];
    for (int r = 0; r < INFO_ROWS; r++) begin
      for (int c = 0; c < 120; c++) message[c] = info[120*r+c];
      rows[r] = encode_line(message);
    end
    for (int c = 0; c < ROWS; c++) begin
      line_t column;
      for (int r = 0; r < INFO_ROWS; r++) message[r] = rows[r][c];
      column = encode_line(message);
      for (int r = INFO_ROWS; r < ROWS; r++) rows[r][c] = column[r];
    end
  endfunction

  // Check that every row and column is a codeword
  static function bit product_codeword(line_t rows[ROWS]);
    bit [119:0] message;
    line_t column;
    for (int r = 0; r < ROWS; r++) begin
      if (encode_line(rows[r][119:0]) != rows[r]) return 0;
    end
    for (int c = 0; c < ROWS; c++) begin
      for (int r = 0; r < ROWS; r++) column[r] = rows[r][c];
      if (encode_line(column[119:0]) != column) return 0;
    end
    return 1;
  endfunction
endclass

class tx_block;
  bit [63:0] align;
  bit        align_known;
  word_t     words[WORDS];

  function new();
    foreach (words[w]) words[w] = '0;
    align_known = 0;
  endfunction
endclass

// One payload word as the source presents it
class tx_item;
  word_t data;
  bit    sob;
  int    idle_cycles;
  int    skip_slots;
  bit    done;

  function new(word_t data, bit sob);
    this.data = data;
    this.sob = sob;
    done = 0;
    idle_cycles = 0;
    skip_slots = 0;
  endfunction
endclass

class tx_source;
  virtual imt_tx_if vif;
  tx_item queue[$];
  bit     feed;
  int     gap_percent;
  int     taken;

  function new(virtual imt_tx_if vif);
    this.vif = vif;
    feed = 0;
    gap_percent = 0;
    taken = 0;
  endfunction

  static function word_t random_word();
    word_t data;
    for (int i = 0; i < 160; i += 32) data[i+:32] = $urandom;
    return data;
  endfunction

  // Queue a source block of a given length, word 0 with tx_in_sob
  function void push_block(int length = WORDS, bit with_sob = 1);
    for (int w = 0; w < length; w++) begin
      tx_item item = new(random_word(), (w == 0) && with_sob);
      if (gap_percent > 0 && $urandom_range(99) < gap_percent) item.skip_slots = 1;
      queue.push_back(item);
    end
  endfunction

  function void flush();
    queue.delete();
  endfunction

  // Present the head word, called before the rising edge
  function void drive();
    if (feed && queue.size() < 2 * WORDS) push_block();
    vif.in_valid = 0;
    vif.in_sob = 0;
    vif.in_data = '0;
    if (queue.size() == 0) return;
    if (queue[0].idle_cycles > 0 || queue[0].skip_slots > 0) return;
    vif.in_valid = 1;
    vif.in_sob = queue[0].sob;
    vif.in_data = queue[0].data;
  endfunction

  // Retire the head word on a transfer, called at the rising edge. The
  // source starts its blocks afresh when the transmitter is in reset.
  function void sample();
    if (vif.rst_n !== 1) begin
      if (vif.rst_n === 0) flush();
      return;
    end
    if (queue.size() == 0) return;
    if (vif.in_valid && vif.in_ready) begin
      queue[0].done = 1;
      void'(queue.pop_front());
      taken++;
    end else if (queue[0].idle_cycles > 0) begin
      queue[0].idle_cycles--;
    end else if (queue[0].skip_slots > 0 && vif.in_ready) begin
      queue[0].skip_slots--;
    end
  endfunction
endclass

// Step keeping model and scoreboard
class tx_model;
  typedef enum {OUT_OF_STEP, IN_STEP, HOLDING} step_e;

  virtual imt_tx_if vif;
  step_e    step;
  int       slot;
  tx_block  current;
  tx_block  expected[$];
  word_t    held;
  bit [63:0] held_align;
  int       hold_slot;
  int       hold_blocks_seen;
  bit       out_bits[$];
  int       cycle;
  int       dump_fd;
  int       dump_block;

  int       errors;
  int       blocks_checked;
  int       slots;
  int       underruns;
  int       sync_errors;
  int       holds;
  int       holds_at_last;
  int       discards;
  int       late_sob_used;
  int       blocks_taken;
  int       blocks_sent;
  int       resets;
  bit       full_rate;
  int       full_blocks;
  int       block_transfers;
  int       last_close;

  function new(virtual imt_tx_if vif);
    this.vif = vif;
    errors = 0;
    blocks_checked = 0;
    slots = 0;
    underruns = 0;
    sync_errors = 0;
    holds = 0;
    holds_at_last = 0;
    discards = 0;
    late_sob_used = 0;
    blocks_taken = 0;
    blocks_sent = 0;
    resets = 0;
    full_rate = 0;
    full_blocks = 0;
    dump_fd = 0;
    dump_block = 0;
    restart();
  endfunction

  function void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function void restart();
    step = OUT_OF_STEP;
    slot = 0;
    current = new();
    expected.delete();
    out_bits.delete();
    cycle = -1;
    block_transfers = 0;
    last_close = -1;
  endfunction

  // At full rate a block takes exactly 90 words, 102 or 103 cycles after the last
  function void close_block();
    if (full_rate) begin
      if (block_transfers != WORDS) fail($sformatf("%0d words taken in a full-rate block", block_transfers));
      if (last_close >= 0 && (cycle - last_close < 102 || cycle - last_close > 103))
        fail($sformatf("full-rate block took %0d cycles", cycle - last_close));
      if (block_transfers == WORDS) full_blocks++;
    end
    expected.push_back(current);
    blocks_taken++;
    block_transfers = 0;
    last_close = full_rate ? cycle : -1;
    current = new();
  endfunction

  // Take one payload slot
  function void take_slot();
    bit first = slot == 0;
    bit sob_agrees = vif.in_sob == first;
    word_t word = '0;
    bit exp_underrun = 0;
    bit exp_sync = 0;

    slots++;
    if (vif.in_valid) block_transfers++;
    if (first) begin
      current.align = vif.align;
      current.align_known = 1;
    end
    if (vif.in_eob !== (slot == WORDS - 1)) fail($sformatf("tx_in_eob %b in slot %0d", vif.in_eob, slot));
    if (vif.ev_block !== (slot == WORDS - 1)) fail($sformatf("ev_tx_block %b in slot %0d", vif.ev_block, slot));
    if (vif.st_in_step !== (step == IN_STEP)) fail("st_tx_in_step differs from the model");

    case (step)
      IN_STEP: begin
        if (!vif.in_valid) begin
          exp_underrun = 1;
          step = OUT_OF_STEP;
        end else if (sob_agrees) begin
          word = vif.in_data;
        end else begin
          exp_sync = 1;
          step = OUT_OF_STEP;
        end
      end
      OUT_OF_STEP: begin
        if (vif.in_valid && vif.in_sob && first) begin
          word = vif.in_data;
          step = IN_STEP;
          late_sob_used++;
        end else if (vif.in_valid && !vif.in_sob) begin
          discards++;
        end
      end
      default: fail("payload slot while holding");
    endcase

    // A word with tx_in_sob outside slot 0 is held for the next block
    if (step == OUT_OF_STEP && vif.in_valid && vif.in_sob && !first) begin
      step = HOLDING;
      held = vif.in_data;
      held_align = vif.align;
      hold_slot = slot;
      hold_blocks_seen = 0;
      holds++;
      if (slot == WORDS - 1) holds_at_last++;
    end

    if (vif.ev_underrun !== exp_underrun) fail($sformatf("ev_tx_underrun %b, expected %b", vif.ev_underrun, exp_underrun));
    if (vif.ev_sync_err !== exp_sync) fail($sformatf("ev_tx_sync_err %b, expected %b", vif.ev_sync_err, exp_sync));
    underruns += exp_underrun;
    sync_errors += exp_sync;

    current.words[slot] = (slot == WORDS - 1) ? {64'd0, word[95:0]} : word;
    slot++;
    if (slot == WORDS) begin
      slot = 0;
      close_block();
    end

    // The rest of a held block is zeros and the next block starts with the held word
    if (step == HOLDING) begin
      if (slot != 0) begin
        slot = 0;
        close_block();
      end
      current.words[0] = held;
      current.align = held_align;
      current.align_known = 1;
      slot = 1;
    end
  endfunction

  // The first payload slot after a hold is slot 1 of the block that used the held word
  function void leave_hold();
    if (!current.align_known) begin
      current.align = vif.align;
      current.align_known = 1;
    end
    if (vif.st_in_step !== 1) fail("not in step after the held word was used");
    if (hold_blocks_seen != ((hold_slot < WORDS - 1) ? 1 : 0))
      fail($sformatf("%0d ev_tx_block pulses while holding from slot %0d", hold_blocks_seen, hold_slot));
    step = IN_STEP;
  endfunction

  function void check_block(line_t rows[ROWS]);
    tx_block block;
    line_t ref_rows[ROWS];
    if (expected.size() == 0) begin
      fail("block sent before its payload was taken");
      return;
    end
    block = expected.pop_front();
    tx_ref::encode_block(block.align, block.words, ref_rows);
    for (int r = 0; r < ROWS; r++) begin
      if (rows[r] != ref_rows[r]) begin
        fail($sformatf("block %0d row %0d: sent %032h, expected %032h", blocks_sent, r, rows[r], ref_rows[r]));
        break;
      end
    end
    if (!tx_ref::product_codeword(rows)) fail($sformatf("block %0d is not a product codeword", blocks_sent));
    if (dump_fd != 0) begin
      $fdisplay(dump_fd, "align %016h", block.align);
      for (int r = 0; r < ROWS; r++) $fdisplay(dump_fd, "blk %0d row %0d %032h", dump_block, r, rows[r]);
      for (int w = 0; w < WORDS; w++) $fdisplay(dump_fd, "pay %0d %0d %040h", dump_block, w, block.words[w]);
      dump_block++;
    end
    blocks_checked++;
    blocks_sent++;
  endfunction

  function void collect_output();
    line_t rows[ROWS];
    for (int i = 0; i < LINE_BITS; i++) out_bits.push_back(vif.out_data[i]);
    if (out_bits.size() >= BLOCK_BITS) begin
      for (int k = 0; k < BLOCK_BITS; k++) rows[k/128][k%128] = out_bits.pop_front();
      check_block(rows);
    end
  endfunction

  // Called at every rising edge with the values of the ending cycle
  function void sample();
    if (vif.rst_n !== 1) begin
      if (vif.rst_n === 0 && (vif.in_ready !== 0 || vif.out_valid !== 0))
        fail("tx_in_ready or tx_out_valid high in reset");
      if (cycle >= 0) resets++;
      restart();
      return;
    end
    cycle++;

    if (cycle == 0 && vif.in_ready !== 1) fail("tx_in_ready low in the first cycle after reset");
    if (cycle < START_LATENCY && vif.out_valid !== 0) fail("tx_out_valid rose early");
    if (cycle >= START_LATENCY && vif.out_valid !== 1) fail("tx_out_valid low after it rose");
    if (!vif.out_valid && vif.out_data !== '0) fail("tx_out_data not zero without tx_out_valid");

    if (!vif.in_ready && (vif.ev_underrun || vif.ev_sync_err || vif.in_eob))
      fail("event or tx_in_eob without tx_in_ready");

    if (step == HOLDING) begin
      if (vif.ev_block) hold_blocks_seen++;
      if (vif.in_ready) begin
        leave_hold();
        take_slot();
      end
    end else if (vif.in_ready) begin
      take_slot();
    end else if (vif.ev_block) begin
      fail("ev_tx_block outside a payload slot");
    end

    if (vif.out_valid) collect_output();
  endfunction
endclass

module tb_tx;
  logic clk;
  imt_tx_if bus (.clk(clk));

  imt_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_pin_n (bus.rst_pin_n),
      .rst_sync_n(bus.rst_n)
  );

  imt_tx dut (
      .clk           (clk),
      .rst_n         (bus.rst_n),
      .tx_in_valid   (bus.in_valid),
      .tx_in_ready   (bus.in_ready),
      .tx_in_data    (bus.in_data),
      .tx_in_sob     (bus.in_sob),
      .tx_in_eob     (bus.in_eob),
      .tx_out_valid  (bus.out_valid),
      .tx_out_data   (bus.out_data),
      .cfg_align     (bus.align),
      .ev_tx_block   (bus.ev_block),
      .ev_tx_underrun(bus.ev_underrun),
      .ev_tx_sync_err(bus.ev_sync_err),
      .st_tx_in_step (bus.st_in_step)
  );

  tx_source source;
  tx_model  model;
  longint   cycles;
  longint   watchdog_limit;
  bit       align_random;
  bit       align_at_sob;
  int       align_changes;

  initial clk = 0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog_limit) begin
      $error("watchdog: no end after %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (model != null) begin
      model.sample();
      source.sample();
    end
  end

  // Drive the source and the alignment word between edges. A held word 0
  // keeps the alignment word of the cycle that took it, so changes while
  // holding are allowed too.
  bit align_after_sob;

  always @(negedge clk) begin
    if (source != null) begin
      source.drive();
      if (align_at_sob && (align_after_sob || bus.in_ready && bus.in_valid && bus.in_sob
                           && model.step == tx_model::IN_STEP)) begin
        bus.align = {$urandom, $urandom};
        align_changes++;
        align_after_sob = !align_after_sob;
      end else if (align_random && $urandom_range(15) == 0) begin
        bus.align = {$urandom, $urandom};
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_taken(tx_item item);
    while (!item.done) @(posedge clk);
  endtask

  // Assert the pin for a few cycles and release it between edges
  task automatic pulse_reset(int low_cycles);
    @(negedge clk);
    bus.rst_pin_n = 0;
    repeat (low_cycles) @(negedge clk);
    bus.rst_pin_n = 1;
  endtask

  task automatic expect_count(string name, int seen, int wanted);
    if (seen != wanted) begin
      $error("%s: %0d seen, %0d expected", name, seen, wanted);
      model.errors++;
    end
  endtask

  task automatic expect_some(string name, int seen);
    if (seen == 0) begin
      $error("%s: none seen", name);
      model.errors++;
    end
  endtask

  task automatic expect_in_step(string name);
    if (model.step != tx_model::IN_STEP) begin
      $error("%s: not back in step", name);
      model.errors++;
    end
  endtask

  // Full rate: valid in every cycle, 90 words per block, line never idle
  task automatic test_full_rate(int blocks);
    int start_block = model.blocks_taken;
    int full_before = model.full_blocks;
    int events_before = model.underruns + model.sync_errors;
    $display("full rate: %0d blocks", blocks);
    model.full_rate = 1;
    while (model.blocks_taken - start_block < blocks) @(posedge clk);
    model.full_rate = 0;
    expect_count("full-rate blocks of 90 words", model.full_blocks - full_before, blocks);
    expect_count("full-rate underruns and sync errors", model.underruns + model.sync_errors - events_before, 0);
    if (model.blocks_taken - model.blocks_sent > 2) begin
      $error("full rate: transmitter fell behind, %0d taken, %0d sent", model.blocks_taken, model.blocks_sent);
      model.errors++;
    end
    $display("full rate: done, %0d blocks sent so far", model.blocks_sent);
  endtask

  // Withhold the word of one slot of an in-step block
  task automatic test_underrun(int position);
    int count_before = model.underruns;
    tx_item target;
    source.push_block();
    target = source.queue[source.queue.size()-WORDS+position];
    target.skip_slots = 1;
    wait_taken(target);
    wait_cycles(400);
    expect_count($sformatf("underrun in slot %0d", position), model.underruns - count_before, 1);
    expect_in_step($sformatf("underrun in slot %0d", position));
    $display("underrun: slot %0d recovered, %0d blocks checked", position, model.blocks_checked);
  endtask

  // A source block of the wrong length or without tx_in_sob
  task automatic test_sync(int length, bit with_sob);
    int count_before = model.sync_errors;
    source.push_block(length, with_sob);
    wait_taken(source.queue[source.queue.size()-1]);
    wait_cycles(400);
    expect_count($sformatf("sync error after a %0d-word block, sob %0b", length, with_sob),
                 model.sync_errors - count_before, 1);
    expect_in_step($sformatf("%0d-word block", length));
    $display("sync: %0d-word block, sob %0b, recovered, %0d holds, %0d discards", length, with_sob,
             model.holds, model.discards);
  endtask

  // Reset in mid-traffic, the source presenting word 0 in the first cycle out of reset
  task automatic test_reset(int low_cycles, int extra);
    int sent_before;
    int used_before;
    wait_cycles(extra);
    $display("reset: pin low for %0d cycles at cycle %0d", low_cycles, cycles);
    pulse_reset(low_cycles);
    sent_before = model.blocks_sent;
    used_before = model.late_sob_used;
    wait_cycles(600);
    expect_count("word 0 used in the first cycle after reset", model.late_sob_used - used_before, 1);
    expect_in_step("reset");
    if (model.blocks_sent - sent_before < 4) begin
      $error("reset: only %0d blocks after release", model.blocks_sent - sent_before);
      model.errors++;
    end
    $display("reset: released, %0d blocks checked since", model.blocks_sent - sent_before);
  endtask

  // Random gaps, errors, idle source and alignment changes
  task automatic test_random(int blocks);
    $display("random: %0d blocks", blocks);
    source.feed = 0;
    align_random = 1;
    for (int b = 0; b < blocks; b++) begin
      int kind = $urandom_range(9);
      source.gap_percent = (kind < 3) ? 2 : 0;
      if (kind == 3) source.push_block($urandom_range(1, WORDS - 1));
      else if (kind == 4) source.push_block(WORDS + $urandom_range(1, 3));
      else if (kind == 5) source.push_block(WORDS, 0);
      else source.push_block();
      if (kind == 6) source.queue[source.queue.size()-1].idle_cycles = $urandom_range(1, 40);
      while (source.queue.size() > 2 * WORDS) @(posedge clk);
      if (b % 50 == 49) $display("random: %0d blocks queued, %0d checked", b + 1, model.blocks_checked);
    end
    source.gap_percent = 0;
    source.feed = 1;
    align_random = 0;
    wait_cycles(600);
    expect_in_step("random");
    $display("random: %0d underruns, %0d sync errors, %0d holds in all", model.underruns,
             model.sync_errors, model.holds);
  endtask

  initial begin
    string dump_path;
    int seed;
    int late;
    int blocks_long;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks_long)) blocks_long = 200;
    void'($urandom(seed));
    cycles = 0;
    watchdog_limit = 400000;
    align_random = 0;
    align_at_sob = 0;
    align_changes = 0;

    bus.rst_pin_n = 0;
    bus.in_valid = 0;
    bus.in_sob = 0;
    bus.in_data = '0;
    bus.align = 64'hB5D3_8A1E_6C47_F902;

    model = new(bus);
    source = new(bus);
    if ($value$plusargs("tx_dump=%s", dump_path)) begin
      model.dump_fd = $fopen(dump_path, "w");
      if (model.dump_fd == 0) begin
        $error("cannot open %s", dump_path);
        model.errors++;
      end
    end

    // Source starting late after reset
    late = 37 + $urandom_range(60);
    $display("start: seed %0d, source starts %0d cycles after reset", seed, late);
    wait_cycles(5);
    @(negedge clk);
    bus.rst_pin_n = 1;
    source.push_block();
    source.queue[0].idle_cycles = late;
    source.feed = 1;
    wait_cycles(late + 500);
    expect_some("word 0 held or used after a late start", model.holds + model.late_sob_used);
    expect_count("underruns while out of step", model.underruns, 0);
    expect_in_step("late start");
    $display("start: in step, %0d blocks checked", model.blocks_checked);

    // Long run at full rate
    test_full_rate(blocks_long);

    // Alignment word changed in the cycle that takes word 0 and in the next
    $display("align: changes at word 0 and one cycle later");
    align_at_sob = 1;
    test_full_rate(8);
    align_at_sob = 0;
    expect_some("alignment changes at word 0", align_changes);
    align_random = 1;
    test_full_rate(8);
    align_random = 0;

    // Underruns in several positions, covering all three word phases
    test_underrun(0);
    test_underrun(1);
    test_underrun(2);
    test_underrun(3);
    test_underrun(44);
    test_underrun(88);
    test_underrun(89);

    // Short blocks held mid-block and in slot 89, long blocks, missing sob
    test_sync(50, 1);
    test_sync(89, 1);
    test_sync(1, 1);
    test_sync(91, 1);
    test_sync(92, 1);
    test_sync(WORDS, 0);
    expect_some("held words in slot 89", model.holds_at_last);
    expect_some("discarded words", model.discards);

    // Resets in mid-traffic
    test_reset(3, 250);
    test_reset(1, 77);
    test_reset(10, 1033);

    test_random(300);

    $display("summary: %0d blocks checked, %0d slots, %0d underruns, %0d sync errors, %0d holds, %0d resets",
             model.blocks_checked, model.slots, model.underruns, model.sync_errors, model.holds,
             model.resets);
    if (model.dump_fd != 0) $fclose(model.dump_fd);
    if (dut.u_imt_tx_checker.failures != 0) begin
      $error("%0d assertion failures", dut.u_imt_tx_checker.failures);
      model.errors++;
    end
    if (model.errors == 0 && model.blocks_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
