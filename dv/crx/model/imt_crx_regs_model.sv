// Register unit model

class imt_crx_regs_model;
  // Addresses
  localparam bit [11:0] ADDR_ID = CRX_REG_ID;
  localparam bit [11:0] ADDR_CTRL = CRX_REG_CTRL;
  localparam bit [11:0] ADDR_CMD = CRX_REG_CMD;
  localparam bit [11:0] ADDR_INPUT = CRX_REG_INPUT;
  localparam bit [11:0] ADDR_FREQ_INIT = CRX_REG_FREQ_INIT;
  localparam bit [11:0] ADDR_FREQ_LOOP = CRX_REG_FREQ_LOOP;
  localparam bit [11:0] ADDR_PHASE = CRX_REG_PHASE;
  localparam bit [11:0] ADDR_PILOT = CRX_REG_PILOT;
  localparam bit [11:0] ADDR_ACQ_WORDS = CRX_REG_ACQ_WORDS;
  localparam bit [11:0] ADDR_ACQ_TIMEOUT = CRX_REG_ACQ_TIMEOUT;
  localparam bit [11:0] ADDR_ADAPT = CRX_REG_ADAPT;
  localparam bit [11:0] ADDR_DEMAP = CRX_REG_DEMAP;
  localparam bit [11:0] ADDR_TAP_INDEX = CRX_REG_TAP_INDEX;
  localparam bit [11:0] ADDR_TAP_DATA = CRX_REG_TAP_DATA;
  localparam bit [11:0] ADDR_STATUS = CRX_REG_STATUS;
  localparam bit [11:0] ADDR_PILOT_STATUS = CRX_REG_PILOT_STATUS;
  localparam bit [11:0] ADDR_FREQ = CRX_REG_FREQ;
  localparam bit [11:0] ADDR_NOISE = CRX_REG_NOISE;
  localparam bit [11:0] ADDR_IRQ_STATUS = CRX_REG_IRQ_STATUS;
  localparam bit [11:0] ADDR_IRQ_MASK = CRX_REG_IRQ_MASK;
  localparam bit [11:0] ADDR_CNT_CTRL = CRX_REG_CNT_CTRL;
  localparam bit [11:0] ADDR_COUNT = CRX_REG_CNT_BASE;
  localparam bit [11:0] ADDR_TAP_STAGE = CRX_REG_TAP_STAGE_BASE;
  localparam bit [31:0] ID_VALUE = CRX_ID_VALUE;
  localparam int COUNTERS = CRX_COUNTERS;

  // Counter numbers
  localparam int CNT_WORDS_OUT = 0;
  localparam int CNT_ERASED_WORDS = 1;
  localparam int CNT_SLIPS = 2;
  localparam int CNT_DISAGREE = 3;
  localparam int CNT_LOCK_LOSS = 4;
  localparam int CNT_SAT_SAMPLES = 5;
  localparam int CNT_LOS_WORDS = 6;

  // Interrupt bits
  localparam int IRQ_LOCK_GAIN = 0;
  localparam int IRQ_LOCK_LOSS = 1;
  localparam int IRQ_SLIP = 2;
  localparam int IRQ_SAT = 3;
  localparam int IRQ_LOS = 4;

  crx_cfg_t  pending;
  crx_cfg_t  committed;
  bit        first_word_seen;
  bit        datapath_in_reset;
  int        tap_index;
  bit [4:0]  irq_status;
  bit [4:0]  irq_mask;
  longint    counter[COUNTERS];
  bit [31:0] snapshot[COUNTERS];

  function new();
    defaults(committed);
    reset();
  endfunction

  static function void defaults(ref crx_cfg_t cfg);
    cfg.los_thresh = CRX_LOS_THRESH_DEFAULT;
    cfg.sat_limit = CRX_SAT_LIMIT_DEFAULT;
    cfg.freq_init = $signed(CRX_FREQ_INIT_DEFAULT);
    cfg.freq_gain = CRX_FREQ_GAIN_DEFAULT;
    cfg.slope_gain = CRX_SLOPE_GAIN_DEFAULT;
    cfg.fd_thresh = CRX_FD_THRESH_DEFAULT;
    cfg.bps_limit = CRX_BPS_LIMIT_DEFAULT;
    cfg.lane_margin = CRX_LANE_MARGIN_DEFAULT;
    cfg.slip_confirm = CRX_SLIP_CONFIRM_DEFAULT;
    cfg.loss_limit = CRX_LOSS_LIMIT_DEFAULT;
    cfg.cma_words = CRX_CMA_WORDS_DEFAULT;
    cfg.sync_timeout = CRX_SYNC_TIMEOUT_DEFAULT;
    cfg.acq_timeout = CRX_ACQ_TIMEOUT_DEFAULT;
    cfg.hold_cma = 0;
    cfg.freeze = 0;
    cfg.restart = 0;
    cfg.mu_cma = CRX_MU_CMA_DEFAULT;
    cfg.mu_dd = CRX_MU_DD_DEFAULT;
    cfg.u_log2 = CRX_U_LOG2_DEFAULT;
    cfg.cma_radius = CRX_CMA_RADIUS_DEFAULT;
    cfg.tap_load = 0;
    for (int t = 0; t < CRX_FILTERS * CRX_TAPS; t++) begin
      cfg.tap_i[t] = 0;
      cfg.tap_q[t] = 0;
    end
    cfg.tap_i[CRX_F_XX*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
    cfg.tap_i[CRX_F_YY*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
    cfg.llr_gain = CRX_LLR_GAIN_DEFAULT;
    cfg.prior = CRX_PRIOR_DEFAULT;
  endfunction

  // presetn: the host's side only. The committed copy belongs to the datapath and takes the reset
  // values at its next commit edge, like a write made in the cycle before the reset takes effect.
  function void reset();
    defaults(pending);
    tap_index = 0;
    irq_status = 0;
    irq_mask = 0;
    for (int n = 0; n < COUNTERS; n++) begin
      counter[n] = 0;
      snapshot[n] = 0;
    end
  endfunction

  // crx_rst_n: while the datapath is held in reset the committed copy holds the reset values and no command.
  // A caller that does not report the release with release_datapath() gets the copy of the released
  // datapath at once, which differs only in the cfg_freeze that a TAP_LOAD write meets during the reset.
  function void reset_datapath(bit held);
    first_word_seen = 0;
    datapath_in_reset = held;
    if (held) defaults(committed);
    else follow_pending();
  endfunction

  // End of crx_rst_n: the committed copy follows the pending one until the first word
  function void release_datapath();
    datapath_in_reset = 0;
    if (!first_word_seen) follow_pending();
  endfunction

  // Edges before the first word commit the pending copy
  function bit following();
    return !first_word_seen && !datapath_in_reset;
  endfunction

  // Commands wait for the first tag-63 commit
  function void follow_pending();
    committed = pending;
    committed.restart = 0;
    committed.tap_load = 0;
  endfunction

  // Commit rules at the word on the input bus
  // A first word also ends a datapath reset whose release was not reported
  function void word_seen();
    if (!first_word_seen) begin
      datapath_in_reset = 0;
      follow_pending();
      first_word_seen = 1;
    end
  endfunction

  function void word_done(int tag);
    if ((tag & (CRX_COMMIT_WORDS - 1)) == CRX_COMMIT_WORDS - 1) begin
      committed = pending;
      if (!pending.freeze) committed.tap_load = 0;
      pending.restart = 0;
      pending.tap_load = 0;
    end
  endfunction

  static function int signed_field(bit [31:0] value, int low, int width);
    int field;
    field = (value >> low) & ((1 << width) - 1);
    if (field >= (1 << (width - 1))) field -= 1 << width;
    return field;
  endfunction

  function bit address_known(bit [11:0] addr);
    bit [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    if (word_addr <= ADDR_TAP_DATA) return 1;
    if (word_addr >= ADDR_STATUS && word_addr <= ADDR_CNT_CTRL) return 1;
    if (word_addr >= ADDR_COUNT && word_addr < ADDR_COUNT + 4 * COUNTERS) return 1;
    if (word_addr >= ADDR_TAP_STAGE && word_addr < ADDR_TAP_STAGE + 4 * CRX_FILTERS * CRX_TAPS) return 1;
    return 0;
  endfunction

  function bit read_is_error(bit [11:0] addr);
    return !address_known(addr);
  endfunction

  // Error response of a write with its data
  function bit write_is_error(bit [11:0] addr, bit [31:0] data);
    bit [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    if (!address_known(addr)) return 1;
    case (word_addr)
      ADDR_ID, ADDR_TAP_DATA, ADDR_STATUS, ADDR_PILOT_STATUS, ADDR_FREQ, ADDR_NOISE: return 1;
      ADDR_TAP_INDEX: return data[31:0] > 35;
      ADDR_CMD: return data[1] && !committed.freeze;
      default: return word_addr >= ADDR_COUNT && word_addr < ADDR_COUNT + 4 * COUNTERS;
    endcase
  endfunction

  // Apply one write; counters and interrupt bits take the events of earlier words only
  function void write(bit [11:0] addr, bit [31:0] data);
    bit [11:0] word_addr;
    int index;
    word_addr = {addr[11:2], 2'b00};
    if (write_is_error(addr, data)) return;
    case (word_addr)
      ADDR_CTRL: begin
        pending.hold_cma = data[0];
        pending.freeze = data[1];
      end
      ADDR_CMD: begin
        if (data[0]) pending.restart = 1;
        if (data[1]) pending.tap_load = 1;
      end
      ADDR_INPUT: begin
        pending.los_thresh = data[15:0];
        pending.sat_limit = data[22:16];
      end
      ADDR_FREQ_INIT: pending.freq_init = crx_sat(signed_field(data, 0, 24), CRX_NCO_LIMIT);
      ADDR_FREQ_LOOP: begin
        pending.freq_gain = data[3:0];
        pending.slope_gain = data[7:4] < CRX_SLOPE_GAIN_MIN ? CRX_SLOPE_GAIN_MIN : data[7:4];
        pending.fd_thresh = data[31:16];
      end
      ADDR_PHASE: pending.bps_limit = data[7:0];
      ADDR_PILOT: begin
        pending.lane_margin = data[7:0];
        pending.slip_confirm = data[9:8] == 0 ? 1 : data[9:8];
        pending.loss_limit = data[15:12] == 0 ? 1 : data[15:12];
      end
      ADDR_ACQ_WORDS: begin
        pending.cma_words = data[15:0];
        pending.sync_timeout = data[31:16];
      end
      ADDR_ACQ_TIMEOUT: pending.acq_timeout = data[15:0];
      ADDR_ADAPT: begin
        pending.mu_cma = data[3:0];
        pending.mu_dd = data[7:4];
        pending.u_log2 = data[10:8] > 4 ? 4 : data[10:8];
        pending.cma_radius = data[31:16];
      end
      ADDR_DEMAP: begin
        pending.llr_gain = data[7:0];
        pending.prior = data[11:8];
      end
      ADDR_TAP_INDEX: tap_index = data[5:0];
      ADDR_IRQ_STATUS: irq_status &= ~data[4:0];
      ADDR_IRQ_MASK: irq_mask = data[4:0];
      ADDR_CNT_CTRL: begin
        if (data[0])
          for (int n = 0; n < COUNTERS; n++) snapshot[n] = counter[n] > 64'hffff_ffff ? 32'hffff_ffff : counter[n][31:0];
        if (data[1]) for (int n = 0; n < COUNTERS; n++) counter[n] = 0;
      end
      default: begin
        if (word_addr >= ADDR_TAP_STAGE) begin
          index = (word_addr - ADDR_TAP_STAGE) >> 2;
          pending.tap_i[index] = crx_sat(signed_field(data, 0, 12), CRX_TAP_MAX);
          pending.tap_q[index] = crx_sat(signed_field(data, 16, 12), CRX_TAP_MAX);
        end
      end
    endcase
  endfunction

  static function bit [31:0] tap_word(int value_i, int value_q);
    bit [31:0] data;
    data = 0;
    data[11:0] = value_i[11:0];
    data[27:16] = value_q[11:0];
    return data;
  endfunction

  // Read of a setting, counter snapshot or interrupt register
  function bit [31:0] read(bit [11:0] addr);
    bit [11:0] word_addr;
    bit [31:0] data;
    word_addr = {addr[11:2], 2'b00};
    data = 0;
    case (word_addr)
      ADDR_ID: data = ID_VALUE;
      ADDR_CTRL: data = {30'd0, pending.freeze, pending.hold_cma};
      ADDR_CMD: data = {30'd0, pending.tap_load, pending.restart};
      ADDR_INPUT: data = {9'd0, 7'(pending.sat_limit), 16'(pending.los_thresh)};
      ADDR_FREQ_INIT: data = {8'd0, 24'(pending.freq_init)};
      ADDR_FREQ_LOOP: data = {16'(pending.fd_thresh), 8'd0, 4'(pending.slope_gain), 4'(pending.freq_gain)};
      ADDR_PHASE: data = 32'(pending.bps_limit);
      ADDR_PILOT: data = {16'd0, 4'(pending.loss_limit), 2'd0, 2'(pending.slip_confirm), 8'(pending.lane_margin)};
      ADDR_ACQ_WORDS: data = {16'(pending.sync_timeout), 16'(pending.cma_words)};
      ADDR_ACQ_TIMEOUT: data = 32'(pending.acq_timeout);
      ADDR_ADAPT: data = {16'(pending.cma_radius), 5'd0, 3'(pending.u_log2), 4'(pending.mu_dd), 4'(pending.mu_cma)};
      ADDR_DEMAP: data = {20'd0, 4'(pending.prior), 8'(pending.llr_gain)};
      ADDR_TAP_INDEX: data = 32'(tap_index);
      ADDR_IRQ_STATUS: data = 32'(irq_status);
      ADDR_IRQ_MASK: data = 32'(irq_mask);
      default: begin
        if (word_addr >= ADDR_TAP_STAGE && word_addr < ADDR_TAP_STAGE + 4 * CRX_FILTERS * CRX_TAPS)
          data = tap_word(pending.tap_i[(word_addr-ADDR_TAP_STAGE)>>2], pending.tap_q[(word_addr-ADDR_TAP_STAGE)>>2]);
        else if (word_addr >= ADDR_COUNT && word_addr < ADDR_COUNT + 4 * COUNTERS)
          data = snapshot[(word_addr-ADDR_COUNT)>>2];
      end
    endcase
    return data;
  endfunction

  // Add to a counter; a negative amount takes back events the hardware never saw
  function void count(int n, int amount);
    counter[n] += amount;
    if (counter[n] < 0) counter[n] = 0;
  endfunction

  function bit irq();
    return (irq_status & irq_mask) != 0;
  endfunction
endclass
