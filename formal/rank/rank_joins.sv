// =============================================================================
// rank_joins.sv : joins of the ranking lemmas, no state
// =============================================================================

module rank_joins #(
    parameter string JOIN = "windows",
    parameter int NMAX = 16,
    parameter int LEVEL_W = 5
) (
    input logic [  (1<<LEVEL_W)-1:0][$clog2(NMAX+1)-1:0] histogram,
    input logic [          NMAX-1:0][       LEVEL_W-1:0] level,
    input logic [$clog2(NMAX+1)-1:0]                     n,
    input logic [  $clog2(NMAX)-1:0]                     first,
    input logic [  $clog2(NMAX)-1:0]                     second
);

  localparam int POS_W = $clog2(NMAX);
  localparam int SORT_LANES = 4;
  localparam int BINS = 1 << LEVEL_W;
  localparam int CNT_W = $clog2(NMAX + 1);

  typedef logic [BINS-1:0][CNT_W-1:0] bins_t;

  // ---------------------------------------------------------------------------
  // Terms of the lemmas
  // ---------------------------------------------------------------------------
  // strided_sum, bin_before and in_group restate the sums of rank_lemmas.sv
  // and reference_rank that of rank_order.sv term for term, with the free bin
  // or position of a lemma passed in, so the joins chain with those lemmas.

  // values[first], values[first + stride], ... for the terms inside the bins
  function automatic logic [CNT_W-1:0] strided_sum(input bins_t values, input int first,
                                                   input int stride, input int terms);
    logic [CNT_W-1:0] sum = '0;
    for (int term = 0; term < terms; term++) begin
      if (first + term * stride < BINS) sum = sum + values[first+term*stride];
    end
    return sum;
  endfunction

  // Exclusive suffix sum: bins b + 1 to 31
  function automatic logic [CNT_W-1:0] suffix_sum(input bins_t values, input int bin);
    logic [CNT_W-1:0] sum = '0;
    for (int above = 0; above < BINS; above++) begin
      if (above > bin) sum = sum + values[above];
    end
    return sum;
  endfunction

  // Positions below n at a level above the given one
  function automatic logic [CNT_W-1:0] above_count(input logic [LEVEL_W-1:0] bin);
    logic [CNT_W-1:0] count = '0;
    for (int position = 0; position < NMAX; position++) begin
      if (position < n && level[position] > bin) count = count + 1'b1;
    end
    return count;
  endfunction

  // Positions of a level in the groups before the given one
  function automatic logic [CNT_W-1:0] bin_before(input logic [LEVEL_W-1:0] bin, input int group);
    logic [CNT_W-1:0] count = '0;
    for (int position = 0; position < NMAX; position++) begin
      if (position < group * SORT_LANES && position < n && level[position] == bin) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Earlier positions of the same level in the group of a position
  function automatic logic [CNT_W-1:0] in_group(input int position);
    logic [CNT_W-1:0] count = '0;
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      if (lane < position % SORT_LANES &&
          level[position/SORT_LANES*SORT_LANES+lane] == level[position]) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Positions below n at a higher level plus earlier positions at the same one
  function automatic logic [CNT_W-1:0] reference_rank(input int position);
    logic [CNT_W-1:0] rank = '0;
    for (int other = 0; other < NMAX; other++) begin
      if (other < int'(n) && level[other] > level[position]) rank = rank + 1'b1;
      if (other < position && level[other] == level[position]) rank = rank + 1'b1;
    end
    return rank;
  endfunction

  // ---------------------------------------------------------------------------
  // Joins
  // ---------------------------------------------------------------------------
  if (JOIN == "windows") begin : g_windows
    // Any bin values, so both forms wrap at 2^CNT_W alike
    bins_t window4;
    bins_t window16;
    bins_t starts;

    always_comb begin
      for (int bin = 0; bin < BINS; bin++) begin
        window4[bin] = strided_sum(histogram, bin + 1, 1, 4);
      end
      for (int bin = 0; bin < BINS; bin++) begin
        window16[bin] = strided_sum(window4, bin, 4, 4);
      end
      for (int bin = 0; bin < BINS; bin++) begin
        starts[bin] = strided_sum(window16, bin, 16, 2);
      end

      for (int bin = 0; bin < BINS; bin++) begin
        assert (starts[bin] == suffix_sum(histogram, bin));
      end
    end

  end else if (JOIN == "reference") begin : g_reference
    // Rank registered for position first, with the start of its level given
    // as the positions below n at a higher level
    logic [CNT_W-1:0] issued;

    always_comb begin
      issued = above_count(level[first]) + bin_before(level[first], int'(first) / SORT_LANES) +
          in_group(int'(first));

      assume (n >= 1);
      assume (int'(n) <= NMAX);
      assume (int'(first) < int'(n));

      assert (issued == reference_rank(int'(first)));
    end

  end else if (JOIN == "distinct") begin : g_distinct
    always_comb begin
      assume (n >= 1);
      assume (int'(n) <= NMAX);

      if (int'(first) < int'(n) && int'(second) < int'(n) && first != second) begin
        assert (POS_W'(reference_rank(int'(first))) != POS_W'(reference_rank(int'(second))));
      end
    end

  end else begin : g_unknown
    $error("rank_joins: no join named %s", JOIN);
  end

endmodule
