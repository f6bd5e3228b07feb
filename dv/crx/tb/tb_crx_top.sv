// Receiver top-level testbench

`timescale 1ns/1ps

module tb_crx_top;
  import imt_crx_tb_pkg::*;

  logic clk;

  imt_crx_if crx_if (.clk(clk));

  imt_crx_top dut (
      .clk          (clk),
      .presetn      (crx_if.presetn),
      .crx_rst_n    (crx_if.crx_rst_n),
      .psel         (crx_if.psel),
      .penable      (crx_if.penable),
      .pwrite       (crx_if.pwrite),
      .paddr        (crx_if.paddr),
      .pwdata       (crx_if.pwdata),
      .prdata       (crx_if.prdata),
      .pready       (crx_if.pready),
      .pslverr      (crx_if.pslverr),
      .irq          (crx_if.irq),
      .crx_in_valid (crx_if.crx_in_valid),
      .crx_in_x     (crx_if.crx_in_x),
      .crx_in_y     (crx_if.crx_in_y),
      .crx_out_valid(crx_if.crx_out_valid),
      .crx_out_llr  (crx_if.crx_out_llr),
      .crx_out_erase(crx_if.crx_out_erase),
      .crx_lock     (crx_if.crx_lock)
  );

`ifdef CRX_TWIN
  // A second receiver gets the same words with gaps of its own and the same register accesses
  imt_crx_if twin_if (.clk(clk));

  imt_crx_top twin (
      .clk          (clk),
      .presetn      (twin_if.presetn),
      .crx_rst_n    (twin_if.crx_rst_n),
      .psel         (crx_if.psel),
      .penable      (crx_if.penable),
      .pwrite       (crx_if.pwrite),
      .paddr        (crx_if.paddr),
      .pwdata       (crx_if.pwdata),
      .prdata       (twin_if.prdata),
      .pready       (twin_if.pready),
      .pslverr      (twin_if.pslverr),
      .irq          (twin_if.irq),
      .crx_in_valid (twin_if.crx_in_valid),
      .crx_in_x     (twin_if.crx_in_x),
      .crx_in_y     (twin_if.crx_in_y),
      .crx_out_valid(twin_if.crx_out_valid),
      .crx_out_llr  (twin_if.crx_out_llr),
      .crx_out_erase(twin_if.crx_out_erase),
      .crx_lock     (twin_if.crx_lock)
  );
`endif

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
    imt_crx_test test;
    string name;
    virtual imt_crx_if twin_vif;
    if (!$value$plusargs("test=%s", name)) name = "static";
    twin_vif = null;
`ifdef CRX_TWIN
    twin_vif = twin_if;
`endif
    test = imt_crx_make_test(name, crx_if, twin_vif);
    if (test == null) begin
      $error("no test named %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.latency_required = CRX_OUT_LAT;
    test.lock_lead = imt_crx_tb_consts_pkg::LOCK_LEAD;
    test.run();
  end
endmodule
