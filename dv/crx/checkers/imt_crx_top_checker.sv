// Receiver top-level assertions

module imt_crx_top_checker #(
    parameter int LATENCY = 31
) (
    input logic         clk,
    input logic         presetn,
    input logic         crx_rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic         pready,
    input logic         pslverr,
    input logic [ 31:0] prdata,
    input logic         crx_in_valid,
    input logic         crx_out_valid,
    input logic [799:0] crx_out_llr,
    input logic [  7:0] crx_out_erase,
    input logic         crx_lock
);

  localparam int LANES = 160;
  localparam int LLR_W = 5;
  localparam int RELEASE_WORDS = 5;
  localparam int COUNT_W = 16;

  // Follow both reset synchronizers: a domain runs two cycles after its pin is sampled high
  logic [1:0] dp_sync;
  logic [1:0] reg_sync;
  wire        dp_run = dp_sync[1] === 1'b1;
  wire        reg_run = reg_sync[1] === 1'b1;
  wire        hold = imt_chk_pkg::startup_hold;

  always_ff @(posedge clk) begin
    dp_sync  <= {dp_sync[0], crx_rst_n};
    reg_sync <= {reg_sync[0], presetn};
  end

  // Words accepted since the datapath reset, saturating once past the release depth
  logic [COUNT_W-1:0] accepted;
  logic [LATENCY-1:0] release_line;
  wire                accept = crx_in_valid === 1'b1 && dp_run;
  wire                releasing = accept && accepted >= RELEASE_WORDS;

  always_ff @(posedge clk) begin
    if (!dp_run) begin
      accepted     <= '0;
      release_line <= '0;
    end else begin
      if (accept && accepted != '1) accepted <= accepted + 1'b1;
      release_line <= {release_line[LATENCY-2:0], releasing};
    end
  end

  // Every lane is a legal LLR: never -16
  function automatic logic lanes_in_range(logic [799:0] llr);
    for (int i = 0; i < LANES; i++) if (llr[LLR_W*i+:LLR_W] == 5'b10000) return 1'b0;
    return 1'b1;
  endfunction

  // One output word per accepted input word, exactly LATENCY cycles after input word w + 5
  a_out_when_released :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && release_line[LATENCY-1] |-> crx_out_valid);

  a_out_only_when_released :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && crx_out_valid |-> release_line[LATENCY-1]);

  a_no_out_in_reset :
  assert property (@(posedge clk) disable iff (hold)
      !dp_run |-> crx_out_valid !== 1'b1);

  a_out_known :
  assert property (@(posedge clk) disable iff (hold)
      dp_run |-> !$isunknown(crx_out_valid) && !$isunknown(crx_lock));

  a_out_data_known :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && crx_out_valid |-> !$isunknown(crx_out_llr) && !$isunknown(crx_out_erase));

  // crx_lock shows the state in which the word on the port was released, so a word that leaves while it is low is
  // wholly erased with every LLR zero
  a_unlocked_erased :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && crx_out_valid && crx_lock !== 1'b1 |-> crx_out_erase == 8'hff && crx_out_llr == '0);

  // crx_lock moves only in the cycle after the word whose events changed the state
  a_lock_after_word :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && $past(dp_run) && crx_lock != $past(crx_lock) |-> $past(crx_out_valid));

  a_llr_range :
  assert property (@(posedge clk) disable iff (hold)
      dp_run && crx_out_valid |-> lanes_in_range(crx_out_llr));

  // APB responses
  a_no_pready_in_reset :
  assert property (@(posedge clk) disable iff (hold)
      !reg_run |-> pready !== 1'b1);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (hold)
      reg_run && psel && penable |-> pready);

  a_pready_only_in_access :
  assert property (@(posedge clk) disable iff (hold)
      reg_run && pready |-> psel && penable);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (hold)
      reg_run && pslverr |-> pready);

  a_prdata_zero_outside_read :
  assert property (@(posedge clk) disable iff (hold)
      reg_run && (!(psel && penable && !pwrite) || pslverr) |-> prdata == '0);

  // Coverage of the release line
  c_out_unlocked :
  cover property (@(posedge clk) disable iff (hold) crx_out_valid && !crx_lock);

  c_out_locked :
  cover property (@(posedge clk) disable iff (hold) crx_out_valid && crx_lock);

  c_out_partly_erased :
  cover property (@(posedge clk) disable iff (hold) crx_out_valid && crx_lock && crx_out_erase != 8'h00 &&
      crx_out_erase != 8'hff);
endmodule

bind imt_crx_top imt_crx_top_checker #(
    .LATENCY(CRX_OUT_LAT)
) u_imt_crx_top_checker (
    .clk          (clk),
    .presetn      (presetn),
    .crx_rst_n    (crx_rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .crx_in_valid (crx_in_valid),
    .crx_out_valid(crx_out_valid),
    .crx_out_llr  (crx_out_llr),
    .crx_out_erase(crx_out_erase),
    .crx_lock     (crx_lock)
);
