// Receiver butterfly equalizer

module imt_crx_fir (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [ 15:0] in_tag,
    // The last sample of an extended word is only the next word's history
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [799:0] in_x_ext,
    input  wire [799:0] in_y_ext,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] in_flags,
    input  wire [863:0] taps,
    output reg          fir_valid,
    output reg  [ 15:0] fir_tag,
    output wire [419:0] fir_x,
    output wire [419:0] fir_y,
    output reg  [  1:0] fir_flags
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam integer SAMPLE_W = CRX_SAMPLE_W;
  localparam integer ADC_W = CRX_ADC_W;
  localparam integer TAP_W = CRX_TAP_W;
  localparam integer CTAP_W = CRX_CTAP_W;
  localparam integer OPER_W = CRX_FIR_OPER_W;
  localparam integer TAP_OPER_W = CRX_FIR_TAP_OPER_W;
  localparam integer USED = CRX_EXT - 1;
  localparam integer ALL_TAPS = CRX_FILTERS * CRX_TAPS;
  localparam integer FILTER_W = CRX_TAPS * TAP_OPER_W;
  localparam integer WINDOW_W = CRX_TAPS * OPER_W;

  integer                           sample;
  integer                           tap_index;

  // Form the operands of the three-multiply complex product
  // A sample a + ib carries a + b, and a tap c + id carries d - c and c + d.
  reg     [        USED*OPER_W-1:0] x_oper_f1_d;
  reg     [        USED*OPER_W-1:0] y_oper_f1_d;
  reg     [ALL_TAPS*TAP_OPER_W-1:0] taps_oper_f1_d;
  reg     [              ADC_W-1:0] part_a;
  reg     [              ADC_W-1:0] part_b;
  reg     [              TAP_W-1:0] part_c;
  reg     [              TAP_W-1:0] part_d;

  always @(*) begin
    for (sample = 0; sample < USED; sample = sample + 1) begin
      part_a = in_x_ext[sample*SAMPLE_W+:ADC_W];
      part_b = in_x_ext[sample*SAMPLE_W+ADC_W+:ADC_W];
      x_oper_f1_d[sample*OPER_W+:OPER_W] = {
        {part_b[ADC_W-1], part_b} + {part_a[ADC_W-1], part_a}, part_b, part_a
      };
      part_a = in_y_ext[sample*SAMPLE_W+:ADC_W];
      part_b = in_y_ext[sample*SAMPLE_W+ADC_W+:ADC_W];
      y_oper_f1_d[sample*OPER_W+:OPER_W] = {
        {part_b[ADC_W-1], part_b} + {part_a[ADC_W-1], part_a}, part_b, part_a
      };
    end
    for (tap_index = 0; tap_index < ALL_TAPS; tap_index = tap_index + 1) begin
      part_c = taps[tap_index*CTAP_W+:TAP_W];
      part_d = taps[tap_index*CTAP_W+TAP_W+:TAP_W];
      taps_oper_f1_d[tap_index*TAP_OPER_W+:TAP_OPER_W] = {
        {part_c[TAP_W-1], part_c} + {part_d[TAP_W-1], part_d},
        {part_d[TAP_W-1], part_d} - {part_c[TAP_W-1], part_c},
        part_c
      };
    end
  end

  // Input stage
  reg                           fir_valid_f1;
  reg [          CRX_TAG_W-1:0] fir_tag_f1;
  reg [        CRX_WFLAG_W-1:0] fir_flags_f1;
  reg [        USED*OPER_W-1:0] fir_x_oper_f1;
  reg [        USED*OPER_W-1:0] fir_y_oper_f1;
  reg [ALL_TAPS*TAP_OPER_W-1:0] fir_taps_f1;

  always @(posedge clk) begin
    if (in_valid) begin
      fir_x_oper_f1 <= x_oper_f1_d;
      fir_y_oper_f1 <= y_oper_f1_d;
      fir_taps_f1   <= taps_oper_f1_d;
    end
  end

  // Word tags and flags beside the arithmetic
  reg                   fir_valid_f2;
  reg                   fir_valid_f3;
  reg                   fir_valid_f4;
  reg [  CRX_TAG_W-1:0] fir_tag_f2;
  reg [  CRX_TAG_W-1:0] fir_tag_f3;
  reg [  CRX_TAG_W-1:0] fir_tag_f4;
  reg [CRX_WFLAG_W-1:0] fir_flags_f2;
  reg [CRX_WFLAG_W-1:0] fir_flags_f3;
  reg [CRX_WFLAG_W-1:0] fir_flags_f4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_f1 <= 1'b0;
      fir_valid_f2 <= 1'b0;
      fir_valid_f3 <= 1'b0;
      fir_valid_f4 <= 1'b0;
      fir_valid    <= 1'b0;
      fir_tag_f1   <= {CRX_TAG_W{1'b0}};
      fir_tag_f2   <= {CRX_TAG_W{1'b0}};
      fir_tag_f3   <= {CRX_TAG_W{1'b0}};
      fir_tag_f4   <= {CRX_TAG_W{1'b0}};
      fir_tag      <= {CRX_TAG_W{1'b0}};
      fir_flags_f1 <= {CRX_WFLAG_W{1'b0}};
      fir_flags_f2 <= {CRX_WFLAG_W{1'b0}};
      fir_flags_f3 <= {CRX_WFLAG_W{1'b0}};
      fir_flags_f4 <= {CRX_WFLAG_W{1'b0}};
      fir_flags    <= {CRX_WFLAG_W{1'b0}};
    end else begin
      fir_valid_f1 <= in_valid;
      fir_valid_f2 <= fir_valid_f1;
      fir_valid_f3 <= fir_valid_f2;
      fir_valid_f4 <= fir_valid_f3;
      fir_valid    <= fir_valid_f4;
      if (in_valid) begin
        fir_tag_f1   <= in_tag;
        fir_flags_f1 <= in_flags;
      end
      if (fir_valid_f1) begin
        fir_tag_f2   <= fir_tag_f1;
        fir_flags_f2 <= fir_flags_f1;
      end
      if (fir_valid_f2) begin
        fir_tag_f3   <= fir_tag_f2;
        fir_flags_f3 <= fir_flags_f2;
      end
      if (fir_valid_f3) begin
        fir_tag_f4   <= fir_tag_f3;
        fir_flags_f4 <= fir_flags_f3;
      end
      if (fir_valid_f4) begin
        fir_tag   <= fir_tag_f4;
        fir_flags <= fir_flags_f4;
      end
    end
  end

  // One multiply-add tree per output symbol and polarization
  genvar symbol;
  genvar tap;

  generate
    for (symbol = 0; symbol < CRX_SYMS; symbol = symbol + 1) begin : g_symbol
      wire [WINDOW_W-1:0] window_x;
      wire [WINDOW_W-1:0] window_y;

      // Gather samples 2j+8-k for taps k = 0..8
      for (tap = 0; tap < CRX_TAPS; tap = tap + 1) begin : g_tap
        assign window_x[tap*OPER_W+:OPER_W] = fir_x_oper_f1[(2*symbol+CRX_HIST-tap)*OPER_W+:OPER_W];
        assign window_y[tap*OPER_W+:OPER_W] = fir_y_oper_f1[(2*symbol+CRX_HIST-tap)*OPER_W+:OPER_W];
      end

      imt_crx_fir_sym u_sym_x (
          .clk          (clk),
          .fir_valid_f4 (fir_valid_f4),
          .sym_x_f1     (window_x),
          .sym_y_f1     (window_y),
          .sym_taps_x_f1(fir_taps_f1[CRX_F_XX*FILTER_W+:FILTER_W]),
          .sym_taps_y_f1(fir_taps_f1[CRX_F_XY*FILTER_W+:FILTER_W]),
          .sym_out      (fir_x[symbol*CRX_CSYM_W+:CRX_CSYM_W])
      );

      imt_crx_fir_sym u_sym_y (
          .clk          (clk),
          .fir_valid_f4 (fir_valid_f4),
          .sym_x_f1     (window_x),
          .sym_y_f1     (window_y),
          .sym_taps_x_f1(fir_taps_f1[CRX_F_YX*FILTER_W+:FILTER_W]),
          .sym_taps_y_f1(fir_taps_f1[CRX_F_YY*FILTER_W+:FILTER_W]),
          .sym_out      (fir_y[symbol*CRX_CSYM_W+:CRX_CSYM_W])
      );
    end
  endgenerate

endmodule
