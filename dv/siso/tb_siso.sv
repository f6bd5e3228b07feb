// SISO lane testbench

interface imt_siso_if (input logic clk);
  logic          rst_n;
  logic          in_valid;
  logic          in_ctx;
  logic          in_col;
  logic [3:0]    in_group;
  logic [2:0]    in_pass;
  logic [4:0]    in_alpha;
  logic [4:0]    in_beta;
  logic [4:0]    in_clip;
  logic [1023:0] in_r_sign;
  logic [5119:0] in_r_mag;
  logic [1023:0] in_c_sign;
  logic [4095:0] in_c_mag;
  logic          out_valid;
  logic          out_ctx;
  logic          out_col;
  logic [3:0]    out_group;
  logic [2:0]    out_pass;
  logic [1023:0] out_r_sign;
  logic [5119:0] out_r_mag;
  logic [1023:0] out_dec;
  logic [1023:0] out_h;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, in_valid, in_ctx, in_col, in_group, in_pass, in_alpha, in_beta, in_clip;
    input in_r_sign, in_r_mag, in_c_sign, in_c_mag;
    input out_valid, out_ctx, out_col, out_group, out_pass, out_r_sign, out_r_mag, out_dec, out_h;
  endclocking
endinterface

import imt_model_pkg::*;

localparam int LANES = 8;
localparam int LATENCY = 16;

class siso_channel;
  static function real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  static function bit [127:0] random_codeword();
    bit [119:0] message;
    for (int i = 0; i < 120; i += 30) message[i +: 30] = $urandom;
    return imt_code::encode(message);
  endfunction

  // Quantize a noisy BPSK codeword into input LLR codes
  static function void llr_codes(bit [127:0] word, int snr_tenths, output bit [4:0] llr [128]);
    real es_n0;
    real sigma;
    real value;
    int code;
    es_n0 = (14400.0 / 16384.0) * (10.0 ** (snr_tenths / 100.0));
    sigma = $sqrt(1.0 / (2.0 * es_n0));
    for (int j = 0; j < 128; j++) begin
      value = (word[j] ? -1.0 : 1.0) + sigma * gaussian();
      value = 2.0 * value / (sigma * sigma);
      code = (value < 0.0) ? -int'(-value + 0.5) : int'(value + 0.5);
      if (code > 15) code = 15;
      if (code < -16) code = -16;
      llr[j] = code[4:0];
    end
  endfunction
endclass

class siso_item;
  rand bit [2:0]    pass;
  rand bit          ctx;
  rand bit          col;
  rand bit [3:0]    group;
  rand bit [4:0]    alpha;
  rand bit [4:0]    beta;
  rand bit [4:0]    clip;
  rand int unsigned gap;
  rand int          snr_tenths;
  rand bit [4:0]    gain;
  rand int          spread;
  rand bit          erase_burst;

  constraint c_pass { pass inside {[1:6]}; }
  constraint c_alpha { alpha dist {0 := 1, 31 := 1, [1:30] :/ 12}; }
  constraint c_beta { beta dist {0 := 1, 31 := 1, [1:30] :/ 12}; }
  constraint c_clip { clip dist {0 := 1, 31 := 2, [1:30] :/ 12}; }
  constraint c_gap { gap dist {0 := 12, [1:3] :/ 3, [4:24] :/ 1}; }
  constraint c_snr { snr_tenths inside {[0:100]}; }
  constraint c_gain { gain dist {8 := 4, [1:7] :/ 4, [9:16] :/ 4, 0 := 1, 31 := 1}; }
  constraint c_spread { spread inside {[0:16]}; }
  constraint c_erase { erase_burst dist {0 := 7, 1 := 1}; }

  string      label;
  bit [127:0] word [LANES];
  bit [127:0] r_sign [LANES];
  bit [4:0]   r_mag [LANES][128];
  bit [127:0] c_sign [LANES];
  bit [3:0]   c_mag [LANES][128];
  int         error_pos [LANES];
  string      variant [LANES];

  function new();
    label = "random";
    for (int l = 0; l < LANES; l++) error_pos[l] = -1;
  endfunction

  // Pick fields without the solver, which is slow in some simulators
  function void quick_random();
    ctx = $urandom;
    col = $urandom;
    group = $urandom;
    gap = ($urandom_range(3) == 0) ? $urandom_range(4) : 0;
    pass = $urandom_range(6, 1);
    alpha = extreme_or_any();
    beta = extreme_or_any();
    clip = extreme_or_any();
    snr_tenths = $urandom_range(100);
    gain = ($urandom_range(1)) ? 8 : $urandom_range(31);
    spread = $urandom_range(16);
    erase_burst = ($urandom_range(7) == 0);
    post_randomize();
  endfunction

  function bit [4:0] extreme_or_any();
    case ($urandom_range(7))
      0: return 0;
      1: return 31;
      default: return $urandom;
    endcase
  endfunction

  function void post_randomize();
    for (int l = 0; l < LANES; l++) noisy_lane(l);
  endfunction

  // Fill C from the channel and R from C plus a drifting extrinsic
  function void noisy_lane(int l);
    bit [4:0] llr [128];
    int erase_from;
    word[l] = siso_channel::random_codeword();
    siso_channel::llr_codes(word[l], snr_tenths, llr);
    erase_from = erase_burst ? $urandom_range(108) : 200;
    for (int j = 0; j < 128; j++) begin
      bit sign;
      bit [3:0] mag;
      int value;
      imt_code::condition(llr[j], gain, j >= erase_from && j < erase_from + 20, sign, mag);
      c_sign[l][j] = sign;
      c_mag[l][j] = mag;
      value = (sign ? -int'(mag) : int'(mag))
              + (word[l][j] ? -spread : spread) + int'(4.0 * siso_channel::gaussian());
      if (value > 31) value = 31;
      if (value < -31) value = -31;
      r_sign[l][j] = (value == 0) ? sign : (value < 0);
      r_mag[l][j] = (value < 0) ? -value : value;
    end
  endfunction

  // Set R and C to the same line of signs and magnitudes
  function void set_both(int l, bit [127:0] signs, int mags [128]);
    for (int j = 0; j < 128; j++) begin
      r_sign[l][j] = signs[j];
      c_sign[l][j] = signs[j];
      r_mag[l][j] = mags[j];
      c_mag[l][j] = (mags[j] > 15) ? 15 : mags[j];
    end
  endfunction

  function bit [127:0] hard(int l);
    return (pass == 1) ? c_sign[l] : r_sign[l];
  endfunction
