// Register unit testbench

module tb_regs;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int COUNTERS = 11;
  localparam int CORR_MAX = 16384;

  // Word addresses and reset values as the interface specification gives them
  localparam bit [9:0] W_ID = 10'h000;
  localparam bit [9:0] W_CTRL = 10'h001;
  localparam bit [9:0] W_ALIGN_LO = 10'h002;
  localparam bit [9:0] W_ALIGN_HI = 10'h003;
  localparam bit [9:0] W_FRAMER = 10'h004;
  localparam bit [9:0] W_COND = 10'h005;
  localparam bit [9:0] W_STATUS = 10'h006;
  localparam bit [9:0] W_IRQ_STATUS = 10'h007;
  localparam bit [9:0] W_IRQ_MASK = 10'h008;
  localparam bit [9:0] W_CNT_CTRL = 10'h009;
  localparam bit [9:0] W_COUNT = 10'h010;
  localparam bit [9:0] W_MEAN = 10'h040;
  localparam bit [9:0] W_ALPHA = 10'h050;
  localparam bit [9:0] W_BETA = 10'h058;
  localparam bit [14:0] ERASE_LIMIT_RESET = 15'd99;

  typedef enum {
    KIND_NONE,
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C
  } kind_e;

  function automatic kind_e kind_of(bit [9:0] word);
    if (word inside {W_ID, W_STATUS}) return KIND_RO;
    if (word >= W_COUNT && word < W_COUNT + COUNTERS) return KIND_RO;
    if (word inside {W_CTRL, W_ALIGN_LO, W_ALIGN_HI, W_FRAMER, W_COND, W_IRQ_MASK}) return KIND_RW;
    if (word >= W_MEAN && word < W_MEAN + 16) return KIND_RW;
    if (word >= W_ALPHA && word < W_ALPHA + 5) return KIND_RW;
    if (word >= W_BETA && word < W_BETA + 5) return KIND_RW;
    if (word == W_IRQ_STATUS) return KIND_W1C;
    if (word == W_CNT_CTRL) return KIND_WO;
    return KIND_NONE;
  endfunction

  function automatic bit [31:0] reset_value(bit [9:0] word);
    int i;
    case (word)
      W_CTRL: return 32'h1;
      W_ALIGN_LO: return 32'h6C47_F902;
      W_ALIGN_HI: return 32'hB5D3_8A1E;
      W_FRAMER: return {5'd0, 7'd4, 4'd4, 4'd5, 4'd3, 2'd0, 6'd8};
      W_COND: return {1'b0, ERASE_LIMIT_RESET, 4'd0, 4'd1, 3'd0, 5'd8};
      default: ;
    endcase
    if (word >= W_MEAN && word < W_MEAN + 16) begin
      i = word - W_MEAN;
      return {19'd0, 5'd16, 3'd0, 5'((8 + 2 * i > 31) ? 31 : 8 + 2 * i)};
    end
    if (word >= W_ALPHA && word < W_ALPHA + 5) begin
      i = word - W_ALPHA;
      return (i < 2) ? 32'd8 : (i < 4) ? 32'd10 : 32'd12;
    end
    if (word >= W_BETA && word < W_BETA + 5) return 32'd8 + 2 * (word - W_BETA);
    return 32'd0;
  endfunction

  // Stored value of a write, with unused bits dropped and zero counts raised to 1
  function automatic bit [31:0] written_value(bit [9:0] word, bit [31:0] data);
    bit [3:0] lock;
    bit [3:0] unlock;
    case (word)
      W_CTRL: return data & 32'h1;
      W_ALIGN_LO, W_ALIGN_HI: return data;
      W_FRAMER: begin
        lock   = (data[11:8] == 0) ? 4'd1 : data[11:8];
        unlock = (data[15:12] == 0) ? 4'd1 : data[15:12];
        return {5'd0, data[26:20], data[19:16], unlock, lock, 2'd0, data[5:0]};
      end
      W_COND: return data & 32'h7FFF_0F1F;
      W_IRQ_MASK: return data & 32'h3F;
      default: ;
    endcase
    if (word >= W_MEAN && word < W_MEAN + 16) return data & 32'h1F1F;
    return data & 32'h1F;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test

  logic         clk;
  logic         presetn;
  logic         reg_rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         cfg_early_term;
  logic [ 63:0] cfg_align;
  logic [  5:0] cfg_threshold;
  logic [  3:0] cfg_lock_count;
  logic [  3:0] cfg_unlock_count;
  logic [  3:0] cfg_fail_limit;
  logic [  6:0] cfg_fail_dist;
  logic         cfg_framer_write;
  logic [  4:0] cfg_gain;
  logic [  3:0] cfg_floor;
  logic [ 14:0] cfg_erase_limit;
  logic [159:0] cfg_mean_table;
  logic [ 24:0] cfg_alpha;
  logic [ 24:0] cfg_beta;
  logic         st_rx_lock;
  logic         st_tx_in_step;
  logic         ev_lock_acq;
  logic         ev_lock_lost;
  logic [  3:0] ev_erase_count;
  logic         ev_blk_out;
  logic [ 31:0] ev_blk_status;
  logic         ev_tx_block;
  logic         ev_tx_underrun;
  logic         ev_tx_sync_err;

  imt_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_pin_n (presetn),
      .rst_sync_n(reg_rst_n)
  );

  imt_regs dut (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .cfg_early_term  (cfg_early_term),
      .cfg_align       (cfg_align),
      .cfg_threshold   (cfg_threshold),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_fail_limit  (cfg_fail_limit),
      .cfg_fail_dist   (cfg_fail_dist),
      .cfg_framer_write(cfg_framer_write),
      .cfg_gain        (cfg_gain),
      .cfg_floor       (cfg_floor),
      .cfg_erase_limit (cfg_erase_limit),
      .cfg_mean_table  (cfg_mean_table),
      .cfg_alpha       (cfg_alpha),
      .cfg_beta        (cfg_beta),
      .st_rx_lock      (st_rx_lock),
      .st_tx_in_step   (st_tx_in_step),
      .ev_lock_acq     (ev_lock_acq),
      .ev_lock_lost    (ev_lock_lost),
      .ev_erase_count  (ev_erase_count),
      .ev_blk_out      (ev_blk_out),
      .ev_blk_status   (ev_blk_status),
      .ev_tx_block     (ev_tx_block),
      .ev_tx_underrun  (ev_tx_underrun),
      .ev_tx_sync_err  (ev_tx_sync_err)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cycle-accurate reference model

  bit [31:0] m_reg          [bit        [9:0]];
  bit [ 5:0] m_irq_status;
  bit        m_irq;
  bit        m_framer_write;
  bit [31:0] m_cnt          [COUNTERS];
  bit [31:0] m_snap         [COUNTERS];
  bit        pin_d1;
  bit        pin_d2;
  bit        checking;
  int        cyc;
  int        errors;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void model_reset();
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) == KIND_RW) m_reg[w[9:0]] = reset_value(w[9:0]);
    end
    m_irq_status = '0;
    m_irq = 1'b0;
    m_framer_write = 1'b0;
    foreach (m_cnt[n]) begin
      m_cnt[n]  = '0;
      m_snap[n] = '0;
    end
  endfunction

  function automatic bit [31:0] model_read(bit [9:0] word);
    case (kind_of(word))
      KIND_RW:  return m_reg[word];
      KIND_W1C: return {26'd0, m_irq_status};
      KIND_RO: begin
        if (word == W_ID) return 32'h494D_5401;
        if (word == W_STATUS) return {30'd0, st_tx_in_step, st_rx_lock};
        return m_snap[word-W_COUNT];
      end
      default:  return 32'd0;
    endcase
  endfunction

  function automatic bit [31:0] saturate(bit [31:0] count, bit [31:0] increment);
    bit [32:0] sum;
    sum = count + increment;
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // Compare every configuration output with the model
  function automatic void check_outputs();
    bit [63:0] align;
    align = {m_reg[W_ALIGN_HI], m_reg[W_ALIGN_LO]};
    if (cfg_early_term !== m_reg[W_CTRL][0]) fail("cfg_early_term");
    if (cfg_align !== align) fail($sformatf("cfg_align %h, expected %h", cfg_align, align));
    if (cfg_threshold !== m_reg[W_FRAMER][5:0] || cfg_lock_count !== m_reg[W_FRAMER][11:8]
        || cfg_unlock_count !== m_reg[W_FRAMER][15:12]
        || cfg_fail_limit !== m_reg[W_FRAMER][19:16]
        || cfg_fail_dist !== m_reg[W_FRAMER][26:20])
      fail("framer settings");
    if (cfg_gain !== m_reg[W_COND][4:0] || cfg_floor !== m_reg[W_COND][11:8]
        || cfg_erase_limit !== m_reg[W_COND][30:16])
      fail("conditioning settings");
    for (int i = 0; i < 16; i++) begin
      if (cfg_mean_table[i*10+:5] !== m_reg[W_MEAN+i][4:0]
          || cfg_mean_table[i*10+5+:5] !== m_reg[W_MEAN+i][12:8])
        fail($sformatf("mean table entry %0d", i));
    end
    for (int m = 1; m <= 5; m++) begin
      if (cfg_alpha[(m-1)*5+:5] !== m_reg[W_ALPHA+m-1][4:0]) fail($sformatf("alpha %0d", m));
      if (cfg_beta[(m-1)*5+:5] !== m_reg[W_BETA+m-1][4:0]) fail($sformatf("beta %0d", m));
    end
    if (irq !== m_irq) fail($sformatf("irq %b, expected %b", irq, m_irq));
    if (cfg_framer_write !== m_framer_write) fail("cfg_framer_write");
  endfunction

  // Check the cycle that ends at this edge, then step the model to the next
  always @(posedge clk) begin
    bit           run;
    bit           access;
    bit    [ 9:0] word;
    kind_e        kind;
    bit           error;
    bit    [ 5:0] set;
    bit    [ 5:0] clear;
    bit    [31:0] increment   [COUNTERS];
    bit           snapshot;
    bit           count_clear;
    bit           irq_next;

    run = pin_d2;
    access = run && psel && penable;
    word = paddr[11:2];
    kind = kind_of(word);
    error = (kind == KIND_NONE) || (pwrite && kind == KIND_RO);

    if (checking) begin
      check_outputs();
      if (pready !== access) fail($sformatf("pready %b, expected %b", pready, access));
      if (pslverr !== (access && error)) fail($sformatf("pslverr %b at word %h", pslverr, word));
      if (access && !pwrite && prdata !== model_read(word))
        fail($sformatf("read of %h: %h, expected %h", {word, 2'b00}, prdata, model_read(word)));
    end

    set[0] = ev_lock_acq;
    set[1] = ev_lock_lost;
    set[2] = ev_blk_out && ev_blk_status[1];
    set[3] = ev_blk_out && ev_blk_status[4];
    set[4] = ev_tx_underrun;
    set[5] = ev_tx_sync_err;
    increment[0] = ev_blk_out;
    increment[1] = ev_blk_out && ev_blk_status[0];
    increment[2] = ev_blk_out && ev_blk_status[1];
    increment[3] = ev_blk_out ? ev_blk_status[23:9] : 0;
    increment[4] = ev_blk_out && ev_blk_status[3];
    increment[5] = ev_lock_lost;
    increment[6] = ev_blk_out && ev_blk_status[4];
    increment[7] = ev_erase_count;
    increment[8] = ev_tx_block;
    increment[9] = ev_tx_underrun;
    increment[10] = ev_tx_sync_err;

    clear = '0;
    snapshot = 1'b0;
    count_clear = 1'b0;
    irq_next = |(m_irq_status & m_reg[W_IRQ_MASK][5:0]);
    m_framer_write = access && pwrite && !error && word inside {W_ALIGN_LO, W_ALIGN_HI, W_FRAMER};
    if (access && pwrite && !error) begin
      case (kind)
        KIND_RW:  m_reg[word] = written_value(word, pwdata);
        KIND_W1C: clear = pwdata[5:0];
        KIND_WO: begin
          snapshot = pwdata[0];
          count_clear = pwdata[1];
        end
        default:  ;
      endcase
    end
    m_irq_status = (m_irq_status & ~clear) | set;
    m_irq = irq_next;
    for (int n = 0; n < COUNTERS; n++) begin
      if (snapshot) m_snap[n] = m_cnt[n];
      m_cnt[n] = count_clear ? increment[n] : saturate(m_cnt[n], increment[n]);
    end

    // The domain is in reset two cycles after the pin is sampled low
    if (!pin_d1) model_reset();
    pin_d2 = pin_d1;
    pin_d1 = presetn;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog expired at cycle %0d", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Bus and event drivers

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] data,
                     output bit [31:0] rdata, output bit err, input bit [5:0] events = 0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    @(negedge clk);
    penable = 1'b1;
    if (events != 0) pulse(events);
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
  endtask

  task automatic idle();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = $urandom;
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit [5:0] events = 0);
    bit [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err, events);
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(1'b0, addr, 0, rdata, err);
  endtask

  // Pulse events in the current cycle: 0 lock acquired, 1 lock lost, 2 block out
  // uncorrectable, 3 block out low-confidence, 4 underrun, 5 sync error
  task automatic pulse(bit [5:0] events);
    ev_lock_acq = events[0];
    ev_lock_lost = events[1];
    ev_blk_out = events[2] || events[3];
    ev_blk_status = {8'd0, 15'd100, 3'd6, 1'b0, events[3], 1'b0, 1'b0, events[2], 1'b0};
    ev_tx_underrun = events[4];
    ev_tx_sync_err = events[5];
    fork
      begin
        @(negedge clk);
        clear_events();
      end
    join_none
  endtask

  task automatic clear_events();
    ev_lock_acq = 1'b0;
    ev_lock_lost = 1'b0;
    ev_erase_count = '0;
    ev_blk_out = 1'b0;
    ev_blk_status = '0;
    ev_tx_block = 1'b0;
    ev_tx_underrun = 1'b0;
    ev_tx_sync_err = 1'b0;
  endtask

  // Random events every cycle while enabled
  bit random_events;
  int event_rate;

  always @(negedge clk) begin
    if (random_events) begin
      ev_lock_acq = ($urandom_range(99) < event_rate);
      ev_lock_lost = ($urandom_range(99) < event_rate);
      ev_erase_count = ($urandom_range(99) < event_rate) ? 4'($urandom_range(8)) : 4'd0;
      ev_blk_out = ($urandom_range(99) < event_rate);
      ev_blk_status = ev_blk_out ? $urandom : 32'd0;
      if (ev_blk_out) ev_blk_status[23:9] = $urandom_range(CORR_MAX);
      ev_tx_block = ($urandom_range(99) < event_rate);
      ev_tx_underrun = ($urandom_range(99) < event_rate);
      ev_tx_sync_err = ($urandom_range(99) < event_rate);
      st_rx_lock = $urandom;
      st_tx_in_step = $urandom;
    end
  end

  // Preload the counters close to the top, only on request
  task automatic preload_counters(bit [31:0] value);
    dut.g_count[0].cnt_q  = value;
    dut.g_count[1].cnt_q  = value;
    dut.g_count[2].cnt_q  = value;
    dut.g_count[3].cnt_q  = value;
    dut.g_count[4].cnt_q  = value;
    dut.g_count[5].cnt_q  = value;
    dut.g_count[6].cnt_q  = value;
    dut.g_count[7].cnt_q  = value;
    dut.g_count[8].cnt_q  = value;
    dut.g_count[9].cnt_q  = value;
    dut.g_count[10].cnt_q = value;
    foreach (m_cnt[n]) m_cnt[n] = value;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  bit [31:0] rdata;
  bit        err;

  task automatic read_all();
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) != KIND_NONE) read({w[9:0], 2'b00}, rdata);
    end
  endtask

  task automatic test_reset_values();
    $display("cycle %0d: reset values", cyc);
    read_all();
    read(12'h000, rdata);
    if (rdata != 32'h494D_5401) fail("ID value");
    read(12'h010, rdata);
    if (rdata != 32'h0044_5308) fail($sformatf("FRAMER reset value %h", rdata));
    if (cfg_fail_dist !== 7'd4) fail($sformatf("cfg_fail_dist after reset %0d", cfg_fail_dist));
    idle();
  endtask

  task automatic test_masks();
    $display("cycle %0d: read and write masks", cyc);
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) == KIND_RW) begin
        write({w[9:0], 2'b00}, 32'hFFFF_FFFF);
        read({w[9:0], 2'b00}, rdata);
        write({w[9:0], 2'b00}, $urandom);
        read({w[9:0], 2'b00}, rdata);
        idle();
      end
    end
    write(12'h010, 32'h0000_0000);
    read(12'h010, rdata);
    if (rdata != 32'h0000_1100) fail($sformatf("zero counts stored as %h", rdata));
    write(12'h013, 32'h000F_5A3F);
    read(12'h010, rdata);
    if (rdata != 32'h000F_5A3F) fail("byte address bits 1..0 not ignored");
    idle();
  endtask

  // FAIL_DIST over its range with random neighbours, then the stored-as rules of the counts
  task automatic test_framer_fields();
    bit [6:0] distances[] = '{7'd0, 7'd1, 7'd4, 7'd5, 7'd16, 7'd63, 7'd64, 7'd127};
    bit [31:0] data;
    $display("cycle %0d: FRAMER fields", cyc);
    foreach (distances[i]) begin
      data = $urandom;
      data[26:20] = distances[i];
      data[11:8] = 4'($urandom_range(15, 1));
      data[15:12] = 4'($urandom_range(15, 1));
      write(12'h010, data);
      read(12'h010, rdata);
      if (rdata !== (data & 32'h07FF_FF3F))
        fail($sformatf("FRAMER written %h read %h", data, rdata));
      if (cfg_fail_dist !== distances[i] || cfg_fail_limit !== data[19:16])
        fail($sformatf("cfg_fail_dist %0d, cfg_fail_limit %0d after writing %h", cfg_fail_dist,
                       cfg_fail_limit, data));
    end
    data = {5'h1F, 7'd33, 4'd0, 4'd0, 4'd0, 2'd3, 6'd12};
    write(12'h010, data);
    read(12'h010, rdata);
    if (rdata !== 32'h0210_110C) fail($sformatf("FRAMER with zero counts read %h", rdata));
    if (cfg_fail_limit !== 4'd0 || cfg_lock_count !== 4'd1 || cfg_unlock_count !== 4'd1
        || cfg_fail_dist !== 7'd33)
      fail("zero counts on the cfg outputs");
    write(12'h010, 32'h0044_5308);
    idle();
  endtask

  task automatic test_errors();
    bit [11:0] read_only[] = '{12'h000, 12'h018, 12'h040, 12'h068};
    bit [11:0] unmapped[] = '{
        12'h028,
        12'h03C,
        12'h06C,
        12'h0FC,
        12'h154,
        12'h174,
        12'h800,
        12'hFFC
    };
    $display("cycle %0d: read-only and unmapped accesses", cyc);
    foreach (read_only[i]) begin
      apb(1'b1, read_only[i], 32'hFFFF_FFFF, rdata, err);
      if (!err) fail($sformatf("write to read-only %h without pslverr", read_only[i]));
    end
    foreach (unmapped[i]) begin
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, rdata, err);
      if (!err) fail($sformatf("write to unmapped %h without pslverr", unmapped[i]));
      apb(1'b0, unmapped[i], 0, rdata, err);
      if (!err || rdata != 0)
        fail($sformatf("read of unmapped %h: err %b data %h", unmapped[i], err, rdata));
    end
    read(12'h024, rdata);
    if (rdata != 0) fail("CNT_CTRL reads nonzero");
    read_all();
    idle();
  endtask

  task automatic test_back_to_back();
    $display("cycle %0d: back-to-back transfers", cyc);
    for (int i = 0; i < 200; i++) begin
      bit [9:0] word;
      do word = 10'($urandom_range(W_BETA + 6)); while (word == W_CNT_CTRL);
      apb($urandom_range(1), {word, 2'($urandom)}, $urandom, rdata, err);
    end
    idle();
  endtask

  task automatic test_w1c();
    $display("cycle %0d: sticky bits, clear and event in one cycle, irq mask", cyc);
    write(12'h020, 32'h0);
    write(12'h01C, 32'h3F, 6'h3F);
    read(12'h01C, rdata);
    if (rdata != 32'h3F) fail($sformatf("event during clear lost: %h", rdata));
    write(12'h01C, 32'h05, 6'h04);
    read(12'h01C, rdata);
    if (rdata != 32'h3E) fail($sformatf("clear of bit 0 with event on bit 2: %h", rdata));
    write(12'h020, 32'h01);
    repeat (3) idle();
    if (irq) fail("irq with its bit clear");
    write(12'h020, 32'h02);
    repeat (2) idle();
    if (!irq) fail("irq missing");
    write(12'h01C, 32'h3F);
    repeat (2) idle();
    if (irq) fail("irq after clear");
    for (int i = 0; i < 6; i++) begin
      write(12'h020, 32'h1 << i);
      write(12'h024, 0, 6'h1 << i);
      repeat (2) idle();
      if (!irq) fail($sformatf("irq for bit %0d", i));
      write(12'h01C, 32'h1 << i);
    end
    idle();
  endtask

  task automatic test_counters();
    $display("cycle %0d: counters, snapshot and clear with events", cyc);
    event_rate = 30;
    random_events = 1'b1;
    repeat (200) idle();
    write(12'h024, 32'h1);
    for (int n = 0; n < COUNTERS; n++) read(12'h040 + 4 * n, rdata);
    repeat (50) idle();
    write(12'h024, 32'h3);
    for (int n = 0; n < COUNTERS; n++) read(12'h040 + 4 * n, rdata);
    write(12'h024, 32'h2);
    repeat (20) idle();
    random_events = 1'b0;
    clear_events();
    write(12'h024, 32'h3, 6'h3F);
    write(12'h024, 32'h1);
    read(12'h040 + 4 * 5, rdata);
    if (rdata != 1) fail($sformatf("event in the clear cycle: LOCK_LOSS %0d", rdata));
    read(12'h040 + 4 * 9, rdata);
    if (rdata != 1) fail($sformatf("event in the clear cycle: TX_UNDERRUN %0d", rdata));
    idle();
  endtask

  task automatic test_saturation(bit preload);
    $display("cycle %0d: CORR_BITS saturation by a long run", cyc);
    write(12'h024, 32'h2);
    idle();
    for (int i = 0; i < (1 << 18) + 4; i++) begin
      @(negedge clk);
      ev_blk_out = 1'b1;
      ev_blk_status = {8'd0, 15'(CORR_MAX), 9'h041};
    end
    @(negedge clk);
    clear_events();
    write(12'h024, 32'h1);
    read(12'h040 + 4 * 3, rdata);
    if (rdata != 32'hFFFF_FFFF) fail($sformatf("CORR_BITS after the long run: %h", rdata));
    read(12'h040, rdata);
    if (rdata != (1 << 18) + 4) fail($sformatf("BLOCKS_OUT after the long run: %0d", rdata));
    idle();

    if (!preload) return;
    $display("cycle %0d: saturation of every counter from a preload", cyc);
    write(12'h024, 32'h2);
    idle();
    preload_counters(32'hFFFF_FFF0);
    event_rate = 90;
    random_events = 1'b1;
    repeat (100) idle();
    random_events = 1'b0;
    clear_events();
    write(12'h024, 32'h1);
    for (int n = 0; n < COUNTERS; n++) begin
      read(12'h040 + 4 * n, rdata);
      if (rdata != 32'hFFFF_FFFF) fail($sformatf("counter %0d not saturated: %h", n, rdata));
    end
    write(12'h024, 32'h3);
    idle();
  endtask

  task automatic test_reset_in_traffic();
    int edges;
    $display("cycle %0d: presetn in mid-traffic", cyc);
    event_rate = 20;
    random_events = 1'b1;
    write(12'h008, 32'h1234_5678);
    write(12'h014, 32'h0123_0456);
    fork
      begin
        repeat (3) @(negedge clk);
        presetn = 1'b0;
        repeat (6) @(negedge clk);
        presetn = 1'b1;
      end
      begin
        for (int i = 0; i < 12; i++) write(12'h100 + 4 * (i % 16), $urandom);
      end
    join

    // An access whose access phase is the first cycle after the reset ends
    repeat (2) idle();
    @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h00C;
    pwdata = 32'hCAFE_F00D;
    presetn = 1'b1;
    edges = 0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      edges++;
    end while (!pready);
    // The access phase starts in the last reset cycle and completes in the next one
    if (edges != 2) fail($sformatf("first access completed at edge %0d after release", edges));
    read(12'h00C, rdata);
    if (rdata != 32'hCAFE_F00D) fail("write in the first cycle after reset lost");
    read(12'h008, rdata);
    if (rdata != 32'h6C47_F902) fail("ALIGN_LO not reset");
    random_events = 1'b0;
    clear_events();
    idle();
  endtask

  initial begin
    int seed;
    bit preload;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    preload = $test$plusargs("preload_counters");
    $display("tb_regs: seed %0d, counter preload %0b", seed, preload);

    errors = 0;
    cyc = 0;
    checking = 1'b0;
    random_events = 1'b0;
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    st_rx_lock = 1'b0;
    st_tx_in_step = 1'b1;
    clear_events();
    model_reset();

    repeat (4) @(negedge clk);
    checking = 1'b1;
    presetn  = 1'b1;
    repeat (2) @(negedge clk);

    test_reset_values();
    test_masks();
    test_framer_fields();
    test_errors();
    test_back_to_back();
    test_w1c();
    test_counters();
    test_reset_in_traffic();
    test_saturation(preload);
    test_reset_values();

    repeat (5) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
