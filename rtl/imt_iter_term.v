// Early termination monitor

module imt_iter_term (
    input  wire          clk,
    input  wire          siso_out_valid,
    input  wire [   3:0] siso_out_group,
    input  wire [1023:0] siso_out_dec,
    output wire          term_zero
);

  `include "imt_params.vh"
  `include "imt_code_tables.vh"

  localparam integer LINE = IMT_N;
  localparam integer LANES = IMT_SISO_LANES;
  localparam integer SYN8_W = IMT_SYN_W + 1;

  integer l;
  integer j;

  // Syndrome column of each lane's line, with the parity bit on top
  reg [SYN8_W-1:0] lane_col[0:LANES-1];

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_col[l] = {1'b1, IMT_H_COLUMNS[(siso_out_group*LANES+l)*IMT_SYN_W+:IMT_SYN_W]};
    end
  end

  // Fold this group into the cross syndromes, restarting on group 0
  reg [LINE*SYN8_W-1:0] term_acc;
  reg [LINE*SYN8_W-1:0] term_acc_next;

  always @* begin
    for (j = 0; j < LINE; j = j + 1) begin
      term_acc_next[j*SYN8_W +: SYN8_W] = (siso_out_group == 4'd0) ? {SYN8_W{1'b0}} : term_acc[j*SYN8_W +: SYN8_W];
      for (l = 0; l < LANES; l = l + 1) begin
        if (siso_out_dec[l*LINE+j]) begin
          term_acc_next[j*SYN8_W+:SYN8_W] = term_acc_next[j*SYN8_W+:SYN8_W] ^ lane_col[l];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (siso_out_valid) begin
      term_acc <= term_acc_next;
    end
  end

  // Reduce with the last group included, so the next pass can be cancelled in time
  assign term_zero = ~|term_acc_next;

endmodule
