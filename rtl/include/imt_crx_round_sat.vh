// Rounding of a derotated part
// The including module sets SUM_W, SHIFT, ROUNDED_W, SYM_W and SYM_MAX, and includes the
// carry-save adder with COMPRESS_W set to SUM_W.

// Saturate symmetrically
function [SYM_W-1:0] saturate;
  input signed [ROUNDED_W-1:0] value;
  begin
    if (value > SYM_MAX) saturate = SYM_MAX[SYM_W-1:0];
    else if (value < -SYM_MAX) saturate = -SYM_MAX[SYM_W-1:0];
    else saturate = value[SYM_W-1:0];
  end
endfunction

// Add a pair holding T = v + 2^(SHIFT-1), round v half away from zero and saturate
// The floor of T / 2^SHIFT rounds v half up and that of (T - 1) / 2^SHIFT half down. The two
// differ only when T is a multiple of 2^SHIFT, and v is then negative exactly when T - 1 is,
// so the sign of the second sum selects. Both sums are formed side by side to keep one carry
// chain ahead of the saturation.
function [SYM_W-1:0] round_sat;
  input [SUM_W-1:0] sum;
  input [SUM_W-1:0] carry;
  reg [2*SUM_W-1:0] less;
  // The bits below the rounding point only carry
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] total;
  reg [SUM_W-1:0] total_less;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    less = compress(sum, carry, {SUM_W{1'b1}});
    total = sum + carry;
    total_less = less[SUM_W-1:0] + less[2*SUM_W-1:SUM_W];
    if (total_less[SUM_W-1]) round_sat = saturate(total_less[SUM_W-1:SHIFT]);
    else round_sat = saturate(total[SUM_W-1:SHIFT]);
  end
endfunction
