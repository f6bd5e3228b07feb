// Erased positions and erasure-full columns

typedef struct {
  int erased;
  int first;
  int last;
  int full_columns;
  int deepest;
  bit column_rule;
} imt_erase_count;

// Count each column's erased positions and apply the column rule of the low-confidence flag.
// This is a function, not a class, because creating an object would draw from the caller's
// random generator and change the blocks that a test draws after it.
function automatic imt_erase_count count_erasures(input bit flags [16384]);
  imt_erase_count counted;
  int depth [128];
  foreach (depth[i]) depth[i] = 0;
  counted.erased = 0;
  counted.first = -1;
  counted.last = -1;
  foreach (flags[k]) begin
    if (flags[k]) begin
      counted.erased++;
      depth[k % 128]++;
      if (counted.first < 0) counted.first = k;
      counted.last = k;
    end
  end

  counted.full_columns = 0;
  counted.deepest = 0;
  foreach (depth[i]) begin
    if (depth[i] >= IMT_ERASE_COL_DEPTH) counted.full_columns++;
    if (depth[i] > counted.deepest) counted.deepest = depth[i];
  end
  counted.column_rule = counted.full_columns >= IMT_ERASE_COL_COUNT;
  return counted;
endfunction
