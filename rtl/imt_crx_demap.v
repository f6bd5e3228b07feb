// Demapper

module imt_crx_demap (
    input wire clk,
    input wire rst_n,

    input wire [7:0] cfg_llr_gain,
    input wire [3:0] cfg_prior,

    input wire         pil_valid,
    input wire [ 15:0] pil_tag,
    input wire [  4:0] pil_lane,
    input wire [419:0] pil_x,
    input wire [419:0] pil_y,
    input wire [ 20:0] pil_erase,

    output reg          crx_out_valid,
    output reg  [799:0] crx_out_llr,
    output reg  [  7:0] crx_out_erase,
    output wire [ 15:0] dem_noise_x,
    output wire [ 15:0] dem_noise_y,
    output wire         dem_ev_word,
    output wire         dem_ev_erased
);

  `include "imt_crx_params.vh"
  `include "imt_crx_demap.vh"

  localparam integer COMMIT_LOG2 = 6;
  localparam integer DATA_SYMS = CRX_DATA_SYMS;
  localparam [CRX_DEM_GAIN_W-1:0] GAIN_RESET = 8'd16;

  genvar s;
  integer n;
  genvar d;
  genvar g;

  // ---------------------------------------------------------------------------
  // Input register, the symbols that count for the noise estimate and the settings copy

  reg d0_valid;
  reg [CRX_TAG_W-1:0] d0_tag;
  reg [CRX_LANE_W-1:0] d0_lane;
  reg [CRX_SYM_BUS_W-1:0] d0_x;
  reg [CRX_SYM_BUS_W-1:0] d0_y;
  reg [CRX_SYMS-1:0] d0_erase;
  reg [CRX_SYMS-1:0] d0_counted;
  reg [CRX_DEM_GAIN_W-1:0] gain_q;
  reg [CRX_DEM_PRIOR_W-1:0] prior_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid <= 1'b0;
      gain_q   <= GAIN_RESET;
      prior_q  <= {CRX_DEM_PRIOR_W{1'b0}};
    end else begin
      d0_valid <= pil_valid;
      if (pil_valid && (pil_tag[COMMIT_LOG2-1:0] == {COMMIT_LOG2{1'b0}})) begin
        gain_q  <= cfg_llr_gain;
        prior_q <= cfg_prior;
      end
    end
  end

  always @(posedge clk) begin
    if (pil_valid) begin
      d0_tag   <= pil_tag;
      d0_lane  <= pil_lane;
      d0_x     <= pil_x;
      d0_y     <= pil_y;
      d0_erase <= pil_erase;
      for (n = 0; n < CRX_SYMS; n = n + 1) begin
        d0_counted[n] <= (pil_lane != n[CRX_LANE_W-1:0]) && !pil_erase[n];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Noise estimate

  wire [CRX_DEM_RECIP_W-1:0] recip_x;
  wire [CRX_DEM_RECIP_W-1:0] recip_y;
  wire [CRX_DEM_SHIFT_W-1:0] shift_x;
  wire [CRX_DEM_SHIFT_W-1:0] shift_y;

  imt_crx_demap_noise u_noise (
      .clk       (clk),
      .rst_n     (rst_n),
      .pil_valid (pil_valid),
      .pil_tag   (pil_tag),
      .d0_valid  (d0_valid),
      .d0_tag    (d0_tag),
      .d0_counted(d0_counted),
      .d0_x      (d0_x),
      .d0_y      (d0_y),
      .recip_x   (recip_x),
      .recip_y   (recip_y),
      .shift_x   (shift_x),
      .shift_y   (shift_y),
      .noise_x   (dem_noise_x),
      .noise_y   (dem_noise_y)
  );

  // ---------------------------------------------------------------------------
  // Pilot removal: data symbol s is lane s before the pilot and lane s + 1 after it

  wire [DATA_SYMS-1:0] take_same;
  wire [DATA_SYMS-1:0] take_next;
  wire [DATA_SYMS*CRX_CSYM_W-1:0] data_x_d0;
  wire [DATA_SYMS*CRX_CSYM_W-1:0] data_y_d0;
  wire [DATA_SYMS-1:0] data_erase_d0;

  generate
    for (s = 0; s < DATA_SYMS; s = s + 1) begin : g_pick
      assign take_same[s] = (d0_lane > s);
      assign take_next[s] = (d0_lane <= s);
      assign data_x_d0[s*CRX_CSYM_W+:CRX_CSYM_W] =
          ({CRX_CSYM_W{take_same[s]}} & d0_x[s*CRX_CSYM_W+:CRX_CSYM_W])
          | ({CRX_CSYM_W{take_next[s]}} & d0_x[(s+1)*CRX_CSYM_W+:CRX_CSYM_W]);
      assign data_y_d0[s*CRX_CSYM_W+:CRX_CSYM_W] =
          ({CRX_CSYM_W{take_same[s]}} & d0_y[s*CRX_CSYM_W+:CRX_CSYM_W])
          | ({CRX_CSYM_W{take_next[s]}} & d0_y[(s+1)*CRX_CSYM_W+:CRX_CSYM_W]);
      assign data_erase_d0[s] = (take_same[s] && d0_erase[s]) || (take_next[s] && d0_erase[s+1]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Scale per polarization and the control pipeline

  reg d1_valid;
  reg d2_valid;
  reg d3_valid;
  reg d4_valid;
  reg [DATA_SYMS-1:0] d1_erase;
  reg [DATA_SYMS-1:0] d2_erase;
  reg [DATA_SYMS-1:0] d3_erase;
  reg [DATA_SYMS-1:0] d4_erase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
      d4_valid <= 1'b0;
    end else begin
      d1_valid <= d0_valid;
      d2_valid <= d1_valid;
      d3_valid <= d2_valid;
      d4_valid <= d3_valid;
    end
  end

  always @(posedge clk) begin
    if (d0_valid) begin
      d1_erase <= data_erase_d0;
    end
    if (d1_valid) begin
      d2_erase <= d1_erase;
    end
    if (d2_valid) begin
      d3_erase <= d2_erase;
    end
    if (d3_valid) begin
      d4_erase <= d3_erase;
    end
  end

  // ---------------------------------------------------------------------------
  // LLR pairs: dimension d of symbol s is X-I, X-Q, Y-I, Y-Q for d = 0..3

  wire [  CRX_LLR_BUS_W-1:0] llr_d4;
  wire [CRX_DEM_SCALE_W-1:0] scale_x_d0 = gain_q * recip_x;
  wire [CRX_DEM_SCALE_W-1:0] scale_y_d0 = gain_q * recip_y;

  generate
    for (s = 0; s < DATA_SYMS; s = s + 1) begin : g_sym

      // Give each symbol its own scale, shift and prior, zero for an erased symbol, whose LLRs
      // are zeroed anyway. The copies differ, so synthesis keeps them apart and no register
      // has to drive all 160 multipliers.
      reg [CRX_DEM_SCALE_W-1:0] d1_scale_x;
      reg [CRX_DEM_SCALE_W-1:0] d1_scale_y;
      reg [CRX_DEM_SHIFT_W-1:0] d1_shift_x;
      reg [CRX_DEM_SHIFT_W-1:0] d1_shift_y;
      reg [CRX_DEM_PRIOR_W-1:0] d1_prior;
      reg [CRX_DEM_SHIFT_W-1:0] d2_shift_x;
      reg [CRX_DEM_SHIFT_W-1:0] d2_shift_y;
      reg [CRX_DEM_PRIOR_W-1:0] d2_prior;
      reg [CRX_DEM_SHIFT_W-1:0] d3_shift_x;
      reg [CRX_DEM_SHIFT_W-1:0] d3_shift_y;
      reg [CRX_DEM_PRIOR_W-1:0] d3_prior;
      wire keep_d0 = !data_erase_d0[s];

      always @(posedge clk) begin
        if (d0_valid) begin
          d1_scale_x <= {CRX_DEM_SCALE_W{keep_d0}} & scale_x_d0;
          d1_scale_y <= {CRX_DEM_SCALE_W{keep_d0}} & scale_y_d0;
          d1_shift_x <= {CRX_DEM_SHIFT_W{keep_d0}} & shift_x;
          d1_shift_y <= {CRX_DEM_SHIFT_W{keep_d0}} & shift_y;
          d1_prior   <= {CRX_DEM_PRIOR_W{keep_d0}} & prior_q;
        end
        if (d1_valid) begin
          d2_shift_x <= d1_shift_x;
          d2_shift_y <= d1_shift_y;
          d2_prior   <= d1_prior;
        end
        if (d2_valid) begin
          d3_shift_x <= d2_shift_x;
          d3_shift_y <= d2_shift_y;
          d3_prior   <= d2_prior;
        end
      end

      for (d = 0; d < CRX_DEM_DIMS; d = d + 1) begin : g_dim
        localparam integer LANE = s * CRX_DEM_LLRS + 2 * d;
        wire [CRX_SYM_W-1:0] value_d0 = (d < 2) ? data_x_d0[s*CRX_CSYM_W+(d%2)*CRX_SYM_W+:CRX_SYM_W]
            : data_y_d0[s*CRX_CSYM_W+(d%2)*CRX_SYM_W+:CRX_SYM_W];

        imt_crx_demap_dim u_dim (
            .clk        (clk),
            .d0_valid   (d0_valid),
            .d0_value   (value_d0),
            .d1_valid   (d1_valid),
            .d1_scale   ((d < 2) ? d1_scale_x : d1_scale_y),
            .d2_valid   (d2_valid),
            .d3_valid   (d3_valid),
            .d3_shift   ((d < 2) ? d3_shift_x : d3_shift_y),
            .d3_prior   (d3_prior),
            .d4_llr_sign(llr_d4[LANE*CRX_LLR_W+:CRX_LLR_W]),
            .d4_llr_amp (llr_d4[(LANE+1)*CRX_LLR_W+:CRX_LLR_W])
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Erasure and output register

  wire [CRX_LLR_BUS_W-1:0] llr_kept_d4;
  wire [CRX_ERASE_GROUPS-1:0] flags_d4;

  generate
    for (s = 0; s < DATA_SYMS; s = s + 1) begin : g_erase
      assign llr_kept_d4[s*CRX_DEM_LLRS*CRX_LLR_W+:CRX_DEM_LLRS*CRX_LLR_W] =
          {(CRX_DEM_LLRS * CRX_LLR_W) {!d4_erase[s]}}
          & llr_d4[s*CRX_DEM_LLRS*CRX_LLR_W+:CRX_DEM_LLRS*CRX_LLR_W];
    end

    // Flag g covers lanes 20g..20g+19; symbol s covers lanes 8s..8s+7
    for (g = 0; g < CRX_ERASE_GROUPS; g = g + 1) begin : g_flag
      wire [DATA_SYMS-1:0] covers;
      for (s = 0; s < DATA_SYMS; s = s + 1) begin : g_cover
        assign covers[s] = ((s * CRX_DEM_LLRS) / CRX_ERASE_SPAN == g)
            || ((s * CRX_DEM_LLRS + CRX_DEM_LLRS - 1) / CRX_ERASE_SPAN == g);
      end
      assign flags_d4[g] = |(covers & d4_erase);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crx_out_valid <= 1'b0;
      crx_out_erase <= {CRX_ERASE_GROUPS{1'b0}};
    end else begin
      crx_out_valid <= d4_valid;
      if (d4_valid) begin
        crx_out_erase <= flags_d4;
      end
    end
  end

  always @(posedge clk) begin
    if (d4_valid) begin
      crx_out_llr <= llr_kept_d4;
    end
  end

  assign dem_ev_word   = crx_out_valid;
  assign dem_ev_erased = crx_out_valid && (|crx_out_erase);

endmodule
