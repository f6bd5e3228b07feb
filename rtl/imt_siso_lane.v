// SISO lane

module imt_siso_lane (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lane_in_valid,
    input  wire         lane_in_first,
    input  wire [  4:0] lane_in_alpha,
    input  wire [  4:0] lane_in_beta,
    input  wire [  4:0] lane_in_clip,
    input  wire [127:0] lane_in_r_sign,
    input  wire [639:0] lane_in_r_mag,
    input  wire [127:0] lane_in_c_sign,
    input  wire [511:0] lane_in_c_mag,
    output wire         lane_out_valid,
    output reg  [127:0] lane_out_r_sign,
    output reg  [639:0] lane_out_r_mag,
    output reg  [127:0] lane_out_dec,
    output reg  [127:0] lane_out_h
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer N = IMT_N;
  localparam integer STAGES = IMT_LANE_STAGES;
  localparam integer REL_W = IMT_RMAG_W;
  localparam integer CMAG_W = IMT_CMAG_W;
  localparam integer SYN_W = IMT_SYN_W;
  localparam integer PARAM_W = IMT_PARAM_W;

  // Stage valids
  reg [STAGES:1] lane_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= {STAGES{1'b0}};
    end else begin
      lane_valid <= {lane_valid[STAGES-1:1], lane_in_valid};
    end
  end

  assign lane_out_valid = lane_valid[STAGES];

  // Capture the line with its hard decisions and reliabilities
  // Pass 1 has no R yet and reads C in its place.
  reg [N-1:0] lane_in_y;
  reg [N*REL_W-1:0] lane_in_rel;

  always @* begin : c_form_hard
    integer j;
    for (j = 0; j < N; j = j + 1) begin
      if (lane_in_first) begin
        lane_in_y[j] = lane_in_c_sign[j];
        lane_in_rel[j*REL_W+:REL_W] = {{REL_W - CMAG_W{1'b0}}, lane_in_c_mag[j*CMAG_W+:CMAG_W]};
      end else begin
        lane_in_y[j] = lane_in_r_sign[j];
        lane_in_rel[j*REL_W+:REL_W] = lane_in_r_mag[j*REL_W+:REL_W];
      end
    end
  end

  reg [N-1:0] lane_y_s1;
  reg [N*REL_W-1:0] lane_rel_s1;
  reg [N-1:0] lane_cs_s1;
  reg [N*CMAG_W-1:0] lane_cm_s1;

  always @(posedge clk) begin
    if (lane_in_valid) begin
      lane_y_s1   <= lane_in_y;
      lane_rel_s1 <= lane_in_rel;
      lane_cs_s1  <= lane_in_c_sign;
      lane_cm_s1  <= lane_in_c_mag;
    end
  end

  // Carry the pass parameters
  reg [PARAM_W-1:0] lane_alpha_pipe[1:12];
  reg [PARAM_W-1:0] lane_beta_pipe [1:11];
  reg [PARAM_W-1:0] lane_clip_pipe [1:13];

  always @(posedge clk) begin : r_params
    integer k;
    if (lane_in_valid) begin
      lane_alpha_pipe[1] <= lane_in_alpha;
      lane_beta_pipe[1]  <= lane_in_beta;
      lane_clip_pipe[1]  <= lane_in_clip;
    end
    for (k = 2; k <= 13; k = k + 1) begin
      if (lane_valid[k-1]) begin
        if (k <= 12) lane_alpha_pipe[k] <= lane_alpha_pipe[k-1];
        lane_clip_pipe[k] <= lane_clip_pipe[k-1];
      end
    end
    for (k = 2; k <= 11; k = k + 1) begin
      if (lane_valid[k-1]) lane_beta_pipe[k] <= lane_beta_pipe[k-1];
    end
  end

  // Compute the syndrome and parity of the hard decisions
  reg [SYN_W-1:0] lane_syn;

  always @* begin : c_form_syndrome
    integer j;
    lane_syn = {SYN_W{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      if (lane_y_s1[j]) lane_syn = lane_syn ^ IMT_H_COLUMNS[j*SYN_W+:SYN_W];
    end
  end

  reg [SYN_W-1:0] lane_syn_pipe[2:4];
  reg lane_par_pipe[2:4];

  always @(posedge clk) begin : r_syndrome
    integer k;
    if (lane_valid[1]) begin
      lane_syn_pipe[2] <= lane_syn;
      lane_par_pipe[2] <= ^lane_y_s1;
    end
    for (k = 3; k <= 4; k = k + 1) begin
      if (lane_valid[k-1]) begin
        lane_syn_pipe[k] <= lane_syn_pipe[k-1];
        lane_par_pipe[k] <= lane_par_pipe[k-1];
      end
    end
  end

  // Delay the line beside the decoder
  reg [N-1:0] lane_y_pipe[2:11];
  reg [N*REL_W-1:0] lane_rel_pipe[2:6];
  reg [N-1:0] lane_cs_pipe[2:15];
  reg [N*CMAG_W-1:0] lane_cm_pipe[2:13];

  always @(posedge clk) begin : r_line
    integer k;
    if (lane_valid[1]) begin
      lane_y_pipe[2]   <= lane_y_s1;
      lane_rel_pipe[2] <= lane_rel_s1;
      lane_cs_pipe[2]  <= lane_cs_s1;
      lane_cm_pipe[2]  <= lane_cm_s1;
    end
    for (k = 3; k <= 15; k = k + 1) begin
      if (lane_valid[k-1]) begin
        if (k <= 11) lane_y_pipe[k] <= lane_y_pipe[k-1];
        if (k <= 6) lane_rel_pipe[k] <= lane_rel_pipe[k-1];
        if (k <= 13) lane_cm_pipe[k] <= lane_cm_pipe[k-1];
        lane_cs_pipe[k] <= lane_cs_pipe[k-1];
      end
    end
  end

  // Flag the positions without reliability
  reg [N-1:0] lane_rel_zero;
  reg [N-1:0] lane_rel_zero_pipe[7:13];

  always @* begin : c_flag_rel_zero
    integer j;
    for (j = 0; j < N; j = j + 1) begin
      lane_rel_zero[j] = lane_rel_pipe[6][j*REL_W+:REL_W] == {REL_W{1'b0}};
    end
  end

  always @(posedge clk) begin : r_rel_zero
    integer k;
    if (lane_valid[6]) lane_rel_zero_pipe[7] <= lane_rel_zero;
    for (k = 8; k <= 13; k = k + 1) begin
      if (lane_valid[k-1]) lane_rel_zero_pipe[k] <= lane_rel_zero_pipe[k-1];
    end
  end

  // Find the four least reliable positions
  wire [4*REL_W-1:0] lrp_rel_l7;
  wire [4*IMT_ROW_IDX_W-1:0] lrp_pos_l7;
  wire [4*SYN_W-1:0] lrp_col_l7;

  imt_siso_lrp u_lrp (
      .clk        (clk),
      .lrp_load_s2(lane_valid[1]),
      .lrp_load_s3(lane_valid[2]),
      .lrp_load_s4(lane_valid[3]),
      .lrp_rel    (lane_rel_s1),
      .lrp_rel_l7 (lrp_rel_l7),
      .lrp_pos_l7 (lrp_pos_l7),
      .lrp_col_l7 (lrp_col_l7)
  );

  // Decode the test patterns
  wire [127:0] cand_metric_s9;
  wire [ 15:0] cand_valid_s9;
  wire [ 15:0] cand_corr_s9;
  wire [319:0] cand_ind_s9;
  wire [139:0] cand_slot_pos_s9;
  wire [ 19:4] cand_slot_first_s9;
  wire [ 19:0] cand_slot_y_s9;
  wire [ 99:0] cand_slot_rel_s9;
  wire [ 19:0] cand_slot_cs_s9;
  wire [ 79:0] cand_slot_cm_s9;

  imt_siso_cand u_cand (
      .clk               (clk),
      .cand_load_s5      (lane_valid[4]),
      .cand_load_s6      (lane_valid[5]),
      .cand_load_s7      (lane_valid[6]),
      .cand_load_s8      (lane_valid[7]),
      .cand_load_s9      (lane_valid[8]),
      .cand_rel          (lrp_rel_l7),
      .cand_pos          (lrp_pos_l7),
      .cand_col          (lrp_col_l7),
      .cand_syn_s4       (lane_syn_pipe[4]),
      .cand_par_s4       (lane_par_pipe[4]),
      .cand_y_s6         (lane_y_pipe[6]),
      .cand_rel_s6       (lane_rel_pipe[6]),
      .cand_cs_s6        (lane_cs_pipe[6]),
      .cand_cm_s6        (lane_cm_pipe[6]),
      .cand_metric_s9    (cand_metric_s9),
      .cand_valid_s9     (cand_valid_s9),
      .cand_corr_s9      (cand_corr_s9),
      .cand_ind_s9       (cand_ind_s9),
      .cand_slot_pos_s9  (cand_slot_pos_s9),
      .cand_slot_first_s9(cand_slot_first_s9),
      .cand_slot_y_s9    (cand_slot_y_s9),
      .cand_slot_rel_s9  (cand_slot_rel_s9),
      .cand_slot_cs_s9   (cand_slot_cs_s9),
      .cand_slot_cm_s9   (cand_slot_cm_s9)
  );

  // Decide and update the soft values
  wire [N-1:0] ext_rs_s15;
  wire [N*REL_W-1:0] ext_rm_s15;
  wire [N-1:0] ext_dec_s15;

  imt_siso_ext u_ext (
      .clk              (clk),
      .ext_load_s10     (lane_valid[9]),
      .ext_load_s11     (lane_valid[10]),
      .ext_load_s12     (lane_valid[11]),
      .ext_load_s13     (lane_valid[12]),
      .ext_load_s14     (lane_valid[13]),
      .ext_load_s15     (lane_valid[14]),
      .ext_metric_s9    (cand_metric_s9),
      .ext_valid_s9     (cand_valid_s9),
      .ext_corr_s9      (cand_corr_s9),
      .ext_ind_s9       (cand_ind_s9),
      .ext_slot_pos_s9  (cand_slot_pos_s9),
      .ext_slot_first_s9(cand_slot_first_s9),
      .ext_slot_y_s9    (cand_slot_y_s9),
      .ext_slot_rel_s9  (cand_slot_rel_s9),
      .ext_slot_cs_s9   (cand_slot_cs_s9),
      .ext_slot_cm_s9   (cand_slot_cm_s9),
      .ext_y_s11        (lane_y_pipe[11]),
      .ext_cs_s13       (lane_cs_pipe[13]),
      .ext_cm_s13       (lane_cm_pipe[13]),
      .ext_rel_zero_s13 (lane_rel_zero_pipe[13]),
      .ext_alpha_s11    (lane_alpha_pipe[11]),
      .ext_beta_s11     (lane_beta_pipe[11]),
      .ext_clip_s11     (lane_clip_pipe[11]),
      .ext_alpha_s12    (lane_alpha_pipe[12]),
      .ext_clip_s13     (lane_clip_pipe[13]),
      .ext_rs_s15       (ext_rs_s15),
      .ext_rm_s15       (ext_rm_s15),
      .ext_dec_s15      (ext_dec_s15)
  );

  // Register the outputs
  always @(posedge clk) begin
    if (lane_valid[15]) begin
      lane_out_r_sign <= ext_rs_s15;
      lane_out_r_mag  <= ext_rm_s15;
      lane_out_dec    <= ext_dec_s15;
      lane_out_h      <= lane_cs_pipe[15];
    end
  end

endmodule
