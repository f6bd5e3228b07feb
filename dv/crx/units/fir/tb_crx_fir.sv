// Input unit and equalizer testbench

module tb_crx_fir;
  `include "imt_crx_params.vh"

  localparam int IN_LATENCY = 3;
  localparam int FIR_LATENCY = 5;
  localparam int ADC_FULL = 128;
  localparam int HALF = 1 << (CRX_FIR_SHIFT - 1);
  localparam int SCALE = 1 << CRX_FIR_SHIFT;
  localparam int COMMIT = CRX_COMMIT_WORDS;
  localparam longint WATCHDOG = 2_000_000;

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic [   CRX_POWER_W-1:0] cfg_los_thresh;
  logic [ CRX_SAT_CNT_W-1:0] cfg_sat_limit;
  logic                      crx_in_valid;
  logic [    CRX_WORD_W-1:0] crx_in_x;
  logic [    CRX_WORD_W-1:0] crx_in_y;
  logic                      in_valid;
  logic [     CRX_TAG_W-1:0] in_tag;
  logic [     CRX_EXT_W-1:0] in_x_ext;
  logic [     CRX_EXT_W-1:0] in_y_ext;
  logic [   CRX_WFLAG_W-1:0] in_flags;
  logic [ CRX_SAT_CNT_W-1:0] in_sat_count;
  logic [CRX_GRAD_BUS_W-1:0] in_grad_samples;
  logic [ CRX_TAP_BUS_W-1:0] taps;
  logic                      fir_valid;
  logic [     CRX_TAG_W-1:0] fir_tag;
  logic [ CRX_SYM_BUS_W-1:0] fir_x;
  logic [ CRX_SYM_BUS_W-1:0] fir_y;
  logic [   CRX_WFLAG_W-1:0] fir_flags;

  imt_crx_in u_in (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_los_thresh (cfg_los_thresh),
    .cfg_sat_limit  (cfg_sat_limit),
    .crx_in_valid   (crx_in_valid),
    .crx_in_x       (crx_in_x),
    .crx_in_y       (crx_in_y),
    .in_valid       (in_valid),
    .in_tag         (in_tag),
    .in_x_ext       (in_x_ext),
    .in_y_ext       (in_y_ext),
    .in_flags       (in_flags),
    .in_sat_count   (in_sat_count),
    .in_grad_samples(in_grad_samples)
  );

  imt_crx_fir u_fir (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .in_x_ext (in_x_ext),
    .in_y_ext (in_y_ext),
    .in_flags (in_flags),
    .taps     (taps),
    .fir_valid(fir_valid),
    .fir_tag  (fir_tag),
    .fir_x    (fir_x),
    .fir_y    (fir_y),
    .fir_flags(fir_flags)
  );

  always #1 clk = ~clk;

  // Expected word at the input unit's output
  typedef struct {
    longint                      due;
    longint                      index;
    logic [     CRX_EXT_W-1:0]   x_ext;
    logic [     CRX_EXT_W-1:0]   y_ext;
    int                          sat_count;
    int                          power;
  } in_expect_t;

  // Expected word at the equalizer's output
  typedef struct {
    longint                      due;
    longint                      index;
    logic [   CRX_WFLAG_W-1:0]   flags;
    logic [ CRX_SYM_BUS_W-1:0]   x;
    logic [ CRX_SYM_BUS_W-1:0]   y;
  } fir_expect_t;

  typedef struct {
    int sat_limit;
    int los_thresh;
  } settings_t;

  in_expect_t  in_queue [$];
  fir_expect_t fir_queue [$];
  settings_t   committed [$];

  longint cycle = 0;
  int     errors = 0;
  int     min_words = 3000;
  int     words_target;
  longint words_in_checked = 0;
  longint words_fir_checked = 0;

  // Model state
  longint                model_index;
  logic [CRX_HIST*CRX_SAMPLE_W-1:0] model_hist_x;
  logic [CRX_HIST*CRX_SAMPLE_W-1:0] model_hist_y;

  // Settings as the registers commit them
  logic [   CRX_POWER_W-1:0] pending_los;
  logic [ CRX_SAT_CNT_W-1:0] pending_sat;
  bit                        first_seen;

  // Stimulus controls
  int sample_mode;
  int tap_mode;
  int gap_pct;
  int tap_change_pct;
  int setting_change_pct;
  int level_gain;
  int const_level;
  int phase_count = 0;
  bit hold_reset;
  int reset_cycles_left;
  bit valid_at_release;
  bit edge_accepted = 1'b0;
  bit reset_at_edge = 1'b0;
  bit edge_reset_request = 1'b0;
  bit edge_release_request = 1'b0;
  bit first_word_due = 1'b0;

  // Coverage of the cases the test must reach
  int cov_raw_min = 0;
  int cov_raw_neg_max = 0;
  int cov_raw_pos_max = 0;
  int cov_sat_flag [2] = '{0, 0};
  int cov_los_flag [2] = '{0, 0};
  int cov_sat_all = 0;
  int cov_out_pos_sat = 0;
  int cov_out_neg_sat = 0;
  int cov_out_inside = 0;
  int cov_out_edge = 0;
  int cov_tie_pos = 0;
  int cov_tie_neg = 0;
  int cov_tap_pos_max = 0;
  int cov_tap_neg_max = 0;
  int cov_resets_busy = 0;
  int cov_first_after_reset = 0;
  int cov_back_to_back = 0;
  int cov_gaps = 0;
  int cov_setting_change = 0;
  int cov_tap_change = 0;
  int cov_history_nonzero = 0;
  int cov_sat_at_limit = 0;
  int cov_tag_wrap = 0;
  int cov_resets_at_edge = 0;
  bit require_wrap = 1'b0;
  int cov_los_at_thresh = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endfunction

  // Clip one component as the input unit does
  function automatic int clip(logic [CRX_ADC_W-1:0] raw);
    int value = $signed(raw);
    return value < -CRX_ADC_MAX ? -CRX_ADC_MAX : value;
  endfunction

  function automatic int component(logic [CRX_EXT_W-1:0] ext, int sample, bit quad);
    return $signed(ext[sample*CRX_SAMPLE_W+quad*CRX_ADC_W+:CRX_ADC_W]);
  endfunction

  function automatic int tap_part(logic [CRX_TAP_BUS_W-1:0] bus, int filter, int k, bit quad);
    return $signed(bus[(CRX_TAPS*filter+k)*CRX_CTAP_W+quad*CRX_TAP_W+:CRX_TAP_W]);
  endfunction

  // Round half away from zero, then saturate symmetrically
  function automatic int scale_symbol(longint sum);
    longint rounded;
    if (sum >= 0) rounded = (sum + HALF) / SCALE;
    else rounded = -((HALF - sum) / SCALE);
    if (sum % HALF == 0 && (sum / HALF) % 2 != 0) begin
      if (sum > 0) cov_tie_pos++;
      else cov_tie_neg++;
    end
    if (rounded > CRX_SYM_MAX) begin
      cov_out_pos_sat++;
      return CRX_SYM_MAX;
    end
    if (rounded < -CRX_SYM_MAX) begin
      cov_out_neg_sat++;
      return -CRX_SYM_MAX;
    end
    if (rounded == CRX_SYM_MAX || rounded == -CRX_SYM_MAX) cov_out_edge++;
    cov_out_inside++;
    return int'(rounded);
  endfunction

  // Filter one word with the taps of its cycle
  function automatic void filter_word(logic [CRX_EXT_W-1:0] ex, logic [CRX_EXT_W-1:0] ey,
                                      logic [CRX_TAP_BUS_W-1:0] h,
                                      output logic [CRX_SYM_BUS_W-1:0] out_x,
                                      output logic [CRX_SYM_BUS_W-1:0] out_y);
    for (int pol = 0; pol < 2; pol++) begin
      int from_x = pol == 0 ? CRX_F_XX : CRX_F_YX;
      int from_y = pol == 0 ? CRX_F_XY : CRX_F_YY;
      for (int j = 0; j < CRX_SYMS; j++) begin
        longint sum_re = 0;
        longint sum_im = 0;
        int re;
        int im;
        for (int k = 0; k < CRX_TAPS; k++) begin
          int n = 2 * j + CRX_HIST - k;
          longint a = component(ex, n, 0);
          longint b = component(ex, n, 1);
          longint c = tap_part(h, from_x, k, 0);
          longint d = tap_part(h, from_x, k, 1);
          sum_re += c * a - d * b;
          sum_im += c * b + d * a;
          a = component(ey, n, 0);
          b = component(ey, n, 1);
          c = tap_part(h, from_y, k, 0);
          d = tap_part(h, from_y, k, 1);
          sum_re += c * a - d * b;
          sum_im += c * b + d * a;
        end
        re = scale_symbol(sum_re);
        im = scale_symbol(sum_im);
        if (pol == 0) out_x[j*CRX_CSYM_W+:CRX_CSYM_W] = {CRX_SYM_W'(im), CRX_SYM_W'(re)};
        else out_y[j*CRX_CSYM_W+:CRX_CSYM_W] = {CRX_SYM_W'(im), CRX_SYM_W'(re)};
      end
    end
  endfunction

  // Model of the input unit for one accepted word
  function automatic void accept_word(logic [CRX_WORD_W-1:0] raw_x, logic [CRX_WORD_W-1:0] raw_y);
    in_expect_t e;
    longint power_sum = 0;
    int count = 0;
    logic [CRX_WORD_W-1:0] clip_x;
    logic [CRX_WORD_W-1:0] clip_y;
    for (int pol = 0; pol < 2; pol++) begin
      for (int s = 0; s < CRX_SAMPLES; s++) begin
        logic [CRX_SAMPLE_W-1:0] raw = pol == 0 ? raw_x[s*CRX_SAMPLE_W+:CRX_SAMPLE_W] :
                                                  raw_y[s*CRX_SAMPLE_W+:CRX_SAMPLE_W];
        int i = clip(raw[CRX_ADC_W-1:0]);
        int q = clip(raw[CRX_SAMPLE_W-1:CRX_ADC_W]);
        if (raw[CRX_ADC_W-1:0] == 8'h80 || raw[CRX_SAMPLE_W-1:CRX_ADC_W] == 8'h80) cov_raw_min++;
        if (raw[CRX_ADC_W-1:0] == 8'h81 || raw[CRX_SAMPLE_W-1:CRX_ADC_W] == 8'h81) cov_raw_neg_max++;
        if (raw[CRX_ADC_W-1:0] == 8'h7F || raw[CRX_SAMPLE_W-1:CRX_ADC_W] == 8'h7F) cov_raw_pos_max++;
        if (i == CRX_ADC_MAX || i == -CRX_ADC_MAX || q == CRX_ADC_MAX || q == -CRX_ADC_MAX) count++;
        power_sum += i * i + q * q;
        if (pol == 0) clip_x[s*CRX_SAMPLE_W+:CRX_SAMPLE_W] = {CRX_ADC_W'(q), CRX_ADC_W'(i)};
        else clip_y[s*CRX_SAMPLE_W+:CRX_SAMPLE_W] = {CRX_ADC_W'(q), CRX_ADC_W'(i)};
      end
    end
    if (count == 2 * CRX_SAMPLES) cov_sat_all++;
    if (model_hist_x != '0 || model_hist_y != '0) cov_history_nonzero++;
    e.due = cycle + IN_LATENCY;
    e.index = model_index;
    e.x_ext = {clip_x, model_hist_x};
    e.y_ext = {clip_y, model_hist_y};
    e.sat_count = count;
    e.power = int'(power_sum >> 6);
    in_queue.push_back(e);
    model_hist_x = clip_x[CRX_WORD_W-1-:CRX_HIST*CRX_SAMPLE_W];
    model_hist_y = clip_y[CRX_WORD_W-1-:CRX_HIST*CRX_SAMPLE_W];
    model_index++;
  endfunction

  // Drop everything in flight and start over as the datapath reset does
  function automatic void model_reset();
    in_queue.delete();
    fir_queue.delete();
    committed.delete();
    model_index = 0;
    model_hist_x = '0;
    model_hist_y = '0;
    first_seen = 1'b0;
  endfunction

  // Check the input unit's word against the model and predict the filter output
  function automatic void check_in_word();
    in_expect_t  e;
    fir_expect_t f;
    settings_t   s;
    logic [CRX_WFLAG_W-1:0] flags;
    if (in_queue.size() == 0) begin
      fail("in_valid without an accepted word");
      return;
    end
    e = in_queue.pop_front();
    if (e.due != cycle) fail($sformatf("word %0d on the input bus at cycle %0d, expected %0d", e.index, cycle, e.due));
    if (in_tag !== CRX_TAG_W'(e.index)) fail($sformatf("word %0d: in_tag %0d", e.index, in_tag));
    if (e.index > 0 && in_tag == 0) cov_tag_wrap++;
    if (in_x_ext !== e.x_ext) fail($sformatf("word %0d: in_x_ext differs", e.index));
    if (in_y_ext !== e.y_ext) fail($sformatf("word %0d: in_y_ext differs", e.index));
    if (in_sat_count !== CRX_SAT_CNT_W'(e.sat_count))
      fail($sformatf("word %0d: in_sat_count %0d, expected %0d", e.index, in_sat_count, e.sat_count));
    if (u_in.in_power_q !== CRX_POWER_W'(e.power))
      fail($sformatf("word %0d: power %0d, expected %0d", e.index, u_in.in_power_q, e.power));

    // Flags from the settings of the word's commit interval
    if (e.index / COMMIT >= committed.size()) begin
      fail($sformatf("word %0d: no settings committed for it", e.index));
      return;
    end
    s = committed[e.index/COMMIT];
    flags[CRX_WFLAG_SAT] = e.sat_count > s.sat_limit;
    flags[CRX_WFLAG_LOS] = e.power < s.los_thresh;
    if (in_flags !== flags) fail($sformatf("word %0d: in_flags %b, expected %b", e.index, in_flags, flags));
    cov_sat_flag[flags[CRX_WFLAG_SAT]]++;
    if (e.sat_count == s.sat_limit) cov_sat_at_limit++;
    if (e.power == s.los_thresh) cov_los_at_thresh++;
    cov_los_flag[flags[CRX_WFLAG_LOS]]++;

    // Gradient samples of the four lanes
    for (int g = 0; g < CRX_GRAD_LANES; g++) begin
      int lane = g == 0 ? CRX_GRAD_LANE_0 : g == 1 ? CRX_GRAD_LANE_1 : g == 2 ? CRX_GRAD_LANE_2 : CRX_GRAD_LANE_3;
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < CRX_TAPS; k++) begin
          int n = 2 * lane + CRX_HIST - k;
          logic [CRX_SAMPLE_W-1:0] want = p == 0 ? e.x_ext[n*CRX_SAMPLE_W+:CRX_SAMPLE_W] :
                                                   e.y_ext[n*CRX_SAMPLE_W+:CRX_SAMPLE_W];
          if (in_grad_samples[(18*g+9*p+k)*CRX_SAMPLE_W+:CRX_SAMPLE_W] !== want)
            fail($sformatf("word %0d: gradient sample lane %0d pol %0d tap %0d", e.index, g, p, k));
        end
      end
    end

    // Taps present in this cycle
    for (int f = 0; f < CRX_FILTERS; f++) begin
      for (int k = 0; k < CRX_TAPS; k++) begin
        for (int q = 0; q < 2; q++) begin
          if (tap_part(taps, f, k, q) == CRX_TAP_MAX) cov_tap_pos_max++;
          if (tap_part(taps, f, k, q) == -CRX_TAP_MAX) cov_tap_neg_max++;
        end
      end
    end
    f.due = cycle + FIR_LATENCY;
    f.index = e.index;
    f.flags = flags;
    filter_word(e.x_ext, e.y_ext, taps, f.x, f.y);
    fir_queue.push_back(f);
    words_in_checked++;
  endfunction

  function automatic void check_fir_word();
    fir_expect_t f;
    if (fir_queue.size() == 0) begin
      fail("fir_valid without a word");
      return;
    end
    f = fir_queue.pop_front();
    if (f.due != cycle) fail($sformatf("word %0d out of the equalizer at cycle %0d, expected %0d", f.index, cycle, f.due));
    if (fir_tag !== CRX_TAG_W'(f.index)) fail($sformatf("word %0d: fir_tag %0d", f.index, fir_tag));
    if (fir_flags !== f.flags) fail($sformatf("word %0d: fir_flags %b, expected %b", f.index, fir_flags, f.flags));
    for (int j = 0; j < CRX_SYMS; j++) begin
      if (fir_x[j*CRX_CSYM_W+:CRX_CSYM_W] !== f.x[j*CRX_CSYM_W+:CRX_CSYM_W])
        fail($sformatf("word %0d: X symbol %0d is %h, expected %h", f.index, j,
                       fir_x[j*CRX_CSYM_W+:CRX_CSYM_W], f.x[j*CRX_CSYM_W+:CRX_CSYM_W]));
      if (fir_y[j*CRX_CSYM_W+:CRX_CSYM_W] !== f.y[j*CRX_CSYM_W+:CRX_CSYM_W])
        fail($sformatf("word %0d: Y symbol %0d is %h, expected %h", f.index, j,
                       fir_y[j*CRX_CSYM_W+:CRX_CSYM_W], f.y[j*CRX_CSYM_W+:CRX_CSYM_W]));
    end
    words_fir_checked++;
    if (words_fir_checked % 500 == 0) $display("tb_crx_fir: %0d words checked at cycle %0d", words_fir_checked, cycle);
  endfunction

  // Monitor, model and register commits at every edge
  always @(posedge clk) begin
    cycle++;
    edge_accepted = rst_n === 1'b1 && in_valid === 1'b1;
    if (imt_chk_pkg::startup_hold) begin
      model_reset();
      cfg_los_thresh <= pending_los;
      cfg_sat_limit  <= pending_sat;
    end else if (!rst_n) begin
      if (in_valid !== 1'b0 || fir_valid !== 1'b0) fail("valid output during reset");
      model_reset();
      cfg_los_thresh <= pending_los;
      cfg_sat_limit  <= pending_sat;
    end else begin
      if (in_valid === 1'bx || fir_valid === 1'bx) fail("unknown valid output");
      if (fir_valid === 1'b1) check_fir_word();
      else if (fir_queue.size() > 0 && fir_queue[0].due <= cycle)
        fail($sformatf("word %0d missing at the equalizer output", fir_queue[0].index));

      // The registers copy every cycle until the first word, then commit before each boundary word
      if (!first_seen) begin
        if (in_valid === 1'b1) begin
          first_seen = 1'b1;
          committed.push_back('{int'(cfg_sat_limit), int'(cfg_los_thresh)});
        end else begin
          cfg_los_thresh <= pending_los;
          cfg_sat_limit  <= pending_sat;
        end
      end

      if (in_valid === 1'b1) check_in_word();
      else if (in_queue.size() > 0 && in_queue[0].due <= cycle)
        fail($sformatf("word %0d missing at the input unit output", in_queue[0].index));
      if (in_valid === 1'b1 && in_tag % COMMIT == COMMIT - 1) begin
        if (pending_los != cfg_los_thresh || pending_sat != cfg_sat_limit) cov_setting_change++;
        committed.push_back('{int'(pending_sat), int'(pending_los)});
        cfg_los_thresh <= pending_los;
        cfg_sat_limit  <= pending_sat;
      end

      if (crx_in_valid) accept_word(crx_in_x, crx_in_y);
    end
  end

  // Stimulus

  // Assert and release the reset at a clock edge on request
  always @(posedge clk) begin
    if (edge_reset_request) begin
      rst_n <= 1'b0;
      edge_reset_request = 1'b0;
      cov_resets_at_edge++;
    end
    if (edge_release_request) begin
      rst_n <= 1'b1;
      edge_release_request = 1'b0;
    end
  end

  function automatic logic [CRX_ADC_W-1:0] pick_component();
    int value;
    case (sample_mode)
      0: return CRX_ADC_W'($urandom);
      1: begin
        value = (2 * int'($urandom_range(0, 3)) - 3) * 16 * level_gain / 4 + int'($urandom_range(0, 16)) - 8;
        if (value > CRX_ADC_MAX) value = CRX_ADC_MAX;
        if (value < -ADC_FULL) value = -ADC_FULL;
        return CRX_ADC_W'(value);
      end
      2: return CRX_ADC_W'(int'($urandom_range(0, 6)) - 3);
      3: begin
        case ($urandom_range(0, 3))
          0: return 8'h80;
          1: return 8'h81;
          2: return 8'h7F;
          default: return CRX_ADC_W'($urandom);
        endcase
      end
      4: begin
        case ($urandom_range(0, 2))
          0: return 8'h80;
          1: return 8'h81;
          default: return 8'h7F;
        endcase
      end
      6: return CRX_ADC_W'(const_level);
      default: return '0;
    endcase
  endfunction

  function automatic logic [CRX_TAP_W-1:0] pick_tap(int filter, int k, bit quad);
    int value;
    case (tap_mode)
      0: value = int'($urandom_range(0, 2 * CRX_TAP_MAX)) - CRX_TAP_MAX;
      1: begin
        value = int'($urandom_range(0, 128)) - 64;
        if ((filter == CRX_F_XX || filter == CRX_F_YY) && k == CRX_TAP_CENTER && !quad)
          value = CRX_TAP_ONE + int'($urandom_range(0, 64)) - 32;
      end
      3: begin
        value = int'($urandom_range(0, 128)) - 64;
        if ((filter == CRX_F_XX || filter == CRX_F_YY) && k == CRX_TAP_CENTER && !quad)
          value = int'($urandom_range(1500, CRX_TAP_MAX));
      end
      2: begin
        case ($urandom_range(0, 3))
          0: value = CRX_TAP_MAX;
          1: value = -CRX_TAP_MAX;
          2: value = 0;
          default: value = int'($urandom_range(0, 2 * CRX_TAP_MAX)) - CRX_TAP_MAX;
        endcase
      end
      default: value = 0;
    endcase
    return CRX_TAP_W'(value);
  endfunction

  function automatic void new_taps();
    for (int f = 0; f < CRX_FILTERS; f++)
      for (int k = 0; k < CRX_TAPS; k++)
        for (int q = 0; q < 2; q++)
          taps[(CRX_TAPS*f+k)*CRX_CTAP_W+q*CRX_TAP_W+:CRX_TAP_W] = pick_tap(f, k, q);
  endfunction

  function automatic void new_word(bit valid);
    crx_in_valid = valid;
    for (int s = 0; s < CRX_SAMPLES; s++) begin
      crx_in_x[s*CRX_SAMPLE_W+:CRX_SAMPLE_W] = {pick_component(), pick_component()};
      crx_in_y[s*CRX_SAMPLE_W+:CRX_SAMPLE_W] = {pick_component(), pick_component()};
    end
  endfunction

  // Aim the threshold at the power of constant words
  function automatic void aim_threshold();
    pending_los = CRX_POWER_W'((4 * CRX_SAMPLES * const_level * const_level) / 64 + $urandom_range(0, 2) - 1);
  endfunction

  function automatic void new_settings();
    case ($urandom_range(0, 5))
      0: pending_sat = CRX_SAT_CNT_W'($urandom_range(84, 127));
      1: pending_sat = 0;
      default: pending_sat = CRX_SAT_CNT_W'($urandom_range(0, 24));
    endcase
    if (sample_mode == 6 && $urandom_range(0, 1)) begin
      aim_threshold();
      return;
    end
    case ($urandom_range(0, 5))
      0: pending_los = 0;
      1: pending_los = 16'hFFFF;
      2: pending_los = CRX_POWER_W'($urandom_range(0, 24));
      default: pending_los = CRX_POWER_W'($urandom_range(100, 20000));
    endcase
  endfunction

  // Pick the mix of one phase of the run
  task automatic new_phase();
    phase_count++;
    sample_mode = $urandom_range(0, 6);
    const_level = $urandom_range(0, 40) - 20;
    if ($urandom_range(0, 2) == 0) sample_mode = 1;
    if (phase_count % 5 == 3) sample_mode = 6;
    level_gain = $urandom_range(1, 12);
    tap_mode = $urandom_range(0, 3);
    case ($urandom_range(0, 3))
      0: gap_pct = 0;
      1: gap_pct = 80;
      default: gap_pct = $urandom_range(5, 50);
    endcase
    tap_change_pct = $urandom_range(0, 1) ? 100 : $urandom_range(0, 30);
    setting_change_pct = $urandom_range(1, 30);
  endtask

  // Drive away from the clock edge
  initial begin
    int seed;
    int words_driven;
    int resets_done;
    int next_reset;
    bit driven_prev;
    int phase_words;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("words=%d", min_words)) min_words = 3000;
    require_wrap = $test$plusargs("require_wrap");
    words_target = min_words + min_words / 5;
    words_driven = 0;
    resets_done = 0;
    driven_prev = 1'b0;
    phase_words = 0;
    next_reset = $urandom_range(300, 800);

    // Hold the checks until a random start state has seen a reset edge
    imt_chk_pkg::startup_hold = 1'b1;
    rst_n = 1'b0;
    crx_in_valid = 1'b0;
    crx_in_x = '0;
    crx_in_y = '0;
    taps = '0;
    tap_mode = 1;
    new_taps();
    new_settings();
    new_phase();
    @(negedge clk);
    imt_chk_pkg::startup_hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_crx_fir: seed %0d, at least %0d words", seed, min_words);

    while (words_fir_checked < words_target && cycle < WATCHDOG) begin
      @(negedge clk);

      // Change taps only after an edge at which the equalizer took a word
      if (edge_accepted && $urandom_range(0, 99) < tap_change_pct) begin
        new_taps();
        cov_tap_change++;
      end

      if ($urandom_range(0, 99) < setting_change_pct) new_settings();

      // Drive a word in the first cycle after a release at an edge
      if (first_word_due) begin
        first_word_due = 1'b0;
        new_word(valid_at_release || $urandom_range(0, 1));
        if (crx_in_valid) cov_first_after_reset++;
        if (crx_in_valid) words_driven++;
        continue;
      end

      // Datapath reset in mid-traffic, every other one asserted and released at a clock edge
      // as the reset synchronizer does, the others between edges
      if (rst_n && !edge_reset_request && words_driven >= next_reset && resets_done < 6) begin
        if (in_queue.size() > 0 || fir_queue.size() > 0) cov_resets_busy++;
        reset_at_edge = resets_done % 2 == 1;
        if (reset_at_edge) edge_reset_request = 1'b1;
        else rst_n = 1'b0;
        reset_cycles_left = $urandom_range(1, 5);
        valid_at_release = $urandom_range(0, 1);
        resets_done++;
        next_reset = words_driven + $urandom_range(300, 700);
      end else if (!rst_n && !edge_release_request) begin
        reset_cycles_left--;
        if (reset_cycles_left <= 0) begin
          if (reset_at_edge) begin
            edge_release_request = 1'b1;
            first_word_due = 1'b1;
          end else begin
            rst_n = 1'b1;
            new_word(valid_at_release || $urandom_range(0, 1));
            if (crx_in_valid) cov_first_after_reset++;
            if (crx_in_valid) words_driven++;
            continue;
          end
        end
      end

      if (phase_words <= 0) begin
        new_phase();
        phase_words = $urandom_range(20, 200);
        if (sample_mode == 6) begin
          phase_words = 200;
          aim_threshold();
        end
      end

      new_word($urandom_range(0, 99) >= gap_pct);
      if (crx_in_valid) begin
        words_driven++;
        phase_words--;
        if (driven_prev) cov_back_to_back++;
      end else begin
        cov_gaps++;
      end
      driven_prev = crx_in_valid;
    end

    // Drain
    crx_in_valid = 1'b0;
    repeat (IN_LATENCY + FIR_LATENCY + 4) @(negedge clk);

    $display("tb_crx_fir: %0d words checked at the input unit, %0d at the equalizer, %0d errors",
             words_in_checked, words_fir_checked, errors);
    $display("tb_crx_fir: raw -128 %0d, -127 %0d, +127 %0d, all saturated %0d", cov_raw_min, cov_raw_neg_max,
             cov_raw_pos_max, cov_sat_all);
    $display("tb_crx_fir: SAT flag 0/1 %0d/%0d, LOS flag 0/1 %0d/%0d, setting changes %0d",
             cov_sat_flag[0], cov_sat_flag[1], cov_los_flag[0], cov_los_flag[1], cov_setting_change);
    $display("tb_crx_fir: count at the limit %0d, power at the threshold %0d", cov_sat_at_limit,
             cov_los_at_thresh);
    $display("tb_crx_fir: output +sat %0d, -sat %0d, inside %0d, at +-511 %0d, ties +%0d -%0d",
             cov_out_pos_sat, cov_out_neg_sat, cov_out_inside, cov_out_edge, cov_tie_pos, cov_tie_neg);
    $display("tb_crx_fir: taps +2047 %0d, -2047 %0d, tap changes %0d", cov_tap_pos_max, cov_tap_neg_max,
             cov_tap_change);
    $display("tb_crx_fir: tag wraps %0d", cov_tag_wrap);
    $display("tb_crx_fir: resets in traffic %0d (%0d at an edge), word at release %0d, back to back %0d, gaps %0d, history %0d",
             cov_resets_busy, cov_resets_at_edge, cov_first_after_reset, cov_back_to_back, cov_gaps, cov_history_nonzero);

    if (in_queue.size() != 0 || fir_queue.size() != 0) fail("words left in flight after the drain");
    if (cycle >= WATCHDOG) fail("watchdog expired");
    if (words_fir_checked < min_words) fail($sformatf("only %0d words checked", words_fir_checked));
    if (cov_raw_min == 0 || cov_raw_neg_max == 0 || cov_raw_pos_max == 0 || cov_sat_all == 0)
      fail("input corner values not reached");
    if (cov_sat_flag[0] == 0 || cov_sat_flag[1] == 0 || cov_los_flag[0] == 0 || cov_los_flag[1] == 0)
      fail("a flag value was not reached");
    if (cov_sat_at_limit == 0 || cov_los_at_thresh == 0) fail("a flag boundary was not reached");
    if (cov_setting_change == 0) fail("no commit changed the settings");
    if (cov_out_pos_sat == 0 || cov_out_neg_sat == 0 || cov_out_inside == 0 || cov_out_edge == 0)
      fail("output saturation cases not reached");
    if (cov_tie_pos == 0 || cov_tie_neg == 0) fail("rounding ties not reached");
    if (cov_tap_pos_max == 0 || cov_tap_neg_max == 0 || cov_tap_change == 0) fail("tap cases not reached");
    if (cov_resets_busy < 2 || cov_resets_at_edge < 2 || cov_first_after_reset == 0)
      fail("reset cases not reached");
    if (require_wrap && cov_tag_wrap == 0) fail("the tag did not wrap");
    if (cov_back_to_back == 0 || cov_gaps == 0 || cov_history_nonzero == 0) fail("traffic cases not reached");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
