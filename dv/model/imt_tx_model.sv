// Transmit path model

class imt_tx_block;
  int            index;
  bit [14335:0]  payload;
  bit [63:0]     align;
  bit            whole;
endclass

class imt_tx_model;
  imt_reg_model  regs;
  string         errors [$];

  // Step keeping
  bit            running;
  bit            in_step;
  int            slot;
  int            block_index;
  bit [159:0]    words [90];
  bit [63:0]     block_align;
  bit            whole;
  int            status_change;
  imt_reg_event  open_events [$];

  // Completed blocks and the observed line
  imt_tx_block   pending [$];
  imt_tx_block   by_index [int];
  bit [159:0]    line [$];
  int            line_base;
  bit            line_started;
  int            checked_blocks;
  int            bit_errors;
  int            underruns;
  int            sync_errors;
  int            held;
  bit            holding;
  int            hold_cycle;
  bit            trace;

  function new(imt_reg_model regs);
    this.regs = regs;
    trace = $test$plusargs("tx_trace");
    reset(0);
  endfunction

  function void reset(int cycle);
    // Make events uncertain whose window the reset cuts, because the reset may come before they count
    foreach (open_events[i]) if (open_events[i].last >= cycle) open_events[i].maybe = 1;
    open_events.delete();
    running = 0;
    in_step = 0;
    slot = 0;
    block_index = 0;
    whole = 0;
    holding = 0;
    foreach (words[w]) words[w] = 0;
    pending.delete();
    line.delete();
    line_base = 0;
    line_started = 0;
    status_change = cycle;
  endfunction

  function void error(string text);
    errors.push_back(text);
  endfunction

  // Keep the events that a transmit reset can still cut
  function void log_event(imt_reg_event e, int cycle);
    while (open_events.size() > 0 && open_events[0].last < cycle) void'(open_events.pop_front());
    if (e != null) open_events.push_back(e);
  endfunction

  // Close the block being filled, with zeros in the slots not reached
  function void finish_block(int cycle, int first, int last);
    imt_tx_block b;
    b = new();
    b.index = block_index;
    b.align = block_align;
    b.whole = whole;
    for (int w = 0; w < 90; w++) begin
      if (w < 89) b.payload[160*w +: 160] = words[w];
      else b.payload[160*89 +: 96] = words[89][95:0];
    end
    pending.push_back(b);
    by_index[block_index] = b;
    log_event(regs.count(IMT_CNT_TX_BLOCKS, 1, first, last), cycle);
    block_index++;
    slot = 0;
    foreach (words[w]) words[w] = 0;
  endfunction

  function void go_out_of_step(int cycle);
    in_step = 0;
    whole = 0;
    status_change = cycle;
  endfunction

  // Take a word out of step: hold a word 0, drop the rest
  function void out_of_step_word(int cycle, bit valid, bit sob, bit [159:0] data);
    if (!(valid && sob)) begin
      words[slot] = 0;
      return;
    end
    if (slot == 0) begin
      words[0] = data;
      in_step = 1;
      whole = 1;
      status_change = cycle;
      return;
    end
    // Fill the rest of the block with zeros, the held word opens the next one
    held++;
    holding = 1;
    hold_cycle = cycle;
    words[slot] = 0;
    finish_block(cycle, cycle, cycle + 120);
    block_align = regs.align;
    words[0] = data;
    whole = 1;
    in_step = 1;
    status_change = cycle;
  endfunction

  // One cycle of the payload port and the line, before this cycle's register write
  function void step(int cycle, bit domain_running, bit ready, bit valid, bit sob, bit [159:0] data,
                     bit eob, bit out_valid, bit [159:0] out_data);
    if (!domain_running) begin
      if (ready) error($sformatf("cycle %0d: tx_in_ready high in transmit reset", cycle));
      if (out_valid) error($sformatf("cycle %0d: tx_out_valid high in transmit reset", cycle));
      if (running) reset(cycle);
      return;
    end
    running = 1;

    // Check the line runs without a gap
    if (line_started && !out_valid)
      error($sformatf("cycle %0d: tx_out_valid dropped", cycle));
    if (out_valid) begin
      line_started = 1;
      line.push_back(out_data);
    end

    if (eob != (ready && slot == 89))
      error($sformatf("cycle %0d: tx_in_eob %0d, expected %0d (slot %0d ready %0d)",
                      cycle, eob, ready && slot == 89, slot, ready));
    if (ready) holding = 0;
    if (ready) begin
      if (slot == 0) begin
        block_align = regs.align;
        whole = in_step;
      end
      if (in_step) begin
        if (valid && sob == (slot == 0)) words[slot] = data;
        else if (!valid) begin
          words[slot] = 0;
          underruns++;
          log_event(regs.count(IMT_CNT_TX_UNDERRUN, 1, cycle, cycle + 6), cycle);
          log_event(regs.irq_event(IMT_IRQ_TX_UNDERRUN, cycle, cycle + 6), cycle);
          go_out_of_step(cycle);
        end else begin
          sync_errors++;
          log_event(regs.count(IMT_CNT_TX_SYNC_ERR, 1, cycle, cycle + 6), cycle);
          log_event(regs.irq_event(IMT_IRQ_TX_SYNC_ERR, cycle, cycle + 6), cycle);
          go_out_of_step(cycle);
          out_of_step_word(cycle, valid, sob, data);
        end
      end else out_of_step_word(cycle, valid, sob, data);
      slot++;
      if (slot == 90) finish_block(cycle, cycle, cycle + 6);
    end
    compare();
  endfunction

  // Compare every block that the line has fully delivered
  function void compare();
    while (pending.size() > 0) begin
      imt_tx_block b;
      bit [14399:0] info;
      bit [127:0] rows [128];
      int first_bit;
      int mismatches;
      int first_wrong;
      b = pending[0];
      first_bit = 16384 * b.index;
      if ((first_bit + 16383) / 160 >= line_base + line.size()) return;
      info[63:0] = b.align;
      info[14399:64] = b.payload;
      imt_code::encode_block(info, rows);
      mismatches = 0;
      first_wrong = -1;
      for (int k = 0; k < 16384; k++) begin
        int position;
        position = first_bit + k;
        if (line[position / 160 - line_base][position % 160] != rows[k / 128][k % 128]) begin
          mismatches++;
          if (first_wrong < 0) first_wrong = k;
        end
      end
      if (mismatches != 0) describe_mismatch(b, info, first_bit, mismatches, first_wrong);
      bit_errors += mismatches;
      checked_blocks++;
      void'(pending.pop_front());
      while (line.size() > 0 && (line_base + 1) * 160 <= first_bit + 16384) begin
        void'(line.pop_front());
        line_base++;
      end
    end
  endfunction

  // Line bit of information bit k of a block
  function bit line_info_bit(int first_bit, int k);
    int position;
    position = first_bit + 128 * (k / 120) + k % 120;
    return line[position / 160 - line_base][position % 160];
  endfunction

  // Name the payload words and alignment field that differ
  function void describe_mismatch(imt_tx_block b, bit [14399:0] info, int first_bit, int mismatches, int first_wrong);
    int first_word;
    int last_word;
    int wrong_words;
    bit align_wrong;
    first_word = -1;
    last_word = -1;
    wrong_words = 0;
    align_wrong = 0;
    for (int k = 0; k < 14400; k++) begin
      int word;
      if (line_info_bit(first_bit, k) == info[k]) continue;
      if (k < 64) begin
        align_wrong = 1;
        continue;
      end
      word = (k - 64) / 160;
      if (word != last_word) wrong_words++;
      if (first_word < 0) first_word = word;
      last_word = word;
    end
    error($sformatf("tx block %0d: %0d coded bits differ, first at block bit %0d (alignment %0s, %0d payload words differ in %0d..%0d)",
                    b.index, mismatches, first_wrong, align_wrong ? "differs" : "matches", wrong_words, first_word,
                    last_word));
    if (!trace) return;
    for (int w = 0; w < 90; w++) begin
      bit [159:0] seen;
      bit [159:0] expected;
      seen = 0;
      expected = 0;
      for (int i = 0; i < 160 && 160 * w + i < 14336; i++) begin
        seen[i] = line_info_bit(first_bit, 64 + 160 * w + i);
        expected[i] = b.payload[160 * w + i];
      end
      $display("tx block %0d word %0d: line %h model %h", b.index, w, seen, expected);
    end
  endfunction

  // A held word 0 waits for its block and no payload slot has followed yet
  function bit held_word_waiting();
    return holding;
  endfunction

  function bit status_stable(int cycle);
    return cycle - status_change > 8;
  endfunction
endclass
