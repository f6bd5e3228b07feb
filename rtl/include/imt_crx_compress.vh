// Carry-save adder tree
// The including module sets COMPRESS_W, the row width, and COMPRESS_ROWS, the rows of a tree.
// The carry out of the top bit is dropped, so every sum is taken modulo 2^COMPRESS_W.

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

// Reduce COMPRESS_ROWS rows to a carry-save pair, {carry, sum}
// Each level takes its rows three at a time from the lowest into compressors and passes on the
// one or two left over, so ten rows take five levels (7, 5, 4, 3 and 2 rows).
function [2*COMPRESS_W-1:0] reduce;
  input [COMPRESS_ROWS*COMPRESS_W-1:0] rows;
  reg     [COMPRESS_ROWS*COMPRESS_W-1:0] current;
  reg     [COMPRESS_ROWS*COMPRESS_W-1:0] following;
  integer                                count;
  integer                                groups;
  integer                                step;
  integer                                position;
  begin
    current = rows;
    count   = COMPRESS_ROWS;
    for (step = 0; step < COMPRESS_ROWS; step = step + 1) begin
      if (count > 2) begin
        groups = count / 3;
        following = {(COMPRESS_ROWS * COMPRESS_W) {1'b0}};
        for (position = 0; position < COMPRESS_ROWS; position = position + 1) begin
          if (position < 3 * groups && position % 3 == 0)
            following[2*(position/3)*COMPRESS_W+:2*COMPRESS_W] = compress(
                current[(position+2)*COMPRESS_W+:COMPRESS_W],
                current[(position+1)*COMPRESS_W+:COMPRESS_W],
                current[position*COMPRESS_W+:COMPRESS_W]
            );
          else if (position >= 3 * groups && position < count)
            following[(position-groups)*COMPRESS_W+:COMPRESS_W] = current[position*COMPRESS_W+:COMPRESS_W];
        end
        current = following;
        count   = count - groups;
      end
    end
    reduce = current[0+:2*COMPRESS_W];
  end
endfunction
