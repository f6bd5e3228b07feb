// Sample input driver

// One input word as the channel made it
class imt_crx_word;
  bit [671:0] x;
  bit [671:0] y;
  int         channel_word;
endclass

class imt_crx_driver;
  virtual imt_crx_if vif;
  imt_crx_word       words[$];

  // Valid gaps: a gap starts before a word with gap_percent, 1 to gap_max cycles long
  int                gap_percent;
  int                gap_max = 4;
  int                gap_left;

  // Gaps forced after given words, counted in words presented
  int                pause_after[int];

  // Words offered, and the word on the bus
  bit                enabled;
  int                presented;
  imt_crx_word       on_bus;
  int                gaps_made;

  function new(virtual imt_crx_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.crx_in_valid = 0;
    vif.crx_in_x = {21{$urandom}};
    vif.crx_in_y = {21{$urandom}};
    on_bus = null;
  endfunction

  // Present the next word or a gap; a word on the bus is consumed at the next edge whether or not it is accepted
  function void drive();
    if (gap_left > 0) begin
      gap_left--;
      idle();
      return;
    end
    if (!enabled || words.size() == 0) begin
      idle();
      return;
    end
    if (pause_after.exists(presented) && pause_after[presented] > 0) begin
      gap_left = pause_after[presented] - 1;
      pause_after[presented] = 0;
      gaps_made++;
      idle();
      return;
    end
    if (gap_percent > 0 && $urandom_range(1, 100) <= gap_percent) begin
      gap_left = $urandom_range(0, gap_max - 1);
      gaps_made++;
      idle();
      return;
    end
    on_bus = words.pop_front();
    vif.crx_in_valid = 1;
    vif.crx_in_x = on_bus.x;
    vif.crx_in_y = on_bus.y;
    presented++;
  endfunction
endclass
