// Imatra-TPC top-level testbench

`timescale 1ns/1ps

module tb_top;
  import imt_tb_pkg::*;

  logic clk;

  imt_top_if top_if (.clk(clk));

  imt_top dut (
    .clk          (clk),
    .presetn      (top_if.presetn),
    .rx_rst_n     (top_if.rx_rst_n),
    .tx_rst_n     (top_if.tx_rst_n),
    .psel         (top_if.psel),
    .penable      (top_if.penable),
    .pwrite       (top_if.pwrite),
    .paddr        (top_if.paddr),
    .pwdata       (top_if.pwdata),
    .prdata       (top_if.prdata),
    .pready       (top_if.pready),
    .pslverr      (top_if.pslverr),
    .irq          (top_if.irq),
    .rx_in_valid  (top_if.rx_in_valid),
    .rx_in_llr    (top_if.rx_in_llr),
    .rx_in_erase  (top_if.rx_in_erase),
    .rx_lock      (top_if.rx_lock),
    .rx_out_valid (top_if.rx_out_valid),
    .rx_out_data  (top_if.rx_out_data),
    .rx_out_sob   (top_if.rx_out_sob),
    .rx_out_eob   (top_if.rx_out_eob),
    .rx_out_status(top_if.rx_out_status),
    .tx_in_valid  (top_if.tx_in_valid),
    .tx_in_ready  (top_if.tx_in_ready),
    .tx_in_data   (top_if.tx_in_data),
    .tx_in_sob    (top_if.tx_in_sob),
    .tx_in_eob    (top_if.tx_in_eob),
    .tx_out_valid (top_if.tx_out_valid),
    .tx_out_data  (top_if.tx_out_data)
  );

  // Run the 400 MHz clock
  // Hold the bound checkers off until the synchronized resets have reached a random start state
  initial begin
    imt_chk_pkg::startup_hold = 1'b1;
    repeat (4) @(posedge clk);
    imt_chk_pkg::startup_hold = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    imt_test test;
    test = new(top_if);
    test.run();
  end
endmodule
