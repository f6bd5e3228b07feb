// Testbench environment, monitors and scoreboard

// A released block as the model predicted it and as the port showed it
class imt_seen_block;
  imt_rx_block  block;
  bit [31:0]    status;
  bit [14335:0] payload;

  function new(imt_rx_block block, bit [31:0] status, bit [14335:0] payload);
    this.block = block;
    this.status = status;
    this.payload = payload;
  endfunction
endclass

class imt_env;
  virtual imt_top_if vif;
  imt_reg_model      regs;
  imt_rx_model       rx;
  imt_tx_model       tx;
  imt_apb_agent      apb;
  imt_rx_driver      rxd;
  imt_tx_source      src;

  int                cycle;
  int                watchdog = 200000;
  int                errors;
  int                messages;
  string             test_name;

  // Reset pins, driven and sampled
  bit                pin_low [3];
  bit                pin_driven_low [3];
  int                pin_high_cycle [3];
  bit                sampled [3][3];
  bit                domain_running [3];
  int                reset_ends [3];
  int                last_reg_reset;
  int                last_mask_write;
  int                resets_in_traffic [3];

  // Receive scoreboard
  bit                match_sent;
  int                last_matched;
  bit                model_only;
  imt_rx_block       latency_queue [$];
  imt_rx_block       released [$];
  bit                released_agrees [$];
  bit                keep_seen;
  imt_seen_block     seen [$];
  int                rx_word_tag [$];
  bit                payload_seen [longint];
  bit [14335:0]      burst_payload;
  int                burst_errors;
  int                blocks_out;
  int                blocks_clean;
  int                blocks_matched;
  int                payload_errors;
  int                status_errors;
  int                latency_min = 1 << 30;
  int                latency_max;
  int                first_min = 1 << 30;
  int                first_max;
  int                tx_blocks_seen;
  bit                lock_history [4];
  int                lock_rises;
  int                lock_falls;

  // Payload bit errors against the transmitted blocks
  bit                measure_ber;
  int                ber_limit;
  int                ber_blocks;
  longint            ber_bit_errors;
  int                ber_clean_with_errors;

  function new(virtual imt_top_if vif);
    this.vif = vif;
    regs = new();
    rx = new(regs);
    tx = new(regs);
    apb = new(vif);
    rxd = new(vif);
    src = new(vif);
    for (int d = 0; d < 3; d++) pin_low[d] = 1;
  endfunction

  function void fail(string text);
    errors++;
    if (messages < 40) $error("%s", text);
    else if (messages == 40) $display("further mismatches are counted, not printed");
    messages++;
  endfunction

  static function longint hash(bit [14335:0] payload);
    longint h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < 14336; i += 32) h = (h ^ payload[i +: 32]) * 64'h0000_0100_0000_01B3;
    return h;
  endfunction

  function void add_source_payload(bit [14335:0] payload);
    payload_seen[hash(payload)] = 1;
  endfunction

  // Hold a domain in reset for cycles first..first+length-1 of its pin
  task reset_pulse(int domain, int length);
    pin_low[domain] = 1;
    repeat (length) @(vif.mon);
    pin_low[domain] = 0;
  endtask

  // First cycle in which a released domain runs and its port can complete a transfer
  function int first_run_cycle(int domain);
    return pin_high_cycle[domain] + 2;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(vif.mon);
  endtask

  task wait_until(int target);
    while (cycle < target) @(vif.mon);
  endtask

  task run();
    forever begin
      @(vif.mon);
      cycle++;
      step();
      @(negedge vif.clk);
      drive(cycle + 1);
    end
  endtask

  function void drive(int next_cycle);
    // Note the cycle whose closing edge first samples a released pin high
    for (int d = 0; d < 3; d++) begin
      if (pin_driven_low[d] && !pin_low[d]) pin_high_cycle[d] = next_cycle;
      pin_driven_low[d] = pin_low[d];
    end
    vif.presetn = !pin_low[0];
    vif.rx_rst_n = !pin_low[1];
    vif.tx_rst_n = !pin_low[2];
    apb.drive(next_cycle);
    rxd.drive(next_cycle);
    src.drive(next_cycle);
  endfunction

  function void step();
    imt_apb_request r;
    bit [2:0] pins;

    // Follow the reset synchronizers, two cycles from pin to domain
    pins = {vif.mon.tx_rst_n, vif.mon.rx_rst_n, vif.mon.presetn};
    for (int d = 0; d < 3; d++) begin
      bit was_running;
      was_running = domain_running[d];
      sampled[d][2] = sampled[d][1];
      sampled[d][1] = sampled[d][0];
      sampled[d][0] = pins[d];
      domain_running[d] = sampled[d][2];
      if (was_running && !domain_running[d]) begin
        if (blocks_out > 0) begin
          resets_in_traffic[d]++;
          imt_cover::hit($sformatf("reset_%0s_in_traffic", d == 0 ? "apb" : d == 1 ? "rx" : "tx"));
        end
      end
      if (!was_running && domain_running[d]) reset_ends[d] = cycle;
    end

    // Skip the first two cycles, whose state is unknown until the reset pins pass the synchronizers
    if (cycle < 3) return;

    // Register domain
    if (!domain_running[0]) begin
      regs.hold_reset(cycle);
      last_reg_reset = cycle;
      if (vif.mon.pready && !model_only) fail($sformatf("cycle %0d: pready high in register reset", cycle));
    end else regs.run(cycle);

    rx.begin_cycle(cycle, domain_running[1]);
    if (!domain_running[1]) latency_queue.delete();
    if (!domain_running[1] || !domain_running[2]) last_matched = -1;

    // Transmit path
    tx.step(cycle, domain_running[2], vif.mon.tx_in_ready, vif.mon.tx_in_valid, vif.mon.tx_in_sob,
            vif.mon.tx_in_data, vif.mon.tx_in_eob, vif.mon.tx_out_valid, vif.mon.tx_out_data);
    if (domain_running[2]) src.observe(vif.mon.tx_in_ready);
    while (tx_blocks_seen < tx.block_index) begin
      if (tx.by_index.exists(tx_blocks_seen)) add_source_payload(tx.by_index[tx_blocks_seen].payload);
      tx_blocks_seen++;
    end
    if (!domain_running[2]) tx_blocks_seen = 0;
    if (rxd.loopback && domain_running[2] && vif.mon.tx_out_valid) begin
      rxd.line.push_back(vif.mon.tx_out_data);
      rxd.line_tag.push_back(tx.line_base + tx.line.size() - 1);
    end

    // Register access
    r = apb.observe(cycle);
    if (r != null) begin
      if (!model_only) check_apb(r);
      if (r.write && !imt_reg_model::expect_error(1, r.address)) begin
        regs.write(cycle, r.address, r.data);
        rx.framer_write(r.address);
        if ({r.address[11:2], 2'b00} == 12'h020) last_mask_write = cycle;
      end
    end

    // Receive input
    if (domain_running[1] && vif.mon.rx_in_valid) begin
      rx.accept_word(cycle, vif.mon.rx_in_llr, vif.mon.rx_in_erase);
      rx_word_tag.push_back(rxd.presented_tag);
    end
    if (!domain_running[1]) rx_word_tag.delete();
    while (rx.finished.size() > 0) latency_queue.push_back(rx.finished.pop_front());

    check_rx_out();
    if (!model_only) begin
      check_lock();
      if (cycle % 4 == 0) check_irq();
    end

    while (rx.errors.size() > 0) fail(rx.errors.pop_front());
    while (tx.errors.size() > 0) begin
      string text;
      text = tx.errors.pop_front();
      if (!model_only) fail(text);
    end
    if (cycle % 1024 == 0) regs.prune(cycle);
    if (cycle >= watchdog) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      report_end();
    end
  endfunction

  function void check_lock();
    int expected;
    expected = rx.expected_lock(cycle);
    for (int i = 3; i > 0; i--) lock_history[i] = lock_history[i-1];
    lock_history[0] = vif.mon.rx_lock;
    if (lock_history[0] && !lock_history[1]) lock_rises++;
    if (!lock_history[0] && lock_history[1]) lock_falls++;
    if (!domain_running[1] && vif.mon.rx_lock) fail($sformatf("cycle %0d: rx_lock high in receive reset", cycle));
    if (expected >= 0 && vif.mon.rx_lock != expected)
      fail($sformatf("cycle %0d: rx_lock %0d, expected %0d", cycle, vif.mon.rx_lock, expected));
  endfunction

  function void check_irq();
    bit some_set;
    bit all_clear;
    if (!domain_running[0] || cycle - last_reg_reset < 4 || cycle - last_mask_write < 3) return;
    some_set = 0;
    all_clear = 1;
    for (int b = 0; b < 6; b++) if (regs.irq_mask[b]) begin
      int s;
      s = regs.sticky(b, cycle - 1);
      if (s == 1) some_set = 1;
      if (s != 0) all_clear = 0;
    end
    if (some_set && !vif.mon.irq) fail($sformatf("cycle %0d: irq low with an enabled sticky bit set", cycle));
    if (all_clear && vif.mon.irq) fail($sformatf("cycle %0d: irq high with no enabled sticky bit", cycle));
  endfunction

  // Compare one APB access with the register model
  function void check_apb(imt_apb_request r);
    bit expect_error;
    bit [11:0] a;
    longint value;
    a = {r.address[11:2], 2'b00};
    expect_error = imt_reg_model::expect_error(r.write, a);
    if (r.error != expect_error)
      fail($sformatf("cycle %0d: %0s 0x%03h pslverr %0d, expected %0d", cycle, r.write ? "write" : "read",
                     r.address, r.error, expect_error));
    if (r.write) return;
    if (expect_error) begin
      if (r.read_data != 0) fail($sformatf("cycle %0d: read 0x%03h with pslverr returned 0x%08h", cycle, a, r.read_data));
      return;
    end
    value = regs.read_value(a);
    if (value >= 0) begin
      if (r.read_data != value[31:0])
        fail($sformatf("cycle %0d: read 0x%03h = 0x%08h, expected 0x%08h", cycle, a, r.read_data, value[31:0]));
      return;
    end
    if (a == 12'h018) begin
      int expected;
      expected = rx.expected_lock(cycle);
      if (expected >= 0 && r.read_data[0] != expected && r.read_data[0] != lock_history[1])
        fail($sformatf("cycle %0d: STATUS lock %0d, expected %0d", cycle, r.read_data[0], expected));
      if (tx.status_stable(cycle) && domain_running[2] && r.read_data[1] != tx.in_step)
        fail($sformatf("cycle %0d: STATUS in step %0d, expected %0d", cycle, r.read_data[1], tx.in_step));
      if (r.read_data[31:2] != 0) fail($sformatf("cycle %0d: STATUS unused bits 0x%08h", cycle, r.read_data));
    end else if (a == 12'h01C) begin
      for (int b = 0; b < 6; b++) begin
        int s;
        // Skip the uncorrectable bit where payload errors are counted, because the model does not decode there
        if (measure_ber && b == IMT_IRQ_UNCORR) continue;
        s = regs.sticky(b, cycle);
        if (s >= 0 && r.read_data[b] != s)
          fail($sformatf("cycle %0d: IRQ_STATUS bit %0d = %0d, expected %0d", cycle, b, r.read_data[b], s));
      end
      if (r.read_data[31:6] != 0) fail($sformatf("cycle %0d: IRQ_STATUS unused bits 0x%08h", cycle, r.read_data));
    end else begin
      longint low;
      longint high;
      int n;
      n = (a - 12'h040) >> 2;
      regs.counter_range(n, low, high);
      if (r.read_data < low || r.read_data > high)
        fail($sformatf("cycle %0d: COUNT[%0d] = %0d, expected %0d..%0d", cycle, n, r.read_data, low, high));
      imt_cover::hit("counter_checked");
    end
  endfunction

  // Compare rx_out with the model, cycle by cycle
  function void check_rx_out();
    imt_rx_block b;
    int w;
    b = rx.output_at(cycle, w);
    if (model_only) begin
      if (b != null && w == 0) note_release();
      if (b != null && w == 89) begin
        released.push_back(b);
        released_agrees.push_back(1);
        if (keep_seen) note_seen(b, b.status, b.payload);
        if ($test$plusargs("verbose")) $display("model block %0d start %0d status 0x%08h", b.seq, b.start, b.status);
        blocks_out++;
        if (b.clean) begin
          blocks_clean++;
          if (!payload_seen.exists(hash(b.payload))) fail($sformatf("model block %0d clean with a payload never sent", b.seq));
        end
      end
      return;
    end
    if (vif.mon.rx_out_sob && vif.mon.rx_out_valid) note_release();
    if (b == null) begin
      if (vif.mon.rx_out_valid || vif.mon.rx_out_sob || vif.mon.rx_out_eob || vif.mon.rx_out_data != 0 ||
          vif.mon.rx_out_status != 0)
        fail($sformatf("cycle %0d: rx_out active outside a burst (valid %0d sob %0d eob %0d)", cycle,
                       vif.mon.rx_out_valid, vif.mon.rx_out_sob, vif.mon.rx_out_eob));
      return;
    end
    if (!vif.mon.rx_out_valid || vif.mon.rx_out_sob != (w == 0) || vif.mon.rx_out_eob != (w == 89)) begin
      fail($sformatf("cycle %0d: block %0d word %0d: valid %0d sob %0d eob %0d", cycle, b.seq, w,
                     vif.mon.rx_out_valid, vif.mon.rx_out_sob, vif.mon.rx_out_eob));
      return;
    end
    if (w == 0) burst_errors = 0;
    if (w < 89) burst_payload[160*w +: 160] = vif.mon.rx_out_data;
    else burst_payload[160*89 +: 96] = vif.mon.rx_out_data[95:0];
    if (!measure_ber && vif.mon.rx_out_data != b.words[w]) begin
      burst_errors++;
      if (burst_errors == 1)
        fail($sformatf("cycle %0d: block %0d word %0d data differs from the model (%0d bits)", cycle, b.seq, w,
                       $countones(vif.mon.rx_out_data ^ b.words[w])));
    end
    if (w < 89 && vif.mon.rx_out_status != 0)
      fail($sformatf("cycle %0d: rx_out_status 0x%08h outside eob", cycle, vif.mon.rx_out_status));
    if (w != 89) return;

    // Count payload errors in place of the model comparison
    if (measure_ber) begin
      blocks_out++;
      measure_block(b);
      released.push_back(b);
      released_agrees.push_back(1);
      return;
    end

    // Whole block: status, payload, and the clean rule
    blocks_out++;
    if (vif.mon.rx_out_status != b.status) begin
      status_errors++;
      fail($sformatf("block %0d (start %0d, cycle %0d): status 0x%08h, expected 0x%08h (%0s)", b.seq, b.start,
                     cycle, vif.mon.rx_out_status, b.status, status_text(vif.mon.rx_out_status ^ b.status)));
    end
    if (match_sent) match_transmitted(b);
    if (burst_errors != 0) payload_errors++;
    released.push_back(b);
    released_agrees.push_back(burst_errors == 0 && vif.mon.rx_out_status == b.status);
    if (keep_seen) note_seen(b, vif.mon.rx_out_status, burst_payload);
    if (vif.mon.rx_out_status[0]) begin
      blocks_clean++;
      if (!payload_seen.exists(hash(burst_payload)))
        fail($sformatf("block %0d reported clean with a payload that was never sent", b.seq));
      else imt_cover::hit("clean_payload_sent");
    end
  endfunction

  function void note_seen(imt_rx_block b, bit [31:0] status, bit [14335:0] payload);
    imt_seen_block s;
    s = new(b, status, payload);
    seen.push_back(s);
  endfunction

  // Find the transmitted block under a framed block and compare the payload
  function void match_transmitted(imt_rx_block b);
    int tag;
    int line_bit;
    int index;
    tag = (b.start / 160 < rx_word_tag.size()) ? rx_word_tag[b.start / 160] : -1;
    line_bit = tag * 160 + b.start % 160;
    index = line_bit / 16384;
    if (tag < 0 || line_bit % 16384 != 0 || !tx.by_index.exists(index)) begin
      fail($sformatf("block %0d: framed at line bit %0d, not at a transmitted block", b.seq, line_bit));
      burst_errors++;
      return;
    end
    if (tx.by_index[index].payload != burst_payload) begin
      fail($sformatf("block %0d: payload differs from transmitted block %0d", b.seq, index));
      burst_errors++;
      return;
    end
    if (last_matched >= 0 && index != last_matched + 1)
      fail($sformatf("block %0d: transmitted block %0d follows block %0d", b.seq, index, last_matched));
    last_matched = index;
    blocks_matched++;
  endfunction

  // Compare a framed block with its transmitted block and count the payload bit errors
  function void measure_block(imt_rx_block b);
    int tag;
    int line_bit;
    int index;
    int count;
    tag = (b.start / 160 < rx_word_tag.size()) ? rx_word_tag[b.start / 160] : -1;
    line_bit = tag * 160 + b.start % 160;
    index = line_bit / 16384;
    if (tag < 0 || line_bit % 16384 != 0 || !tx.by_index.exists(index)) begin
      fail($sformatf("block %0d: framed at line bit %0d, not at a transmitted block", b.seq, line_bit));
      return;
    end
    if (last_matched >= 0 && index != last_matched + 1)
      fail($sformatf("block %0d: transmitted block %0d follows block %0d", b.seq, index, last_matched));
    last_matched = index;
    blocks_matched++;

    // Framing and conditioning flags do not depend on the decoder
    if (vif.mon.rx_out_status[31:24] != b.status[31:24] || vif.mon.rx_out_status[4:2] != b.status[4:2])
      fail($sformatf("block %0d: status 0x%08h, expected sequence and flags of 0x%08h", b.seq, vif.mon.rx_out_status,
                     b.status));
    if (ber_blocks >= ber_limit) return;
    count = $countones(tx.by_index[index].payload ^ burst_payload);
    ber_blocks++;
    ber_bit_errors += count;
    if (count > 0 && vif.mon.rx_out_status[0]) ber_clean_with_errors++;
  endfunction

  function string status_text(bit [31:0] diff);
    string text;
    text = "";
    if (diff[0]) text = {text, "clean "};
    if (diff[1]) text = {text, "uncorrectable "};
    if (diff[2]) text = {text, "lock_lost "};
    if (diff[3]) text = {text, "marker_miss "};
    if (diff[4]) text = {text, "low_confidence "};
    if (diff[5]) text = {text, "align_error "};
    if (diff[8:6] != 0) text = {text, "passes "};
    if (diff[23:9] != 0) text = {text, "corrected "};
    if (diff[31:24] != 0) text = {text, "sequence "};
    return text;
  endfunction

  // Pair a released burst with the oldest finished block
  function void note_release();
    imt_rx_block b;
    int last;
    int first;
    if (latency_queue.size() == 0) return;
    b = latency_queue.pop_front();
    last = cycle - b.last_cycle;
    first = cycle - b.first_cycle;
    if (last < latency_min) latency_min = last;
    if (last > latency_max) latency_max = last;
    if (first < first_min) first_min = first;
    if (first > first_max) first_max = first;
  endfunction

  // Snapshot the counters and compare every one with the model
  task check_counters();
    bit [31:0] value;
    apb.write(12'h024, 32'h1);
    wait_cycles(12);
    for (int n = 0; n < 11; n++) apb.read(12'h040 + 4 * n, value);
    apb.read(12'h01C, value);
  endtask

  function void report_end();
    $display("summary: test %0s blocks %0d clean %0d matched %0d payload_errors %0d status_errors %0d errors %0d",
             test_name, blocks_out, blocks_clean, blocks_matched, payload_errors, status_errors, errors);
    if (blocks_out > 0)
      $display("summary: latency from last bit %0d..%0d, from first bit %0d..%0d", latency_min, latency_max,
               first_min, first_max);
    $display("summary: tx blocks %0d checked %0d bit_errors %0d underruns %0d sync_errors %0d",
             tx.block_index, tx.checked_blocks, tx.bit_errors, tx.underruns, tx.sync_errors);
    foreach (imt_cover::hits[point]) $display("cover %0s: %0d", point, imt_cover::hits[point]);
    $display("summary: %0d cycles simulated", cycle);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endfunction
endclass
