// Fourth-power frequency detector

module imt_crx_nco_fd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         nco_valid,
    input  wire [ 15:0] nco_tag,
    // Symbols 16 to 20 belong to no pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [419:0] nco_x,
    input  wire [419:0] nco_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         nco_los,
    output reg          fd_done,
    output wire [ 31:0] fd_sum_re,
    output wire [ 31:0] fd_sum_im,
    output wire         fd_los
);

  `include "imt_crx_params.vh"
  `include "imt_crx_nco.vh"

  localparam integer PAIRS = 2 * CRX_FREQ_PAIRS;
  localparam integer CSYM_W = CRX_CSYM_W;
  localparam integer G_W = CRX_FD_QUAD_W;
  localparam integer PART_W = G_W + 2;
  localparam integer WORD_W = G_W + 4;
  localparam integer ACC_W = CRX_FD_ACC_W;
  localparam integer LAST_STAGE = 10;
  localparam integer HALF_W = ACC_W / 2;
  localparam [5:0] LAST_OF_INTERVAL = 6'd63;

  reg     [ LAST_STAGE:1] fd_valid_q;
  reg     [CRX_TAG_W-1:0] fd_tag_q          [1:LAST_STAGE];
  reg     [ LAST_STAGE:1] fd_los_q;
  reg     [ LAST_STAGE:1] fd_first_q;
  wire    [PAIRS*G_W-1:0] fd_g_re_f8;
  wire    [PAIRS*G_W-1:0] fd_g_im_f8;
  reg     [ 4*PART_W-1:0] fd_part_re_f9;
  reg     [ 4*PART_W-1:0] fd_part_im_f9;
  reg     [   WORD_W-1:0] fd_word_re_f10;
  reg     [   WORD_W-1:0] fd_word_im_f10;
  wire    [    ACC_W-1:0] fd_word_re_ext;
  wire    [    ACC_W-1:0] fd_word_im_ext;
  reg                     fd_acc_valid_q;
  reg                     fd_acc_last_q;
  reg                     fd_acc_first_q;
  reg     [   HALF_W-1:0] fd_acc_re_lo;
  reg     [   HALF_W-1:0] fd_acc_im_lo;
  reg                     fd_acc_re_carry;
  reg                     fd_acc_im_carry;
  reg     [   HALF_W-1:0] fd_acc_re_hi;
  reg     [   HALF_W-1:0] fd_acc_im_hi;
  reg     [   HALF_W-1:0] fd_word_re_hi;
  reg     [   HALF_W-1:0] fd_word_im_hi;
  reg                     fd_acc_los;
  reg     [    ACC_W-1:0] fd_sum_re_q;
  reg     [    ACC_W-1:0] fd_sum_im_q;
  reg                     fd_sum_los_q;
  wire    [   HALF_W-1:0] fd_acc_re_hi_next;
  wire    [   HALF_W-1:0] fd_acc_im_hi_next;

  integer                 pair;
  integer                 part;
  integer                 stage;

  // Valid, tag and flag pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_valid_q <= {LAST_STAGE{1'b0}};
    end else begin
      fd_valid_q <= {fd_valid_q[LAST_STAGE-1:1], nco_valid};
    end
  end

  always @(posedge clk) begin
    if (nco_valid) begin
      fd_tag_q[1]   <= nco_tag;
      fd_los_q[1]   <= nco_los;
      fd_first_q[1] <= nco_tag[5:0] == 6'd0;
    end
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin
      if (fd_valid_q[stage-1]) begin
        fd_tag_q[stage]   <= fd_tag_q[stage-1];
        fd_los_q[stage]   <= fd_los_q[stage-1];
        fd_first_q[stage] <= fd_first_q[stage-1];
      end
    end
  end

  // Pairs 0..7 are symbols 2i and 2i+1 of X, pairs 8..15 the same of Y
  genvar index;
  generate
    for (index = 0; index < PAIRS; index = index + 1) begin : g_pair
      localparam integer SYM = 2 * (index % CRX_FREQ_PAIRS);
      imt_crx_nco_fd_pair u_pair (
          .clk(clk),
          .valid_f0(nco_valid),
          .late_f0 (index < CRX_FREQ_PAIRS ? nco_x[(SYM+1)*CSYM_W+:CSYM_W] : nco_y[(SYM+1)*CSYM_W+:CSYM_W]),
          .early_f0(index < CRX_FREQ_PAIRS ? nco_x[SYM*CSYM_W+:CSYM_W] : nco_y[SYM*CSYM_W+:CSYM_W]),
          .valid_f1(fd_valid_q[1]),
          .valid_f2(fd_valid_q[2]),
          .valid_f3(fd_valid_q[3]),
          .valid_f4(fd_valid_q[4]),
          .valid_f5(fd_valid_q[5]),
          .valid_f6(fd_valid_q[6]),
          .valid_f7(fd_valid_q[7]),
          .g_re_f8(fd_g_re_f8[index*G_W+:G_W]),
          .g_im_f8(fd_g_im_f8[index*G_W+:G_W])
      );
    end
  endgenerate

  // Add the pairs in groups of four
  always @(posedge clk) begin
    if (fd_valid_q[8]) begin
      for (part = 0; part < 4; part = part + 1) begin : group
        reg [PART_W-1:0] sum_re, sum_im;
        reg [G_W-1:0] term_re, term_im;
        sum_re = {PART_W{1'b0}};
        sum_im = {PART_W{1'b0}};
        for (pair = 4 * part; pair < 4 * part + 4; pair = pair + 1) begin
          term_re = fd_g_re_f8[pair*G_W+:G_W];
          term_im = fd_g_im_f8[pair*G_W+:G_W];
          sum_re  = sum_re + {{(PART_W - G_W) {term_re[G_W-1]}}, term_re};
          sum_im  = sum_im + {{(PART_W - G_W) {term_im[G_W-1]}}, term_im};
        end
        fd_part_re_f9[part*PART_W+:PART_W] <= sum_re;
        fd_part_im_f9[part*PART_W+:PART_W] <= sum_im;
      end
    end
  end

  // Add the groups
  always @(posedge clk) begin
    if (fd_valid_q[9]) begin : word
      reg [WORD_W-1:0] sum_re, sum_im;
      reg [PART_W-1:0] term_re, term_im;
      sum_re = {WORD_W{1'b0}};
      sum_im = {WORD_W{1'b0}};
      for (part = 0; part < 4; part = part + 1) begin
        term_re = fd_part_re_f9[part*PART_W+:PART_W];
        term_im = fd_part_im_f9[part*PART_W+:PART_W];
        sum_re  = sum_re + {{(WORD_W - PART_W) {term_re[PART_W-1]}}, term_re};
        sum_im  = sum_im + {{(WORD_W - PART_W) {term_im[PART_W-1]}}, term_im};
      end
      fd_word_re_f10 <= sum_re;
      fd_word_im_f10 <= sum_im;
    end
  end

  assign fd_word_re_ext = {{(ACC_W - WORD_W) {fd_word_re_f10[WORD_W-1]}}, fd_word_re_f10};
  assign fd_word_im_ext = {{(ACC_W - WORD_W) {fd_word_im_f10[WORD_W-1]}}, fd_word_im_f10};

  assign fd_acc_re_hi_next = ({HALF_W{!fd_acc_first_q}} & fd_acc_re_hi) + fd_word_re_hi
      + {{(HALF_W - 1) {1'b0}}, fd_acc_re_carry};
  assign fd_acc_im_hi_next = ({HALF_W{!fd_acc_first_q}} & fd_acc_im_hi) + fd_word_im_hi
      + {{(HALF_W - 1) {1'b0}}, fd_acc_im_carry};

  // Accumulate the interval; 1,024 terms of at most 2,097,024 stay within 32 bits. The low
  // half adds in the first cycle and the high half, with its carry, in the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_acc_valid_q  <= 1'b0;
      fd_acc_last_q   <= 1'b0;
      fd_acc_first_q  <= 1'b0;
      fd_acc_re_lo    <= {HALF_W{1'b0}};
      fd_acc_im_lo    <= {HALF_W{1'b0}};
      fd_acc_re_carry <= 1'b0;
      fd_acc_im_carry <= 1'b0;
      fd_acc_re_hi    <= {HALF_W{1'b0}};
      fd_acc_im_hi    <= {HALF_W{1'b0}};
      fd_word_re_hi   <= {HALF_W{1'b0}};
      fd_word_im_hi   <= {HALF_W{1'b0}};
      fd_acc_los      <= 1'b0;
      fd_sum_re_q     <= {ACC_W{1'b0}};
      fd_sum_im_q     <= {ACC_W{1'b0}};
      fd_sum_los_q    <= 1'b0;
      fd_done         <= 1'b0;
    end else begin
      fd_acc_valid_q <= fd_valid_q[LAST_STAGE];
      fd_done        <= fd_acc_valid_q && fd_acc_last_q;
      if (fd_valid_q[LAST_STAGE]) begin
        {fd_acc_re_carry, fd_acc_re_lo} <= {1'b0, {HALF_W{!fd_first_q[LAST_STAGE]}} & fd_acc_re_lo}
            + {1'b0, fd_word_re_ext[HALF_W-1:0]};
        {fd_acc_im_carry, fd_acc_im_lo} <= {1'b0, {HALF_W{!fd_first_q[LAST_STAGE]}} & fd_acc_im_lo}
            + {1'b0, fd_word_im_ext[HALF_W-1:0]};
        fd_word_re_hi <= fd_word_re_ext[ACC_W-1:HALF_W];
        fd_word_im_hi <= fd_word_im_ext[ACC_W-1:HALF_W];
        fd_acc_first_q <= fd_first_q[LAST_STAGE];
        fd_acc_last_q <= fd_tag_q[LAST_STAGE][5:0] == LAST_OF_INTERVAL;
        fd_acc_los <= (!fd_first_q[LAST_STAGE] && fd_acc_los) || fd_los_q[LAST_STAGE];
      end
      if (fd_acc_valid_q) begin
        fd_acc_re_hi <= fd_acc_re_hi_next;
        fd_acc_im_hi <= fd_acc_im_hi_next;
      end
      // Keep the finished sum, since the next interval's low half may already be in
      if (fd_acc_valid_q && fd_acc_last_q) begin
        fd_sum_re_q  <= {fd_acc_re_hi_next, fd_acc_re_lo};
        fd_sum_im_q  <= {fd_acc_im_hi_next, fd_acc_im_lo};
        fd_sum_los_q <= fd_acc_los;
      end
    end
  end

  assign fd_sum_re = fd_sum_re_q;
  assign fd_sum_im = fd_sum_im_q;
  assign fd_los = fd_sum_los_q;

endmodule
