// Fourth-power frequency detector

module imt_crx_nco_fd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         nco_valid,
    input  wire [ 15:0] nco_tag,
    input  wire [419:0] nco_x,
    input  wire [419:0] nco_y,
    input  wire         nco_los,
    output reg          fd_done,
    output wire [ 31:0] fd_sum_re,
    output wire [ 31:0] fd_sum_im,
    output wire         fd_los
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"

  localparam integer PAIRS = 2 * CRX_FREQ_PAIRS;
  localparam integer SYM_W = CRX_SYM_W;
  localparam integer IN_W = CRX_FD_IN_W;
  localparam integer D_W = CRX_FD_D_W;
  localparam integer D_SQ_W = 2 * D_W;
  localparam integer E_W = CRX_FD_SQ_W;
  localparam integer E_SQ_W = 2 * E_W;
  localparam integer G_W = CRX_FD_QUAD_W;
  localparam integer PART_W = G_W + 2;
  localparam integer WORD_W = G_W + 4;
  localparam integer ACC_W = CRX_FD_ACC_W;
  localparam integer E_SHIFT = CRX_FD_SQ_SHIFT;
  localparam integer G_SHIFT = CRX_FD_QUAD_SHIFT;
  localparam integer IN_SHIFT = CRX_FD_IN_SHIFT;
  localparam integer E_ROUNDED_W = D_SQ_W + 1 - E_SHIFT;
  localparam integer G_ROUNDED_W = E_SQ_W + 1 - G_SHIFT;
  localparam signed [E_ROUNDED_W-1:0] E_MAX = CRX_FD_SQ_MAX[E_ROUNDED_W-1:0];
  localparam [5:0] LAST_OF_INTERVAL = 6'd63;
  localparam signed [SYM_W:0] IN_HALF = 1 << (IN_SHIFT - 1);
  localparam signed [D_SQ_W:0] E_HALF = 1 << (E_SHIFT - 1);
  localparam signed [E_SQ_W:0] G_HALF = 1 << (G_SHIFT - 1);

  // Reduce one part to an eighth, rounding half away from zero
  function signed [IN_W-1:0] reduce;
    input signed [SYM_W-1:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SYM_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = {value[SYM_W-1], value} + IN_HALF - {{SYM_W{1'b0}}, value[SYM_W-1]};
      reduce = biased[SYM_W:IN_SHIFT];
    end
  endfunction

  // Round the square terms by 2^6 and saturate
  function signed [E_W-1:0] round_square;
    input signed [D_SQ_W:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [D_SQ_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [E_ROUNDED_W-1:0] rounded;
    begin
      biased  = value + E_HALF - {{D_SQ_W{1'b0}}, value[D_SQ_W]};
      rounded = biased[D_SQ_W:E_SHIFT];
      if (rounded > E_MAX) round_square = E_MAX[E_W-1:0];
      else if (rounded < -E_MAX) round_square = -E_MAX[E_W-1:0];
      else round_square = rounded[E_W-1:0];
    end
  endfunction

  // Round the fourth-power terms by 2^10
  function signed [G_W-1:0] round_quad;
    input signed [E_SQ_W:0] value;
    // The bits below the rounding point are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [E_SQ_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [G_ROUNDED_W-1:0] rounded;
    begin
      biased = value + G_HALF - {{E_SQ_W{1'b0}}, value[E_SQ_W]};
      rounded = biased[E_SQ_W:G_SHIFT];
      round_quad = rounded[G_W-1:0];
    end
  endfunction

  reg        [             7:1] fd_valid_q;
  reg        [   CRX_TAG_W-1:0] fd_tag_q       [1:7];
  reg        [             7:1] fd_los_q;
  reg        [   PAIRS*D_W-1:0] fd_d_re_f1;
  reg        [   PAIRS*D_W-1:0] fd_d_im_f1;
  reg        [PAIRS*D_SQ_W-1:0] fd_dre_sq_f2;
  reg        [PAIRS*D_SQ_W-1:0] fd_dim_sq_f2;
  reg        [PAIRS*D_SQ_W-1:0] fd_dcross_f2;
  reg        [   PAIRS*E_W-1:0] fd_e_re_f3;
  reg        [   PAIRS*E_W-1:0] fd_e_im_f3;
  reg        [PAIRS*E_SQ_W-1:0] fd_ere_sq_f4;
  reg        [PAIRS*E_SQ_W-1:0] fd_eim_sq_f4;
  reg        [PAIRS*E_SQ_W-1:0] fd_ecross_f4;
  reg        [   PAIRS*G_W-1:0] fd_g_re_f5;
  reg        [   PAIRS*G_W-1:0] fd_g_im_f5;
  reg        [    4*PART_W-1:0] fd_part_re_f6;
  reg        [    4*PART_W-1:0] fd_part_im_f6;
  reg        [      WORD_W-1:0] fd_word_re_f7;
  reg        [      WORD_W-1:0] fd_word_im_f7;
  wire       [       ACC_W-1:0] fd_word_re_ext;
  wire       [       ACC_W-1:0] fd_word_im_ext;
  reg signed [       ACC_W-1:0] fd_acc_re;
  reg signed [       ACC_W-1:0] fd_acc_im;
  reg                           fd_acc_los;

  integer                       pair;
  integer                       part;

  // Valid, tag and flag pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_valid_q <= 7'd0;
    end else begin
      fd_valid_q <= {fd_valid_q[6:1], nco_valid};
    end
  end

  always @(posedge clk) begin
    if (nco_valid) begin
      fd_tag_q[1] <= nco_tag;
      fd_los_q[1] <= nco_los;
    end
    for (part = 2; part <= 7; part = part + 1) begin
      if (fd_valid_q[part-1]) begin
        fd_tag_q[part] <= fd_tag_q[part-1];
        fd_los_q[part] <= fd_los_q[part-1];
      end
    end
  end

  // Differential products of the pairs
  always @(posedge clk) begin
    if (nco_valid) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : diff
        reg [CRX_SYM_BUS_W-1:0] word;
        reg signed [IN_W-1:0] late_re, late_im, early_re, early_im;
        reg signed [D_W-1:0] d_re, d_im;
        word = (pair < CRX_FREQ_PAIRS) ? nco_x : nco_y;
        late_re = reduce(word[(2*(pair%CRX_FREQ_PAIRS)+1)*CRX_CSYM_W+:SYM_W]);
        late_im = reduce(word[(2*(pair%CRX_FREQ_PAIRS)+1)*CRX_CSYM_W+SYM_W+:SYM_W]);
        early_re = reduce(word[(2*(pair%CRX_FREQ_PAIRS))*CRX_CSYM_W+:SYM_W]);
        early_im = reduce(word[(2*(pair%CRX_FREQ_PAIRS))*CRX_CSYM_W+SYM_W+:SYM_W]);
        d_re = late_re * early_re + late_im * early_im;
        d_im = late_im * early_re - late_re * early_im;
        fd_d_re_f1[pair*D_W+:D_W] <= d_re;
        fd_d_im_f1[pair*D_W+:D_W] <= d_im;
      end
    end
  end

  // Square
  always @(posedge clk) begin
    if (fd_valid_q[1]) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        fd_dre_sq_f2[pair*D_SQ_W+:D_SQ_W] <= $signed(
            fd_d_re_f1[pair*D_W+:D_W]
        ) * $signed(
            fd_d_re_f1[pair*D_W+:D_W]
        );
        fd_dim_sq_f2[pair*D_SQ_W+:D_SQ_W] <= $signed(
            fd_d_im_f1[pair*D_W+:D_W]
        ) * $signed(
            fd_d_im_f1[pair*D_W+:D_W]
        );
        fd_dcross_f2[pair*D_SQ_W+:D_SQ_W] <= $signed(
            fd_d_re_f1[pair*D_W+:D_W]
        ) * $signed(
            fd_d_im_f1[pair*D_W+:D_W]
        );
      end
    end
  end

  // Reduce the squares
  always @(posedge clk) begin
    if (fd_valid_q[2]) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : square
        reg signed [D_SQ_W:0] diff_re, twice_im;
        diff_re = $signed(fd_dre_sq_f2[pair*D_SQ_W+:D_SQ_W]) -
            $signed(fd_dim_sq_f2[pair*D_SQ_W+:D_SQ_W]);
        twice_im = $signed({fd_dcross_f2[pair*D_SQ_W+:D_SQ_W], 1'b0});
        fd_e_re_f3[pair*E_W+:E_W] <= round_square(diff_re);
        fd_e_im_f3[pair*E_W+:E_W] <= round_square(twice_im);
      end
    end
  end

  // Square again
  always @(posedge clk) begin
    if (fd_valid_q[3]) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        fd_ere_sq_f4[pair*E_SQ_W+:E_SQ_W] <= $signed(
            fd_e_re_f3[pair*E_W+:E_W]
        ) * $signed(
            fd_e_re_f3[pair*E_W+:E_W]
        );
        fd_eim_sq_f4[pair*E_SQ_W+:E_SQ_W] <= $signed(
            fd_e_im_f3[pair*E_W+:E_W]
        ) * $signed(
            fd_e_im_f3[pair*E_W+:E_W]
        );
        fd_ecross_f4[pair*E_SQ_W+:E_SQ_W] <= $signed(
            fd_e_re_f3[pair*E_W+:E_W]
        ) * $signed(
            fd_e_im_f3[pair*E_W+:E_W]
        );
      end
    end
  end

  // Reduce the fourth powers
  always @(posedge clk) begin
    if (fd_valid_q[4]) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : quad
        reg signed [E_SQ_W:0] diff_re, twice_im;
        diff_re = $signed(fd_ere_sq_f4[pair*E_SQ_W+:E_SQ_W]) -
            $signed(fd_eim_sq_f4[pair*E_SQ_W+:E_SQ_W]);
        twice_im = $signed({fd_ecross_f4[pair*E_SQ_W+:E_SQ_W], 1'b0});
        fd_g_re_f5[pair*G_W+:G_W] <= round_quad(diff_re);
        fd_g_im_f5[pair*G_W+:G_W] <= round_quad(twice_im);
      end
    end
  end

  // Add the pairs in groups of four
  always @(posedge clk) begin
    if (fd_valid_q[5]) begin
      for (part = 0; part < 4; part = part + 1) begin : group
        reg [PART_W-1:0] sum_re, sum_im;
        reg [G_W-1:0] term_re, term_im;
        sum_re = {PART_W{1'b0}};
        sum_im = {PART_W{1'b0}};
        for (pair = 4 * part; pair < 4 * part + 4; pair = pair + 1) begin
          term_re = fd_g_re_f5[pair*G_W+:G_W];
          term_im = fd_g_im_f5[pair*G_W+:G_W];
          sum_re  = sum_re + {{(PART_W - G_W) {term_re[G_W-1]}}, term_re};
          sum_im  = sum_im + {{(PART_W - G_W) {term_im[G_W-1]}}, term_im};
        end
        fd_part_re_f6[part*PART_W+:PART_W] <= sum_re;
        fd_part_im_f6[part*PART_W+:PART_W] <= sum_im;
      end
    end
  end

  // Add the groups
  always @(posedge clk) begin
    if (fd_valid_q[6]) begin : word
      reg [WORD_W-1:0] sum_re, sum_im;
      reg [PART_W-1:0] term_re, term_im;
      sum_re = {WORD_W{1'b0}};
      sum_im = {WORD_W{1'b0}};
      for (part = 0; part < 4; part = part + 1) begin
        term_re = fd_part_re_f6[part*PART_W+:PART_W];
        term_im = fd_part_im_f6[part*PART_W+:PART_W];
        sum_re  = sum_re + {{(WORD_W - PART_W) {term_re[PART_W-1]}}, term_re};
        sum_im  = sum_im + {{(WORD_W - PART_W) {term_im[PART_W-1]}}, term_im};
      end
      fd_word_re_f7 <= sum_re;
      fd_word_im_f7 <= sum_im;
    end
  end

  assign fd_word_re_ext = {{(ACC_W - WORD_W) {fd_word_re_f7[WORD_W-1]}}, fd_word_re_f7};
  assign fd_word_im_ext = {{(ACC_W - WORD_W) {fd_word_im_f7[WORD_W-1]}}, fd_word_im_f7};

  // Accumulate the interval; 1,024 terms of at most 2,097,024 stay within 32 bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_acc_re  <= {ACC_W{1'b0}};
      fd_acc_im  <= {ACC_W{1'b0}};
      fd_acc_los <= 1'b0;
    end else if (fd_valid_q[7]) begin
      if (fd_tag_q[7][5:0] == 6'd0) begin
        fd_acc_re  <= fd_word_re_ext;
        fd_acc_im  <= fd_word_im_ext;
        fd_acc_los <= fd_los_q[7];
      end else begin
        fd_acc_re  <= fd_acc_re + fd_word_re_ext;
        fd_acc_im  <= fd_acc_im + fd_word_im_ext;
        fd_acc_los <= fd_acc_los | fd_los_q[7];
      end
    end
  end

  // Hand over a finished interval
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_done <= 1'b0;
    end else begin
      fd_done <= fd_valid_q[7] && fd_tag_q[7][5:0] == LAST_OF_INTERVAL;
    end
  end

  assign fd_sum_re = fd_acc_re;
  assign fd_sum_im = fd_acc_im;
  assign fd_los = fd_acc_los;

endmodule
