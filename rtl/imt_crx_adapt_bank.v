// Adaptation window sums, accumulators and applied taps

module imt_crx_adapt_bank (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          bank_en,
    input  wire          bank_valid_u4,
    input  wire          bank_end_u4,
    input  wire          bank_freeze_u4,
    input  wire          bank_load_u4,
    input  wire          bank_reinit_u4,
    input  wire          bank_reinit_y_u4,
    input  wire [1727:0] bank_scaled_u4,
    input  wire [ 863:0] cfg_tap_values,
    output wire [ 863:0] bank_taps_u7
);

  `include "imt_crx_params.vh"
  `include "imt_crx_adapt.vh"

  localparam integer CTAPS = CRX_ADAPT_CTAPS;
  localparam integer ACC_W = CRX_ACC_W;
  localparam integer SUM_W = CRX_ADAPT_SUM_W;
  localparam integer TAP_W = CRX_TAP_W;
  localparam integer FRAC = CRX_ADAPT_FRAC;
  localparam integer WIDE_W = SUM_W + 1;
  localparam integer ROUND_W = ACC_W - FRAC + 1;
  localparam integer CENTER_XX = CRX_F_XX * CRX_TAPS + CRX_TAP_CENTER;
  localparam integer CENTER_YY = CRX_F_YY * CRX_TAPS + CRX_TAP_CENTER;
  localparam signed [WIDE_W-1:0] ACC_MAX = CRX_ADAPT_ACC_MAX[WIDE_W-1:0];
  localparam signed [ROUND_W-1:0] TAP_MAX = CRX_TAP_MAX[ROUND_W-1:0];
  localparam signed [TAP_W-1:0] TAP_ONE = CRX_TAP_ONE[TAP_W-1:0];
  localparam signed [ACC_W-1:0] ACC_ONE = {TAP_ONE, {FRAC{1'b0}}};
  localparam signed [ACC_W:0] TAP_HALF = 1 <<< (FRAC - 1);
  localparam integer SEL_LOAD = 0;
  localparam integer SEL_HOLD = 1;
  localparam integer SEL_INIT = 2;
  localparam integer SEL_UPDATE = 3;
  localparam integer SEL_W = 4;

  // Clamp a sum to the accumulator range
  function automatic signed [ACC_W-1:0] clamp_acc;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > ACC_MAX) clamp_acc = ACC_MAX[ACC_W-1:0];
      else if (value < -ACC_MAX) clamp_acc = -ACC_MAX[ACC_W-1:0];
      else clamp_acc = value[ACC_W-1:0];
    end
  endfunction

  // Round an accumulator to the applied tap
  function automatic signed [TAP_W-1:0] round_tap;
    input signed [ACC_W-1:0] acc;
    // The rounding shift drops the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ACC_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ROUND_W-1:0] shifted;
    begin
      biased  = {acc[ACC_W-1], acc} + TAP_HALF - {{ACC_W{1'b0}}, acc[ACC_W-1]};
      shifted = biased[ACC_W:FRAC];
      if (shifted > TAP_MAX) round_tap = CRX_TAP_MAX[TAP_W-1:0];
      else if (shifted < -TAP_MAX) round_tap = -CRX_TAP_MAX[TAP_W-1:0];
      else round_tap = shifted[TAP_W-1:0];
    end
  endfunction

  // Take a loaded tap value into the accumulator
  function automatic signed [ACC_W-1:0] load_acc;
    input signed [TAP_W-1:0] tap;
    reg signed [TAP_W-1:0] clamped;
    begin
      clamped  = (tap == {1'b1, {(TAP_W - 1) {1'b0}}}) ? -CRX_TAP_MAX[TAP_W-1:0] : tap;
      load_acc = {clamped, {FRAC{1'b0}}};
    end
  endfunction

  // Stage 5: window control
  reg valid_u5;
  reg start_u5;
  reg end_u5;
  reg freeze_u5;
  reg load_u5;
  reg reinit_u5;
  reg reinit_y_u5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u5    <= 1'b0;
      start_u5    <= 1'b1;
      end_u5      <= 1'b0;
      freeze_u5   <= 1'b0;
      load_u5     <= 1'b0;
      reinit_u5   <= 1'b0;
      reinit_y_u5 <= 1'b0;
    end else if (bank_en) begin
      valid_u5 <= bank_valid_u4;
      if (bank_valid_u4) begin
        start_u5    <= bank_end_u4;
        end_u5      <= bank_end_u4;
        freeze_u5   <= bank_freeze_u4;
        load_u5     <= bank_load_u4;
        reinit_u5   <= (reinit_u5 && !start_u5) || bank_reinit_u4;
        reinit_y_u5 <= (reinit_y_u5 && !start_u5) || bank_reinit_y_u4;
      end
    end
  end

  // Select the accumulator change of a window end
  wire [SEL_W-1:0] acc_sel_u5;

  assign acc_sel_u5[SEL_LOAD]   = load_u5;
  assign acc_sel_u5[SEL_HOLD]   = !load_u5 && freeze_u5;
  assign acc_sel_u5[SEL_INIT]   = !load_u5 && !freeze_u5 && reinit_u5;
  assign acc_sel_u5[SEL_UPDATE] = !load_u5 && !freeze_u5 && !reinit_u5;

  wire acc_write_u5 = bank_en && valid_u5 && end_u5;

  // Stage 6: update marker and pending Y-from-X copy
  // A Y-from-X copy is not written into the Y accumulators at once, because
  // negating after the add would not fit in the cycle. Until the next change,
  // the Y accumulators are taken as the mirrored X accumulators, and the next
  // update adds its window sum to the mirrored values directly.
  reg  update_u6;
  reg  mirror_u6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_u6 <= 1'b0;
      mirror_u6 <= 1'b0;
    end else if (bank_en) begin
      update_u6 <= valid_u5 && end_u5;
      if (acc_write_u5 && !acc_sel_u5[SEL_HOLD]) begin
        mirror_u6 <= acc_sel_u5[SEL_UPDATE] && reinit_y_u5;
      end
    end
  end

  // Per-tap window sums, accumulators and taps
  localparam integer XTAPS = 2 * CRX_TAPS;

  wire [XTAPS*2*ACC_W-1:0] acc_x_u6;
  wire [XTAPS*2*TAP_W-1:0] round_x_u6;
  // Every effective accumulator in one bus for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTAPS*2*ACC_W-1:0] acc_u6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [CTAPS*2*TAP_W-1:0] taps_u7;

  genvar t;

  generate
    for (t = 0; t < CTAPS; t = t + 1) begin : g_tap
      localparam integer FILTER = t / CRX_TAPS;
      localparam integer MIRROR = (FILTER >= CRX_F_YX) ?
          (CRX_F_YY - FILTER) * CRX_TAPS + CRX_TAPS - 1 - t % CRX_TAPS : t;
      localparam signed [ACC_W-1:0] INIT_I = (t == CENTER_XX || t == CENTER_YY) ? ACC_ONE : 0;
      localparam signed [TAP_W-1:0] INIT_TAP = (t == CENTER_XX || t == CENTER_YY) ? TAP_ONE : 0;

      // A mirrored hyy tap is conj(hxx), a mirrored hyx tap is -conj(hxy)
      localparam NEGATE_I = (FILTER == CRX_F_YX);
      localparam NEGATE_Q = (FILTER == CRX_F_YY);

      wire signed [ ACC_W-1:0] scaled_i = bank_scaled_u4[t*2*ACC_W+:ACC_W];
      wire signed [ ACC_W-1:0] scaled_q = bank_scaled_u4[t*2*ACC_W+ACC_W+:ACC_W];
      reg signed  [ SUM_W-1:0] win_i_u5;
      reg signed  [ SUM_W-1:0] win_q_u5;
      reg signed  [ ACC_W-1:0] acc_i_u6;
      reg signed  [ ACC_W-1:0] acc_q_u6;
      reg signed  [ ACC_W-1:0] next_i;
      reg signed  [ ACC_W-1:0] next_q;
      reg signed  [WIDE_W-1:0] wide_i;
      reg signed  [WIDE_W-1:0] wide_q;
      wire signed [ TAP_W-1:0] load_i = cfg_tap_values[t*2*TAP_W+:TAP_W];
      wire signed [ TAP_W-1:0] load_q = cfg_tap_values[t*2*TAP_W+TAP_W+:TAP_W];
      wire signed [ SUM_W-1:0] start_i = start_u5 ? {SUM_W{1'b0}} : win_i_u5;
      wire signed [ SUM_W-1:0] start_q = start_u5 ? {SUM_W{1'b0}} : win_q_u5;
      wire signed [WIDE_W-1:0] win_wide_i = {win_i_u5[SUM_W-1], win_i_u5};
      wire signed [WIDE_W-1:0] win_wide_q = {win_q_u5[SUM_W-1], win_q_u5};

      // Add the word to its window
      always @(posedge clk) begin
        if (bank_en && bank_valid_u4) begin
          win_i_u5 <= start_i + {{(SUM_W - ACC_W) {scaled_i[ACC_W-1]}}, scaled_i};
          win_q_u5 <= start_q + {{(SUM_W - ACC_W) {scaled_q[ACC_W-1]}}, scaled_q};
        end
      end

      // Add the window to the accumulator, or to the mirrored X accumulator
      if (FILTER < CRX_F_YX) begin : g_x
        always @(*) begin
          wide_i = {{(WIDE_W - ACC_W) {acc_i_u6[ACC_W-1]}}, acc_i_u6} + win_wide_i;
          wide_q = {{(WIDE_W - ACC_W) {acc_q_u6[ACC_W-1]}}, acc_q_u6} + win_wide_q;
        end

        assign acc_x_u6[t*2*ACC_W+:2*ACC_W] = {acc_q_u6, acc_i_u6};
        assign round_x_u6[t*2*TAP_W+:2*TAP_W] = {round_tap(acc_q_u6), round_tap(acc_i_u6)};
        assign acc_u6[t*2*ACC_W+:2*ACC_W] = {acc_q_u6, acc_i_u6};
      end else begin : g_y
        wire signed [ACC_W-1:0] mirror_i = acc_x_u6[MIRROR*2*ACC_W+:ACC_W];
        wire signed [ACC_W-1:0] mirror_q = acc_x_u6[MIRROR*2*ACC_W+ACC_W+:ACC_W];
        wire signed [WIDE_W-1:0] mirror_wide_i = {{(WIDE_W - ACC_W) {mirror_i[ACC_W-1]}}, mirror_i};
        wire signed [WIDE_W-1:0] mirror_wide_q = {{(WIDE_W - ACC_W) {mirror_q[ACC_W-1]}}, mirror_q};

        always @(*) begin
          if (!mirror_u6) begin
            wide_i = {{(WIDE_W - ACC_W) {acc_i_u6[ACC_W-1]}}, acc_i_u6} + win_wide_i;
            wide_q = {{(WIDE_W - ACC_W) {acc_q_u6[ACC_W-1]}}, acc_q_u6} + win_wide_q;
          end else begin
            wide_i = NEGATE_I ? win_wide_i - mirror_wide_i : win_wide_i + mirror_wide_i;
            wide_q = NEGATE_Q ? win_wide_q - mirror_wide_q : win_wide_q + mirror_wide_q;
          end
        end

        assign acc_u6[t*2*ACC_W+:2*ACC_W] = !mirror_u6 ? {acc_q_u6, acc_i_u6} :
            {NEGATE_Q ? -mirror_q : mirror_q, NEGATE_I ? -mirror_i : mirror_i};
      end

      // Choose the new accumulator
      always @(*) begin
        next_i = clamp_acc(wide_i);
        next_q = clamp_acc(wide_q);
        case (1'b1)
          acc_sel_u5[SEL_LOAD]: begin
            next_i = load_acc(load_i);
            next_q = load_acc(load_q);
          end
          acc_sel_u5[SEL_HOLD]: begin
            next_i = acc_i_u6;
            next_q = acc_q_u6;
          end
          acc_sel_u5[SEL_INIT]: begin
            next_i = INIT_I;
            next_q = {ACC_W{1'b0}};
          end
          default: begin
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_i_u6 <= INIT_I;
          acc_q_u6 <= {ACC_W{1'b0}};
        end else if (acc_write_u5) begin
          acc_i_u6 <= next_i;
          acc_q_u6 <= next_q;
        end
      end

      // Stage 7: round to the applied tap
      wire signed [TAP_W-1:0] tap_i = round_tap(acc_i_u6);
      wire signed [TAP_W-1:0] tap_q = round_tap(acc_q_u6);
      reg signed  [TAP_W-1:0] applied_i;
      reg signed  [TAP_W-1:0] applied_q;

      always @(*) begin
        applied_i = tap_i;
        applied_q = tap_q;
        if (FILTER >= CRX_F_YX && mirror_u6) begin
          applied_i = round_x_u6[MIRROR*2*TAP_W+:TAP_W];
          applied_q = round_x_u6[MIRROR*2*TAP_W+TAP_W+:TAP_W];
          if (NEGATE_I) applied_i = -applied_i;
          if (NEGATE_Q) applied_q = -applied_q;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taps_u7[t*2*TAP_W+:2*TAP_W] <= {{TAP_W{1'b0}}, INIT_TAP};
        end else if (bank_en && update_u6) begin
          taps_u7[t*2*TAP_W+:2*TAP_W] <= {applied_q, applied_i};
        end
      end
    end
  endgenerate

  assign bank_taps_u7 = taps_u7;

endmodule
