// Receiver top-level testbench interface

interface imt_crx_if (
    input logic clk
);
  logic         presetn;
  logic         crx_rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         crx_in_valid;
  logic [671:0] crx_in_x;
  logic [671:0] crx_in_y;
  logic         crx_out_valid;
  logic [799:0] crx_out_llr;
  logic [  7:0] crx_out_erase;
  logic         crx_lock;

  clocking mon @(posedge clk);
    default input #1step;
    input presetn, crx_rst_n;
    input psel, penable, pwrite, paddr, pwdata, prdata, pready, pslverr, irq;
    input crx_in_valid, crx_in_x, crx_in_y;
    input crx_out_valid, crx_out_llr, crx_out_erase, crx_lock;
  endclocking
endinterface
