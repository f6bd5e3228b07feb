// Register and counter model

// Counter or interrupt event with the cycles it can land in
class imt_reg_event;
  int     first;
  int     last;
  int     index;
  longint amount;
  bit     maybe;
  bit     is_irq;
endclass

class imt_reg_model;
  localparam int WINDOW = 8;

  // Register file and shadow state
  bit [31:0] ctrl;
  bit [63:0] align;
  bit [5:0]  threshold;
  bit [3:0]  lock_count;
  bit [3:0]  unlock_count;
  bit [3:0]  fail_limit;
  bit [6:0]  fail_dist;
  bit [4:0]  gain;
  bit [3:0]  floor_value;
  bit [14:0] erase_limit;
  bit [5:0]  irq_mask;
  bit [4:0]  mean_clip [16];
  bit [4:0]  mean_scale [16];
  bit [4:0]  alpha [5];
  bit [4:0]  beta [5];

  // Counters as an event log
  imt_reg_event events [$];
  imt_reg_event irq_events [6][$];
  int        clear_cycle;
  int        snapshot_cycle;
  int        snapshot_clear;
  bit        snapshot_zero;
  int        irq_clear_cycle [6];
  bit        in_reset;
  int        reset_end;

  function new();
    reset_values();
    clear_cycle = 0;
    snapshot_zero = 1;
    for (int i = 0; i < 6; i++) irq_clear_cycle[i] = 0;
  endfunction

  function void reset_values();
    ctrl = 1;
    align = 64'hB5D3_8A1E_6C47_F902;
    threshold = 8;
    lock_count = 3;
    unlock_count = 5;
    fail_limit = 4;
    fail_dist = 4;
    gain = 8;
    floor_value = 1;
    erase_limit = 99;
    irq_mask = 0;
    for (int i = 0; i < 16; i++) begin
      mean_clip[i] = (8 + 2 * i > 31) ? 31 : 8 + 2 * i;
      mean_scale[i] = 16;
    end
    alpha = '{8, 8, 10, 10, 12};
    beta = '{8, 10, 12, 14, 16};
  endfunction

  // Reset the register domain, called for every cycle it is held
  function void hold_reset(int cycle);
    reset_values();
    in_reset = 1;
    reset_end = cycle + 1;
    clear_cycle = cycle + 1;
    snapshot_zero = 1;
    for (int i = 0; i < 6; i++) irq_clear_cycle[i] = cycle + 1;
    foreach (events[i]) if (events[i].first <= cycle && events[i].last >= cycle) events[i].maybe = 1;
  endfunction

  function void run(int cycle);
    in_reset = 0;
  endfunction

  static function bit mapped(bit [11:0] address);
    bit [11:0] a;
    a = {address[11:2], 2'b00};
    if (a <= 12'h024) return 1;
    if (a >= 12'h040 && a <= 12'h068) return 1;
    if (a >= 12'h100 && a <= 12'h13C) return 1;
    if (a >= 12'h140 && a <= 12'h150) return 1;
    if (a >= 12'h160 && a <= 12'h170) return 1;
    return 0;
  endfunction

  static function bit read_only(bit [11:0] address);
    bit [11:0] a;
    a = {address[11:2], 2'b00};
    return a == 12'h000 || a == 12'h018 || (a >= 12'h040 && a <= 12'h068);
  endfunction

  static function bit expect_error(bit write, bit [11:0] address);
    return !mapped(address) || (write && read_only(address));
  endfunction

  // Read value of a configuration register, -1 where it depends on live state
  function longint read_value(bit [11:0] address);
    bit [11:0] a;
    a = {address[11:2], 2'b00};
    if (!mapped(a)) return 0;
    case (a)
      12'h000: return 32'h494D_5401;
      12'h004: return ctrl[0];
      12'h008: return align[31:0];
      12'h00C: return align[63:32];
      12'h010: return {5'd0, fail_dist, fail_limit, unlock_count, lock_count, 2'd0, threshold};
      12'h014: return {1'b0, erase_limit, 4'd0, floor_value, 3'd0, gain};
      12'h018: return -1;
      12'h01C: return -1;
      12'h020: return irq_mask;
      12'h024: return 0;
      default: ;
    endcase
    if (a >= 12'h040 && a <= 12'h068) return -1;
    if (a >= 12'h100 && a <= 12'h13C) begin
      int i;
      i = (a - 12'h100) >> 2;
      return {19'd0, mean_scale[i], 3'd0, mean_clip[i]};
    end
    if (a >= 12'h140 && a <= 12'h150) return alpha[(a - 12'h140) >> 2];
    if (a >= 12'h160 && a <= 12'h170) return beta[(a - 12'h160) >> 2];
    return 0;
  endfunction

  // Apply a write that completed in this cycle
  function void write(int cycle, bit [11:0] address, bit [31:0] data);
    bit [11:0] a;
    a = {address[11:2], 2'b00};
    if (expect_error(1, a)) return;
    case (a)
      12'h004: ctrl = data[0];
      12'h008: align[31:0] = data;
      12'h00C: align[63:32] = data;
      12'h010: begin
        threshold = data[5:0];
        lock_count = (data[11:8] == 0) ? 1 : data[11:8];
        unlock_count = (data[15:12] == 0) ? 1 : data[15:12];
        fail_limit = data[19:16];
        fail_dist = data[26:20];
      end
      12'h014: begin
        gain = data[4:0];
        floor_value = data[11:8];
        erase_limit = data[30:16];
      end
      12'h01C: for (int i = 0; i < 6; i++) if (data[i]) irq_clear_cycle[i] = cycle;
      12'h020: irq_mask = data[5:0];
      12'h024: begin
        if (data[0]) begin
          snapshot_cycle = cycle;
          snapshot_clear = clear_cycle;
          snapshot_zero = 0;
        end
        if (data[1]) clear_cycle = cycle;
      end
      default: ;
    endcase
    if (a >= 12'h100 && a <= 12'h13C) begin
      mean_clip[(a - 12'h100) >> 2] = data[4:0];
      mean_scale[(a - 12'h100) >> 2] = data[12:8];
    end
    if (a >= 12'h140 && a <= 12'h150) alpha[(a - 12'h140) >> 2] = data[4:0];
    if (a >= 12'h160 && a <= 12'h170) beta[(a - 12'h160) >> 2] = data[4:0];
  endfunction

  // Log an event, uncertain while the register domain is in reset
  function imt_reg_event add_event(bit is_irq, int index, longint amount, int first, int last, bit maybe);
    imt_reg_event e;
    e = new();
    e.is_irq = is_irq;
    e.index = index;
    e.amount = amount;
    e.first = first;
    e.last = last;
    e.maybe = maybe || in_reset;
    if (is_irq) irq_events[index].push_back(e);
    else events.push_back(e);
    return e;
  endfunction

  function imt_reg_event count(int index, longint amount, int first, int last, bit maybe = 0);
    if (amount == 0) return null;
    return add_event(0, index, amount, first, last, maybe);
  endfunction

  function imt_reg_event irq_event(int index, int first, int last, bit maybe = 0);
    return add_event(1, index, 1, first, last, maybe);
  endfunction

  // Range a counter snapshot can hold, events counted after the clear of their own cycle
  function void counter_range(int index, output longint low, output longint high);
    low = 0;
    high = 0;
    if (snapshot_zero) return;
    foreach (events[i]) begin
      imt_reg_event e;
      e = events[i];
      if (e.is_irq || e.index != index) continue;
      if (e.first >= snapshot_clear && e.last < snapshot_cycle && !e.maybe) low += e.amount;
      if (e.last >= snapshot_clear && e.first <= snapshot_cycle) high += e.amount;
    end
    if (low > 64'hFFFF_FFFF) low = 64'hFFFF_FFFF;
    if (high > 64'hFFFF_FFFF) high = 64'hFFFF_FFFF;
  endfunction

  // Sticky bit at a cycle: 1, 0, or -1 where the timing leaves it open
  function int sticky(int index, int cycle);
    bit sure_set;
    bit may_set;
    sure_set = 0;
    may_set = 0;
    while (irq_events[index].size() > 0 && irq_events[index][0].last < irq_clear_cycle[index])
      void'(irq_events[index].pop_front());
    for (int i = 0; i < irq_events[index].size(); i++) begin
      imt_reg_event e;
      e = irq_events[index][i];
      if (e.first >= irq_clear_cycle[index] && e.last + 1 < cycle && !e.maybe) sure_set = 1;
      if (e.last >= irq_clear_cycle[index] && e.first < cycle) may_set = 1;
      if (sure_set) break;
    end
    if (sure_set) return 1;
    if (may_set) return -1;
    return 0;
  endfunction

  // Drop events that no later check can see
  function void prune(int cycle);
    int oldest;
    oldest = snapshot_zero ? clear_cycle : snapshot_clear;
    while (events.size() > 0 && events[0].last < oldest - 2 * WINDOW) void'(events.pop_front());
  endfunction
endclass
