// Four least reliable positions

module imt_siso_lrp (
    input  wire         clk,
    input  wire         lrp_load_s2,
    input  wire         lrp_load_s3,
    input  wire         lrp_load_s4,
    input  wire [639:0] lrp_rel,
    output wire [ 19:0] lrp_rel_l7,
    output wire [ 27:0] lrp_pos_l7,
    output reg  [ 27:0] lrp_col_l7
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer N = IMT_N;
  localparam integer REL_W = IMT_RMAG_W;
  localparam integer POS_W = IMT_ROW_IDX_W;
  localparam integer SYN_W = IMT_SYN_W;
  localparam integer LIST = IMT_SISO_LRP;
  localparam integer LIST_REL_W = LIST * REL_W;
  localparam integer LIST_POS_W = LIST * POS_W;
  localparam integer OFFSET_S2_W = 2;
  localparam integer OFFSET_S3_W = 4;
  localparam integer OFFSET_S4_W = 6;

  genvar i;
  genvar e;

  // The merge selects are read only by the bound checker, and the run bits
  // of the merged positions are dropped before each register.
  /* verilator lint_off UNUSEDSIGNAL */

  // Level 1, pairs of positions
  wire [N*REL_W-1:0] lrp_rel_l1;
  wire [N*POS_W-1:0] lrp_pos_l1;
  wire [N*2-1:0] lrp_sel_l1;

  generate
    for (i = 0; i < N / 2; i = i + 1) begin : g_level1
      localparam [POS_W-1:0] POS_A = 2 * i;
      localparam [POS_W-1:0] POS_B = 2 * i + 1;
      imt_siso_merge #(
          .LEN_A  (1),
          .LEN_B  (1),
          .LEN_OUT(2)
      ) u_merge (
          .merge_a_rel  (lrp_rel[(2*i)*REL_W+:REL_W]),
          .merge_a_pos  (POS_A),
          .merge_b_rel  (lrp_rel[(2*i+1)*REL_W+:REL_W]),
          .merge_b_pos  (POS_B),
          .merge_out_rel(lrp_rel_l1[i*2*REL_W+:2*REL_W]),
          .merge_out_pos(lrp_pos_l1[i*2*POS_W+:2*POS_W]),
          .merge_sel    (lrp_sel_l1[i*4+:4])
      );
    end
  endgenerate

  // Level 2, runs of four
  wire [32*LIST_REL_W-1:0] lrp_rel_l2;
  wire [32*LIST_POS_W-1:0] lrp_pos_l2;
  wire [32*16-1:0] lrp_sel_l2;

  generate
    for (i = 0; i < 32; i = i + 1) begin : g_level2
      imt_siso_merge #(
          .LEN_A  (2),
          .LEN_B  (2),
          .LEN_OUT(4)
      ) u_merge (
          .merge_a_rel  (lrp_rel_l1[(2*i)*2*REL_W+:2*REL_W]),
          .merge_a_pos  (lrp_pos_l1[(2*i)*2*POS_W+:2*POS_W]),
          .merge_b_rel  (lrp_rel_l1[(2*i+1)*2*REL_W+:2*REL_W]),
          .merge_b_pos  (lrp_pos_l1[(2*i+1)*2*POS_W+:2*POS_W]),
          .merge_out_rel(lrp_rel_l2[i*LIST_REL_W+:LIST_REL_W]),
          .merge_out_pos(lrp_pos_l2[i*LIST_POS_W+:LIST_POS_W]),
          .merge_sel    (lrp_sel_l2[i*16+:16])
      );
    end
  endgenerate

  // Register the offsets inside each run
  // A list of level 2 holds positions of one run of four, so the upper
  // position bits are the run index and are put back from the wiring.
  reg [32*LIST_REL_W-1:0] lrp_rel_s2;
  reg [32*LIST*OFFSET_S2_W-1:0] lrp_pos_s2;
  wire [32*LIST*OFFSET_S2_W-1:0] lrp_offset_l2;
  wire [32*LIST_POS_W-1:0] lrp_full_pos_s2;

  generate
    for (i = 0; i < 32; i = i + 1) begin : g_run_s2
      localparam [POS_W-OFFSET_S2_W-1:0] RUN = i;
      for (e = 0; e < LIST; e = e + 1) begin : g_entry
        assign lrp_offset_l2[(i*LIST+e)*OFFSET_S2_W+:OFFSET_S2_W] =
            lrp_pos_l2[(i*LIST+e)*POS_W+:OFFSET_S2_W];
        assign lrp_full_pos_s2[(i*LIST+e)*POS_W+:POS_W] = {
          RUN, lrp_pos_s2[(i*LIST+e)*OFFSET_S2_W+:OFFSET_S2_W]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (lrp_load_s2) begin
      lrp_rel_s2 <= lrp_rel_l2;
      lrp_pos_s2 <= lrp_offset_l2;
    end
  end

  // Levels 3 and 4
  wire [16*LIST_REL_W-1:0] lrp_rel_l3;
  wire [16*LIST_POS_W-1:0] lrp_pos_l3;
  wire [16*32-1:0] lrp_sel_l3;
  wire [8*LIST_REL_W-1:0] lrp_rel_l4;
  wire [8*LIST_POS_W-1:0] lrp_pos_l4;
  wire [8*32-1:0] lrp_sel_l4;

  generate
    for (i = 0; i < 16; i = i + 1) begin : g_level3
      imt_siso_merge u_merge (
          .merge_a_rel  (lrp_rel_s2[(2*i)*LIST_REL_W+:LIST_REL_W]),
          .merge_a_pos  (lrp_full_pos_s2[(2*i)*LIST_POS_W+:LIST_POS_W]),
          .merge_b_rel  (lrp_rel_s2[(2*i+1)*LIST_REL_W+:LIST_REL_W]),
          .merge_b_pos  (lrp_full_pos_s2[(2*i+1)*LIST_POS_W+:LIST_POS_W]),
          .merge_out_rel(lrp_rel_l3[i*LIST_REL_W+:LIST_REL_W]),
          .merge_out_pos(lrp_pos_l3[i*LIST_POS_W+:LIST_POS_W]),
          .merge_sel    (lrp_sel_l3[i*32+:32])
      );
    end
    for (i = 0; i < 8; i = i + 1) begin : g_level4
      imt_siso_merge u_merge (
          .merge_a_rel  (lrp_rel_l3[(2*i)*LIST_REL_W+:LIST_REL_W]),
          .merge_a_pos  (lrp_pos_l3[(2*i)*LIST_POS_W+:LIST_POS_W]),
          .merge_b_rel  (lrp_rel_l3[(2*i+1)*LIST_REL_W+:LIST_REL_W]),
          .merge_b_pos  (lrp_pos_l3[(2*i+1)*LIST_POS_W+:LIST_POS_W]),
          .merge_out_rel(lrp_rel_l4[i*LIST_REL_W+:LIST_REL_W]),
          .merge_out_pos(lrp_pos_l4[i*LIST_POS_W+:LIST_POS_W]),
          .merge_sel    (lrp_sel_l4[i*32+:32])
      );
    end
  endgenerate

  // Register the offsets inside each run of sixteen
  reg [8*LIST_REL_W-1:0] lrp_rel_s3;
  reg [8*LIST*OFFSET_S3_W-1:0] lrp_pos_s3;
  wire [8*LIST*OFFSET_S3_W-1:0] lrp_offset_l4;
  wire [8*LIST_POS_W-1:0] lrp_full_pos_s3;

  generate
    for (i = 0; i < 8; i = i + 1) begin : g_run_s3
      localparam [POS_W-OFFSET_S3_W-1:0] RUN = i;
      for (e = 0; e < LIST; e = e + 1) begin : g_entry
        assign lrp_offset_l4[(i*LIST+e)*OFFSET_S3_W+:OFFSET_S3_W] =
            lrp_pos_l4[(i*LIST+e)*POS_W+:OFFSET_S3_W];
        assign lrp_full_pos_s3[(i*LIST+e)*POS_W+:POS_W] = {
          RUN, lrp_pos_s3[(i*LIST+e)*OFFSET_S3_W+:OFFSET_S3_W]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (lrp_load_s3) begin
      lrp_rel_s3 <= lrp_rel_l4;
      lrp_pos_s3 <= lrp_offset_l4;
    end
  end

  // Levels 5 and 6
  wire [4*LIST_REL_W-1:0] lrp_rel_l5;
  wire [4*LIST_POS_W-1:0] lrp_pos_l5;
  wire [4*32-1:0] lrp_sel_l5;
  wire [2*LIST_REL_W-1:0] lrp_rel_l6;
  wire [2*LIST_POS_W-1:0] lrp_pos_l6;
  wire [2*32-1:0] lrp_sel_l6;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_level5
      imt_siso_merge u_merge (
          .merge_a_rel  (lrp_rel_s3[(2*i)*LIST_REL_W+:LIST_REL_W]),
          .merge_a_pos  (lrp_full_pos_s3[(2*i)*LIST_POS_W+:LIST_POS_W]),
          .merge_b_rel  (lrp_rel_s3[(2*i+1)*LIST_REL_W+:LIST_REL_W]),
          .merge_b_pos  (lrp_full_pos_s3[(2*i+1)*LIST_POS_W+:LIST_POS_W]),
          .merge_out_rel(lrp_rel_l5[i*LIST_REL_W+:LIST_REL_W]),
          .merge_out_pos(lrp_pos_l5[i*LIST_POS_W+:LIST_POS_W]),
          .merge_sel    (lrp_sel_l5[i*32+:32])
      );
    end
    for (i = 0; i < 2; i = i + 1) begin : g_level6
      imt_siso_merge u_merge (
          .merge_a_rel  (lrp_rel_l5[(2*i)*LIST_REL_W+:LIST_REL_W]),
          .merge_a_pos  (lrp_pos_l5[(2*i)*LIST_POS_W+:LIST_POS_W]),
          .merge_b_rel  (lrp_rel_l5[(2*i+1)*LIST_REL_W+:LIST_REL_W]),
          .merge_b_pos  (lrp_pos_l5[(2*i+1)*LIST_POS_W+:LIST_POS_W]),
          .merge_out_rel(lrp_rel_l6[i*LIST_REL_W+:LIST_REL_W]),
          .merge_out_pos(lrp_pos_l6[i*LIST_POS_W+:LIST_POS_W]),
          .merge_sel    (lrp_sel_l6[i*32+:32])
      );
    end
  endgenerate

  // Register the offsets inside each half line
  reg [2*LIST_REL_W-1:0] lrp_rel_s4;
  reg [2*LIST*OFFSET_S4_W-1:0] lrp_pos_s4;
  wire [2*LIST*OFFSET_S4_W-1:0] lrp_offset_l6;
  wire [2*LIST_POS_W-1:0] lrp_full_pos_s4;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_run_s4
      localparam [POS_W-OFFSET_S4_W-1:0] RUN = i;
      for (e = 0; e < LIST; e = e + 1) begin : g_entry
        assign lrp_offset_l6[(i*LIST+e)*OFFSET_S4_W+:OFFSET_S4_W] =
            lrp_pos_l6[(i*LIST+e)*POS_W+:OFFSET_S4_W];
        assign lrp_full_pos_s4[(i*LIST+e)*POS_W+:POS_W] = {
          RUN, lrp_pos_s4[(i*LIST+e)*OFFSET_S4_W+:OFFSET_S4_W]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (lrp_load_s4) begin
      lrp_rel_s4 <= lrp_rel_l6;
      lrp_pos_s4 <= lrp_offset_l6;
    end
  end

  // Level 7, whole line
  wire [31:0] lrp_sel_l7;

  imt_siso_merge u_merge_l7 (
      .merge_a_rel  (lrp_rel_s4[0+:LIST_REL_W]),
      .merge_a_pos  (lrp_full_pos_s4[0+:LIST_POS_W]),
      .merge_b_rel  (lrp_rel_s4[LIST_REL_W+:LIST_REL_W]),
      .merge_b_pos  (lrp_full_pos_s4[LIST_POS_W+:LIST_POS_W]),
      .merge_out_rel(lrp_rel_l7),
      .merge_out_pos(lrp_pos_l7),
      .merge_sel    (lrp_sel_l7)
  );

  // Look up the syndrome columns of the four positions
  wire [SYN_W-1:0] column[0:N-1];

  generate
    for (i = 0; i < N; i = i + 1) begin : g_column
      assign column[i] = IMT_H_COLUMNS[i*SYN_W+:SYN_W];
    end
  endgenerate


  always @* begin : c_columns
    integer k;
    for (k = 0; k < LIST; k = k + 1) begin
      lrp_col_l7[k*SYN_W+:SYN_W] = column[lrp_pos_l7[k*POS_W+:POS_W]];
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
