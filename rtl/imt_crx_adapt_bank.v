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

  // Stage 6: update marker
  reg  update_u6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_u6 <= 1'b0;
    end else if (bank_en) begin
      update_u6 <= valid_u5 && end_u5;
    end
  end

  // Per-tap window sums, accumulators and taps
  localparam integer XTAPS = 2 * CRX_TAPS;

  wire [XTAPS*2*ACC_W-1:0] sum_x_u5;
  // Every accumulator in one bus for the bound checker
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

      wire signed [ACC_W-1:0] scaled_i = bank_scaled_u4[t*2*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] scaled_q = bank_scaled_u4[t*2*ACC_W+ACC_W+:ACC_W];
      reg signed  [SUM_W-1:0] win_i_u5;
      reg signed  [SUM_W-1:0] win_q_u5;
      reg signed  [ACC_W-1:0] acc_i_u6;
      reg signed  [ACC_W-1:0] acc_q_u6;
      reg signed  [ACC_W-1:0] next_i;
      reg signed  [ACC_W-1:0] next_q;
      wire signed [ACC_W-1:0] sum_i;
      wire signed [ACC_W-1:0] sum_q;
      wire signed [TAP_W-1:0] load_i = cfg_tap_values[t*2*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] load_q = cfg_tap_values[t*2*TAP_W+TAP_W+:TAP_W];
      wire signed [SUM_W-1:0] start_i = start_u5 ? {SUM_W{1'b0}} : win_i_u5;
      wire signed [SUM_W-1:0] start_q = start_u5 ? {SUM_W{1'b0}} : win_q_u5;

      // Add the word to its window
      always @(posedge clk) begin
        if (bank_en && bank_valid_u4) begin
          win_i_u5 <= start_i + {{(SUM_W - ACC_W) {scaled_i[ACC_W-1]}}, scaled_i};
          win_q_u5 <= start_q + {{(SUM_W - ACC_W) {scaled_q[ACC_W-1]}}, scaled_q};
        end
      end

      // Add the window to the accumulator
      assign sum_i = clamp_acc(
          {{(WIDE_W - ACC_W) {acc_i_u6[ACC_W-1]}}, acc_i_u6} + {win_i_u5[SUM_W-1], win_i_u5}
      );
      assign sum_q = clamp_acc(
          {{(WIDE_W - ACC_W) {acc_q_u6[ACC_W-1]}}, acc_q_u6} + {win_q_u5[SUM_W-1], win_q_u5}
      );
      if (FILTER < CRX_F_YX) begin : g_x
        assign sum_x_u5[t*2*ACC_W+:2*ACC_W] = {sum_q, sum_i};
      end

      // Choose the new accumulator
      always @(*) begin
        next_i = sum_i;
        next_q = sum_q;
        if (FILTER >= CRX_F_YX && reinit_y_u5) begin
          if (FILTER == CRX_F_YY) begin
            next_i = sum_x_u5[MIRROR*2*ACC_W+:ACC_W];
            next_q = -sum_x_u5[MIRROR*2*ACC_W+ACC_W+:ACC_W];
          end else begin
            next_i = -sum_x_u5[MIRROR*2*ACC_W+:ACC_W];
            next_q = sum_x_u5[MIRROR*2*ACC_W+ACC_W+:ACC_W];
          end
        end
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

      assign acc_u6[t*2*ACC_W+:2*ACC_W] = {acc_q_u6, acc_i_u6};

      // Stage 7: round to the applied tap
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taps_u7[t*2*TAP_W+:2*TAP_W] <= {{TAP_W{1'b0}}, INIT_TAP};
        end else if (bank_en && update_u6) begin
          taps_u7[t*2*TAP_W+:2*TAP_W] <= {round_tap(acc_q_u6), round_tap(acc_i_u6)};
        end
      end
    end
  endgenerate

  assign bank_taps_u7 = taps_u7;

endmodule
