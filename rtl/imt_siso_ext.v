// Decision, competitors and extrinsic update

module imt_siso_ext (
    input  wire         clk,
    input  wire         ext_load_s10,
    input  wire         ext_load_s11,
    input  wire         ext_load_s12,
    input  wire         ext_load_s13,
    input  wire         ext_load_s14,
    input  wire         ext_load_s15,
    input  wire [127:0] ext_metric_s9,
    input  wire [ 15:0] ext_valid_s9,
    input  wire [ 15:0] ext_corr_s9,
    input  wire [319:0] ext_ind_s9,
    input  wire [139:0] ext_slot_pos_s9,
    input  wire [ 19:4] ext_slot_first_s9,
    input  wire [ 19:0] ext_slot_y_s9,
    input  wire [ 99:0] ext_slot_rel_s9,
    input  wire [ 19:0] ext_slot_cs_s9,
    input  wire [ 79:0] ext_slot_cm_s9,
    input  wire [127:0] ext_y_s11,
    input  wire [127:0] ext_cs_s13,
    input  wire [511:0] ext_cm_s13,
    input  wire [127:0] ext_rel_zero_s13,
    input  wire [  4:0] ext_alpha_s11,
    input  wire [  4:0] ext_beta_s11,
    input  wire [  4:0] ext_clip_s11,
    input  wire [  4:0] ext_alpha_s12,
    input  wire [  4:0] ext_clip_s13,
    output reg  [127:0] ext_rs_s15,
    output reg  [639:0] ext_rm_s15,
    output reg  [127:0] ext_dec_s15
);

  `include "imt_params.vh"

  localparam integer N = IMT_N;
  localparam integer LRP = IMT_SISO_LRP;
  localparam integer PATTERNS = IMT_SISO_PATTERNS;
  localparam integer SLOTS = IMT_SISO_SLOTS;
  localparam integer REL_W = IMT_RMAG_W;
  localparam integer CMAG_W = IMT_CMAG_W;
  localparam integer POS_W = IMT_ROW_IDX_W;
  localparam integer METRIC_W = IMT_METRIC_W;
  localparam integer PARAM_W = IMT_PARAM_W;
  localparam integer W_W = METRIC_W + 2;
  localparam integer PROD_W = METRIC_W + PARAM_W;
  localparam integer AMAG_W = PROD_W - 4;
  localparam [REL_W:0] RMAG_LIMIT = IMT_RMAG_MAX[REL_W:0];

  genvar i;
  genvar m;

  // Add a clipped extrinsic value to C
  // A zero sum keeps the sign of C.
  function automatic [REL_W:0] add_to_c;
    input cs;
    input [CMAG_W-1:0] cm;
    input x_neg;
    input [PARAM_W-1:0] x_mag;
    reg [PARAM_W:0] sum;
    begin
      if (cs == x_neg) begin
        sum = {2'b00, cm} + {1'b0, x_mag};
      end else if ({1'b0, cm} >= x_mag) begin
        sum = {2'b00, cm} - {1'b0, x_mag};
      end else begin
        sum = {1'b0, x_mag} - {2'b00, cm};
      end
      add_to_c[REL_W] = (cs != x_neg && x_mag > {1'b0, cm}) ? x_neg : cs;
      add_to_c[REL_W-1:0] = (sum > RMAG_LIMIT) ? RMAG_LIMIT[REL_W-1:0] : sum[REL_W-1:0];
    end
  endfunction

  // Order the valid patterns by metric, ties to the lower index
  reg [PATTERNS*PATTERNS-1:0] ext_before;
  reg [PATTERNS-1:0] ext_dsel;

  always @* begin : c_order_patterns
    integer t;
    integer u;
    for (t = 0; t < PATTERNS; t = t + 1) begin
      for (u = 0; u < PATTERNS; u = u + 1) begin
        if (u == t) begin
          ext_before[u*PATTERNS+t] = 1'b0;
        end else if (u < t) begin
          ext_before[u*PATTERNS+t] = ext_valid_s9[u]
              & (ext_metric_s9[u*METRIC_W+:METRIC_W] <= ext_metric_s9[t*METRIC_W+:METRIC_W]);
        end else begin
          ext_before[u*PATTERNS+t] = ext_valid_s9[u]
              & (ext_metric_s9[u*METRIC_W+:METRIC_W] < ext_metric_s9[t*METRIC_W+:METRIC_W]);
        end
      end
    end
    for (t = 0; t < PATTERNS; t = t + 1) begin
      ext_dsel[t] = ext_valid_s9[t];
      for (u = 0; u < PATTERNS; u = u + 1) begin
        ext_dsel[t] = ext_dsel[t] & ~ext_before[u*PATTERNS+t];
      end
    end
  end

  // Select the decision
  reg [METRIC_W-1:0] ext_md;
  reg [SLOTS-1:0] ext_indd;
  reg [LRP-1:0] ext_dflip;
  reg ext_dcorr;
  reg [POS_W-1:0] ext_derr;

  always @* begin : c_select_decision
    integer t;
    ext_md = {METRIC_W{1'b0}};
    ext_indd = {SLOTS{1'b0}};
    ext_dflip = {LRP{1'b0}};
    ext_dcorr = 1'b0;
    ext_derr = {POS_W{1'b0}};
    for (t = 0; t < PATTERNS; t = t + 1) begin
      ext_md = ext_md | ({METRIC_W{ext_dsel[t]}} & ext_metric_s9[t*METRIC_W+:METRIC_W]);
      ext_indd = ext_indd | ({SLOTS{ext_dsel[t]}} & ext_ind_s9[t*SLOTS+:SLOTS]);
      ext_dflip = ext_dflip | ({LRP{ext_dsel[t]}} & t[LRP-1:0]);
      ext_dcorr = ext_dcorr | (ext_dsel[t] & ext_corr_s9[t]);
      ext_derr = ext_derr | ({POS_W{ext_dsel[t]}} & ext_slot_pos_s9[(LRP+t)*POS_W+:POS_W]);
    end
  end

  // Keep the order matrix without its diagonal
  // No pattern is ahead of itself, and pattern 0 flips nothing, so its
  // metric fits the width of one reliability.
  reg [PATTERNS*(PATTERNS-1)-1:0] ext_order_s10;
  wire [PATTERNS*(PATTERNS-1)-1:0] ext_order;
  wire [PATTERNS*PATTERNS-1:0] ext_before_s10;
  reg [REL_W-1:0] ext_metric_hard_s10;
  reg [(PATTERNS-1)*METRIC_W-1:0] ext_metric_flip_s10;
  wire [PATTERNS*METRIC_W-1:0] ext_metric_s10;

  generate
    for (i = 0; i < PATTERNS; i = i + 1) begin : g_order_row
      for (m = 0; m < PATTERNS; m = m + 1) begin : g_order_column
        if (m == i) begin : g_self
          assign ext_before_s10[i*PATTERNS+m] = 1'b0;
        end else begin : g_other
          localparam integer PLACE = i * (PATTERNS - 1) + ((m < i) ? m : m - 1);
          assign ext_order[PLACE] = ext_before[i*PATTERNS+m];
          assign ext_before_s10[i*PATTERNS+m] = ext_order_s10[PLACE];
        end
      end
    end
  endgenerate

  assign ext_metric_s10 = {ext_metric_flip_s10, {METRIC_W - REL_W{1'b0}}, ext_metric_hard_s10};

  reg [METRIC_W-1:0] ext_md_s10;
  reg [SLOTS-1:0] ext_indd_s10;
  reg [LRP-1:0] ext_dflip_s10;
  reg ext_dcorr_s10;
  reg [POS_W-1:0] ext_derr_s10;
  reg [PATTERNS-1:0] ext_valid_s10;
  reg [PATTERNS*SLOTS-1:0] ext_ind_s10;
  reg [SLOTS*POS_W-1:0] ext_slot_pos_s10;
  reg [SLOTS-1:LRP] ext_slot_first_s10;
  reg [SLOTS-1:0] ext_slot_y_s10;
  reg [SLOTS*REL_W-1:0] ext_slot_rel_s10;
  reg [SLOTS-1:0] ext_slot_cs_s10;
  reg [SLOTS*CMAG_W-1:0] ext_slot_cm_s10;

  always @(posedge clk) begin
    if (ext_load_s10) begin
      ext_order_s10       <= ext_order;
      ext_md_s10          <= ext_md;
      ext_indd_s10        <= ext_indd;
      ext_dflip_s10       <= ext_dflip;
      ext_dcorr_s10       <= ext_dcorr;
      ext_derr_s10        <= ext_derr;
      ext_metric_hard_s10 <= ext_metric_s9[0+:REL_W];
      ext_metric_flip_s10 <= ext_metric_s9[PATTERNS*METRIC_W-1:METRIC_W];
      ext_valid_s10       <= ext_valid_s9;
      ext_ind_s10         <= ext_ind_s9;
      ext_slot_pos_s10    <= ext_slot_pos_s9;
      ext_slot_first_s10  <= ext_slot_first_s9;
      ext_slot_y_s10      <= ext_slot_y_s9;
      ext_slot_rel_s10    <= ext_slot_rel_s9;
      ext_slot_cs_s10     <= ext_slot_cs_s9;
      ext_slot_cm_s10     <= ext_slot_cm_s9;
    end
  end

  // Find the best competitor at each slot
  reg [PATTERNS*SLOTS-1:0] ext_differs;
  reg [PATTERNS*SLOTS-1:0] ext_csel;
  reg [SLOTS-1:0] ext_has;
  reg [SLOTS*METRIC_W-1:0] ext_mc;

  always @* begin : c_find_competitors
    integer s;
    integer t;
    integer u;
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (t = 0; t < PATTERNS; t = t + 1) begin
        ext_differs[t*SLOTS+s] = ext_valid_s10[t] & (ext_ind_s10[t*SLOTS+s] ^ ext_indd_s10[s]);
      end
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      ext_has[s] = 1'b0;
      ext_mc[s*METRIC_W+:METRIC_W] = {METRIC_W{1'b0}};
      for (t = 0; t < PATTERNS; t = t + 1) begin
        ext_csel[t*SLOTS+s] = ext_differs[t*SLOTS+s];
        for (u = 0; u < PATTERNS; u = u + 1) begin
          ext_csel[t*SLOTS+s] = ext_csel[t*SLOTS+s]
              & ~(ext_differs[u*SLOTS+s] & ext_before_s10[u*PATTERNS+t]);
        end
        ext_has[s] = ext_has[s] | ext_differs[t*SLOTS+s];
        ext_mc[s*METRIC_W+:METRIC_W] = ext_mc[s*METRIC_W+:METRIC_W]
            | ({METRIC_W{ext_csel[t*SLOTS+s]}} & ext_metric_s10[t*METRIC_W+:METRIC_W]);
      end
    end
  end

  reg [METRIC_W-1:0] ext_md_s11;
  reg [SLOTS*METRIC_W-1:0] ext_mc_s11;
  reg [SLOTS-1:0] ext_has_s11;
  reg [SLOTS-1:0] ext_indd_s11;
  reg [LRP-1:0] ext_dflip_s11;
  reg ext_dcorr_s11;
  reg [POS_W-1:0] ext_derr_s11;
  reg [SLOTS*POS_W-1:0] ext_slot_pos_s11;
  reg [SLOTS-1:LRP] ext_slot_first_s11;
  reg [SLOTS-1:0] ext_slot_y_s11;
  reg [SLOTS*REL_W-1:0] ext_slot_rel_s11;
  reg [SLOTS-1:0] ext_slot_cs_s11;
  reg [SLOTS*CMAG_W-1:0] ext_slot_cm_s11;

  always @(posedge clk) begin
    if (ext_load_s11) begin
      ext_md_s11         <= ext_md_s10;
      ext_mc_s11         <= ext_mc;
      ext_has_s11        <= ext_has;
      ext_indd_s11       <= ext_indd_s10;
      ext_dflip_s11      <= ext_dflip_s10;
      ext_dcorr_s11      <= ext_dcorr_s10;
      ext_derr_s11       <= ext_derr_s10;
      ext_slot_pos_s11   <= ext_slot_pos_s10;
      ext_slot_first_s11 <= ext_slot_first_s10;
      ext_slot_y_s11     <= ext_slot_y_s10;
      ext_slot_rel_s11   <= ext_slot_rel_s10;
      ext_slot_cs_s11    <= ext_slot_cs_s10;
      ext_slot_cm_s11    <= ext_slot_cm_s10;
    end
  end

  // Form W at each slot
  reg [SLOTS*METRIC_W-1:0] ext_wmag;
  reg [SLOTS-1:0] ext_wneg;

  always @* begin : c_form_w
    integer s;
    reg slot_dec;
    reg signed [W_W-1:0] gap;
    reg signed [W_W-1:0] rv;
    reg signed [W_W-1:0] w;
    reg [PARAM_W-1:0] slot_beta;
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_dec = ext_slot_y_s11[s] ^ ext_indd_s11[s];
      gap = $signed({2'b00, ext_mc_s11[s*METRIC_W+:METRIC_W]}) - $signed({2'b00, ext_md_s11});
      rv = $signed({{W_W - REL_W{1'b0}}, ext_slot_rel_s11[s*REL_W+:REL_W]});
      if (slot_dec) gap = -gap;
      if (ext_slot_y_s11[s]) rv = -rv;
      w = gap - rv;
      slot_beta = (ext_slot_rel_s11[s*REL_W+:REL_W] == {REL_W{1'b0}}) ? {PARAM_W{1'b0}} : ext_beta_s11;
      if (!ext_has_s11[s]) begin
        ext_wmag[s*METRIC_W+:METRIC_W] = {{METRIC_W - PARAM_W{1'b0}}, slot_beta};
        ext_wneg[s] = slot_dec;
      end else if (w < 0) begin
        w = -w;
        ext_wmag[s*METRIC_W+:METRIC_W] = w[METRIC_W-1:0];
        ext_wneg[s] = 1'b1;
      end else begin
        ext_wmag[s*METRIC_W+:METRIC_W] = w[METRIC_W-1:0];
        ext_wneg[s] = 1'b0;
      end
    end
  end

  // Form the decision at every position
  reg [N-1:0] ext_dec;

  always @* begin : c_form_decision
    integer j;
    integer k;
    for (j = 0; j < N; j = j + 1) begin
      ext_dec[j] = ext_y_s11[j] ^ (ext_dcorr_s11 & (ext_derr_s11 == j[POS_W-1:0]));
      for (k = 0; k < LRP; k = k + 1) begin
        if (ext_slot_pos_s11[k*POS_W+:POS_W] == j[POS_W-1:0])
          ext_dec[j] = ext_dec[j] ^ ext_dflip_s11[k];
      end
    end
  end

  // Scale beta for positions without a competitor
  // The low four bits of each rounded product are dropped by the scaling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*PARAM_W-1:0] ext_beta_prod = ext_beta_s11 * ext_alpha_s11;
  wire [2*PARAM_W-1:0] ext_beta_round = ext_beta_prod + 8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*PARAM_W-5:0] ext_beta_scaled = ext_beta_round[2*PARAM_W-1:4];
  wire [PARAM_W-1:0] ext_xdef = (ext_beta_scaled > {1'b0, ext_clip_s11}) ? ext_clip_s11
                                                                         : ext_beta_scaled[PARAM_W-1:0];

  reg [SLOTS*METRIC_W-1:0] ext_wmag_s12;
  reg [SLOTS-1:0] ext_wneg_s12;
  reg [SLOTS*POS_W-1:0] ext_slot_pos_s12;
  reg [SLOTS-1:LRP] ext_slot_first_s12;
  reg [SLOTS-1:0] ext_slot_cs_s12;
  reg [SLOTS*CMAG_W-1:0] ext_slot_cm_s12;
  reg [N-1:0] ext_dec_s12;
  reg [PARAM_W-1:0] ext_xdef_s12;

  always @(posedge clk) begin
    if (ext_load_s12) begin
      ext_wmag_s12       <= ext_wmag;
      ext_wneg_s12       <= ext_wneg;
      ext_slot_pos_s12   <= ext_slot_pos_s11;
      ext_slot_first_s12 <= ext_slot_first_s11;
      ext_slot_cs_s12    <= ext_slot_cs_s11;
      ext_slot_cm_s12    <= ext_slot_cm_s11;
      ext_dec_s12        <= ext_dec;
      ext_xdef_s12       <= ext_xdef;
    end
  end

  // Scale by alpha, rounding half away from zero
  reg [SLOTS*AMAG_W-1:0] ext_amag;

  always @* begin : c_scale_alpha
    integer s;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PROD_W-1:0] prod;
    /* verilator lint_on UNUSEDSIGNAL */
    for (s = 0; s < SLOTS; s = s + 1) begin
      prod = ext_wmag_s12[s*METRIC_W+:METRIC_W] * ext_alpha_s12 + 8;
      ext_amag[s*AMAG_W+:AMAG_W] = prod[PROD_W-1:4];
    end
  end

  reg [SLOTS*AMAG_W-1:0] ext_amag_s13;
  reg [SLOTS-1:0] ext_wneg_s13;
  reg [SLOTS*POS_W-1:0] ext_slot_pos_s13;
  reg [SLOTS-1:LRP] ext_slot_first_s13;
  reg [SLOTS-1:0] ext_slot_cs_s13;
  reg [SLOTS*CMAG_W-1:0] ext_slot_cm_s13;
  reg [N-1:0] ext_dec_s13;
  reg [PARAM_W-1:0] ext_xdef_s13;

  always @(posedge clk) begin
    if (ext_load_s13) begin
      ext_amag_s13       <= ext_amag;
      ext_wneg_s13       <= ext_wneg_s12;
      ext_slot_pos_s13   <= ext_slot_pos_s12;
      ext_slot_first_s13 <= ext_slot_first_s12;
      ext_slot_cs_s13    <= ext_slot_cs_s12;
      ext_slot_cm_s13    <= ext_slot_cm_s12;
      ext_dec_s13        <= ext_dec_s12;
      ext_xdef_s13       <= ext_xdef_s12;
    end
  end

  // Clip and add C at each slot
  reg [  SLOTS*PARAM_W-1:0] ext_xmag;
  reg [SLOTS*(REL_W+1)-1:0] ext_slot_r;

  always @* begin : c_clip_slots
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (ext_amag_s13[s*AMAG_W+:AMAG_W] > {{AMAG_W - PARAM_W{1'b0}}, ext_clip_s13}) begin
        ext_xmag[s*PARAM_W+:PARAM_W] = ext_clip_s13;
      end else begin
        ext_xmag[s*PARAM_W+:PARAM_W] = ext_amag_s13[s*AMAG_W+:PARAM_W];
      end
      ext_slot_r[s*(REL_W+1)+:REL_W+1] = add_to_c(
        ext_slot_cs_s13[s],
        ext_slot_cm_s13[s*CMAG_W+:CMAG_W],
        ext_wneg_s13[s],
        ext_xmag[s*PARAM_W+:PARAM_W]
      );
    end
  end

  // Add the beta term at every position
  // A position without reliability takes a zero term and keeps C.
  reg [N*(REL_W+1)-1:0] ext_def_r;

  always @* begin : c_add_beta
    integer j;
    reg [PARAM_W-1:0] term;
    for (j = 0; j < N; j = j + 1) begin
      term = ext_rel_zero_s13[j] ? {PARAM_W{1'b0}} : ext_xdef_s13;
      ext_def_r[j*(REL_W+1)+:REL_W+1] =
          add_to_c(ext_cs_s13[j], ext_cm_s13[j*CMAG_W+:CMAG_W], ext_dec_s13[j], term);
    end
  end

  reg [SLOTS*(REL_W+1)-1:0] ext_slot_r_s14;
  reg [SLOTS*POS_W-1:0] ext_slot_pos_s14;
  reg [SLOTS-1:LRP] ext_slot_first_s14;
  reg [N*(REL_W+1)-1:0] ext_def_r_s14;
  reg [N-1:0] ext_dec_s14;

  always @(posedge clk) begin
    if (ext_load_s14) begin
      ext_slot_r_s14     <= ext_slot_r;
      ext_slot_pos_s14   <= ext_slot_pos_s13;
      ext_slot_first_s14 <= ext_slot_first_s13;
      ext_def_r_s14      <= ext_def_r;
      ext_dec_s14        <= ext_dec_s13;
    end
  end

  // Scatter the slot results back to their positions
  wire [SLOTS-1:0] ext_slot_write_s14 = {ext_slot_first_s14, {LRP{1'b1}}};
  reg [N*SLOTS-1:0] ext_hit;
  reg [N*(REL_W+1)-1:0] ext_r;

  always @* begin : c_scatter_slots
    integer j;
    integer s;
    for (j = 0; j < N; j = j + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        ext_hit[j*SLOTS+s] = ext_slot_write_s14[s] & (ext_slot_pos_s14[s*POS_W+:POS_W] == j[POS_W-1:0]);
      end
      if (|ext_hit[j*SLOTS+:SLOTS]) begin
        ext_r[j*(REL_W+1)+:REL_W+1] = {REL_W + 1{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
          ext_r[j*(REL_W+1)+:REL_W+1] = ext_r[j*(REL_W+1)+:REL_W+1]
              | ({REL_W + 1{ext_hit[j*SLOTS+s]}} & ext_slot_r_s14[s*(REL_W+1)+:REL_W+1]);
        end
      end else begin
        ext_r[j*(REL_W+1)+:REL_W+1] = ext_def_r_s14[j*(REL_W+1)+:REL_W+1];
      end
    end
  end

  always @(posedge clk) begin : r_output
    integer j;
    if (ext_load_s15) begin
      for (j = 0; j < N; j = j + 1) begin
        ext_rs_s15[j] <= ext_r[j*(REL_W+1)+REL_W];
        ext_rm_s15[j*REL_W+:REL_W] <= ext_r[j*(REL_W+1)+:REL_W];
      end
      ext_dec_s15 <= ext_dec_s14;
    end
  end

endmodule
