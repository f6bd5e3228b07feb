// Blind phase search

module imt_crx_bps (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] cfg_bps_limit,
    input  wire         nco_valid,
    input  wire [ 15:0] nco_tag,
    input  wire [419:0] nco_x,
    input  wire [419:0] nco_y,
    input  wire [  1:0] nco_flags,
    output wire         bps_valid,
    output wire [ 15:0] bps_tag,
    output wire [419:0] bps_x,
    output wire [419:0] bps_y,
    output wire [  6:0] bps_u_x,
    output wire [  6:0] bps_u_y,
    output wire         bps_outlier_x,
    output wire         bps_outlier_y,
    output wire [  1:0] bps_flags
);

  `include "imt_crx_params.vh"
  `include "imt_crx_bps.vh"

  localparam integer SYMS = CRX_SYMS;
  localparam integer SYM_W = CRX_SYM_W;
  localparam integer IN_W = CRX_BPS_IN_W;
  localparam integer ODD = CRX_BPS_ODD;
  localparam integer MULT_W = CRX_BPS_MULT_W;
  localparam integer RED_W = SYMS * 2 * ODD * MULT_W;
  localparam [4*CRX_BPS_ODD-1:0] ODD_FACTOR = {4'd15, 4'd13, 4'd11, 4'd9, 4'd7, 4'd5, 4'd3, 4'd1};
  localparam integer BUS_W = CRX_SYM_BUS_W;
  localparam integer TAG_W = CRX_TAG_W;
  localparam integer FLAG_W = CRX_WFLAG_W;
  localparam integer IDX_W = CRX_BPS_IDX_W;
  localparam integer SUMS_W = CRX_BPS_PHASES * CRX_BPS_WORD_W;

  // Reduce one part to a quarter, rounding half away from zero
  function [IN_W-1:0] reduce;
    input [SYM_W-1:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SYM_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = {value[SYM_W-1], value} + 11'd2 - {{SYM_W{1'b0}}, value[SYM_W-1]};
      reduce = biased[SYM_W:CRX_BPS_IN_SHIFT];
    end
  endfunction

  reg                  bps_valid_s1;
  reg                  bps_valid_s2;
  reg                  bps_valid_s3;
  reg                  bps_valid_s4;
  reg                  bps_valid_s5;
  reg                  bps_valid_s6;
  reg                  bps_valid_s7;
  reg     [       9:8] bps_valid_q;
  reg                  bps_valid_s10;
  reg     [ RED_W-1:0] bps_red_x_s1;
  reg     [ RED_W-1:0] bps_red_y_s1;
  reg     [ BUS_W-1:0] bps_x_q               [ 1:7];
  reg     [ BUS_W-1:0] bps_y_q               [ 1:7];
  reg     [ TAG_W-1:0] bps_tag_q             [1:10];
  reg     [FLAG_W-1:0] bps_flags_q           [1:10];
  reg     [ BUS_W-1:0] bps_x_hold_q;
  reg     [ BUS_W-1:0] bps_y_hold_q;
  reg     [ TAG_W-1:0] bps_tag_hold_q;
  reg     [FLAG_W-1:0] bps_flags_hold_q;
  reg                  bps_held_q;
  reg     [ IDX_W-1:0] bps_u_x_q             [8:10];
  reg     [ IDX_W-1:0] bps_u_y_q             [8:10];
  reg     [      10:9] bps_outlier_x_q;
  reg     [      10:9] bps_outlier_y_q;
  wire                 bps_release_s4;
  wire    [SUMS_W-1:0] bps_sum_x_s4;
  wire    [SUMS_W-1:0] bps_sum_y_s4;
  wire    [ IDX_W-1:0] bps_u_x_s7;
  wire    [ IDX_W-1:0] bps_u_y_s7;
  wire                 bps_outlier_x_s8;
  wire                 bps_outlier_y_s8;
  wire                 bps_interval_start_s6;
  wire                 bps_interval_end_s6;

  integer              sym;
  integer              stage;
  integer              odd;

  // Valid pipeline; the word in stage 4 releases the held word
  assign bps_release_s4 = bps_valid_s4 && bps_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bps_valid_s1  <= 1'b0;
      bps_valid_s2  <= 1'b0;
      bps_valid_s3  <= 1'b0;
      bps_valid_s4  <= 1'b0;
      bps_valid_s5  <= 1'b0;
      bps_valid_s6  <= 1'b0;
      bps_valid_s7  <= 1'b0;
      bps_valid_q   <= 2'd0;
      bps_valid_s10 <= 1'b0;
      bps_held_q    <= 1'b0;
    end else begin
      bps_valid_s1  <= nco_valid;
      bps_valid_s2  <= bps_valid_s1;
      bps_valid_s3  <= bps_valid_s2;
      bps_valid_s4  <= bps_valid_s3;
      bps_valid_s5  <= bps_release_s4;
      bps_valid_s6  <= bps_valid_s5;
      bps_valid_s7  <= bps_valid_s6;
      bps_valid_q   <= {bps_valid_q[8], bps_valid_s7};
      bps_valid_s10 <= bps_valid_q[9];
      if (bps_valid_s4) bps_held_q <= 1'b1;
    end
  end

  // Input stage with the odd multiples 1..15 of the reduced metric input, so that every test
  // rotation is a short sum of them
  always @(posedge clk) begin
    if (nco_valid) begin
      bps_x_q[1]     <= nco_x;
      bps_y_q[1]     <= nco_y;
      bps_tag_q[1]   <= nco_tag;
      bps_flags_q[1] <= nco_flags;
      for (sym = 0; sym < 2 * SYMS; sym = sym + 1) begin : multiples
        reg signed [IN_W-1:0] part_x, part_y;
        part_x = reduce(nco_x[sym*SYM_W+:SYM_W]);
        part_y = reduce(nco_y[sym*SYM_W+:SYM_W]);
        for (odd = 0; odd < ODD; odd = odd + 1) begin
          bps_red_x_s1[(sym*ODD+odd)*MULT_W+:MULT_W] <= part_x * $signed(
              {1'b0, ODD_FACTOR[odd*4+:4]}
          );
          bps_red_y_s1[(sym*ODD+odd)*MULT_W+:MULT_W] <= part_y * $signed(
              {1'b0, ODD_FACTOR[odd*4+:4]}
          );
        end
      end
    end
  end

  // Carry the arriving word to the hold registers
  always @(posedge clk) begin
    if (bps_valid_s1) begin
      bps_x_q[2]     <= bps_x_q[1];
      bps_y_q[2]     <= bps_y_q[1];
      bps_tag_q[2]   <= bps_tag_q[1];
      bps_flags_q[2] <= bps_flags_q[1];
    end
    if (bps_valid_s2) begin
      bps_x_q[3]     <= bps_x_q[2];
      bps_y_q[3]     <= bps_y_q[2];
      bps_tag_q[3]   <= bps_tag_q[2];
      bps_flags_q[3] <= bps_flags_q[2];
    end
    if (bps_valid_s3) begin
      bps_x_q[4]     <= bps_x_q[3];
      bps_y_q[4]     <= bps_y_q[3];
      bps_tag_q[4]   <= bps_tag_q[3];
      bps_flags_q[4] <= bps_flags_q[3];
    end
  end

  // Hold the word until the next word's sums exist
  always @(posedge clk) begin
    if (bps_valid_s4) begin
      bps_x_hold_q     <= bps_x_q[4];
      bps_y_hold_q     <= bps_y_q[4];
      bps_tag_hold_q   <= bps_tag_q[4];
      bps_flags_hold_q <= bps_flags_q[4];
    end
  end

  // Carry the released word through the decision
  always @(posedge clk) begin
    if (bps_release_s4) begin
      bps_x_q[5]     <= bps_x_hold_q;
      bps_y_q[5]     <= bps_y_hold_q;
      bps_tag_q[5]   <= bps_tag_hold_q;
      bps_flags_q[5] <= bps_flags_hold_q;
    end
    if (bps_valid_s5) begin
      bps_x_q[6]     <= bps_x_q[5];
      bps_y_q[6]     <= bps_y_q[5];
      bps_tag_q[6]   <= bps_tag_q[5];
      bps_flags_q[6] <= bps_flags_q[5];
    end
    if (bps_valid_s6) begin
      bps_x_q[7]     <= bps_x_q[6];
      bps_y_q[7]     <= bps_y_q[6];
      bps_tag_q[7]   <= bps_tag_q[6];
      bps_flags_q[7] <= bps_flags_q[6];
    end
    if (bps_valid_s7) begin
      bps_tag_q[8]   <= bps_tag_q[7];
      bps_flags_q[8] <= bps_flags_q[7];
      bps_u_x_q[8]   <= bps_u_x_s7;
      bps_u_y_q[8]   <= bps_u_y_s7;
    end
    for (stage = 9; stage <= 10; stage = stage + 1) begin
      if (bps_valid_q[stage-1]) begin
        bps_tag_q[stage]   <= bps_tag_q[stage-1];
        bps_flags_q[stage] <= bps_flags_q[stage-1];
        bps_u_x_q[stage]   <= bps_u_x_q[stage-1];
        bps_u_y_q[stage]   <= bps_u_y_q[stage-1];
      end
    end
    if (bps_valid_q[8]) begin
      bps_outlier_x_q[9] <= bps_outlier_x_s8;
      bps_outlier_y_q[9] <= bps_outlier_y_s8;
    end
    if (bps_valid_q[9]) begin
      bps_outlier_x_q[10] <= bps_outlier_x_q[9];
      bps_outlier_y_q[10] <= bps_outlier_y_q[9];
    end
  end

  assign bps_interval_start_s6 = bps_tag_q[6][5:0] == 6'd0;
  assign bps_interval_end_s6   = bps_tag_q[6][5:0] == 6'd63;

  // Metrics of both polarizations
  imt_crx_bps_metric u_metric_x (
      .clk(clk),
      .valid_s1(bps_valid_s1),
      .reduced_s1(bps_red_x_s1),
      .valid_s2(bps_valid_s2),
      .valid_s3(bps_valid_s3),
      .word_sum_s4(bps_sum_x_s4)
  );

  imt_crx_bps_metric u_metric_y (
      .clk(clk),
      .valid_s1(bps_valid_s1),
      .reduced_s1(bps_red_y_s1),
      .valid_s2(bps_valid_s2),
      .valid_s3(bps_valid_s3),
      .word_sum_s4(bps_sum_y_s4)
  );

  // Decisions of both polarizations
  imt_crx_bps_decide u_decide_x (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bps_limit    (cfg_bps_limit),
      .valid_s4         (bps_valid_s4),
      .word_sum_s4      (bps_sum_x_s4),
      .release_s4       (bps_release_s4),
      .valid_s5         (bps_valid_s5),
      .valid_s6         (bps_valid_s6),
      .valid_s7         (bps_valid_s7),
      .interval_start_s6(bps_interval_start_s6),
      .interval_end_s6  (bps_interval_end_s6),
      .u_s7             (bps_u_x_s7),
      .outlier_s8       (bps_outlier_x_s8)
  );

  imt_crx_bps_decide u_decide_y (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bps_limit    (cfg_bps_limit),
      .valid_s4         (bps_valid_s4),
      .word_sum_s4      (bps_sum_y_s4),
      .release_s4       (bps_release_s4),
      .valid_s5         (bps_valid_s5),
      .valid_s6         (bps_valid_s6),
      .valid_s7         (bps_valid_s7),
      .interval_start_s6(bps_interval_start_s6),
      .interval_end_s6  (bps_interval_end_s6),
      .u_s7             (bps_u_y_s7),
      .outlier_s8       (bps_outlier_y_s8)
  );

  // Derotation of both polarizations
  imt_crx_bps_derot u_derot_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_s7(bps_valid_s7),
      .u_s7    (bps_u_x_s7),
      .sym_s7  (bps_x_q[7]),
      .sym_s10 (bps_x)
  );

  imt_crx_bps_derot u_derot_y (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_s7(bps_valid_s7),
      .u_s7    (bps_u_y_s7),
      .sym_s7  (bps_y_q[7]),
      .sym_s10 (bps_y)
  );

  assign bps_valid = bps_valid_s10;
  assign bps_tag = bps_tag_q[10];
  assign bps_flags = bps_flags_q[10];
  assign bps_u_x = bps_u_x_q[10];
  assign bps_u_y = bps_u_y_q[10];
  assign bps_outlier_x = bps_outlier_x_q[10];
  assign bps_outlier_y = bps_outlier_y_q[10];

endmodule
