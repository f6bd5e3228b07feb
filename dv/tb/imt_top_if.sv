// Top-level testbench interface

interface imt_top_if (input logic clk);
  logic         presetn;
  logic         rx_rst_n;
  logic         tx_rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [11:0]  paddr;
  logic [31:0]  pwdata;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         rx_in_valid;
  logic [799:0] rx_in_llr;
  logic [7:0]   rx_in_erase;
  logic         rx_lock;
  logic         rx_out_valid;
  logic [159:0] rx_out_data;
  logic         rx_out_sob;
  logic         rx_out_eob;
  logic [31:0]  rx_out_status;
  logic         tx_in_valid;
  logic         tx_in_ready;
  logic [159:0] tx_in_data;
  logic         tx_in_sob;
  logic         tx_in_eob;
  logic         tx_out_valid;
  logic [159:0] tx_out_data;

  clocking mon @(posedge clk);
    default input #1step;
    input presetn, rx_rst_n, tx_rst_n;
    input psel, penable, pwrite, paddr, pwdata, prdata, pready, pslverr, irq;
    input rx_in_valid, rx_in_llr, rx_in_erase, rx_lock;
    input rx_out_valid, rx_out_data, rx_out_sob, rx_out_eob, rx_out_status;
    input tx_in_valid, tx_in_ready, tx_in_data, tx_in_sob, tx_in_eob, tx_out_valid, tx_out_data;
  endclocking
endinterface
