// Reference Hsiao columns for the testbenches, built apart from the RTL package.

// Columns by the construction rule of the specification's code: for each data bit in turn,
// the lowest odd weight of at least 3 with columns left, then the column whose rows carry the
// fewest ones, then the smaller mask. Column 64 is the 65th bit of a word (the poison bit of
// granule 0, or poison beside a byte mask). The including module declares CODE_BITS.
localparam int unsigned COLUMNS = GRANULE_BITS + 1;

logic [GRANULE_CHECK_BITS-1:0] columns[COLUMNS];

function automatic void build_columns();
  int row_weight[GRANULE_CHECK_BITS];
  bit used[1 << GRANULE_CHECK_BITS];
  int weight;
  weight = 3;
  foreach (row_weight[row]) row_weight[row] = 0;
  foreach (used[mask]) used[mask] = 0;
  for (int column = 0; column < int'(COLUMNS); column++) begin
    int best;
    int best_cost;
    best = -1;
    best_cost = 0;
    while (best < 0) begin
      for (int mask = 0; mask < (1 << GRANULE_CHECK_BITS); mask++) begin
        int cost;
        if (used[mask] || $countones(mask) != weight) continue;
        cost = 0;
        for (int row = 0; row < int'(GRANULE_CHECK_BITS); row++) begin
          if (mask[row]) cost += row_weight[row];
        end
        if (best < 0 || cost < best_cost) begin
          best = mask;
          best_cost = cost;
        end
      end
      if (best < 0) weight += 2;
    end
    used[best] = 1;
    columns[column] = GRANULE_CHECK_BITS'(best);
    for (int row = 0; row < int'(GRANULE_CHECK_BITS); row++) begin
      if (best[row]) row_weight[row]++;
    end
  end
endfunction

// Syndrome of one flipped bit of a code word: data bits, then check bits, then the 65th bit
function automatic logic [GRANULE_CHECK_BITS-1:0] flip_syndrome(int position);
  if (position < int'(GRANULE_BITS)) return columns[position];
  if (position < int'(CODE_BITS)) return GRANULE_CHECK_BITS'(1) << (position - GRANULE_BITS);
  return columns[GRANULE_BITS];
endfunction
