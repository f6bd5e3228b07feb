// Receive input driver

class imt_rx_driver;
  virtual imt_top_if vif;

  // Direct mode plays a built stream from a start cycle
  imt_stream   stream;
  int          start_cycle;
  int          next_entry;
  bit          playing;

  // Loopback mode carries the transmit line with noise and gaps
  bit          loopback;
  bit [159:0]  line [$];
  int          line_tag [$];
  real         sigma;
  int          scale = 4;
  bit          llr_quantize;
  int          gap_percent;
  int          gap_max = 4;
  int          gap_left;
  int          erase_percent;
  int          presented_tag;

  // Erase flags put on the line word of a given cycle, which then has no gap
  bit [7:0]    erase_at [int];

  function new(virtual imt_top_if vif);
    this.vif = vif;
    presented_tag = -1;
  endfunction

  function void play(imt_stream stream, int start_cycle);
    this.stream = stream;
    this.start_cycle = start_cycle;
    next_entry = 0;
    playing = 1;
  endfunction

  // Cycle in which an entry is presented
  function int entry_cycle(int entry);
    return start_cycle + entry;
  endfunction

  function bit finished();
    if (loopback) return line.size() == 0;
    return !playing || next_entry >= stream.entry_valid.size();
  endfunction

  function void idle();
    vif.rx_in_valid = 0;
    vif.rx_in_llr = {25{$urandom}};
    vif.rx_in_erase = $urandom;
    presented_tag = -1;
  endfunction

  function void drive(int next_cycle);
    if (loopback) begin
      drive_line(next_cycle);
      return;
    end
    if (!playing || next_cycle < start_cycle || next_entry >= stream.entry_valid.size()) begin
      idle();
      return;
    end
    vif.rx_in_valid = stream.entry_valid[next_entry];
    vif.rx_in_llr = stream.entry_llr[next_entry];
    vif.rx_in_erase = stream.entry_erase[next_entry];
    presented_tag = stream.entry_word[next_entry];
    next_entry++;
  endfunction

  // Present the next transmit word with noise, or a gap
  function void drive_line(int next_cycle);
    bit [159:0] bits;
    bit [799:0] word;
    bit [7:0] flags;
    bit forced;
    forced = erase_at.exists(next_cycle);
    if (gap_left > 0 && !forced) begin
      gap_left--;
      idle();
      return;
    end
    if (gap_percent > 0 && !forced && $urandom_range(1, 100) <= gap_percent) begin
      gap_left = $urandom_range(0, gap_max - 1);
      imt_cover::hit("rx_valid_gap");
      idle();
      return;
    end
    if (line.size() == 0) begin
      idle();
      return;
    end
    bits = line.pop_front();
    presented_tag = line_tag.pop_front();
    if (sigma == 0.0) begin
      bit [4:0] one;
      bit [4:0] zero;
      zero = scale;
      one = -scale;
      for (int i = 0; i < 160; i++) word[5*i +: 5] = bits[i] ? one : zero;
    end else if (llr_quantize)
      for (int i = 0; i < 160; i++) word[5*i +: 5] = imt_channel::llr_code(bits[i], sigma);
    else
      for (int i = 0; i < 160; i++) word[5*i +: 5] = imt_channel::llr(bits[i], sigma, scale);
    flags = 0;
    if (erase_percent > 0 && $urandom_range(1, 100) <= erase_percent) begin
      flags[$urandom_range(0, 7)] = 1;
      imt_cover::hit("erase_flags_loopback");
    end
    if (forced) flags = erase_at[next_cycle];
    vif.rx_in_valid = 1;
    vif.rx_in_llr = word;
    vif.rx_in_erase = flags;
  endfunction
endclass
