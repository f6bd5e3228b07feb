// Demapper against the receiver reference model's demapper

module tb_crx_demap_model;
  import imt_crx_model_pkg::*;

  localparam int LAT = 6;
  localparam int WORDS = 20000;
  localparam int MIN_ESTIMATES = 150;

  logic         clk;
  logic         rst_n;
  logic [  7:0] cfg_llr_gain;
  logic [  3:0] cfg_prior;
  logic         pil_valid;
  logic [ 15:0] pil_tag;
  logic [  4:0] pil_lane;
  logic [419:0] pil_x;
  logic [419:0] pil_y;
  logic [ 20:0] pil_erase;
  logic         crx_out_valid;
  logic [799:0] crx_out_llr;
  logic [  7:0] crx_out_erase;
  logic [ 15:0] dem_noise_x;
  logic [ 15:0] dem_noise_y;
  logic         dem_ev_word;
  logic         dem_ev_erased;

  imt_crx_demap dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_llr_gain (cfg_llr_gain),
      .cfg_prior    (cfg_prior),
      .pil_valid    (pil_valid),
      .pil_tag      (pil_tag),
      .pil_lane     (pil_lane),
      .pil_x        (pil_x),
      .pil_y        (pil_y),
      .pil_erase    (pil_erase),
      .crx_out_valid(crx_out_valid),
      .crx_out_llr  (crx_out_llr),
      .crx_out_erase(crx_out_erase),
      .dem_noise_x  (dem_noise_x),
      .dem_noise_y  (dem_noise_y),
      .dem_ev_word  (dem_ev_word),
      .dem_ev_erased(dem_ev_erased)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  imt_crx_demap_model model;
  crx_sym_word_t      word;
  crx_cfg_t           cfg;
  int                 model_lane;
  bit [20:0]          model_erase;
  bit [799:0]         expect_llr  [$];
  bit [7:0]           expect_erase[$];
  int                 expect_due  [$];
  int                 cyc;
  int                 errors;
  int                 compared;
  int                 estimates;
  int                 last_noise;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, msg);
  endfunction

  // Level plus a noise whose spread changes every few hundred words
  function automatic int draw(int spread);
    int v;
    v = (2 * $urandom_range(3) - 3) * CRX_LVL;
    if (spread > 0) v += $urandom_range(2 * spread) - spread + $urandom_range(2 * spread) - spread;
    if ($urandom_range(999) == 0) v = $urandom_range(1) ? 511 : -511;
    return (v > 511) ? 511 : (v < -511) ? -511 : v;
  endfunction

  initial begin
    int seed;
    int spread;
    int erase_rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_crx_demap_model: seed %0d", seed);
    model = new();
    rst_n = 1'b0;
    pil_valid = 1'b0;
    cfg_llr_gain = 8'd16;
    cfg_prior = 4'd0;
    spread = 8;
    erase_rate = 5;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int w = 0; w < WORDS; w++) begin
      @(negedge clk);
      cyc++;
      pil_valid = 1'b0;

      // Settings and channel change now and then; the unit samples the settings itself
      if ($urandom_range(199) == 0) begin
        cfg_llr_gain = 8'($urandom_range(1, 64));
        cfg_prior = 4'($urandom_range(3) == 0 ? $urandom_range(15) : 0);
      end
      if (w % 500 == 0) begin
        spread = $urandom_range(0, 60);
        erase_rate = $urandom_range(0, 40);
      end
      if (w < 1500 && w % 600 < 300) erase_rate = 100;
      while ($urandom_range(9) < 2) begin
        @(negedge clk);
        cyc++;
      end

      // Drive a word and step the model with the same word
      pil_valid = 1'b1;
      pil_tag = 16'(w);
      pil_lane = 5'($urandom_range(20));
      for (int j = 0; j < CRX_SYMS; j++) begin
        word.xi[j] = draw(spread);
        word.xq[j] = draw(spread);
        word.yi[j] = draw(spread);
        word.yq[j] = draw(spread);
        pil_x[20*j+:10] = 10'(word.xi[j]);
        pil_x[20*j+10+:10] = 10'(word.xq[j]);
        pil_y[20*j+:10] = 10'(word.yi[j]);
        pil_y[20*j+10+:10] = 10'(word.yq[j]);
        pil_erase[j] = ($urandom_range(99) < erase_rate);
      end
      cfg.llr_gain = cfg_llr_gain;
      cfg.prior = cfg_prior;
      model_lane = pil_lane;
      model_erase = pil_erase;
      model.process(word, model_lane, model_erase, cfg);
      expect_llr.push_back(model.llr);
      expect_erase.push_back(model.erase);
      expect_due.push_back(cyc + LAT);
      if (model.noise_x != last_noise) begin
        estimates++;
        last_noise = model.noise_x;
      end
    end
    @(negedge clk);
    cyc++;
    pil_valid = 1'b0;
    repeat (LAT + 2) begin
      @(negedge clk);
      cyc++;
    end

    $display("tb_crx_demap_model: %0d words compared, %0d estimate changes", compared, estimates);
    if (expect_llr.size() != 0) fail($sformatf("%0d words never left", expect_llr.size()));
    if (compared != WORDS) fail($sformatf("%0d of %0d words compared", compared, WORDS));
    if (estimates < MIN_ESTIMATES) fail($sformatf("only %0d estimate changes", estimates));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Compare each output word and the estimates in use with the model
  always @(posedge clk) begin
    bit due;
    due = expect_due.size() > 0 && expect_due[0] == cyc;
    if (rst_n && crx_out_valid !== due) fail($sformatf("crx_out_valid %b, expected %b", crx_out_valid, due));
    if (due) begin
      if (crx_out_llr !== expect_llr[0] || crx_out_erase !== expect_erase[0])
        fail($sformatf("word %0d differs from the model", compared));
      void'(expect_llr.pop_front());
      void'(expect_erase.pop_front());
      void'(expect_due.pop_front());
      compared++;
    end
  end

endmodule