endclass

class siso_generator;
  mailbox #(siso_item) to_driver;
  siso_item            sent [$];
  int                  random_items;
  int                  count;

  function new(mailbox #(siso_item) to_driver, int random_items);
    this.to_driver = to_driver;
    this.random_items = random_items;
  endfunction

  function siso_item directed(string label);
    siso_item item;
    item = new();
    item.quick_random();
    item.label = label;
    return item;
  endfunction

  task send(siso_item item);
    sent.push_back(item);
    count++;
    to_driver.put(item);
  endtask

  // Flip one position of a clean codeword, equal or random magnitudes
  task single_errors();
    for (int variant = 0; variant < 2; variant++)
      for (int base = 0; base < 128; base += LANES) begin
        siso_item item;
        item = directed(variant == 0 ? "single error, equal magnitudes" : "single error, random magnitudes");
        for (int l = 0; l < LANES; l++) begin
          int mags [128];
          int level;
          level = $urandom_range(15);
          item.word[l] = siso_channel::random_codeword();
          for (int j = 0; j < 128; j++) mags[j] = (variant == 0) ? level : $urandom_range(31, 4);
          if (variant == 1) mags[base+l] = $urandom_range(12);
          item.set_both(l, item.word[l] ^ (128'd1 << (base + l)), mags);
          item.error_pos[l] = base + l;
          item.variant[l] = (variant == 0) ? "equal" : "random";
        end
        send(item);
      end
  endtask

  task double_errors(int items);
    for (int i = 0; i < items; i++) begin
      siso_item item;
      item = directed("double error");
      for (int l = 0; l < LANES; l++) begin
        int mags [128];
        int first;
        int second;
        int level;
        first = $urandom_range(127);
        second = (first + 1 + $urandom_range(126)) % 128;
        level = $urandom_range(15);
        for (int j = 0; j < 128; j++) mags[j] = (l % 2) ? level : $urandom_range(31);
        item.word[l] = siso_channel::random_codeword();
        item.set_both(l, item.word[l] ^ (128'd1 << first) ^ (128'd1 << second), mags);
      end
      send(item);
    end
  endtask

  // Tie the least reliable positions, sometimes more than four of them
  task tied_reliabilities(int items);
    for (int i = 0; i < items; i++) begin
      siso_item item;
      item = directed("tied reliabilities");
      for (int l = 0; l < LANES; l++) begin
        int mags [128];
        bit [127:0] signs;
        int ties;
        int low;
        ties = (l == 0) ? 128 : $urandom_range(12, 2);
        low = $urandom_range(10);
        item.word[l] = siso_channel::random_codeword();
        signs = item.word[l];
        for (int j = 0; j < 128; j++) mags[j] = $urandom_range(31, low + 1);
        for (int k = 0; k < ties; k++) begin
          int j;
          j = (l == 1) ? k : $urandom_range(127);
          mags[j] = low;
          if ($urandom_range(2) == 0) signs[j] = ~signs[j];
        end
        item.set_both(l, signs, mags);
      end
      send(item);
    end
  endtask

  task flat_magnitudes(int items, int r_level, int c_level, string label);
    for (int i = 0; i < items; i++) begin
      siso_item item;
      item = directed(label);
      for (int l = 0; l < LANES; l++) begin
        bit [127:0] signs;
        item.word[l] = siso_channel::random_codeword();
        signs = item.word[l];
        if (l >= 4) for (int e = 0; e < l - 3; e++) signs[$urandom_range(127)] ^= 1'b1;
        if (l == 7) for (int k = 0; k < 4; k++) signs[k*32 +: 32] = $urandom;
        item.r_sign[l] = signs;
        item.c_sign[l] = ($urandom_range(1)) ? signs : ~signs;
        for (int j = 0; j < 128; j++) begin
          item.r_mag[l][j] = r_level;
          item.c_mag[l][j] = c_level;
        end
      end
      send(item);
    end
  endtask

  // Condition the code -16 everywhere or at random positions
  task most_negative(int items);
    for (int i = 0; i < items; i++) begin
      siso_item item;
      item = directed("most negative input code");
      if (i % 3 == 0) item.gain = 8;
      if (i % 2 == 0) item.pass = 1;
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < 128; j++) begin
          bit sign;
          bit [3:0] mag;
          if (l < 4 || $urandom_range(1)) begin
            imt_code::condition(5'b10000, item.gain, 1'b0, sign, mag);
            item.c_sign[l][j] = sign;
            item.c_mag[l][j] = mag;
          end
        end
      end
      send(item);
    end
  endtask

  task parameter_extremes();
    int values [2];
    values[0] = 0;
    values[1] = 31;
    for (int combo = 0; combo < 8; combo++)
      for (int pass = 1; pass <= 6; pass++) begin
        siso_item item;
        item = directed("alpha, beta and clip extremes");
        item.pass = pass;
        item.alpha = values[combo[0]];
        item.beta = values[combo[1]];
        item.clip = values[combo[2]];
        send(item);
      end
  endtask

  task random_items_run();
    for (int i = 0; i < random_items; i++) begin
      siso_item item;
      item = new();
      if (!item.randomize()) $fatal(1, "randomize failed");
      send(item);
    end
  endtask

  task run();
    single_errors();
    $display("generator: single errors queued, %0d items", count);
    double_errors(8);
    tied_reliabilities(8);
    flat_magnitudes(4, 0, 0, "all-zero reliabilities");
    flat_magnitudes(4, 31, 15, "largest magnitudes");
    most_negative(6);
    parameter_extremes();
    $display("generator: directed cases queued, %0d items", count);
    random_items_run();
    $display("generator: random items queued, %0d items", count);
  endtask
endclass

class siso_driver;
  virtual imt_siso_if  vif;
  mailbox #(siso_item) from_generator;
  int                  reset_after;
  int                  driven;
  bit                  done;

  function new(virtual imt_siso_if vif, mailbox #(siso_item) from_generator, int reset_after);
    this.vif = vif;
    this.from_generator = from_generator;
    this.reset_after = reset_after;
  endfunction

  // Drive junk with valid low, or with valid high while in reset
  task idle(bit valid);
    @(negedge vif.clk);
    vif.in_valid <= valid;
    vif.in_ctx <= $urandom;
    vif.in_col <= $urandom;
    vif.in_group <= $urandom;
    vif.in_pass <= $urandom;
    vif.in_alpha <= $urandom;
    vif.in_beta <= $urandom;
    vif.in_clip <= $urandom;
    vif.in_r_sign[31:0] <= $urandom;
    vif.in_c_mag[31:0] <= $urandom;
  endtask

  // Hold reset with valid high, then drive an item in the first cycle after it
  task reset(int cycles);
    @(negedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (cycles) idle(1'b1);
  endtask

  // Build each bus in a local word and drive it whole, because Verilator drops
  // non-blocking writes to a variable bit select inside a long loop of a timed task.
  task drive(siso_item item);
    logic [1023:0] r_sign;
    logic [5119:0] r_mag;
    logic [1023:0] c_sign;
    logic [4095:0] c_mag;
    for (int l = 0; l < LANES; l++) begin
      r_sign[l*128 +: 128] = item.r_sign[l];
      c_sign[l*128 +: 128] = item.c_sign[l];
      for (int j = 0; j < 128; j++) begin
        r_mag[(l*128+j)*5 +: 5] = item.r_mag[l][j];
        c_mag[(l*128+j)*4 +: 4] = item.c_mag[l][j];
      end
    end

    @(negedge vif.clk);
    vif.rst_n <= 1'b1;
    vif.in_valid <= 1'b1;
    vif.in_ctx <= item.ctx;
    vif.in_col <= item.col;
    vif.in_group <= item.group;
    vif.in_pass <= item.pass;
    vif.in_alpha <= item.alpha;
    vif.in_beta <= item.beta;
    vif.in_clip <= item.clip;
    vif.in_r_sign <= r_sign;
    vif.in_r_mag <= r_mag;
    vif.in_c_sign <= c_sign;
    vif.in_c_mag <= c_mag;
  endtask

  task run(int total);
    siso_item item;
    for (int i = 0; i < total; i++) begin
      from_generator.get(item);
      if (i == reset_after) begin
        $display("driver: reset in mid-traffic after %0d items", i);
        reset(3);
      end else begin
        repeat (item.gap) idle(1'b0);
      end
      drive(item);
      driven++;
    end
    idle(1'b0);
    done = 1;
  endtask
endclass

class siso_beat;
  int            cycle;
  logic          ctx;
  logic          col;
  logic [3:0]    group;
  logic [2:0]    pass;
  logic [4:0]    alpha;
  logic [4:0]    beta;
  logic [4:0]    clip;
  logic [1023:0] r_sign;
  logic [5119:0] r_mag;
  logic [1023:0] c_sign;
  logic [4095:0] c_mag;
  logic [1023:0] dec;
  logic [1023:0] h;
endclass

class siso_expected;
  int         due;
  siso_item   item;
  bit         ctx;
  bit         col;
  bit [3:0]   group;
  bit [2:0]   pass;
  bit [127:0] next_sign [LANES];
  bit [4:0]   next_mag [LANES][128];
  bit [127:0] dec [LANES];
  bit [127:0] h [LANES];
endclass

class siso_scoreboard;
  siso_item      items [$];
  siso_expected  pending [$];
  imt_lane_model lane;
  int            checked;
  int            errors;
  int            reported;
  int            dump_file;
  int            progress_step;
  int            hits [string];

  function new(int dump_file);
    lane = new();
    foreach (cover_names[i]) hits[cover_names[i]] = 0;
    this.dump_file = dump_file;
    progress_step = 200;
  endfunction

  function void fail(string message);
    errors++;
    if (reported < 20) begin
      reported++;
      $error("%s", message);
    end
  endfunction

  static string cover_names [] = '{"decision other than pattern 0", "correction at position 127",
    "position 127 among the least reliable", "tie across the fourth least reliable", "more than 8 candidates",
    "position without competitor", "W zero", "rounding at one half", "X clipped", "R saturated",
    "Z zero with C negative", "erased position"};

  // Count the lane conditions that the stimulus reached
  function void sample_cover(siso_item item);
    int count;
    if (lane.decision != 0) hits["decision other than pattern 0"]++;
    if (lane.correction[lane.decision] == 127) hits["correction at position 127"]++;
    for (int k = 0; k < 4; k++) if (lane.least[k] == 127) hits["position 127 among the least reliable"]++;
    count = 0;
    for (int j = 0; j < 128; j++) if (lane.rel[j] == lane.rel[lane.least[3]]) count++;
    for (int k = 0; k < 4; k++) if (lane.rel[lane.least[k]] == lane.rel[lane.least[3]]) count--;
    if (count > 0) hits["tie across the fourth least reliable"]++;
    count = 0;
    for (int t = 0; t < 16; t++) if (lane.valid[t]) count++;
    if (count > 8) hits["more than 8 candidates"]++;
    if (item.pass == 6) return;
    for (int j = 0; j < 128; j++) begin
      int product;
      product = ((lane.w[j] < 0) ? -lane.w[j] : lane.w[j]) * item.alpha;
      if (!lane.has_competitor[j] && item.beta != 0) hits["position without competitor"]++;
      if (lane.w[j] == 0) hits["W zero"]++;
      if (product % 16 == 8) hits["rounding at one half"]++;
      if (lane.a[j] != lane.x[j]) hits["X clipped"]++;
      if (lane.z[j] > 31 || lane.z[j] < -31) hits["R saturated"]++;
      if (lane.z[j] == 0 && lane.c_sign[j]) hits["Z zero with C negative"]++;
      if (lane.c_mag[j] == 0) hits["erased position"]++;
    end
  endfunction

  function bit report_cover();
    bit all_hit;
    all_hit = 1;
    foreach (cover_names[i]) begin
      $display("cover: %s: %0d", cover_names[i], hits[cover_names[i]]);
      if (hits[cover_names[i]] == 0) all_hit = 0;
    end
    return all_hit;
  endfunction

  function void reset_seen(int cycle);
    if (pending.size() != 0)
      $display("scoreboard: reset at cycle %0d drops %0d items in flight", cycle, pending.size());
    pending.delete();
  endfunction

  function void load_lane(siso_item item, int l);
    lane.pass = item.pass;
    lane.alpha = item.alpha;
    lane.beta = item.beta;
    lane.clip = item.clip;
    lane.r_sign = item.r_sign[l];
    lane.c_sign = item.c_sign[l];
    lane.r_mag = item.r_mag[l];
    lane.c_mag = item.c_mag[l];
  endfunction

  // Compare the sampled input with the item and predict its output
  function void input_seen(siso_beat beat);
    siso_item item;
    siso_expected expected;
    bit same;
    if (items.size() == 0) begin
      fail($sformatf("input at cycle %0d with no item driven", beat.cycle));
      return;
    end
    item = items.pop_front();
    same = beat.ctx === item.ctx && beat.col === item.col && beat.group === item.group
           && beat.pass === item.pass && beat.alpha === item.alpha && beat.beta === item.beta
           && beat.clip === item.clip;
    for (int l = 0; l < LANES; l++) begin
      if (beat.r_sign[l*128 +: 128] !== item.r_sign[l] || beat.c_sign[l*128 +: 128] !== item.c_sign[l])
        same = 0;
      for (int j = 0; j < 128; j++)
        if (beat.r_mag[(l*128+j)*5 +: 5] !== item.r_mag[l][j] || beat.c_mag[(l*128+j)*4 +: 4] !== item.c_mag[l][j])
          same = 0;
    end
    if (!same) fail($sformatf("input at cycle %0d differs from the driven item (%s)", beat.cycle, item.label));
    expected = new();
    expected.due = beat.cycle + LATENCY;
    expected.item = item;
    expected.ctx = item.ctx;
    expected.col = item.col;
    expected.group = item.group;
    expected.pass = item.pass;
    for (int l = 0; l < LANES; l++) begin
      load_lane(item, l);
      lane.decode();
      sample_cover(item);
      expected.next_sign[l] = lane.next_sign;
      expected.next_mag[l] = lane.next_mag;
      expected.dec[l] = lane.dec;
      expected.h[l] = lane.h;
    end
    pending.push_back(expected);
  endfunction

  // Flag every expectation that passed its cycle without an output
  function void tick(int cycle);
    while (pending.size() != 0 && pending[0].due < cycle) begin
      fail($sformatf("no output at cycle %0d for %s, pass %0d, group %0d",
                     pending[0].due, pending[0].item.label, pending[0].pass, pending[0].group));
      void'(pending.pop_front());
    end
  endfunction

  function string lane_case(siso_item item, int l);
    string text;
    text = $sformatf("pass %0d alpha %0d beta %0d clip %0d lane %0d r_sign %h c_sign %h r_mag",
                     item.pass, item.alpha, item.beta, item.clip, l, item.r_sign[l], item.c_sign[l]);
    for (int j = 127; j >= 0; j--) text = {text, $sformatf(" %0d", item.r_mag[l][j])};
    text = {text, " c_mag"};
    for (int j = 127; j >= 0; j--) text = {text, $sformatf(" %0d", item.c_mag[l][j])};
    return text;
  endfunction

  function void compare_lane(siso_expected expected, siso_beat beat, int l);
    siso_item item;
    int pass;
    int wrong;
    item = expected.item;
    pass = expected.pass;
    wrong = 0;
    for (int j = 0; j < 128; j++) begin
      int bit_index;
      string where;
      bit_index = l*128 + j;
      where = $sformatf("cycle %0d %s pass %0d lane %0d position %0d", beat.cycle, item.label, pass, l, j);
      if (beat.dec[bit_index] !== expected.dec[l][j]) begin
        fail($sformatf("%s: dec expected %0d seen %b", where, expected.dec[l][j], beat.dec[bit_index]));
        wrong++;
      end
      if (pass >= 3 && pass <= 5 && beat.h[bit_index] !== expected.h[l][j]) begin
        fail($sformatf("%s: h expected %0d seen %b", where, expected.h[l][j], beat.h[bit_index]));
        wrong++;
      end
      if (pass <= 5 && (beat.r_sign[bit_index] !== expected.next_sign[l][j]
                        || beat.r_mag[bit_index*5 +: 5] !== expected.next_mag[l][j])) begin
        fail($sformatf("%s: next R expected %s%0d seen %s%0d", where,
                       expected.next_sign[l][j] ? "-" : "+", expected.next_mag[l][j],
                       beat.r_sign[bit_index] ? "-" : "+", beat.r_mag[bit_index*5 +: 5]));
        wrong++;
      end
    end
    if (wrong != 0 && reported <= 20) $display("scoreboard: failing lane input: %s", lane_case(item, l));
  endfunction

  function void output_seen(siso_beat beat);
    siso_expected expected;
    tick(beat.cycle);
    if (pending.size() == 0 || pending[0].due != beat.cycle) begin
      fail($sformatf("output at cycle %0d matches no input %0d cycles earlier", beat.cycle, LATENCY));
      return;
    end
    expected = pending.pop_front();
    if (beat.ctx !== expected.ctx || beat.col !== expected.col || beat.group !== expected.group
        || beat.pass !== expected.pass)
      fail($sformatf("cycle %0d: tags expected ctx %0d col %0d group %0d pass %0d seen %b %b %0d %0d",
                     beat.cycle, expected.ctx, expected.col, expected.group, expected.pass,
                     beat.ctx, beat.col, beat.group, beat.pass));
    for (int l = 0; l < LANES; l++) compare_lane(expected, beat, l);
    dump_single(expected.item, beat.dec);
    checked++;
    if (checked % progress_step == 0) $display("scoreboard: %0d items checked, %0d errors", checked, errors);
  endfunction

  // Write one line per single-error lane, bit j of each hex number is position j
  function void dump_single(siso_item item, logic [1023:0] dec);
    if (dump_file == 0) return;
    for (int l = 0; l < LANES; l++)
      if (item.error_pos[l] >= 0)
        $fdisplay(dump_file, "%s %0d %h %h", item.variant[l], item.error_pos[l], item.hard(l), dec[l*128 +: 128]);
  endfunction
endclass

class siso_monitor;
  virtual imt_siso_if vif;
  siso_scoreboard     scoreboard;
  int                 cycle;

  function new(virtual imt_siso_if vif, siso_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  task run();
    forever begin
      @(vif.mon_cb);
      cycle++;
      if (vif.mon_cb.rst_n !== 1'b1) begin
        scoreboard.reset_seen(cycle);
        if (vif.mon_cb.out_valid !== 1'b0) scoreboard.fail($sformatf("out_valid not low in reset at cycle %0d", cycle));
        continue;
      end
      if (vif.mon_cb.in_valid === 1'b1) scoreboard.input_seen(input_beat());
      if (vif.mon_cb.out_valid === 1'b1) scoreboard.output_seen(output_beat());
      else if (vif.mon_cb.out_valid !== 1'b0) scoreboard.fail($sformatf("out_valid unknown at cycle %0d", cycle));
      scoreboard.tick(cycle);
    end
  endtask

  function siso_beat input_beat();
    siso_beat beat;
    beat = new();
    beat.cycle = cycle;
    beat.ctx = vif.mon_cb.in_ctx;
    beat.col = vif.mon_cb.in_col;
    beat.group = vif.mon_cb.in_group;
    beat.pass = vif.mon_cb.in_pass;
    beat.alpha = vif.mon_cb.in_alpha;
    beat.beta = vif.mon_cb.in_beta;
    beat.clip = vif.mon_cb.in_clip;
    beat.r_sign = vif.mon_cb.in_r_sign;
    beat.r_mag = vif.mon_cb.in_r_mag;
    beat.c_sign = vif.mon_cb.in_c_sign;
    beat.c_mag = vif.mon_cb.in_c_mag;
    return beat;
  endfunction

  function siso_beat output_beat();
    siso_beat beat;
    beat = new();
    beat.cycle = cycle;
    beat.ctx = vif.mon_cb.out_ctx;
    beat.col = vif.mon_cb.out_col;
    beat.group = vif.mon_cb.out_group;
    beat.pass = vif.mon_cb.out_pass;
    beat.r_sign = vif.mon_cb.out_r_sign;
    beat.r_mag = vif.mon_cb.out_r_mag;
    beat.dec = vif.mon_cb.out_dec;
    beat.h = vif.mon_cb.out_h;
    return beat;
  endfunction
endclass

class model_selftest;
  imt_lane_model lane;
  imt_lane_model mirror;
  int            errors;
  int            lanes;
  int            dump_file;

  function new(int dump_file);
    lane = new();
    mirror = new();
    this.dump_file = dump_file;
  endfunction

  function void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("model self-test: %s", message);
    end
  endfunction

  // Check the code tables, the encoder and the conditioning
  function void code_checks();
    bit seen [128];
    bit [127:0] rows [128];
    bit [14399:0] info;
    bit sign_pos;
    bit sign_neg;
    bit [3:0] mag_pos;
    bit [3:0] mag_neg;
    check(imt_code::h(0) == 68 && imt_code::h(119) == 9 && imt_code::h(120) == 64 && imt_code::h(126) == 1,
          "syndrome column examples");
    for (int j = 0; j < 127; j++) begin
      check(imt_code::h(j) != 0 && !seen[imt_code::h(j)], $sformatf("column %0d not distinct", j));
      seen[imt_code::h(j)] = 1;
    end
    check(imt_code::syndrome({128{1'b1}}) == 0, "all-ones word is not a codeword");
    for (int i = 0; i < 200; i++) check(imt_code::syndrome(siso_channel::random_codeword()) == 0, "encoder");
    for (int i = 0; i < 14400; i += 30) info[i +: 30] = $urandom;
    imt_code::encode_block(info, rows);
    for (int i = 0; i < 128; i++) begin
      bit [127:0] column;
      for (int r = 0; r < 128; r++) column[r] = rows[r][i];
      check(imt_code::syndrome(rows[i]) == 0 && imt_code::syndrome(column) == 0, "product encoder");
    end
    for (int gain = 0; gain < 32; gain++) begin
      imt_code::condition(5'b10000, gain, 1'b0, sign_neg, mag_neg);
      imt_code::condition(5'd15, gain, 1'b0, sign_pos, mag_pos);
      check(sign_neg && !sign_pos && mag_neg == mag_pos, "code -16 conditions like -15");
      for (int value = 1; value <= 15; value++) begin
        imt_code::condition(value, gain, 1'b0, sign_pos, mag_pos);
        imt_code::condition(-value, gain, 1'b0, sign_neg, mag_neg);
        check(mag_pos == mag_neg && sign_neg && !sign_pos, "conditioning is not symmetric");
      end
      imt_code::condition(5'b11011, gain, 1'b1, sign_neg, mag_neg);
      check(sign_neg && mag_neg == 0, "erased value keeps its sign");
    end
    imt_code::condition(5'b10000, 8, 1'b0, sign_neg, mag_neg);
    check(mag_neg == 15, "code -16 at unity gain");
    check(imt_code::scale_beta(31, 31) == 31 && imt_code::scale_beta(16, 16) == 16
          && imt_code::scale_beta(1, 8) == 1 && imt_code::scale_beta(1, 7) == 0, "beta scaling");
  endfunction

  function void load(imt_lane_model target, siso_item item, int l, bit [127:0] flip);
    target.pass = item.pass;
    target.alpha = item.alpha;
    target.beta = item.beta;
    target.clip = item.clip;
    target.r_sign = item.r_sign[l] ^ flip;
    target.c_sign = item.c_sign[l] ^ flip;
    target.r_mag = item.r_mag[l];
    target.c_mag = item.c_mag[l];
  endfunction

  function void lane_checks(siso_item item, int l);
    int valid_count;
    bit [127:0] flip;
    string where;
    where = $sformatf("%s lane %0d pass %0d", item.label, l, item.pass);
    load(lane, item, l, 0);
    lane.decode();
    lanes++;

    // Check the decision and the metrics
    check(imt_code::syndrome(lane.dec) == 0, {where, ": decision is not a codeword"});
    valid_count = 0;
    for (int t = 0; t < 16; t++) if (lane.valid[t]) begin
      valid_count++;
      check(lane.metric[lane.decision] < lane.metric[t] || (lane.metric[lane.decision] == lane.metric[t] && lane.decision <= t),
            {where, ": decision is not the least metric"});
      check(imt_code::syndrome(lane.y ^ lane.differs[t]) == 0, {where, ": candidate is not a codeword"});
    end
    check(valid_count >= 8, {where, ": fewer than 8 candidates"});

    // Check the reduced competitor search against a full one
    for (int j = 0; j < 128; j++) begin
      int full;
      full = lane.competitor_at(j);
      check(full == lane.competitor[j] && lane.has_competitor[j] == (full >= 0),
            $sformatf("%s: competitor at %0d", where, j));
      check(lane.w[j] <= 186 && lane.w[j] >= -186, {where, ": W out of range"});
      check(lane.x[j] <= int'(item.clip) && lane.x[j] >= -int'(item.clip), {where, ": X exceeds the clip bound"});
      check(lane.z[j] <= 46 && lane.z[j] >= -46, {where, ": Z out of range"});
    end

    // Check decoding of known words
    if (item.error_pos[l] >= 0)
      check(lane.dec == item.word[l], $sformatf("%s: single error at %0d not corrected", where, item.error_pos[l]));
    if (item.label == "clean codeword")
      check(lane.dec == item.word[l], {where, ": clean codeword not kept"});

    // Check that flipping by a codeword flips every output
    flip = (l == 0) ? {128{1'b1}} : siso_channel::random_codeword();
    load(mirror, item, l, flip);
    mirror.decode();
    check(mirror.dec == (lane.dec ^ flip), {where, ": decision not symmetric"});
    if (item.pass <= 5) begin
      check(mirror.next_sign == (lane.next_sign ^ flip) && mirror.next_mag == lane.next_mag,
            {where, ": next R not symmetric"});
    end

    if (dump_file != 0 && item.error_pos[l] >= 0)
      $fdisplay(dump_file, "%s %0d %h %h", item.variant[l], item.error_pos[l], item.hard(l), lane.dec);
  endfunction

  // Decode one noisy product-code block and check the block result
  function void block_check();
    imt_block_model block;
    imt_block_result result;
    bit [127:0] rows [128];
    bit [14399:0] info;
    bit [4:0] llr [16384];
    bit erase [16384];
    int alpha [5];
    int beta [5];
    int flips;
    int passes;
    block = new();
    for (int i = 0; i < 14400; i += 30) info[i +: 30] = $urandom;
    imt_code::encode_block(info, rows);
    flips = 0;
    for (int i = 0; i < 16384; i++) begin
      bit b;
      b = rows[i/128][i%128];
      llr[i] = b ? -5'sd9 : 5'sd9;
      erase[i] = 0;
      if ($urandom_range(99) == 0) begin
        llr[i] = b ? 5'sd2 : -5'sd2;
        flips++;
      end
    end
    block.load(llr, erase, 8);
    for (int m = 0; m < 5; m++) begin
      alpha[m] = 8;
      beta[m] = imt_code::scale_beta(10, 16);
    end
    passes = block.decode(1'b1, alpha, beta, 12);
    result = block.result(info[63:0], passes);
    $display("model self-test: block with %0d flipped bits, %0d passes, corrected %0d, syndromes zero %0d",
             flips, passes, result.corrected, result.syndromes_zero);
    check(result.syndromes_zero && result.align_match, "block not decoded");
    check(result.corrected == flips, "corrected-bit count");
    check(result.payload == info[14399:64], "payload");
    check(block.mean() == ((16384 - flips) * 9 + flips * 2) >> 14, "block mean");
  endfunction
endclass

module tb_siso;
  logic clk = 0;
  always #5 clk = ~clk;

  imt_siso_if bus (clk);

  imt_siso dut (
    .clk           (clk),
    .rst_n         (bus.rst_n),
    .siso_in_valid (bus.in_valid),
    .siso_in_ctx   (bus.in_ctx),
    .siso_in_col   (bus.in_col),
    .siso_in_group (bus.in_group),
    .siso_in_pass  (bus.in_pass),
    .siso_in_alpha (bus.in_alpha),
    .siso_in_beta  (bus.in_beta),
    .siso_in_clip  (bus.in_clip),
    .siso_in_r_sign(bus.in_r_sign),
    .siso_in_r_mag (bus.in_r_mag),
    .siso_in_c_sign(bus.in_c_sign),
    .siso_in_c_mag (bus.in_c_mag),
    .siso_out_valid(bus.out_valid),
    .siso_out_ctx  (bus.out_ctx),
    .siso_out_col  (bus.out_col),
    .siso_out_group(bus.out_group),
    .siso_out_pass (bus.out_pass),
    .siso_out_r_sign(bus.out_r_sign),
    .siso_out_r_mag(bus.out_r_mag),
    .siso_out_dec  (bus.out_dec),
    .siso_out_h    (bus.out_h)
  );

  mailbox #(siso_item) to_driver;
  siso_generator generator;
  siso_driver driver;
  siso_monitor monitor;
  siso_scoreboard scoreboard;
  int seed;
  int random_items;
  int dump_file;
  int limit;
  string dump_path;

  // End a failing run with $fatal because some simulators exit 0 after $error
  task finish(bit passed);
    if (dump_file != 0) $fclose(dump_file);
    if (passed) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_siso failed");
    end
  endtask

  task run_selftest();
    model_selftest selftest;
    siso_item item;
    selftest = new(dump_file);
    selftest.code_checks();
    $display("model self-test: code checks done, %0d errors", selftest.errors);
    selftest.block_check();
    for (int i = 0; i < generator.count; i++) begin
      to_driver.get(item);
      for (int l = 0; l < LANES; l++) selftest.lane_checks(item, l);
      if (i % 100 == 99) $display("model self-test: %0d items, %0d errors", i + 1, selftest.errors);
    end
    clean_codewords(selftest);
    $display("model self-test: %0d lanes checked, %0d errors", selftest.lanes, selftest.errors);
    finish(selftest.errors == 0);
  endtask

  task clean_codewords(model_selftest selftest);
    for (int i = 0; i < 40; i++) begin
      siso_item item;
      item = new();
      item.quick_random();
      item.snr_tenths = 100;
      item.gain = 8;
      item.erase_burst = 0;
      item.post_randomize();
      item.label = "clean codeword";
      for (int l = 0; l < LANES; l++) selftest.lane_checks(item, l);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("items=%d", random_items)) random_items = 1500;
    dump_file = 0;
    if ($value$plusargs("dump_single=%s", dump_path)) begin
      dump_file = $fopen(dump_path, "w");
      if (dump_file == 0) $fatal(1, "cannot open %s", dump_path);
    end
    to_driver = new();
    generator = new(to_driver, random_items);
    $display("tb_siso: seed %0d, %0d random items", seed, random_items);
    generator.run();

    if ($test$plusargs("model_selftest")) run_selftest();

    // Assert reset after time 0 so that its edge is never lost in a start-up race
    bus.rst_n = 1'b1;
    bus.in_valid = 1'b0;
    #1 bus.rst_n = 1'b0;
    scoreboard = new(dump_file);
    scoreboard.items = generator.sent;
    driver = new(bus, to_driver, generator.count - random_items / 2);
    monitor = new(bus, scoreboard);
    fork
      monitor.run();
    join_none
    repeat (4) @(negedge clk);
    bus.rst_n <= 1'b1;
    limit = 30 * generator.count + 1000;
    fork
      driver.run(generator.count);
      begin
        repeat (limit) @(posedge clk);
        $error("watchdog: %0d cycles without finishing", limit);
        finish(1'b0);
      end
    join_any
    repeat (LATENCY + 4) @(posedge clk);
    if (scoreboard.pending.size() != 0) scoreboard.fail($sformatf("%0d items never came out", scoreboard.pending.size()));
    $display("tb_siso: %0d items driven in %0d cycles, %0d checked, %0d errors",
             driver.driven, monitor.cycle, scoreboard.checked, scoreboard.errors);
    if (!scoreboard.report_cover()) scoreboard.fail("a cover point was never reached");
    finish(scoreboard.errors == 0 && scoreboard.checked > 0);
  end
endmodule
