// Transmit payload source

class imt_tx_source;
  virtual imt_top_if vif;
  bit          enabled;
  int          start_cycle;
  bit          zero_payload;
  int          gap_percent;
  int          underrun_percent;
  int          underrun_cycles [int];

  // Cycle that drops the block in progress and presents a new word 0
  int          restart_cycle = -1;
  int          sent_blocks;
  int          words_taken;

  bit [159:0]  block [90];
  int          word;
  bit          presenting;
  bit          last_valid;

  function new(virtual imt_top_if vif);
    this.vif = vif;
    word = 90;
  endfunction

  function void new_block();
    for (int w = 0; w < 90; w++) begin
      if (zero_payload) block[w] = 0;
      else block[w] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    // Bits 96 and up of word 89 are ignored by the transmitter
    if (zero_payload) block[89][159:96] = {$urandom, $urandom};
    word = 0;
  endfunction

  // Advance when the transmitter took the presented word
  function void observe(bit ready);
    if (presenting && last_valid && ready) begin
      words_taken++;
      word++;
      if (word == 90) sent_blocks++;
    end
  endfunction

  function void drive(int next_cycle);
    bit valid;
    presenting = 0;
    last_valid = 0;
    if (!enabled || next_cycle < start_cycle) begin
      vif.tx_in_valid = 0;
      vif.tx_in_sob = $urandom_range(0, 1);
      vif.tx_in_data = {5{$urandom}};
      return;
    end
    if (word >= 90 || next_cycle == restart_cycle) new_block();
    valid = 1;

    // Hold valid low only where the transmitter is not ready, unless an underrun is due, and never at a restart
    if (next_cycle != restart_cycle) begin
      if (gap_percent > 0 && !vif.tx_in_ready && $urandom_range(1, 100) <= gap_percent) valid = 0;
      if (underrun_cycles.exists(next_cycle)) valid = 0;
      if (underrun_percent > 0 && $urandom_range(1, 1000) <= underrun_percent) begin
        valid = 0;
        imt_cover::hit("tx_random_gap");
      end
    end
    presenting = 1;
    last_valid = valid;
    vif.tx_in_valid = valid;
    vif.tx_in_sob = valid ? (word == 0) : $urandom_range(0, 1);
    vif.tx_in_data = valid ? block[word] : {5{$urandom}};
  endfunction
endclass
