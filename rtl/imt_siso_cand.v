// Test patterns and candidate metrics

module imt_siso_cand (
    input  wire         clk,
    input  wire         cand_load_s5,
    input  wire         cand_load_s6,
    input  wire         cand_load_s7,
    input  wire         cand_load_s8,
    input  wire         cand_load_s9,
    input  wire [ 19:0] cand_rel,
    input  wire [ 27:0] cand_pos,
    input  wire [ 27:0] cand_col,
    input  wire [  6:0] cand_syn_s4,
    input  wire         cand_par_s4,
    input  wire [127:0] cand_y_s6,
    input  wire [639:0] cand_rel_s6,
    input  wire [127:0] cand_cs_s6,
    input  wire [511:0] cand_cm_s6,
    output wire [127:0] cand_metric_s9,
    output reg  [ 15:0] cand_valid_s9,
    output reg  [ 15:0] cand_corr_s9,
    output reg  [319:0] cand_ind_s9,
    output reg  [139:0] cand_slot_pos_s9,
    output reg  [ 19:4] cand_slot_first_s9,
    output reg  [ 19:0] cand_slot_y_s9,
    output reg  [ 99:0] cand_slot_rel_s9,
    output reg  [ 19:0] cand_slot_cs_s9,
    output reg  [ 79:0] cand_slot_cm_s9
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer N = IMT_N;
  localparam integer LRP = IMT_SISO_LRP;
  localparam integer PATTERNS = IMT_SISO_PATTERNS;
  localparam integer SLOTS = IMT_SISO_SLOTS;
  localparam integer REL_W = IMT_RMAG_W;
  localparam integer CMAG_W = IMT_CMAG_W;
  localparam integer POS_W = IMT_ROW_IDX_W;
  localparam integer SYN_W = IMT_SYN_W;
  localparam integer METRIC_W = IMT_METRIC_W;

  // Width of the flipped-reliability sum of pattern t
  function integer sum_width;
    input integer t;
    integer k;
    integer top;
    begin
      top = 0;
      for (k = 0; k < LRP; k = k + 1) begin
        if (t[k]) top = top + IMT_RMAG_MAX;
      end
      sum_width = $clog2(top + 1);
    end
  endfunction

  // Place of that sum in the packed registers, where pattern 0 takes none
  function integer sum_offset;
    input integer t;
    integer u;
    begin
      sum_offset = 0;
      for (u = 1; u < t; u = u + 1) begin
        sum_offset = sum_offset + sum_width(u);
      end
    end
  endfunction

  localparam integer SUM_W = sum_offset(PATTERNS);

  genvar i;

  // Flip the least reliable positions of each pattern
  reg [PATTERNS*SYN_W-1:0] cand_syn;
  reg [PATTERNS-1:0] cand_par;
  // Only the bits that each sum can reach are registered
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PATTERNS*METRIC_W-1:0] cand_base;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : c_flip_patterns
    integer k;
    integer t;
    for (t = 0; t < PATTERNS; t = t + 1) begin
      cand_syn[t*SYN_W+:SYN_W] = cand_syn_s4;
      cand_par[t] = cand_par_s4;
      cand_base[t*METRIC_W+:METRIC_W] = {METRIC_W{1'b0}};
      for (k = 0; k < LRP; k = k + 1) begin
        if (t[k]) begin
          cand_syn[t*SYN_W+:SYN_W] = cand_syn[t*SYN_W+:SYN_W] ^ cand_col[k*SYN_W+:SYN_W];
          cand_par[t] = ~cand_par[t];
          cand_base[t*METRIC_W+:METRIC_W] = cand_base[t*METRIC_W+:METRIC_W]
              + {{METRIC_W - REL_W{1'b0}}, cand_rel[k*REL_W+:REL_W]};
        end
      end
    end
  end

  // Pack the sums at the width that each pattern can reach
  // A sum of w reliabilities never needs more bits than w times the largest
  // reliability, so the upper bits are dropped and put back as zeros at stage 8.
  wire [SUM_W-1:0] cand_sum;
  reg [SUM_W-1:0] cand_sum_s8;
  wire [PATTERNS*METRIC_W-1:0] cand_base_s8;

  generate
    for (i = 1; i < PATTERNS; i = i + 1) begin : g_sum
      localparam integer LO = sum_offset(i);
      localparam integer WIDTH = sum_width(i);
      assign cand_sum[LO+:WIDTH] = cand_base[i*METRIC_W+:WIDTH];
      assign cand_base_s8[i*METRIC_W+:METRIC_W] = {
        {METRIC_W - WIDTH{1'b0}}, cand_sum_s8[LO+:WIDTH]
      };
    end
  endgenerate

  assign cand_base_s8[0+:METRIC_W] = {METRIC_W{1'b0}};

  reg [PATTERNS*SYN_W-1:0] cand_syn_s5;
  reg [PATTERNS-1:0] cand_par_s5;
  reg [SUM_W-1:0] cand_sum_s5;
  reg [LRP*POS_W-1:0] cand_pos_s5;

  always @(posedge clk) begin
    if (cand_load_s5) begin
      cand_syn_s5 <= cand_syn;
      cand_par_s5 <= cand_par;
      cand_sum_s5 <= cand_sum;
      cand_pos_s5 <= cand_pos;
    end
  end

  // Decode each pattern by syndrome
  // Odd parity with a zero syndrome corrects the parity position, which is
  // why the position table maps syndrome 0 to 127.
  wire [POS_W-1:0] syn_pos[0:N-1];

  generate
    for (i = 0; i < N; i = i + 1) begin : g_syn_pos
      assign syn_pos[i] = IMT_SYN_POS[i*POS_W+:POS_W];
    end
  endgenerate

  reg [PATTERNS*POS_W-1:0] cand_err;
  reg [PATTERNS-1:0] cand_valid;

  always @* begin : c_decode_patterns
    integer t;
    for (t = 0; t < PATTERNS; t = t + 1) begin
      cand_err[t*POS_W+:POS_W] = syn_pos[cand_syn_s5[t*SYN_W+:SYN_W]];
      cand_valid[t] = cand_par_s5[t] | ~|cand_syn_s5[t*SYN_W+:SYN_W];
    end
  end

  reg [PATTERNS*POS_W-1:0] cand_err_s6;
  reg [PATTERNS-1:0] cand_valid_s6;
  reg [PATTERNS-1:0] cand_corr_s6;
  reg [SUM_W-1:0] cand_sum_s6;
  reg [LRP*POS_W-1:0] cand_pos_s6;

  always @(posedge clk) begin
    if (cand_load_s6) begin
      cand_err_s6   <= cand_err;
      cand_valid_s6 <= cand_valid;
      cand_corr_s6  <= cand_par_s5;
      cand_sum_s6   <= cand_sum_s5;
      cand_pos_s6   <= cand_pos_s5;
    end
  end

  // Gather the soft values at each slot
  // Slots 0 to 3 hold the least reliable positions and slot 4 + t the
  // correction of pattern t.
  wire [SLOTS*POS_W-1:0] cand_slot_pos = {cand_err_s6, cand_pos_s6};
  wire [REL_W-1:0] rel_at[0:N-1];
  wire [CMAG_W-1:0] cm_at[0:N-1];

  generate
    for (i = 0; i < N; i = i + 1) begin : g_position
      assign rel_at[i] = cand_rel_s6[i*REL_W+:REL_W];
      assign cm_at[i]  = cand_cm_s6[i*CMAG_W+:CMAG_W];
    end
  endgenerate

  reg [SLOTS-1:0] cand_slot_y;
  reg [SLOTS*REL_W-1:0] cand_slot_rel;
  reg [SLOTS-1:0] cand_slot_cs;
  reg [SLOTS*CMAG_W-1:0] cand_slot_cm;

  always @* begin : c_gather_slots
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      cand_slot_y[s] = cand_y_s6[cand_slot_pos[s*POS_W+:POS_W]];
      cand_slot_rel[s*REL_W+:REL_W] = rel_at[cand_slot_pos[s*POS_W+:POS_W]];
      cand_slot_cs[s] = cand_cs_s6[cand_slot_pos[s*POS_W+:POS_W]];
      cand_slot_cm[s*CMAG_W+:CMAG_W] = cm_at[cand_slot_pos[s*POS_W+:POS_W]];
    end
  end

  reg [PATTERNS*POS_W-1:0] cand_err_s7;
  reg [PATTERNS-1:0] cand_valid_s7;
  reg [PATTERNS-1:0] cand_corr_s7;
  reg [SUM_W-1:0] cand_sum_s7;
  reg [LRP*POS_W-1:0] cand_pos_s7;
  reg [SLOTS-1:0] cand_slot_y_s7;
  reg [SLOTS*REL_W-1:0] cand_slot_rel_s7;
  reg [SLOTS-1:0] cand_slot_cs_s7;
  reg [SLOTS*CMAG_W-1:0] cand_slot_cm_s7;

  always @(posedge clk) begin
    if (cand_load_s7) begin
      cand_err_s7      <= cand_err_s6;
      cand_valid_s7    <= cand_valid_s6;
      cand_corr_s7     <= cand_corr_s6;
      cand_sum_s7      <= cand_sum_s6;
      cand_pos_s7      <= cand_pos_s6;
      cand_slot_y_s7   <= cand_slot_y;
      cand_slot_rel_s7 <= cand_slot_rel;
      cand_slot_cs_s7  <= cand_slot_cs;
      cand_slot_cm_s7  <= cand_slot_cm;
    end
  end

  // Match the corrections against the flipped positions
  reg [PATTERNS*LRP-1:0] cand_err_on_lrp;
  reg [PATTERNS*PATTERNS-1:0] cand_err_same;
  // Pattern 0 flips nothing, so its flag is not registered
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PATTERNS-1:0] cand_flip;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : c_match_errors
    integer t;
    integer k;
    integer u;
    for (t = 0; t < PATTERNS; t = t + 1) begin
      cand_flip[t] = 1'b0;
      for (k = 0; k < LRP; k = k + 1) begin
        cand_err_on_lrp[t*LRP+k] = cand_err_s7[t*POS_W+:POS_W] == cand_pos_s7[k*POS_W+:POS_W];
        if (t[k]) cand_flip[t] = cand_flip[t] | cand_err_on_lrp[t*LRP+k];
      end
      for (u = 0; u < PATTERNS; u = u + 1) begin
        cand_err_same[t*PATTERNS+u] = cand_err_s7[t*POS_W+:POS_W] == cand_err_s7[u*POS_W+:POS_W];
      end
    end
  end

  // Mark the slots that differ from the hard decision per pattern
  // Slots 0 to 3 always hold their position first, so only the correction
  // slots carry a flag.
  reg [PATTERNS*SLOTS-1:0] cand_ind;
  reg [SLOTS-1:LRP] cand_slot_first;

  always @* begin : c_mark_slots
    integer t;
    integer k;
    integer u;
    reg hit;
    for (t = 0; t < PATTERNS; t = t + 1) begin
      for (k = 0; k < LRP; k = k + 1) begin
        cand_ind[t*SLOTS+k] = t[k] ^ (cand_corr_s7[t] & cand_err_on_lrp[t*LRP+k]);
      end
      for (u = 0; u < PATTERNS; u = u + 1) begin
        hit = 1'b0;
        for (k = 0; k < LRP; k = k + 1) begin
          if (t[k]) hit = hit | cand_err_on_lrp[u*LRP+k];
        end
        cand_ind[t*SLOTS+LRP+u] = hit ^ (cand_corr_s7[t] & cand_err_same[t*PATTERNS+u]);
      end
    end
    for (u = 0; u < PATTERNS; u = u + 1) begin
      hit = |cand_err_on_lrp[u*LRP+:LRP];
      for (t = 0; t < PATTERNS; t = t + 1) begin
        if (t < u) hit = hit | (cand_corr_s7[t] & cand_err_same[t*PATTERNS+u]);
      end
      cand_slot_first[LRP+u] = cand_corr_s7[u] & ~hit;
    end
  end

  reg [PATTERNS-1:0] cand_valid_s8;
  reg [PATTERNS-1:0] cand_corr_s8;
  reg [PATTERNS-1:1] cand_flip_s8;
  reg [PATTERNS*SLOTS-1:0] cand_ind_s8;
  reg [SLOTS*POS_W-1:0] cand_slot_pos_s8;
  reg [SLOTS-1:LRP] cand_slot_first_s8;
  reg [SLOTS-1:0] cand_slot_y_s8;
  reg [SLOTS*REL_W-1:0] cand_slot_rel_s8;
  reg [SLOTS-1:0] cand_slot_cs_s8;
  reg [SLOTS*CMAG_W-1:0] cand_slot_cm_s8;

  always @(posedge clk) begin
    if (cand_load_s8) begin
      cand_sum_s8        <= cand_sum_s7;
      cand_valid_s8      <= cand_valid_s7;
      cand_corr_s8       <= cand_corr_s7;
      cand_flip_s8       <= cand_flip[PATTERNS-1:1];
      cand_ind_s8        <= cand_ind;
      cand_slot_pos_s8   <= {cand_err_s7, cand_pos_s7};
      cand_slot_first_s8 <= cand_slot_first;
      cand_slot_y_s8     <= cand_slot_y_s7;
      cand_slot_rel_s8   <= cand_slot_rel_s7;
      cand_slot_cs_s8    <= cand_slot_cs_s7;
      cand_slot_cm_s8    <= cand_slot_cm_s7;
    end
  end

  // Add or remove the correction in each metric
  // Pattern 0 flips nothing, so its metric is the reliability of its
  // correction or zero, and its upper bits are not registered.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PATTERNS*METRIC_W-1:0] cand_metric;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : c_add_correction
    integer t;
    reg [METRIC_W-1:0] rel_err;
    cand_metric[0+:METRIC_W] = {METRIC_W{1'b0}};
    if (cand_corr_s8[0]) begin
      cand_metric[0+:METRIC_W] = {{METRIC_W - REL_W{1'b0}}, cand_slot_rel_s8[LRP*REL_W+:REL_W]};
    end
    for (t = 1; t < PATTERNS; t = t + 1) begin
      rel_err = {{METRIC_W - REL_W{1'b0}}, cand_slot_rel_s8[(LRP+t)*REL_W+:REL_W]};
      if (!cand_corr_s8[t]) begin
        cand_metric[t*METRIC_W+:METRIC_W] = cand_base_s8[t*METRIC_W+:METRIC_W];
      end else if (cand_flip_s8[t]) begin
        cand_metric[t*METRIC_W+:METRIC_W] = cand_base_s8[t*METRIC_W+:METRIC_W] - rel_err;
      end else begin
        cand_metric[t*METRIC_W+:METRIC_W] = cand_base_s8[t*METRIC_W+:METRIC_W] + rel_err;
      end
    end
  end

  // Register the metrics, pattern 0 at the width of one reliability
  reg [REL_W-1:0] cand_metric_hard_s9;
  reg [(PATTERNS-1)*METRIC_W-1:0] cand_metric_flip_s9;

  assign cand_metric_s9 = {cand_metric_flip_s9, {METRIC_W - REL_W{1'b0}}, cand_metric_hard_s9};

  always @(posedge clk) begin
    if (cand_load_s9) begin
      cand_metric_hard_s9 <= cand_metric[0+:REL_W];
      cand_metric_flip_s9 <= cand_metric[PATTERNS*METRIC_W-1:METRIC_W];
      cand_valid_s9       <= cand_valid_s8;
      cand_corr_s9        <= cand_corr_s8;
      cand_ind_s9         <= cand_ind_s8;
      cand_slot_pos_s9    <= cand_slot_pos_s8;
      cand_slot_first_s9  <= cand_slot_first_s8;
      cand_slot_y_s9      <= cand_slot_y_s8;
      cand_slot_rel_s9    <= cand_slot_rel_s8;
      cand_slot_cs_s9     <= cand_slot_cs_s8;
      cand_slot_cm_s9     <= cand_slot_cm_s8;
    end
  end

endmodule
