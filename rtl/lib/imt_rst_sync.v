// Reset synchronizer

module imt_rst_sync (
    input  wire clk,
    input  wire rst_pin_n,
    output wire rst_sync_n
);

  reg sync_first_q;
  reg sync_out_q;

  // Sample the pin on both edges of reset so the domain changes on clock edges only
  always @(posedge clk) begin
    sync_first_q <= rst_pin_n;
    sync_out_q   <= sync_first_q;
  end

  assign rst_sync_n = sync_out_q;

endmodule
