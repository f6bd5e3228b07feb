// Receiver register unit testbench

module tb_crx_regs;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int COUNTERS = 7;
  localparam int TAPS = 36;
  localparam int IRQ_BITS = 5;

  // Minimum amounts of checking for a pass
  localparam int MIN_READS = 3000;
  localparam int MIN_WRITES = 2000;
  localparam int MIN_COMMITS = 150;
  localparam int MIN_ERRORS = 400;
  localparam int MIN_TAP_LOADS = 5;

  // Word addresses and reset values as the register chapter gives them
  localparam bit [9:0] W_ID = 10'h000;
  localparam bit [9:0] W_CTRL = 10'h001;
  localparam bit [9:0] W_CMD = 10'h002;
  localparam bit [9:0] W_INPUT = 10'h003;
  localparam bit [9:0] W_FREQ_INIT = 10'h004;
  localparam bit [9:0] W_FREQ_LOOP = 10'h005;
  localparam bit [9:0] W_PHASE = 10'h006;
  localparam bit [9:0] W_PILOT = 10'h007;
  localparam bit [9:0] W_ACQ_WORDS = 10'h008;
  localparam bit [9:0] W_ACQ_TIMEOUT = 10'h009;
  localparam bit [9:0] W_ADAPT = 10'h00A;
  localparam bit [9:0] W_DEMAP = 10'h00B;
  localparam bit [9:0] W_TAP_INDEX = 10'h00C;
  localparam bit [9:0] W_TAP_DATA = 10'h00D;
  localparam bit [9:0] W_STATUS = 10'h010;
  localparam bit [9:0] W_PILOT_STATUS = 10'h011;
  localparam bit [9:0] W_FREQ = 10'h012;
  localparam bit [9:0] W_NOISE = 10'h013;
  localparam bit [9:0] W_IRQ_STATUS = 10'h014;
  localparam bit [9:0] W_IRQ_MASK = 10'h015;
  localparam bit [9:0] W_CNT_CTRL = 10'h016;
  localparam bit [9:0] W_COUNT = 10'h020;
  localparam bit [9:0] W_TAP_STAGE = 10'h040;

  typedef enum {
    KIND_NONE,
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C,
    KIND_CMD
  } kind_e;

  function automatic kind_e kind_of(bit [9:0] word);
    if (word inside {W_ID, W_TAP_DATA, W_STATUS, W_PILOT_STATUS, W_FREQ, W_NOISE}) return KIND_RO;
    if (word >= W_COUNT && word < W_COUNT + COUNTERS) return KIND_RO;
    if (word inside {W_CTRL, W_INPUT, W_FREQ_INIT, W_FREQ_LOOP, W_PHASE, W_PILOT, W_ACQ_WORDS,
                     W_ACQ_TIMEOUT, W_ADAPT, W_DEMAP, W_TAP_INDEX, W_IRQ_MASK})
      return KIND_RW;
    if (word >= W_TAP_STAGE && word < W_TAP_STAGE + TAPS) return KIND_RW;
    if (word == W_IRQ_STATUS) return KIND_W1C;
    if (word == W_CNT_CTRL) return KIND_WO;
    if (word == W_CMD) return KIND_CMD;
    return KIND_NONE;
  endfunction

  function automatic bit [31:0] reset_value(bit [9:0] word);
    case (word)
      W_INPUT: return {9'd0, 7'd4, 16'd320};
      W_FREQ_LOOP: return {16'd64, 8'd0, 4'd4, 4'd3};
      W_PHASE: return 32'd96;
      W_PILOT: return {16'd0, 4'd4, 2'd0, 2'd2, 8'd32};
      W_ACQ_WORDS: return {16'd1024, 16'd8192};
      W_ACQ_TIMEOUT: return 32'd24576;
      W_ADAPT: return {16'd13517, 5'd0, 3'd3, 4'd7, 4'd8};
      W_DEMAP: return 32'd16;
      W_TAP_STAGE + 4, W_TAP_STAGE + 31: return 32'd1024;
      default: return 32'd0;
    endcase
  endfunction

  function automatic bit [11:0] tap_component(bit [11:0] value);
    return (value == 12'h800) ? 12'h801 : value;
  endfunction

  // Stored value of a write: unused bits dropped, zero counts raised to 1, U_LOG2 and SLOPE_GAIN
  // clamped
  function automatic bit [31:0] written_value(bit [9:0] word, bit [31:0] data);
    bit [1:0] slip;
    bit [3:0] loss;
    bit [3:0] slope;
    bit [2:0] u_log2;
    int freq;
    if (word >= W_TAP_STAGE && word < W_TAP_STAGE + TAPS)
      return {4'd0, tap_component(data[27:16]), 4'd0, tap_component(data[11:0])};
    case (word)
      W_CTRL: return data & 32'h3;
      W_INPUT: return data & 32'h007F_FFFF;
      W_FREQ_INIT: begin
        freq = int'($signed(data[23:0]));
        if (freq > 2097152) freq = 2097152;
        if (freq < -2097152) freq = -2097152;
        return 32'(freq) & 32'h00FF_FFFF;
      end
      W_FREQ_LOOP: begin
        slope = (data[7:4] < 2) ? 4'd2 : data[7:4];
        return {data[31:16], 8'd0, slope, data[3:0]};
      end
      W_PHASE: return data & 32'hFF;
      W_PILOT: begin
        slip = (data[9:8] == 0) ? 2'd1 : data[9:8];
        loss = (data[15:12] == 0) ? 4'd1 : data[15:12];
        return {16'd0, loss, 2'd0, slip, data[7:0]};
      end
      W_ACQ_WORDS: return data;
      W_ACQ_TIMEOUT: return data & 32'hFFFF;
      W_ADAPT: begin
        u_log2 = (data[10:8] > 4) ? 3'd4 : data[10:8];
        return {data[31:16], 5'd0, u_log2, data[7:0]};
      end
      W_DEMAP: return data & 32'hFFF;
      W_TAP_INDEX: return data & 32'h3F;
      W_IRQ_MASK: return data & 32'h1F;
      default: return 32'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test

  logic         clk;
  logic         presetn;
  logic         reg_rst_n;
  logic         crx_rst_n;
  logic         dp_rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         in_valid;
  logic [ 15:0] in_tag;
  logic [  1:0] in_flags;
  logic [  6:0] in_sat_count;
  logic [ 15:0] cfg_los_thresh;
  logic [  6:0] cfg_sat_limit;
  logic [ 23:0] cfg_freq_init;
  logic [  3:0] cfg_freq_gain;
  logic [  3:0] cfg_slope_gain;
  logic [ 15:0] cfg_fd_thresh;
  logic [  7:0] cfg_bps_limit;
  logic [  7:0] cfg_lane_margin;
  logic [  1:0] cfg_slip_confirm;
  logic [  3:0] cfg_loss_limit;
  logic [ 15:0] cfg_cma_words;
  logic [ 15:0] cfg_sync_timeout;
  logic [ 15:0] cfg_acq_timeout;
  logic         cfg_hold_cma;
  logic         cfg_freeze;
  logic         cfg_restart;
  logic [  3:0] cfg_mu_cma;
  logic [  3:0] cfg_mu_dd;
  logic [  2:0] cfg_u_log2;
  logic [ 15:0] cfg_cma_radius;
  logic         cfg_tap_load;
  logic [863:0] cfg_tap_values;
  logic [  7:0] cfg_llr_gain;
  logic [  3:0] cfg_prior;
  logic [  1:0] acq_state;
  logic         acq_locked;
  logic         acq_ev_lock_gain;
  logic         acq_ev_lock_loss;
  logic         pil_ev_valid;
  logic         pil_ev_disagree;
  logic         pil_ev_slip;
  logic [  4:0] pil_lane_x;
  logic [  4:0] pil_lane_y;
  logic [  1:0] pil_rot_x;
  logic [  1:0] pil_rot_y;
  logic         pil_poly_x;
  logic         pil_poly_y;
  logic         pil_swap;
  logic [  1:0] pil_skew;
  logic [ 23:0] nco_freq;
  logic [ 15:0] dem_noise_x;
  logic [ 15:0] dem_noise_y;
  logic         dem_ev_word;
  logic         dem_ev_erased;
  logic [863:0] adapt_taps;

  imt_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_pin_n (presetn),
      .rst_sync_n(reg_rst_n)
  );

  // Synchronize the datapath reset as the top does, so it changes right after a clock edge
  imt_rst_sync u_dp_rst_sync (
      .clk       (clk),
      .rst_pin_n (crx_rst_n),
      .rst_sync_n(dp_rst_n)
  );

  imt_crx_regs dut (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .dp_rst_n        (dp_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .in_valid        (in_valid),
      .in_tag          (in_tag),
      .in_flags        (in_flags),
      .in_sat_count    (in_sat_count),
      .cfg_los_thresh  (cfg_los_thresh),
      .cfg_sat_limit   (cfg_sat_limit),
      .cfg_freq_init   (cfg_freq_init),
      .cfg_freq_gain   (cfg_freq_gain),
      .cfg_slope_gain  (cfg_slope_gain),
      .cfg_fd_thresh   (cfg_fd_thresh),
      .cfg_bps_limit   (cfg_bps_limit),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .cfg_loss_limit  (cfg_loss_limit),
      .cfg_cma_words   (cfg_cma_words),
      .cfg_sync_timeout(cfg_sync_timeout),
      .cfg_acq_timeout (cfg_acq_timeout),
      .cfg_hold_cma    (cfg_hold_cma),
      .cfg_freeze      (cfg_freeze),
      .cfg_restart     (cfg_restart),
      .cfg_mu_cma      (cfg_mu_cma),
      .cfg_mu_dd       (cfg_mu_dd),
      .cfg_u_log2      (cfg_u_log2),
      .cfg_cma_radius  (cfg_cma_radius),
      .cfg_tap_load    (cfg_tap_load),
      .cfg_tap_values  (cfg_tap_values),
      .cfg_llr_gain    (cfg_llr_gain),
      .cfg_prior       (cfg_prior),
      .acq_state       (acq_state),
      .acq_locked      (acq_locked),
      .acq_ev_lock_gain(acq_ev_lock_gain),
      .acq_ev_lock_loss(acq_ev_lock_loss),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .pil_lane_x      (pil_lane_x),
      .pil_lane_y      (pil_lane_y),
      .pil_rot_x       (pil_rot_x),
      .pil_rot_y       (pil_rot_y),
      .pil_poly_x      (pil_poly_x),
      .pil_poly_y      (pil_poly_y),
      .pil_swap        (pil_swap),
      .pil_skew        (pil_skew),
      .nco_freq        (nco_freq),
      .dem_noise_x     (dem_noise_x),
      .dem_noise_y     (dem_noise_y),
      .dem_ev_word     (dem_ev_word),
      .dem_ev_erased   (dem_ev_erased),
      .adapt_taps      (adapt_taps)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cycle-accurate reference model

  bit [31:0] m_reg        [bit [9:0]];
  bit [31:0] m_cfg        [bit [9:0]];
  bit [ 1:0] m_cmd_pend;
  bit [ 1:0] m_cmd_cfg;
  bit        m_started;
  bit [IRQ_BITS-1:0] m_irq_status;
  bit        m_irq;
  bit [31:0] m_cnt        [COUNTERS];
  bit [31:0] m_snap       [COUNTERS];
  bit        pin_d1;
  bit        pin_d2;
  bit        checking;
  int        cyc;
  int        errors;
  int        reads;
  int        writes;
  int        slave_errors;
  int        commits;
  int        tap_loads;
  int        cfg_checks;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, msg);
  endfunction

  // presetn: the pending copy, commands, interrupt and counters, never the committed copy
  function automatic void model_reset();
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) == KIND_RW) m_reg[w[9:0]] = reset_value(w[9:0]);
    end
    m_cmd_pend = '0;
    m_irq_status = '0;
    m_irq = 1'b0;
    foreach (m_cnt[n]) begin
      m_cnt[n]  = '0;
      m_snap[n] = '0;
    end
  endfunction

  // crx_rst_n: the committed copy and the commit state
  function automatic void model_datapath_reset();
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) == KIND_RW) m_cfg[w[9:0]] = reset_value(w[9:0]);
    end
    m_cmd_cfg = '0;
    m_started = 1'b0;
  endfunction

  function automatic bit [31:0] model_read(bit [9:0] word);
    bit [5:0] index;
    case (kind_of(word))
      KIND_RW:  return m_reg[word];
      KIND_W1C: return {27'd0, m_irq_status};
      KIND_CMD: return {30'd0, m_cmd_pend};
      KIND_RO: begin
        if (word == W_ID) return 32'h4352_5801;
        if (word == W_STATUS) return {26'd0, pil_skew, pil_swap, acq_locked, acq_state};
        if (word == W_PILOT_STATUS)
          return {10'd0, pil_poly_y, pil_poly_x, pil_rot_y, pil_rot_x, 3'd0, pil_lane_y, 3'd0,
                  pil_lane_x};
        if (word == W_FREQ) return {{8{nco_freq[23]}}, nco_freq};
        if (word == W_NOISE) return {dem_noise_y, dem_noise_x};
        if (word == W_TAP_DATA) begin
          index = m_reg[W_TAP_INDEX][5:0];
          return {4'd0, adapt_taps[index*24+12+:12], 4'd0, adapt_taps[index*24+:12]};
        end
        return m_snap[word-W_COUNT];
      end
      default:  return 32'd0;
    endcase
  endfunction

  function automatic bit [31:0] saturate(bit [31:0] count, bit [31:0] increment);
    bit [32:0] sum;
    sum = count + increment;
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // Compare every committed setting with the model's committed copy
  function automatic void check_outputs();
    bit [863:0] taps;
    cfg_checks++;
    if (cfg_los_thresh !== m_cfg[W_INPUT][15:0] || cfg_sat_limit !== m_cfg[W_INPUT][22:16])
      fail("input settings");
    if (cfg_freq_init !== m_cfg[W_FREQ_INIT][23:0]) fail("cfg_freq_init");
    if (cfg_freq_gain !== m_cfg[W_FREQ_LOOP][3:0] || cfg_slope_gain !== m_cfg[W_FREQ_LOOP][7:4]
        || cfg_fd_thresh !== m_cfg[W_FREQ_LOOP][31:16])
      fail("frequency loop settings");
    if (cfg_bps_limit !== m_cfg[W_PHASE][7:0]) fail("cfg_bps_limit");
    if (cfg_lane_margin !== m_cfg[W_PILOT][7:0] || cfg_slip_confirm !== m_cfg[W_PILOT][9:8]
        || cfg_loss_limit !== m_cfg[W_PILOT][15:12])
      fail($sformatf("pilot settings %h %h %h, expected %h", cfg_lane_margin, cfg_slip_confirm,
                     cfg_loss_limit, m_cfg[W_PILOT]));
    if (cfg_cma_words !== m_cfg[W_ACQ_WORDS][15:0] || cfg_sync_timeout !== m_cfg[W_ACQ_WORDS][31:16]
        || cfg_acq_timeout !== m_cfg[W_ACQ_TIMEOUT][15:0])
      fail("acquisition settings");
    if (cfg_hold_cma !== m_cfg[W_CTRL][0] || cfg_freeze !== m_cfg[W_CTRL][1])
      fail($sformatf("CTRL settings %b %b, expected %h", cfg_hold_cma, cfg_freeze, m_cfg[W_CTRL]));
    if (cfg_restart !== m_cmd_cfg[0] || cfg_tap_load !== m_cmd_cfg[1])
      fail($sformatf("commands %b %b, expected %b", cfg_restart, cfg_tap_load, m_cmd_cfg));
    if (cfg_mu_cma !== m_cfg[W_ADAPT][3:0] || cfg_mu_dd !== m_cfg[W_ADAPT][7:4]
        || cfg_u_log2 !== m_cfg[W_ADAPT][10:8] || cfg_cma_radius !== m_cfg[W_ADAPT][31:16])
      fail("adaptation settings");
    if (cfg_llr_gain !== m_cfg[W_DEMAP][7:0] || cfg_prior !== m_cfg[W_DEMAP][11:8])
      fail("demapper settings");
    for (int i = 0; i < TAPS; i++)
      taps[i*24+:24] = {m_cfg[W_TAP_STAGE+i][27:16], m_cfg[W_TAP_STAGE+i][11:0]};
    if (cfg_tap_values !== taps) fail("cfg_tap_values");
    if (irq !== m_irq) fail($sformatf("irq %b, expected %b", irq, m_irq));
  endfunction

  // Check the cycle that ends at this edge, then step the model to the next
  always @(posedge clk) begin
    bit                 run;
    bit                 access;
    bit                 accepted;
    bit          [ 9:0] word;
    kind_e              kind;
    bit                 error;
    bit [IRQ_BITS-1:0]  set;
    bit [IRQ_BITS-1:0]  clear;
    bit          [31:0] increment   [COUNTERS];
    bit                 snapshot;
    bit                 count_clear;
    bit                 irq_next;
    bit                 follow;
    bit                 commit_word;
    bit          [ 1:0] cmd_write;
    bit [31:0]          pending     [bit [9:0]];
    bit          [ 1:0] cmd_pending;

    // The datapath reset acts at once, so the committed copy is at its reset values in every cycle
    // with dp_rst_n low
    if (!dp_rst_n) model_datapath_reset();

    run = pin_d2;
    access = run && psel && penable;
    word = paddr[11:2];
    kind = kind_of(word);
    error = (kind == KIND_NONE) || (pwrite && kind == KIND_RO)
        || (pwrite && word == W_TAP_INDEX && pwdata[5:0] > 35)
        || (pwrite && kind == KIND_CMD && pwdata[1] && !m_cfg[W_CTRL][1]);
    accepted = access && pwrite && !error;

    if (checking) begin
      check_outputs();
      if (pready !== access) fail($sformatf("pready %b, expected %b", pready, access));
      if (pslverr !== (access && error)) fail($sformatf("pslverr %b at word %h", pslverr, word));
      if (access && !pwrite && !error && prdata !== model_read(word))
        fail($sformatf("read of %h: %h, expected %h", {word, 2'b00}, prdata, model_read(word)));
      if (!(access && !pwrite) && prdata !== '0) fail("prdata outside a read access");
      if (access && !pwrite) reads++;
      if (accepted) writes++;
      if (access && error) slave_errors++;
    end

    // Events of this cycle
    set[0] = acq_ev_lock_gain;
    set[1] = acq_ev_lock_loss;
    set[2] = pil_ev_valid && pil_ev_slip;
    set[3] = in_valid && in_flags[1];
    set[4] = in_valid && in_flags[0];
    increment[0] = dem_ev_word;
    increment[1] = dem_ev_erased;
    increment[2] = pil_ev_valid && pil_ev_slip;
    increment[3] = pil_ev_valid && pil_ev_disagree;
    increment[4] = acq_ev_lock_loss;
    increment[5] = in_valid ? in_sat_count : 0;
    increment[6] = in_valid && in_flags[0];

    // Commit from the pending copy as it was before this cycle's write
    follow = dp_rst_n && !m_started && !in_valid;
    commit_word = m_started && in_valid && in_tag[5:0] == 6'd63;
    pending = m_reg;
    cmd_pending = m_cmd_pend;
    if (follow || commit_word) begin
      m_cfg = pending;
      if (run && commit_word) commits++;
    end

    // Writes
    clear = '0;
    snapshot = 1'b0;
    count_clear = 1'b0;
    cmd_write = '0;
    irq_next = |(m_irq_status & m_reg[W_IRQ_MASK][IRQ_BITS-1:0]);
    if (accepted) begin
      case (kind)
        KIND_RW:  m_reg[word] = written_value(word, pwdata);
        KIND_W1C: clear = pwdata[IRQ_BITS-1:0];
        KIND_CMD: cmd_write = pwdata[1:0];
        KIND_WO: begin
          snapshot = pwdata[0];
          count_clear = pwdata[1];
        end
        default:  ;
      endcase
    end

    // Commands
    m_cmd_pend = (commit_word ? 2'b00 : cmd_pending) | cmd_write;
    if (commit_word) begin
      m_cmd_cfg = {cmd_pending[1] && pending[W_CTRL][1], cmd_pending[0]};
      if (m_cmd_cfg[1] && run) tap_loads++;
    end

    m_irq_status = (m_irq_status & ~clear) | set;
    m_irq = irq_next;
    for (int n = 0; n < COUNTERS; n++) begin
      if (snapshot) m_snap[n] = m_cnt[n];
      m_cnt[n] = count_clear ? increment[n] : saturate(m_cnt[n], increment[n]);
    end
    m_started = dp_rst_n && (m_started || in_valid);

    // The register domain is in reset two cycles after the pin is sampled low, and an edge inside
    // a reset cycle leaves every register at its reset value
    if (!pin_d1 || !pin_d2) model_reset();
    pin_d2 = pin_d1;
    pin_d1 = presetn;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog expired at cycle %0d", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath side: words, events and status

  int  word_rate;
  int  event_rate;
  int  tag;
  bit  traffic;
  bit  [IRQ_BITS-1:0] force_events;

  always @(negedge clk) begin
    if (dp_rst_n !== 1'b1) tag = 0;
    in_valid = 1'b0;
    in_tag = $urandom;
    in_flags = $urandom;
    in_sat_count = $urandom;
    acq_ev_lock_gain = 1'b0;
    acq_ev_lock_loss = 1'b0;
    pil_ev_valid = 1'b0;
    pil_ev_slip = $urandom;
    pil_ev_disagree = $urandom;
    dem_ev_word = 1'b0;
    dem_ev_erased = 1'b0;
    if (traffic && dp_rst_n) begin
      if ($urandom_range(99) < word_rate) begin
        in_valid = 1'b1;
        in_tag = 16'(tag);
        tag = (tag + 1) % 65536;
        in_sat_count = ($urandom_range(3) == 0) ? 7'($urandom_range(84)) : 7'($urandom_range(2));
      end
      acq_ev_lock_gain = ($urandom_range(99) < event_rate);
      acq_ev_lock_loss = ($urandom_range(99) < event_rate);
      pil_ev_valid = ($urandom_range(99) < 50);
      dem_ev_word = ($urandom_range(99) < 50);
      dem_ev_erased = dem_ev_word && ($urandom_range(99) < 30);
      if ($urandom_range(99) < 10) begin
        acq_state = $urandom;
        acq_locked = $urandom;
        {pil_lane_x, pil_lane_y, pil_rot_x, pil_rot_y, pil_poly_x, pil_poly_y} = $urandom;
        {pil_swap, pil_skew} = $urandom;
        nco_freq = $urandom;
        {dem_noise_x, dem_noise_y} = $urandom;
      end
      if ($urandom_range(99) < 5) begin
        for (int i = 0; i < 27; i++) adapt_taps[i*32+:32] = $urandom;
      end
    end
    if (force_events != 0) begin
      acq_ev_lock_gain = force_events[0];
      acq_ev_lock_loss = force_events[1];
      pil_ev_valid = force_events[2];
      pil_ev_slip = force_events[2];
      if (dp_rst_n) begin
        in_valid = force_events[3] || force_events[4];
        if (in_valid) begin
          in_tag = 16'(tag);
          tag = (tag + 1) % 65536;
        end
        in_flags = {force_events[3], force_events[4]};
      end
      force_events = '0;
    end
  end

  // Datapath reset pin low for a number of cycles; words restart at tag 0
  task automatic datapath_reset(int cycles);
    @(negedge clk);
    crx_rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    crx_rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Bus drivers

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] data,
                     output bit [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
  endtask

  task automatic idle();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = $urandom;
    pwdata = $urandom;
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
  endtask

  task automatic write_expect(bit [11:0] addr, bit [31:0] data, bit expect_err);
    bit [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write of %h to %h: pslverr %b, expected %b", data, addr, err, expect_err));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(1'b0, addr, 0, rdata, err);
  endtask

  // Wait until the committed copy has taken everything written so far
  task automatic wait_commit();
    int seen;
    seen = commits;
    while (commits < seen + 2) idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  bit [31:0] rdata;
  bit        err;

  task automatic read_all();
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) != KIND_NONE) read({w[9:0], 2'b00}, rdata);
    end
  endtask

  task automatic test_reset_values();
    $display("tb_crx_regs: cycle %0d: reset values", cyc);
    read_all();
    read(12'h000, rdata);
    if (rdata != 32'h4352_5801) fail("ID value");
    read(12'h01C, rdata);
    if (rdata != 32'h0000_4220) fail($sformatf("PILOT reset value %h", rdata));
    read(12'h028, rdata);
    if (rdata != 32'h34CD_0378) fail($sformatf("ADAPT reset value %h", rdata));
    idle();
  endtask

  task automatic test_map();
    $display("tb_crx_regs: cycle %0d: every address, masks and stored-as rules", cyc);
    for (int w = 0; w < 1024; w++) begin
      case (kind_of(w[9:0]))
        KIND_NONE: begin
          apb(1'b1, {w[9:0], 2'($urandom)}, $urandom, rdata, err);
          if (!err) fail($sformatf("write to unmapped word %h accepted", w));
          apb(1'b0, {w[9:0], 2'($urandom)}, 0, rdata, err);
          if (!err || rdata != 0) fail($sformatf("read of unmapped word %h", w));
        end
        KIND_RO: begin
          apb(1'b1, {w[9:0], 2'b00}, 32'hFFFF_FFFF, rdata, err);
          if (!err) fail($sformatf("write to read-only word %h accepted", w));
        end
        KIND_RW: begin
          if (w[9:0] != W_TAP_INDEX) write({w[9:0], 2'b00}, 32'hFFFF_FFFF);
          read({w[9:0], 2'b00}, rdata);
          write({w[9:0], 2'($urandom)}, $urandom & ((w[9:0] == W_TAP_INDEX) ? 32'h1F : 32'hFFFF_FFFF));
          read({w[9:0], 2'($urandom)}, rdata);
        end
        default: ;
      endcase
    end
    write(12'h01C, 32'h0000_0000);
    read(12'h01C, rdata);
    if (rdata != 32'h0000_1100) fail($sformatf("zero SLIP_CONFIRM and LOSS_LIMIT stored as %h", rdata));
    write(12'h028, 32'h0000_0700);
    read(12'h028, rdata);
    if (rdata != 32'h0000_0400) fail($sformatf("U_LOG2 of 7 stored as %h", rdata));
    write(12'h010, 32'h0020_0001);
    read(12'h010, rdata);
    if (rdata != 32'h0020_0000) fail($sformatf("FREQ_INIT above the limit stored as %h", rdata));
    write(12'h010, 32'h00DF_FFFF);
    read(12'h010, rdata);
    if (rdata != 32'h00E0_0000) fail($sformatf("FREQ_INIT below the limit stored as %h", rdata));
    write(12'h010, 32'h001F_FFFF);
    read(12'h010, rdata);
    if (rdata != 32'h001F_FFFF) fail($sformatf("FREQ_INIT inside the limit stored as %h", rdata));
    for (int gain = 0; gain < 16; gain++) begin
      write(12'h014, 32'h0040_0003 | (gain << 4));
      read(12'h014, rdata);
      if (rdata != (32'h0040_0003 | ((gain < 2 ? 2 : gain) << 4)))
        fail($sformatf("SLOPE_GAIN of %0d stored as %h", gain, rdata));
    end
    write(12'h100, 32'h0800_0800);
    read(12'h100, rdata);
    if (rdata != 32'h0801_0801) fail($sformatf("tap -2048 stored as %h", rdata));
    write_expect(12'h030, 32'd36, 1'b1);
    write_expect(12'h030, 32'd63, 1'b1);
    write_expect(12'h030, 32'd35, 1'b0);
    read(12'h058, rdata);
    if (rdata != 0) fail("CNT_CTRL reads nonzero");
    idle();
  endtask

  // Random traffic on every register with words and events running
  task automatic test_random(int transfers);
    bit [9:0] word;
    $display("tb_crx_regs: cycle %0d: %0d random transfers in traffic", cyc, transfers);
    for (int i = 0; i < transfers; i++) begin
      case ($urandom_range(9))
        0: word = 10'($urandom_range(1023));
        1, 2: word = W_TAP_STAGE + 10'($urandom_range(TAPS - 1));
        3: word = W_COUNT + 10'($urandom_range(COUNTERS - 1));
        default: word = 10'($urandom_range(W_CNT_CTRL));
      endcase
      apb($urandom_range(1), {word, 2'($urandom)},
          (word == W_TAP_INDEX) ? 32'($urandom_range(40)) : $urandom, rdata, err);
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) idle();
    end
    idle();
  endtask

  // Tap load only while frozen, then read the applied taps back through TAP_INDEX
  task automatic test_taps();
    $display("tb_crx_regs: cycle %0d: tap load and readback", cyc);
    write(12'h004, 32'h0);
    wait_commit();
    write_expect(12'h008, 32'h2, 1'b1);
    write_expect(12'h008, 32'h3, 1'b1);
    read(12'h008, rdata);
    if (rdata != 0) fail("refused TAP_LOAD left a pending command");
    write(12'h004, 32'h2);
    write_expect(12'h008, 32'h2, 1'b1);
    wait_commit();
    for (int n = 0; n < 3; n++) begin
      for (int i = 0; i < TAPS; i++) write(12'h100 + 4 * i, $urandom);
      write_expect(12'h008, 32'h2, 1'b0);
      read(12'h008, rdata);
      if (rdata != 2) fail("TAP_LOAD not pending");
      wait_commit();
    end

    // A load discarded by a commit of FREEZE = 0
    write_expect(12'h008, 32'h3, 1'b0);
    write(12'h004, 32'h0);
    wait_commit();
    for (int i = 0; i < TAPS; i++) begin
      write(12'h030, i);
      read(12'h034, rdata);
    end
    write(12'h004, 32'h2);
    wait_commit();
    write_expect(12'h008, 32'h2, 1'b0);
    wait_commit();
    write(12'h004, 32'h0);
    idle();
  endtask

  task automatic test_irq();
    $display("tb_crx_regs: cycle %0d: sticky bits, clear and event in one cycle, irq mask", cyc);
    traffic = 1'b0;
    repeat (3) idle();
    write(12'h054, 32'h0);
    write(12'h050, 32'h1F);
    for (int i = 0; i < IRQ_BITS; i++) begin
      write(12'h054, 32'h1 << i);
      repeat (3) idle();
      if (irq) fail($sformatf("irq before event %0d", i));
      force_events = 5'h1 << i;
      repeat (3) idle();
      if (!irq) fail($sformatf("irq missing for bit %0d", i));
      fork
        write(12'h050, 32'h1F);
        begin
          @(negedge clk);
          @(posedge clk);
          force_events = 5'h1 << i;
        end
      join
      read(12'h050, rdata);
      if (rdata != (32'h1 << i)) fail($sformatf("event lost against its clear: %h", rdata));
      write(12'h050, 32'h1F);
      repeat (2) idle();
      if (irq) fail("irq after clear");
    end
    traffic = 1'b1;
    idle();
  endtask

  task automatic test_counters();
    $display("tb_crx_regs: cycle %0d: counters, snapshot and clear with events", cyc);
    repeat (300) idle();
    write(12'h058, 32'h1);
    for (int n = 0; n < COUNTERS; n++) read(12'h080 + 4 * n, rdata);
    repeat (50) idle();
    write(12'h058, 32'h3);
    for (int n = 0; n < COUNTERS; n++) read(12'h080 + 4 * n, rdata);
    write(12'h058, 32'h2);
    repeat (20) idle();
    write(12'h058, 32'h1);
    idle();
  endtask

  // Preload the counters near the top from the testbench, into the design and the model
  task automatic test_saturation();
    $display("tb_crx_regs: cycle %0d: counter saturation", cyc);
    @(negedge clk);
    dut.g_count[0].cnt_q = 32'hFFFF_FFF0;
    dut.g_count[1].cnt_q = 32'hFFFF_FFF0;
    dut.g_count[2].cnt_q = 32'hFFFF_FFF0;
    dut.g_count[3].cnt_q = 32'hFFFF_FFF0;
    dut.g_count[4].cnt_q = 32'hFFFF_FFF0;
    dut.g_count[5].cnt_q = 32'hFFFF_FF00;
    dut.g_count[6].cnt_q = 32'hFFFF_FFF0;
    m_cnt[0] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[0].inc_q));
    m_cnt[1] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[1].inc_q));
    m_cnt[2] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[2].inc_q));
    m_cnt[3] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[3].inc_q));
    m_cnt[4] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[4].inc_q));
    m_cnt[5] = saturate(32'hFFFF_FF00, 32'(dut.g_count[5].inc_q));
    m_cnt[6] = saturate(32'hFFFF_FFF0, 32'(dut.g_count[6].inc_q));
    event_rate = 50;
    word_rate = 90;
    repeat (200) idle();
    write(12'h058, 32'h1);
    for (int n = 0; n < COUNTERS; n++) begin
      read(12'h080 + 4 * n, rdata);
      if (rdata != 32'hFFFF_FFFF) fail($sformatf("counter %0d not saturated: %h", n, rdata));
    end
    write(12'h058, 32'h3);
    event_rate = 5;
    word_rate = 60;
    idle();
  endtask

  // Register reset and datapath reset alone in mid-traffic, each followed by an access in the
  // first cycle after it
  task automatic test_resets();
    int edges;
    $display("tb_crx_regs: cycle %0d: presetn in traffic", cyc);
    fork
      begin
        repeat (3) @(negedge clk);
        presetn = 1'b0;
        repeat (6) @(negedge clk);
        presetn = 1'b1;
      end
      begin
        for (int i = 0; i < 10; i++) write(12'h100 + 4 * i, $urandom);
        idle();
      end
    join
    repeat (2) idle();
    @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h00C;
    pwdata = 32'h0012_3456;
    presetn = 1'b1;
    edges = 0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      edges++;
    end while (!pready);
    if (edges != 2) fail($sformatf("first access completed at edge %0d after release", edges));
    read(12'h00C, rdata);
    if (rdata != 32'h0012_3456) fail("write in the first cycle after reset lost");
    idle();

    $display("tb_crx_regs: cycle %0d: crx_rst_n in traffic", cyc);
    write(12'h02C, 32'h0000_0A21);
    write(12'h004, 32'h0000_0002);
    fork
      datapath_reset(5);
      begin
        write(12'h008, 32'h1);
        write(12'h02C, 32'h0000_0B22);
        idle();
      end
    join
    write(12'h014, 32'h0077_0012);
    read(12'h014, rdata);
    wait_commit();
    read(12'h008, rdata);

    // A datapath reset of one cycle, with an access phase in its first running cycle
    idle();
    crx_rst_n = 1'b0;
    idle();
    crx_rst_n = 1'b1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h010;
    pwdata = 32'h0000_1234;
    @(negedge clk);
    if (dp_rst_n !== 1'b1) fail("datapath not running in the access phase after its reset");
    penable = 1'b1;
    @(posedge clk);
    idle();
    write(12'h004, 32'h0);
    wait_commit();

    // Writes in the cycle before word 0 and in its cycle wait for the first word commit
    for (int offset = 0; offset < 3; offset++) begin
      traffic = 1'b0;
      datapath_reset(3);
      repeat (3) idle();
      fork
        begin
          write(12'h02C, $urandom);
          idle();
        end
        begin
          @(negedge clk);
          @(negedge clk);
          repeat (offset) @(negedge clk);
          @(posedge clk);
          force_events = 5'b01000;
        end
      join
      write(12'h018, $urandom);
      idle();
      traffic = 1'b1;
      wait_commit();
    end
  endtask


  // ---------------------------------------------------------------------------
  // Register reset against the committed copy, checked by the register chapter's commit-word rule

  localparam int CFG_BITS = 1046;
  localparam int RR_TRAIL_WORDS = 70;

  logic [CFG_BITS-1:0] cfg_now;
  assign cfg_now = {
    cfg_los_thresh,
    cfg_sat_limit,
    cfg_freq_init,
    cfg_freq_gain,
    cfg_slope_gain,
    cfg_fd_thresh,
    cfg_bps_limit,
    cfg_lane_margin,
    cfg_slip_confirm,
    cfg_loss_limit,
    cfg_cma_words,
    cfg_sync_timeout,
    cfg_acq_timeout,
    cfg_hold_cma,
    cfg_freeze,
    cfg_mu_cma,
    cfg_mu_dd,
    cfg_u_log2,
    cfg_cma_radius,
    cfg_tap_values,
    cfg_llr_gain,
    cfg_prior
  };

  // Settings in the order of cfg_now, from a register image
  function automatic logic [CFG_BITS-1:0] settings_of(input bit [31:0] image[bit [9:0]]);
    bit [863:0] taps;
    for (int i = 0; i < TAPS; i++)
      taps[i*24+:24] = {image[W_TAP_STAGE+i][27:16], image[W_TAP_STAGE+i][11:0]};
    return {
      image[W_INPUT][15:0],
      image[W_INPUT][22:16],
      image[W_FREQ_INIT][23:0],
      image[W_FREQ_LOOP][3:0],
      image[W_FREQ_LOOP][7:4],
      image[W_FREQ_LOOP][31:16],
      image[W_PHASE][7:0],
      image[W_PILOT][7:0],
      image[W_PILOT][9:8],
      image[W_PILOT][15:12],
      image[W_ACQ_WORDS][15:0],
      image[W_ACQ_WORDS][31:16],
      image[W_ACQ_TIMEOUT][15:0],
      image[W_CTRL][0],
      image[W_CTRL][1],
      image[W_ADAPT][3:0],
      image[W_ADAPT][7:4],
      image[W_ADAPT][10:8],
      image[W_ADAPT][31:16],
      taps,
      image[W_DEMAP][7:0],
      image[W_DEMAP][11:8]
    };
  endfunction

  function automatic logic [CFG_BITS-1:0] reset_settings();
    bit [31:0] image[bit [9:0]];
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(w[9:0]) == KIND_RW) image[w[9:0]] = reset_value(w[9:0]);
    end
    return settings_of(image);
  endfunction

  bit                  rr_on;
  bit                  rr_load;
  int                  rr_edge;
  int                  rr_last_tag;
  int                  rr_tag_k1;
  int                  rr_commit_word;
  bit                  rr_committed;
  bit                  rr_any_commit;
  int                  rr_words_after;
  int                  rr_words_checked;
  int                  rr_cases;
  int                  rr_commit_before_entry;
  int                  rr_commit_at_entry;
  int                  rr_late;
  bit                  saw_tap_load;
  logic [CFG_BITS-1:0] rr_old;
  logic [CFG_BITS-1:0] rr_new;

  // Watch every edge after the pin goes low: old settings until the first tag-63 edge that ends
  // cycle k + 2 or later, the reset values after it, and each word against its commit word
  always @(posedge clk) begin
    bit [15:0] distance;
    if (cfg_tap_load) saw_tap_load = 1'b1;
    if (rr_on) begin
      rr_edge++;
      if (cfg_now !== (rr_committed ? rr_new : rr_old))
        fail($sformatf("register reset: settings at edge %0d are not the %s ones", rr_edge,
                       rr_committed ? "reset" : "committed"));
      if (cfg_tap_load !== (rr_load && !rr_any_commit))
        fail($sformatf("register reset: cfg_tap_load %b at edge %0d", cfg_tap_load, rr_edge));
      if (cfg_restart !== 1'b0) fail("register reset: cfg_restart without a command");
      if (in_valid && dp_rst_n) begin
        if (rr_edge >= 3) begin
          distance = in_tag - 16'(rr_commit_word);
          if (cfg_now !== (distance < 16'h8000 ? rr_new : rr_old))
            fail($sformatf("register reset: word %0d, commit word %0d, wrong settings", in_tag,
                           rr_commit_word));
          if (distance < 16'h8000) rr_words_after++;
        end else if (cfg_now !== rr_old) begin
          fail($sformatf("register reset: word %0d before the reset lost its settings", in_tag));
        end
        rr_words_checked++;
        rr_last_tag = in_tag;
        if (in_tag[5:0] == 6'd63) begin
          rr_any_commit = 1'b1;
          if (rr_edge <= 2) rr_commit_before_entry++;
          if (rr_edge == 3) rr_commit_at_entry++;
          if (rr_edge >= 3) rr_committed = 1'b1;
        end
      end
      if (rr_edge == 2) begin
        rr_tag_k1 = rr_last_tag;
        rr_commit_word = (((rr_tag_k1 + 1) >> 6) + 1) << 6;
        if ((rr_tag_k1 & 63) == 63) rr_late++;
      end
    end else if (in_valid && dp_rst_n) begin
      rr_last_tag = in_tag;
    end
  end

  // Write every setting and staged tap at random, wait until they are committed, and return the
  // register image that both copies then hold
  task automatic settle_settings(bit freeze, output bit [31:0] image[bit [9:0]]);
    bit [31:0] data;
    bit [9:0] words[$];
    words = {W_CTRL, W_INPUT, W_FREQ_INIT, W_FREQ_LOOP, W_PHASE, W_PILOT, W_ACQ_WORDS,
             W_ACQ_TIMEOUT, W_ADAPT, W_DEMAP};
    for (int i = 0; i < TAPS; i++) words.push_back(W_TAP_STAGE + 10'(i));
    image.delete();
    foreach (words[i]) begin
      data = $urandom;
      if (words[i] == W_CTRL) data[1] = freeze;
      write({words[i], 2'b00}, data);
      image[words[i]] = written_value(words[i], data);
    end
    wait_commit();
  endtask

  // Drop presetn at the next negedge with the bus idle for a number of cycles, and watch until
  // the reset values are committed and some words have used them
  task automatic register_reset_pulse(bit [31:0] image[bit [9:0]], bit load, int low_cycles);
    idle();
    rr_old = settings_of(image);
    rr_new = reset_settings();
    rr_load = load;
    rr_edge = 0;
    rr_committed = 1'b0;
    rr_any_commit = 1'b0;
    rr_words_after = 0;
    rr_cases++;
    presetn = 1'b0;
    rr_on = 1'b1;
    repeat (low_cycles) @(negedge clk);
    presetn = 1'b1;
    while (!rr_committed || rr_words_after < RR_TRAIL_WORDS) @(negedge clk);
    rr_on = 1'b0;
    idle();
  endtask

  task automatic test_register_reset();
    bit [31:0] image[bit [9:0]];
    bit [31:0] old_demap;
    int edges;
    $display("tb_crx_regs: cycle %0d: presetn with settings committed, against word gaps", cyc);
    traffic = 1'b1;
    for (int n = 0; n < 24; n++) begin
      word_rate = 20 + $urandom_range(80);
      case (n % 3)
        // At a random cycle
        0: begin
          settle_settings($urandom_range(1), image);
          repeat ($urandom_range(150)) @(negedge clk);
          register_reset_pulse(image, 1'b0, 1 + $urandom_range(7));
        end
        // Gap-free around a tag-63 edge, so the edge falls from 0 to 4 edges after the pin
        1: begin
          settle_settings($urandom_range(1), image);
          word_rate = 100;
          @(posedge clk iff (in_valid && in_tag[5:0] == 6'(59 + (n / 3) % 2)));
          repeat ((n / 6) % 4) @(negedge clk);
          register_reset_pulse(image, 1'b0, 1 + $urandom_range(7));
        end
        // During a committed tap load, with new staging values pending
        default: begin
          settle_settings(1'b1, image);
          write_expect(12'h008, 32'h2, 1'b0);
          do idle(); while (!cfg_tap_load);
          for (int i = 0; i < 4; i++) write(12'h100 + 4 * $urandom_range(TAPS - 1), $urandom);
          idle();
          repeat ($urandom_range(12)) @(negedge clk);
          register_reset_pulse(image, 1'b1, 1 + $urandom_range(7));
        end
      endcase
    end
    word_rate = 60;

    // Access in the first cycle after presetn with no word running, so no commit edge
    $display("tb_crx_regs: cycle %0d: access after presetn sees the pending copy", cyc);
    settle_settings(1'b1, image);
    traffic = 1'b0;
    repeat (4) idle();
    old_demap = image[W_DEMAP];
    rr_old = settings_of(image);
    @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h02C;
    presetn = 1'b1;
    edges = 0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      edges++;
    end while (!pready);
    if (edges != 2) fail($sformatf("first read completed at edge %0d after release", edges));
    if (prdata != 32'd16) fail($sformatf("DEMAP read %h after presetn, expected its reset value", prdata));
    if (cfg_llr_gain !== old_demap[7:0]) fail("committed LLR_GAIN lost without a commit edge");
    if (cfg_now !== rr_old) fail("committed settings changed without a commit edge");
    write_expect(12'h008, 32'h2, 1'b0);
    read(12'h008, rdata);
    if (rdata != 32'h2) fail("TAP_LOAD after presetn not pending");
    saw_tap_load = 1'b0;
    traffic = 1'b1;
    wait_commit();
    if (saw_tap_load) fail("TAP_LOAD committed although the pending FREEZE was 0");
    if (cfg_freeze !== 1'b0 || cfg_now !== reset_settings())
      fail("reset values not committed at the first commit edge");
    $display("tb_crx_regs: %0d register resets, %0d words checked, %0d with a commit just before the reset, %0d at its first cycle, %0d with the tag-63 word by cycle k + 1",
             rr_cases, rr_words_checked, rr_commit_before_entry, rr_commit_at_entry, rr_late);
    if (rr_commit_before_entry == 0 || rr_commit_at_entry == 0)
      fail("no register reset next to a commit edge on both sides");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_crx_regs: seed %0d", seed);

    errors = 0;
    cyc = 0;
    checking = 1'b0;
    traffic = 1'b0;
    rr_on = 1'b0;
    rr_cases = 0;
    rr_words_checked = 0;
    rr_commit_before_entry = 0;
    rr_commit_at_entry = 0;
    rr_late = 0;
    rr_last_tag = -1;
    force_events = '0;
    word_rate = 60;
    event_rate = 5;
    tag = 0;
    presetn = 1'b0;
    crx_rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    acq_state = '0;
    acq_locked = 1'b0;
    {pil_lane_x, pil_lane_y, pil_rot_x, pil_rot_y, pil_poly_x, pil_poly_y} = '0;
    {pil_swap, pil_skew} = '0;
    nco_freq = '0;
    {dem_noise_x, dem_noise_y} = '0;
    adapt_taps = '0;
    model_reset();
    model_datapath_reset();

    repeat (4) @(negedge clk);
    checking = 1'b1;
    presetn  = 1'b1;
    repeat (2) @(negedge clk);

    // Settings written before the first word apply from word 0
    test_reset_values();
    test_map();
    crx_rst_n = 1'b1;
    repeat (5) idle();
    traffic = 1'b1;

    test_random(1500);
    test_taps();
    test_irq();
    test_counters();
    test_saturation();
    test_resets();
    test_register_reset();
    word_rate = 100;
    test_random(2000);
    word_rate = 20;
    test_random(1500);
    word_rate = 70;
    test_random(2000);

    // Register reset at the end, with the datapath running
    @(negedge clk);
    presetn = 1'b0;
    repeat (4) @(negedge clk);
    presetn = 1'b1;
    repeat (2) idle();
    test_reset_values();

    repeat (5) @(negedge clk);
    $display("tb_crx_regs: %0d reads, %0d writes, %0d error responses, %0d commits, %0d tap loads",
             reads, writes, slave_errors, commits, tap_loads);
    $display("tb_crx_regs: %0d cycles with every setting compared", cfg_checks);
    if (reads < MIN_READS) fail($sformatf("only %0d reads", reads));
    if (writes < MIN_WRITES) fail($sformatf("only %0d writes", writes));
    if (commits < MIN_COMMITS) fail($sformatf("only %0d commits", commits));
    if (slave_errors < MIN_ERRORS) fail($sformatf("only %0d error responses", slave_errors));
    if (tap_loads < MIN_TAP_LOADS) fail($sformatf("only %0d tap loads", tap_loads));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
