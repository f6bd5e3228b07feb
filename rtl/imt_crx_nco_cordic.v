// Serial vectoring CORDIC

module imt_crx_nco_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] start_re,
    input  wire [31:0] start_im,
    input  wire        start_los,
    output reg         done,
    output reg         los,
    output wire        busy,
    output wire [21:0] angle,
    output wire [26:0] magnitude
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"
  `include "imt_crx_phase_tables.vh"

  localparam integer W = CRX_CORDIC_W;
  localparam integer IN_W = CRX_FD_ACC_W;
  localparam integer Z_W = CRX_ANGLE_W + 2;
  localparam integer ITER_W = 5;
  localparam integer LAST_ITER_INT = CRX_CORDIC_ITERS - 1;
  localparam [ITER_W-1:0] LAST_ITER = LAST_ITER_INT[ITER_W-1:0];
  localparam [Z_W-1:0] HALF_TURN = 1 << (CRX_ANGLE_W - 1);
  localparam integer LOW = 18;

  reg               cordic_loaded_q;
  reg               cordic_busy_q;
  reg               cordic_add_q;
  reg  [ITER_W-1:0] cordic_iter_q;
  reg  [     W-1:0] cordic_start_x_q;
  reg  [     W-1:0] cordic_start_y_q;
  reg  [   Z_W-1:0] cordic_start_z_q;
  reg  [     W-1:0] cordic_x_q;
  reg  [     W-1:0] cordic_y_q;
  reg  [   Z_W-1:0] cordic_z_q;
  reg  [   LOW-1:0] cordic_x_low_q;
  reg  [   LOW-1:0] cordic_y_low_q;
  reg               cordic_x_carry_q;
  reg               cordic_y_carry_q;
  reg  [ W-LOW-1:0] cordic_x_high_q;
  reg  [ W-LOW-1:0] cordic_y_high_q;
  wire [     W-1:0] cordic_re_ext;
  wire [     W-1:0] cordic_im_ext;
  wire [     W-1:0] cordic_x_shift;
  wire [     W-1:0] cordic_y_shift;
  wire [   Z_W-1:0] cordic_angle_step;
  wire              cordic_down;
  wire [     W-1:0] cordic_x_operand;
  wire [     W-1:0] cordic_y_operand;

  assign cordic_re_ext = {{(W - IN_W) {start_re[IN_W-1]}}, start_re};
  assign cordic_im_ext = {{(W - IN_W) {start_im[IN_W-1]}}, start_im};
  assign cordic_x_shift = $signed(cordic_x_q) >>> cordic_iter_q;
  assign cordic_down = cordic_y_q[W-1];
  assign cordic_x_operand = cordic_y_shift ^ {W{cordic_down}};
  assign cordic_y_operand = cordic_x_shift ^ {W{!cordic_down}};
  assign cordic_y_shift = $signed(cordic_y_q) >>> cordic_iter_q;
  assign cordic_angle_step = {
    {(Z_W - CRX_ATAN_W) {1'b0}}, CRX_ATAN_TABLE[cordic_iter_q*CRX_ATAN_W+:CRX_ATAN_W]
  };

  // Capture the sum turned into the right half plane, then iterate. Each iteration takes two
  // cycles: the shift and the low half of each sum, then the high half with the carry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_loaded_q  <= 1'b0;
      cordic_busy_q    <= 1'b0;
      cordic_add_q     <= 1'b0;
      cordic_iter_q    <= {ITER_W{1'b0}};
      cordic_start_x_q <= {W{1'b0}};
      cordic_start_y_q <= {W{1'b0}};
      cordic_start_z_q <= {Z_W{1'b0}};
      cordic_x_q       <= {W{1'b0}};
      cordic_y_q       <= {W{1'b0}};
      cordic_z_q       <= {Z_W{1'b0}};
      cordic_x_low_q   <= {LOW{1'b0}};
      cordic_y_low_q   <= {LOW{1'b0}};
      cordic_x_carry_q <= 1'b0;
      cordic_y_carry_q <= 1'b0;
      cordic_x_high_q  <= {(W - LOW) {1'b0}};
      cordic_y_high_q  <= {(W - LOW) {1'b0}};
      done             <= 1'b0;
      los              <= 1'b0;
    end else begin
      done <= 1'b0;
      cordic_loaded_q <= start;
      if (start) begin
        los <= start_los;
        if (!start_re[IN_W-1]) begin
          cordic_start_x_q <= cordic_re_ext;
          cordic_start_y_q <= cordic_im_ext;
          cordic_start_z_q <= {Z_W{1'b0}};
        end else begin
          cordic_start_x_q <= -cordic_re_ext;
          cordic_start_y_q <= -cordic_im_ext;
          cordic_start_z_q <= start_im[IN_W-1] ? -HALF_TURN : HALF_TURN;
        end
      end
      if (cordic_loaded_q) begin
        cordic_busy_q <= 1'b1;
        cordic_add_q  <= 1'b0;
        cordic_iter_q <= {ITER_W{1'b0}};
        cordic_x_q    <= cordic_start_x_q;
        cordic_y_q    <= cordic_start_y_q;
        cordic_z_q    <= cordic_start_z_q;
      end else if (cordic_busy_q && !cordic_add_q) begin
        {cordic_x_carry_q, cordic_x_low_q} <= cordic_x_q[LOW-1:0] + cordic_x_operand[LOW-1:0]
            + {{(LOW - 1) {1'b0}}, cordic_down};
        {cordic_y_carry_q, cordic_y_low_q} <= cordic_y_q[LOW-1:0] + cordic_y_operand[LOW-1:0]
            + {{(LOW - 1) {1'b0}}, !cordic_down};
        cordic_x_high_q <= cordic_x_operand[W-1:LOW];
        cordic_y_high_q <= cordic_y_operand[W-1:LOW];
        cordic_z_q <= cordic_z_q + (cordic_angle_step ^ {Z_W{cordic_down}})
            + {{(Z_W - 1) {1'b0}}, cordic_down};
        cordic_add_q <= 1'b1;
      end else if (cordic_busy_q) begin
        cordic_x_q <= {
          cordic_x_q[W-1:LOW] + cordic_x_high_q + {{(W - LOW - 1) {1'b0}}, cordic_x_carry_q},
          cordic_x_low_q
        };
        cordic_y_q <= {
          cordic_y_q[W-1:LOW] + cordic_y_high_q + {{(W - LOW - 1) {1'b0}}, cordic_y_carry_q},
          cordic_y_low_q
        };
        cordic_add_q <= 1'b0;
        cordic_iter_q <= cordic_iter_q + 1'b1;
        if (cordic_iter_q == LAST_ITER) begin
          cordic_busy_q <= 1'b0;
          done          <= 1'b1;
        end
      end
    end
  end

  assign busy = cordic_busy_q || cordic_loaded_q;
  assign angle = cordic_z_q[CRX_ANGLE_W-1:0];
  assign magnitude = cordic_x_q[W-1:CRX_FD_MAG_SHIFT];

endmodule
