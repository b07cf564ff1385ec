// =============================================================================
// rank_order.sv : order of the reference ranks, no state
// =============================================================================

module rank_order #(
    parameter int NMAX = 16,
    parameter int LEVEL_W = 5
) (
    input logic [NMAX-1:0][LEVEL_W-1:0] level,
    input logic [$clog2(NMAX+1)-1:0]    n,
    input logic [  $clog2(NMAX)-1:0]    first,
    input logic [  $clog2(NMAX)-1:0]    second
);

  localparam int CNT_W = $clog2(NMAX + 1);

  // Positions of a higher level plus earlier positions of the same level
  function automatic logic [CNT_W-1:0] reference_rank(input int position);
    logic [CNT_W-1:0] rank = '0;
    for (int other = 0; other < NMAX; other++) begin
      if (other < int'(n) && level[other] > level[position]) rank = rank + 1'b1;
      if (other < position && level[other] == level[position]) rank = rank + 1'b1;
    end
    return rank;
  endfunction

  logic [CNT_W-1:0] first_rank;
  logic [CNT_W-1:0] second_rank;

  assign first_rank  = reference_rank(int'(first));
  assign second_rank = reference_rank(int'(second));

  // Any level from 0 to 31 is allowed, so every magnitude width is covered
  always_comb begin
    assume (n >= 1);
    assume (int'(n) <= NMAX);
    assume (int'(first) < int'(n));

    assert (int'(first_rank) < int'(n));
    if (first < second && int'(second) < int'(n)) begin
      if (level[first] >= level[second]) begin
        assert (first_rank < second_rank);
      end else begin
        assert (first_rank > second_rank);
      end
    end
  end

endmodule
