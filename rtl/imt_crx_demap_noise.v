// Demapper noise-variance estimate and reciprocal

module imt_crx_demap_noise (
    input wire clk,
    input wire rst_n,

    input wire        pil_valid,
    input wire [15:0] pil_tag,

    input wire         d0_valid,
    input wire [ 15:0] d0_tag,
    input wire [ 20:0] d0_counted,
    input wire [419:0] d0_x,
    input wire [419:0] d0_y,

    output reg [ 8:0] recip_x,
    output reg [ 8:0] recip_y,
    output reg [ 4:0] shift_x,
    output reg [ 4:0] shift_y,
    output reg [15:0] noise_x,
    output reg [15:0] noise_y
);

  `include "imt_crx_params.vh"
  `include "imt_crx_demap.vh"
  `include "imt_crx_recip.vh"

  localparam integer POLS = 2;
  localparam integer RANK_W = 5;
  localparam integer GROUP_RANK_W = 3;
  localparam integer SQ_W = 18;
  localparam integer GROUPS = 3;
  localparam integer GROUP_SYMS = 7;
  localparam integer PART_W = CRX_DEM_ERR_W + 3;
  localparam integer WORD_SUM_W = CRX_DEM_ERR_W + 5;
  localparam integer DIST_W = CRX_SYM_W;
  localparam integer INIT_LEAD = 9;
  localparam integer INIT_SHIFT_VALUE = INIT_LEAD + CRX_DEM_SHIFT_BIAS;
  localparam integer TWO_L_VALUE = 2 * CRX_LVL;
  localparam integer THREE_L_VALUE = 3 * CRX_LVL;
  localparam integer LEAD_TOP_VALUE = CRX_DEM_NOISE_W - 1;
  localparam [CRX_DEM_COUNT_W-1:0] WINDOW = CRX_NOISE_SYMS[CRX_DEM_COUNT_W-1:0];
  localparam [CRX_DEM_NOISE_W-1:0] NOISE_INIT = CRX_DEM_NOISE_INIT[CRX_DEM_NOISE_W-1:0];
  localparam [CRX_TAG_W-1:0] APPLY_DELAY = CRX_DEM_NOISE_DELAY[CRX_TAG_W-1:0];
  localparam [CRX_DEM_SHIFT_W-1:0] INIT_SHIFT = INIT_SHIFT_VALUE[CRX_DEM_SHIFT_W-1:0];
  localparam [CRX_DEM_SHIFT_W-1:0] SHIFT_BIAS = CRX_DEM_SHIFT_BIAS[CRX_DEM_SHIFT_W-1:0];
  localparam [CRX_DEM_LEAD_W-1:0] LEAD_TOP = LEAD_TOP_VALUE[CRX_DEM_LEAD_W-1:0];
  localparam [CRX_DEM_RECIP_W-1:0] INIT_RECIP = CRX_DEM_RECIP_TABLE[0+:CRX_DEM_RECIP_W];
  localparam signed [DIST_W-1:0] TWO_L = TWO_L_VALUE[DIST_W-1:0];
  localparam signed [DIST_W-1:0] ONE_L = CRX_LVL[DIST_W-1:0];
  localparam signed [DIST_W-1:0] THREE_L = THREE_L_VALUE[DIST_W-1:0];

  genvar j;
  genvar p;
  integer k;
  integer b;
  integer g;

  // Squared distance of one dimension from its decision
  function automatic [SQ_W-1:0] dist_sq;
    input signed [DIST_W-1:0] value;
    reg signed [DIST_W-1:0] offset;
    reg [DIST_W-2:0] offset_abs;
    begin
      if (value >= TWO_L) begin
        offset = value - THREE_L;
      end else if (value >= 0) begin
        offset = value - ONE_L;
      end else if (value >= -TWO_L) begin
        offset = value + ONE_L;
      end else begin
        offset = value + THREE_L;
      end
      offset_abs = offset[DIST_W-1] ? -offset[DIST_W-2:0] : offset[DIST_W-2:0];
      dist_sq = offset_abs * offset_abs;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counted symbols, their rank inside their group of seven lanes and their errors

  reg [CRX_SYMS*GROUP_RANK_W-1:0] group_rank_d0;
  reg [GROUPS*GROUP_RANK_W-1:0] group_total_d0;
  reg [GROUP_RANK_W-1:0] group_count;
  wire [RANK_W-1:0] total_d0 = {2'b00, group_total_d0[0+:GROUP_RANK_W]}
      + {2'b00, group_total_d0[GROUP_RANK_W+:GROUP_RANK_W]}
      + {2'b00, group_total_d0[2*GROUP_RANK_W+:GROUP_RANK_W]};

  always @* begin
    group_rank_d0  = {(CRX_SYMS * GROUP_RANK_W) {1'b0}};
    group_total_d0 = {(GROUPS * GROUP_RANK_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_count = {GROUP_RANK_W{1'b0}};
      for (k = g * GROUP_SYMS; k < (g + 1) * GROUP_SYMS; k = k + 1) begin
        group_rank_d0[k*GROUP_RANK_W+:GROUP_RANK_W] = group_count;
        group_count = group_count + {{(GROUP_RANK_W - 1) {1'b0}}, d0_counted[k]};
      end
      group_total_d0[g*GROUP_RANK_W+:GROUP_RANK_W] = group_count;
    end
  end

  reg n1_valid;
  reg [CRX_TAG_W-1:0] n1_tag;
  reg [CRX_SYMS-1:0] n1_counted;
  reg [CRX_SYMS*GROUP_RANK_W-1:0] n1_group_rank;
  reg [(GROUPS-1)*GROUP_RANK_W-1:0] n1_group_total;
  reg [RANK_W-1:0] n1_total;
  reg [POLS*CRX_SYMS*CRX_DEM_ERR_W-1:0] n1_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n1_valid <= 1'b0;
    end else begin
      n1_valid <= d0_valid;
    end
  end

  always @(posedge clk) begin
    if (d0_valid) begin
      n1_tag         <= d0_tag;
      n1_counted     <= d0_counted;
      n1_group_rank  <= group_rank_d0;
      n1_group_total <= group_total_d0[(GROUPS-1)*GROUP_RANK_W-1:0];
      n1_total       <= total_d0;
      for (k = 0; k < CRX_SYMS; k = k + 1) begin
        n1_err[k*CRX_DEM_ERR_W+:CRX_DEM_ERR_W] <= dist_sq(
            d0_x[k*CRX_CSYM_W+:CRX_SYM_W]
        ) + dist_sq(
            d0_x[k*CRX_CSYM_W+CRX_SYM_W+:CRX_SYM_W]
        );
        n1_err[(CRX_SYMS+k)*CRX_DEM_ERR_W+:CRX_DEM_ERR_W] <= dist_sq(
            d0_y[k*CRX_CSYM_W+:CRX_SYM_W]
        ) + dist_sq(
            d0_y[k*CRX_CSYM_W+CRX_SYM_W+:CRX_SYM_W]
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window cut: take the first symbols up to 1,024 and drop the rest of that word

  reg [CRX_DEM_COUNT_W-1:0] win_count_q;
  wire [CRX_DEM_COUNT_W-1:0] win_need = WINDOW - win_count_q;
  wire win_end_n1 = {{(CRX_DEM_COUNT_W - RANK_W) {1'b0}}, n1_total} >= win_need;
  wire [CRX_SYMS-1:0] include_n1;
  wire [GROUPS*RANK_W-1:0] group_base_n1;

  // Rank in the word is the rank in the group plus the counted lanes of the groups before it
  assign group_base_n1[0+:RANK_W] = {RANK_W{1'b0}};
  assign group_base_n1[RANK_W+:RANK_W] = {2'b00, n1_group_total[0+:GROUP_RANK_W]};
  assign group_base_n1[2*RANK_W+:RANK_W] = {2'b00, n1_group_total[0+:GROUP_RANK_W]}
      + {2'b00, n1_group_total[GROUP_RANK_W+:GROUP_RANK_W]};

  generate
    for (j = 0; j < CRX_SYMS; j = j + 1) begin : g_include
      wire [RANK_W-1:0] rank = group_base_n1[(j/GROUP_SYMS)*RANK_W+:RANK_W]
          + {2'b00, n1_group_rank[j*GROUP_RANK_W+:GROUP_RANK_W]};
      assign include_n1[j] = n1_counted[j]
          && ({{(CRX_DEM_COUNT_W - RANK_W) {1'b0}}, rank} < win_need);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= {CRX_DEM_COUNT_W{1'b0}};
    end else if (n1_valid) begin
      win_count_q <= win_end_n1 ? {CRX_DEM_COUNT_W{1'b0}}
          : win_count_q + {{(CRX_DEM_COUNT_W - RANK_W) {1'b0}}, n1_total};
    end
  end

  reg n2_valid;
  reg n2_end;
  reg [CRX_TAG_W-1:0] n2_tag;
  reg [POLS*CRX_SYMS*CRX_DEM_ERR_W-1:0] n2_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n2_valid <= 1'b0;
    end else begin
      n2_valid <= n1_valid;
    end
  end

  always @(posedge clk) begin
    if (n1_valid) begin
      n2_end <= win_end_n1;
      n2_tag <= n1_tag;
      for (k = 0; k < POLS * CRX_SYMS; k = k + 1) begin
        n2_err[k*CRX_DEM_ERR_W+:CRX_DEM_ERR_W] <= {CRX_DEM_ERR_W{include_n1[k%CRX_SYMS]}}
            & n1_err[k*CRX_DEM_ERR_W+:CRX_DEM_ERR_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word sums in two adder stages

  reg [POLS*GROUPS*PART_W-1:0] part_n2;

  always @* begin
    part_n2 = {(POLS * GROUPS * PART_W) {1'b0}};
    for (k = 0; k < POLS * CRX_SYMS; k = k + 1) begin
      part_n2[((k/CRX_SYMS)*GROUPS+(k%CRX_SYMS)/GROUP_SYMS)*PART_W+:PART_W] =
          part_n2[((k/CRX_SYMS)*GROUPS+(k%CRX_SYMS)/GROUP_SYMS)*PART_W+:PART_W]
          + {{(PART_W - CRX_DEM_ERR_W) {1'b0}}, n2_err[k*CRX_DEM_ERR_W+:CRX_DEM_ERR_W]};
    end
  end

  reg n3_valid;
  reg n3_end;
  reg [CRX_TAG_W-1:0] n3_tag;
  reg [POLS*GROUPS*PART_W-1:0] n3_part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n3_valid <= 1'b0;
    end else begin
      n3_valid <= n2_valid;
    end
  end

  always @(posedge clk) begin
    if (n2_valid) begin
      n3_end  <= n2_end;
      n3_tag  <= n2_tag;
      n3_part <= part_n2;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate the window and form each estimate, saturated at 65535

  reg est_new;
  reg [CRX_TAG_W-1:0] est_tag;
  reg [POLS*CRX_DEM_NOISE_W-1:0] est_noise;
  wire [POLS*CRX_DEM_ACC_W-1:0] acc_next;
  wire [POLS*CRX_DEM_NOISE_W-1:0] noise_n3;

  generate
    for (p = 0; p < POLS; p = p + 1) begin : g_acc
      reg [CRX_DEM_ACC_W-1:0] acc_q;
      wire [WORD_SUM_W-1:0] word_sum =
          {{(WORD_SUM_W - PART_W) {1'b0}}, n3_part[(p*GROUPS+0)*PART_W+:PART_W]}
          + {{(WORD_SUM_W - PART_W) {1'b0}}, n3_part[(p*GROUPS+1)*PART_W+:PART_W]}
          + {{(WORD_SUM_W - PART_W) {1'b0}}, n3_part[(p*GROUPS+2)*PART_W+:PART_W]};
      wire [CRX_DEM_ACC_W-CRX_DEM_NOISE_SHIFT-1:0] mean;

      assign acc_next[p*CRX_DEM_ACC_W+:CRX_DEM_ACC_W] = acc_q
          + {{(CRX_DEM_ACC_W - WORD_SUM_W) {1'b0}}, word_sum};
      assign mean = acc_next[p*CRX_DEM_ACC_W+CRX_DEM_NOISE_SHIFT+:CRX_DEM_ACC_W-CRX_DEM_NOISE_SHIFT];
      assign noise_n3[p*CRX_DEM_NOISE_W+:CRX_DEM_NOISE_W] =
          (|mean[CRX_DEM_ACC_W-CRX_DEM_NOISE_SHIFT-1:CRX_DEM_NOISE_W]) ? {CRX_DEM_NOISE_W{1'b1}}
          : mean[CRX_DEM_NOISE_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q <= {CRX_DEM_ACC_W{1'b0}};
        end else if (n3_valid) begin
          acc_q <= n3_end ? {CRX_DEM_ACC_W{1'b0}} : acc_next[p*CRX_DEM_ACC_W+:CRX_DEM_ACC_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_new <= 1'b0;
    end else begin
      est_new <= n3_valid && n3_end;
    end
  end

  always @(posedge clk) begin
    if (n3_valid && n3_end) begin
      est_tag   <= n3_tag + APPLY_DELAY;
      est_noise <= noise_n3;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize by the leading one

  reg lead_new;
  reg [CRX_TAG_W-1:0] lead_tag;
  reg [POLS*CRX_DEM_NOISE_W-1:0] lead_noise;
  reg [POLS*CRX_DEM_LEAD_W-1:0] lead_pos;
  reg [POLS*CRX_DEM_RECIP_IDX_W-1:0] lead_index;
  reg [POLS*CRX_DEM_LEAD_W-1:0] lead_pos_est;
  reg [POLS*CRX_DEM_RECIP_IDX_W-1:0] lead_index_est;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the six bits below the leading one index the table
  reg [CRX_DEM_NOISE_W-1:0] norm_est;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the leading one of max(N, 1) and the six bits below it
  always @* begin
    lead_pos_est   = {(POLS * CRX_DEM_LEAD_W) {1'b0}};
    lead_index_est = {(POLS * CRX_DEM_RECIP_IDX_W) {1'b0}};
    for (k = 0; k < POLS; k = k + 1) begin
      for (b = 1; b < CRX_DEM_NOISE_W; b = b + 1) begin
        if (est_noise[k*CRX_DEM_NOISE_W+b]) begin
          lead_pos_est[k*CRX_DEM_LEAD_W+:CRX_DEM_LEAD_W] = b[CRX_DEM_LEAD_W-1:0];
        end
      end
      norm_est = est_noise[k*CRX_DEM_NOISE_W+:CRX_DEM_NOISE_W]
          << (LEAD_TOP - lead_pos_est[k*CRX_DEM_LEAD_W+:CRX_DEM_LEAD_W]);
      lead_index_est[k*CRX_DEM_RECIP_IDX_W+:CRX_DEM_RECIP_IDX_W] =
          norm_est[CRX_DEM_NOISE_W-2-:CRX_DEM_RECIP_IDX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_new <= 1'b0;
    end else begin
      lead_new <= est_new;
    end
  end

  always @(posedge clk) begin
    if (est_new) begin
      lead_tag   <= est_tag;
      lead_noise <= est_noise;
      lead_pos   <= lead_pos_est;
      lead_index <= lead_index_est;
    end
  end

  // ---------------------------------------------------------------------------
  // Table lookup, then hold the estimate until its word arrives

  reg pend_valid;
  reg [CRX_TAG_W-1:0] pend_tag;
  reg [POLS*CRX_DEM_NOISE_W-1:0] pend_noise;
  reg [POLS*CRX_DEM_RECIP_W-1:0] pend_recip;
  reg [POLS*CRX_DEM_SHIFT_W-1:0] pend_shift;
  wire apply = pend_valid && pil_valid && (pil_tag == pend_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (lead_new) begin
      pend_valid <= 1'b1;
    end else if (apply) begin
      pend_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lead_new) begin
      pend_tag   <= lead_tag;
      pend_noise <= lead_noise;
      for (k = 0; k < POLS; k = k + 1) begin
        pend_recip[k*CRX_DEM_RECIP_W+:CRX_DEM_RECIP_W] <= CRX_DEM_RECIP_TABLE[
            lead_index[k*CRX_DEM_RECIP_IDX_W+:CRX_DEM_RECIP_IDX_W]*CRX_DEM_RECIP_W+:CRX_DEM_RECIP_W];
        pend_shift[k*CRX_DEM_SHIFT_W+:CRX_DEM_SHIFT_W] <=
            {1'b0, lead_pos[k*CRX_DEM_LEAD_W+:CRX_DEM_LEAD_W]} + SHIFT_BIAS;
      end
    end
  end

  // Estimates in use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_x <= INIT_RECIP;
      recip_y <= INIT_RECIP;
      shift_x <= INIT_SHIFT;
      shift_y <= INIT_SHIFT;
      noise_x <= NOISE_INIT;
      noise_y <= NOISE_INIT;
    end else if (apply) begin
      recip_x <= pend_recip[0+:CRX_DEM_RECIP_W];
      recip_y <= pend_recip[CRX_DEM_RECIP_W+:CRX_DEM_RECIP_W];
      shift_x <= pend_shift[0+:CRX_DEM_SHIFT_W];
      shift_y <= pend_shift[CRX_DEM_SHIFT_W+:CRX_DEM_SHIFT_W];
      noise_x <= pend_noise[0+:CRX_DEM_NOISE_W];
      noise_y <= pend_noise[CRX_DEM_NOISE_W+:CRX_DEM_NOISE_W];
    end
  end

endmodule
