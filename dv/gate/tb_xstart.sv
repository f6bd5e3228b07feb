// Start-from-X reset testbench

`timescale 1ns/1ps

module tb_xstart;

  // Cycle n ends with rising edge n, counted from 0
  localparam integer APB_RELEASE = 20;
  localparam integer RX_RELEASE  = 27;
  localparam integer TX_RELEASE  = 34;
  localparam integer RUN_CYCLES  = 1600;
  localparam integer LANES       = 160;
  localparam integer BLOCK_WORDS = 90;

  localparam [11:0] REG_ID        = 12'h000;
  localparam [11:0] REG_STATUS    = 12'h018;
  localparam [11:0] REG_IRQ_STAT  = 12'h01C;
  localparam [11:0] REG_IRQ_MASK  = 12'h020;
  localparam [11:0] REG_UNMAPPED  = 12'hFFC;

  logic         clk = 1'b0;
  logic         presetn = 1'b0;
  logic         rx_rst_n = 1'b0;
  logic         tx_rst_n = 1'b0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [11:0]  paddr = '0;
  logic [31:0]  pwdata = '0;
  logic         rx_in_valid = 1'b0;
  logic [799:0] rx_in_llr = '0;
  logic [7:0]   rx_in_erase = '0;
  logic         tx_in_valid = 1'b0;
  logic [159:0] tx_in_data = '0;
  logic         tx_in_sob = 1'b0;

  wire [31:0]   prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;
  wire          rx_lock;
  wire          rx_out_valid;
  wire [159:0]  rx_out_data;
  wire          rx_out_sob;
  wire          rx_out_eob;
  wire [31:0]   rx_out_status;
  wire          tx_in_ready;
  wire          tx_in_eob;
  wire          tx_out_valid;
  wire [159:0]  tx_out_data;

  imt_top dut (
    .clk          (clk),
    .presetn      (presetn),
    .rx_rst_n     (rx_rst_n),
    .tx_rst_n     (tx_rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .rx_in_valid  (rx_in_valid),
    .rx_in_llr    (rx_in_llr),
    .rx_in_erase  (rx_in_erase),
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

  always #1.25 clk = ~clk;

  // Count cycles
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Mark the reset and run windows of each domain
  // The pins are low from time 0, so every domain is in reset from cycle 2.
  wire apb_in_reset = cycle >= 2 && cycle < APB_RELEASE + 2;
  wire rx_in_reset  = cycle >= 2 && cycle < RX_RELEASE + 2;
  wire tx_in_reset  = cycle >= 2 && cycle < TX_RELEASE + 2;
  wire apb_running  = cycle >= APB_RELEASE + 2;
  wire rx_running   = cycle >= RX_RELEASE + 2;
  wire tx_running   = cycle >= TX_RELEASE + 2;

  int errors = 0;

  function automatic void report_x(string name, logic value);
    errors++;
    $error("xstart: %0s is %b in cycle %0d", name, value, cycle);
  endfunction

  function automatic void report_held(string name);
    errors++;
    $error("xstart: %0s is not held low in reset in cycle %0d", name, cycle);
  endfunction

  // Check every control output in the middle of each running cycle
  a_rx_out_valid: assert property (@(negedge clk) rx_running |-> !$isunknown(rx_out_valid))
    else report_x("rx_out_valid", rx_out_valid);
  a_rx_out_sob: assert property (@(negedge clk) rx_running |-> !$isunknown(rx_out_sob))
    else report_x("rx_out_sob", rx_out_sob);
  a_rx_out_eob: assert property (@(negedge clk) rx_running |-> !$isunknown(rx_out_eob))
    else report_x("rx_out_eob", rx_out_eob);
  a_rx_lock: assert property (@(negedge clk) rx_running |-> !$isunknown(rx_lock))
    else report_x("rx_lock", rx_lock);
  a_tx_in_ready: assert property (@(negedge clk) tx_running |-> !$isunknown(tx_in_ready))
    else report_x("tx_in_ready", tx_in_ready);
  a_tx_in_eob: assert property (@(negedge clk) tx_running |-> !$isunknown(tx_in_eob))
    else report_x("tx_in_eob", tx_in_eob);
  a_tx_out_valid: assert property (@(negedge clk) tx_running |-> !$isunknown(tx_out_valid))
    else report_x("tx_out_valid", tx_out_valid);
  a_irq: assert property (@(negedge clk) apb_running |-> !$isunknown(irq))
    else report_x("irq", irq);
  a_pready: assert property (@(negedge clk) apb_running |-> !$isunknown(pready))
    else report_x("pready", pready);
  a_pslverr: assert property (@(negedge clk) apb_running |-> !$isunknown(pslverr))
    else report_x("pslverr", pslverr);

  // Check the outputs that a reset holds low
  a_rx_out_valid_reset: assert property (@(negedge clk) rx_in_reset |-> rx_out_valid === 1'b0)
    else report_held("rx_out_valid");
  a_rx_lock_reset: assert property (@(negedge clk) rx_in_reset |-> rx_lock === 1'b0)
    else report_held("rx_lock");
  a_tx_in_ready_reset: assert property (@(negedge clk) tx_in_reset |-> tx_in_ready === 1'b0)
    else report_held("tx_in_ready");
  a_tx_out_valid_reset: assert property (@(negedge clk) tx_in_reset |-> tx_out_valid === 1'b0)
    else report_held("tx_out_valid");
  a_pready_reset: assert property (@(negedge clk) apb_in_reset |-> pready === 1'b0)
    else report_held("pready");

  // Release each reset pin so that the edge ending its release cycle samples it high
  initial begin
    wait (cycle == APB_RELEASE);
    @(negedge clk) presetn = 1'b1;
    $display("xstart: presetn released in cycle %0d", cycle);
  end

  initial begin
    wait (cycle == RX_RELEASE);
    @(negedge clk) rx_rst_n = 1'b1;
    $display("xstart: rx_rst_n released in cycle %0d", cycle);
  end

  initial begin
    wait (cycle == TX_RELEASE);
    @(negedge clk) tx_rst_n = 1'b1;
    $display("xstart: tx_rst_n released in cycle %0d", cycle);
  end

  // Drive the APB from the first running cycle on
  // Unmask every interrupt first, so that irq follows the lock events.
  task automatic apb_access(bit write, bit [11:0] address, bit [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1 && cycle < RUN_CYCLES);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  int apb_accesses = 0;
  int apb_errors = 0;

  initial begin
    bit [11:0] reads [4] = '{REG_ID, REG_UNMAPPED, REG_STATUS, REG_IRQ_STAT};
    wait (cycle == APB_RELEASE + 2);
    apb_access(1'b1, REG_IRQ_MASK, 32'hFFFF_FFFF);
    apb_accesses++;
    while (cycle < RUN_CYCLES - 4) begin
      apb_access(1'b0, reads[apb_accesses % 4], '0);
      apb_accesses++;
    end
  end

  always @(posedge clk) begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pslverr === 1'b1) apb_errors++;
  end

  // Feed the transmitter a random payload, block by block
  int tx_word = 0;
  int tx_blocks = 0;

  always @(negedge clk) begin
    if (tx_running) begin
      tx_in_valid = 1'b1;
      tx_in_sob   = tx_word == 0;
      for (int i = 0; i < LANES / 32; i++) tx_in_data[32*i+:32] = $urandom;
    end
  end

  always @(posedge clk) begin
    if (tx_in_valid === 1'b1 && tx_in_ready === 1'b1) begin
      tx_word <= tx_in_eob === 1'b1 ? 0 : (tx_word + 1) % BLOCK_WORDS;
      if (tx_in_eob === 1'b1) tx_blocks <= tx_blocks + 1;
    end
  end

  // Loop the coded stream back as clean LLRs of +4 and -4
  always @(negedge clk) begin
    rx_in_valid = tx_out_valid === 1'b1;
    for (int i = 0; i < LANES; i++) rx_in_llr[5*i+:5] = tx_out_data[i] === 1'b1 ? 5'b11100 : 5'b00100;
  end

  // Count what leaves the receiver
  int rx_words = 0;
  int rx_blocks = 0;
  int locks = 0;
  int irq_rises = 0;
  logic rx_lock_seen = 1'b0;
  logic irq_seen = 1'b0;

  always @(posedge clk) begin
    if (rx_out_valid === 1'b1) rx_words <= rx_words + 1;
    if (rx_out_valid === 1'b1 && rx_out_eob === 1'b1) rx_blocks <= rx_blocks + 1;
    if (rx_lock === 1'b1 && rx_lock_seen !== 1'b1) locks <= locks + 1;
    if (irq === 1'b1 && irq_seen !== 1'b1) irq_rises <= irq_rises + 1;
    rx_lock_seen <= rx_lock;
    irq_seen <= irq;
  end

  // Report progress and the verdict
  initial begin
    $display("xstart: resets released in cycles %0d (presetn), %0d (rx_rst_n), %0d (tx_rst_n)",
             APB_RELEASE, RX_RELEASE, TX_RELEASE);
    for (int step = 400; step <= RUN_CYCLES; step += 400) begin
      wait (cycle == step);
      $display("xstart: cycle %0d, tx blocks %0d, rx blocks %0d, locks %0d, apb accesses %0d, errors %0d",
               cycle, tx_blocks, rx_blocks, locks, apb_accesses, errors);
    end
    @(negedge clk);
    $display("summary: %0d cycles, tx blocks %0d, rx words %0d, rx blocks %0d, locks %0d, irq rises %0d",
             cycle, tx_blocks, rx_words, rx_blocks, locks, irq_rises);
    $display("summary: apb accesses %0d with %0d pslverr, unknown or unheld outputs %0d",
             apb_accesses, apb_errors, errors);

    // Refuse a run in which a path never moved, since its outputs were then only reset values
    if (tx_blocks == 0 || rx_blocks == 0 || locks == 0 || irq_rises == 0 || apb_errors == 0) begin
      errors++;
      $error("xstart: a path did not run (tx blocks, rx blocks, locks, irq rises or pslverr is 0)");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("xstart: %0d errors", errors);
    end
    $finish;
  end

endmodule
