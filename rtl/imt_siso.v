// SISO decoder, eight lanes

module imt_siso (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          siso_in_valid,
    input  wire          siso_in_ctx,
    input  wire          siso_in_col,
    input  wire [   3:0] siso_in_group,
    input  wire [   2:0] siso_in_pass,
    input  wire [   4:0] siso_in_alpha,
    input  wire [   4:0] siso_in_beta,
    input  wire [   4:0] siso_in_clip,
    input  wire [1023:0] siso_in_r_sign,
    input  wire [5119:0] siso_in_r_mag,
    input  wire [1023:0] siso_in_c_sign,
    input  wire [4095:0] siso_in_c_mag,
    output wire          siso_out_valid,
    output wire          siso_out_ctx,
    output wire          siso_out_col,
    output wire [   3:0] siso_out_group,
    output wire [   2:0] siso_out_pass,
    output wire [1023:0] siso_out_r_sign,
    output wire [5119:0] siso_out_r_mag,
    output wire [1023:0] siso_out_dec,
    output wire [1023:0] siso_out_h
);

  `include "imt_params.vh"

  localparam integer N = IMT_N;
  localparam integer LANES = IMT_SISO_LANES;
  localparam integer STAGES = IMT_LANE_STAGES;
  localparam integer RMAG_W = IMT_RMAG_W;
  localparam integer CMAG_W = IMT_CMAG_W;
  localparam integer GROUP_W = IMT_GROUP_IDX_W;
  localparam integer PASS_W = IMT_PASS_W;
  localparam integer TAG_W = 2 + GROUP_W + PASS_W;
  localparam [PASS_W-1:0] FIRST_PASS = 1;

  integer k;
  genvar lane;

  // Carry the line tag beside the lanes
  reg [ STAGES:1] siso_valid;
  reg [TAG_W-1:0] siso_tag_pipe[1:STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      siso_valid <= {STAGES{1'b0}};
    end else begin
      siso_valid <= {siso_valid[STAGES-1:1], siso_in_valid};
    end
  end

  always @(posedge clk) begin
    if (siso_in_valid) begin
      siso_tag_pipe[1] <= {siso_in_ctx, siso_in_col, siso_in_group, siso_in_pass};
    end
    for (k = 2; k <= STAGES; k = k + 1) begin
      if (siso_valid[k-1]) siso_tag_pipe[k] <= siso_tag_pipe[k-1];
    end
  end

  assign siso_out_valid = siso_valid[STAGES];
  assign {siso_out_ctx, siso_out_col, siso_out_group, siso_out_pass} = siso_tag_pipe[STAGES];

  // Decode eight lines
  wire siso_first = siso_in_pass == FIRST_PASS;

  // The lane valids are compared with the control pipeline by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] siso_lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      imt_siso_lane u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_in_valid  (siso_in_valid),
          .lane_in_first  (siso_first),
          .lane_in_alpha  (siso_in_alpha),
          .lane_in_beta   (siso_in_beta),
          .lane_in_clip   (siso_in_clip),
          .lane_in_r_sign (siso_in_r_sign[lane*N+:N]),
          .lane_in_r_mag  (siso_in_r_mag[lane*N*RMAG_W+:N*RMAG_W]),
          .lane_in_c_sign (siso_in_c_sign[lane*N+:N]),
          .lane_in_c_mag  (siso_in_c_mag[lane*N*CMAG_W+:N*CMAG_W]),
          .lane_out_valid (siso_lane_valid[lane]),
          .lane_out_r_sign(siso_out_r_sign[lane*N+:N]),
          .lane_out_r_mag (siso_out_r_mag[lane*N*RMAG_W+:N*RMAG_W]),
          .lane_out_dec   (siso_out_dec[lane*N+:N]),
          .lane_out_h     (siso_out_h[lane*N+:N])
      );
    end
  endgenerate

endmodule
