// Carry-save adder of three rows
// The including module sets COMPRESS_W, the row width. The carry out of the top bit is
// dropped, so every sum is taken modulo 2^COMPRESS_W.

// Add three rows into a carry-save pair, {carry, sum}
function [2*COMPRESS_W-1:0] compress;
  input [COMPRESS_W-1:0] first;
  input [COMPRESS_W-1:0] second;
  input [COMPRESS_W-1:0] third;
  reg [COMPRESS_W-1:0] majority;
  begin
    majority = (first & second) | (first & third) | (second & third);
    compress = {majority << 1, first ^ second ^ third};
  end
endfunction
