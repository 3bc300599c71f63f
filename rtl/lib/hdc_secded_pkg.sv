// Hsiao SECDED codes of the tag words and the data granules.

// The parity-check matrix H of a code with r check bits and k data bits is
// [C | I], where I is the r x r identity over the check bits and C holds one
// column of r bits per data bit. A column is a bit mask (row i is bit i). The
// data columns are chosen one data bit at a time, from bit 0 up, by this rule:
//
//   1. Take the smallest odd weight w >= 3 that still has unused columns.
//   2. Among the unused columns of weight w, take the one whose rows carry the
//      fewest ones so far (the sum over its set rows of the row weights of the
//      columns already chosen).
//   3. Break a tie by taking the smaller mask value.
//
// Every column then has odd weight, the total weight is the least possible, and
// the row weights differ by as little as the greedy choice allows. Check bit i
// is the XOR of the data bits whose column has row i set.
//
// Decoding forms the syndrome s = C * data ^ check. Zero is clean. A syndrome
// equal to a data column flips that bit, and a syndrome of weight one is an
// error in a check bit. Both count as corrected. Any other nonzero syndrome is
// uncorrectable, which covers every double error because its syndrome has even
// weight.
//
// UNCORRECTABLE PATTERN
// granule_poison_check() returns the check bits of a 64-bit granule with all
// eight bits inverted. The syndrome is then 8'hFF, whose weight (8) is even, so
// the granule decodes as uncorrectable whatever its data. It is written when a
// poisoned dirty line is rewritten, so a granule that was bad stays bad. A
// further error in one check bit gives a syndrome of weight 7, which is no
// column of the (72,64) code, so it stays uncorrectable. A further error in a
// data bit gives weight 5 and can match one of the eight weight-5 columns, in
// which case the granule reads as corrected; the line poison bit in the tag
// still marks the line.

package hdc_secded_pkg;

  // LIMITS
  localparam int unsigned MAX_DATA_W = 120;
  localparam int unsigned MAX_CHECK_W = 8;
  localparam int unsigned MASKS = 1 << MAX_CHECK_W;

  typedef logic [MAX_CHECK_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] matrix_t;
  typedef logic [MAX_DATA_W-1:0] row_mask_t;
  typedef row_mask_t [MAX_CHECK_W-1:0] row_masks_t;

  function automatic int unsigned check_bits(int unsigned data_w);
    return (data_w <= 57) ? 7 : 8;
  endfunction

  // H MATRIX CONSTRUCTION
  function automatic matrix_t hsiao_columns(int unsigned data_w);
    matrix_t columns;
    logic [MASKS-1:0] used;
    int row_weight[MAX_CHECK_W];
    int check_w;
    int mask_count;
    int best_mask;
    int best_cost;
    int cost;
    logic found;

    columns = '0;
    used = '0;
    check_w = int'(check_bits(data_w));
    mask_count = 1 << check_w;
    for (int row = 0; row < MAX_CHECK_W; row++) begin
      row_weight[row] = 0;
    end

    for (int bit_index = 0; bit_index < int'(data_w); bit_index++) begin
      found = 1'b0;
      best_mask = 0;
      best_cost = 0;
      for (int weight = 3; weight <= check_w && !found; weight += 2) begin
        for (int mask = 1; mask < mask_count; mask++) begin
          if (!used[mask] && $countones(mask) == weight) begin
            cost = 0;
            for (int row = 0; row < check_w; row++) begin
              if (mask[row]) cost += row_weight[row];
            end
            if (!found || cost < best_cost) begin
              best_mask = mask;
              best_cost = cost;
              found = 1'b1;
            end
          end
        end
      end

      used[best_mask] = 1'b1;
      columns[bit_index] = column_t'(best_mask);
      for (int row = 0; row < check_w; row++) begin
        if (best_mask[row]) row_weight[row] += 1;
      end
    end
    return columns;
  endfunction

  // Data bits that feed each check bit
  function automatic row_masks_t row_masks(matrix_t columns);
    row_masks_t masks;
    for (int row = 0; row < MAX_CHECK_W; row++) begin
      for (int bit_index = 0; bit_index < MAX_DATA_W; bit_index++) begin
        masks[row][bit_index] = columns[bit_index][row];
      end
    end
    return masks;
  endfunction

  // CODES IN USE
  localparam int unsigned GRANULE_DATA_W = 64;
  localparam int unsigned GRANULE_CHECK_W = 8;
  localparam matrix_t GRANULE_COLUMNS = hsiao_columns(GRANULE_DATA_W);
  localparam row_masks_t GRANULE_ROWS = row_masks(GRANULE_COLUMNS);
  localparam logic [GRANULE_CHECK_W-1:0] GRANULE_POISON_SYNDROME = '1;

  function automatic logic [GRANULE_CHECK_W-1:0] granule_check(logic [GRANULE_DATA_W-1:0] data);
    logic [GRANULE_CHECK_W-1:0] check;
    for (int row = 0; row < GRANULE_CHECK_W; row++) begin
      check[row] = ^(data & GRANULE_ROWS[row][GRANULE_DATA_W-1:0]);
    end
    return check;
  endfunction

  function automatic logic [GRANULE_CHECK_W-1:0] granule_poison_check(
      logic [GRANULE_DATA_W-1:0] data);
    return granule_check(data) ^ GRANULE_POISON_SYNDROME;
  endfunction

endpackage
