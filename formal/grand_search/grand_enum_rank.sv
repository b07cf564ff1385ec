// =============================================================================
// grand_enum_rank.sv : head rank induction harness for the enumerator
// =============================================================================

module grand_enum_rank
  import hdo_grand_pkg::*;
#(
    parameter int N = 17
) (
    input logic             clk,
    input logic             flush,
    input logic             start,
    input logic [LIM_W-1:0] start_lim,
    input logic [   LW_W:0] bound
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int WEIGHT_W = BOUND_W;
  localparam int COUNT_W = 10;
  localparam int SUMS = HEAD_SUMS;
  localparam int PARTS = N - HEAD_PART_MIN + 1;
  localparam int SETS = 1 << PARTS;
  localparam int SUM_W = WEIGHT_W + 4;

  // Cap tables hold 32 entries, so that a 5-bit cap index never reads past
  // them. A cap above N reads the entry of N.
  localparam int CAPS = 32;
  localparam int CAP_INDEX_W = 5;

  // ---------------------------------------------------------------------------
  // Rank tables
  // ---------------------------------------------------------------------------
  // A head at n <= 17 is a set of parts from 9 to n, held here as a mask with
  // bit i for part 9 + i. Its rank is the number of heads before it in head
  // order under the cap: BELOW counts the heads of lower weight and WITHIN the
  // heads of the same weight whose largest-first list is smaller. WITHIN needs
  // no cap, because a smaller list of the same weight has no larger part.
  typedef logic [SETS-1:0][COUNT_W-1:0] within_table_t;
  typedef logic [CAPS-1:0][SUMS-1:0][COUNT_W-1:0] below_table_t;
  typedef logic [SUMS-1:0][COUNT_W-1:0] count_table_t;

  function automatic int set_weight(int set);
    int sum = 0;
    for (int i = 0; i < PARTS; i++) begin
      if (set[i]) sum += HEAD_PART_MIN + i;
    end
    return sum;
  endfunction

  function automatic int set_top(int set);
    int top = 0;
    for (int i = 0; i < PARTS; i++) begin
      if (set[i]) top = HEAD_PART_MIN + i;
    end
    return top;
  endfunction

  // Lexicographic compare of the largest-first lists, a missing part as 0
  function automatic bit list_before(int left, int right);
    int left_list  [LEVELS+1];
    int right_list [LEVELS+1];
    int left_size;
    int right_size;
    left_size  = 0;
    right_size = 0;
    for (int k = 0; k <= LEVELS; k++) begin
      left_list[k]  = 0;
      right_list[k] = 0;
    end
    for (int i = PARTS - 1; i >= 0; i--) begin
      if (left[i]) begin
        left_list[left_size] = HEAD_PART_MIN + i;
        left_size++;
      end
      if (right[i]) begin
        right_list[right_size] = HEAD_PART_MIN + i;
        right_size++;
      end
    end
    for (int k = 0; k <= LEVELS; k++) begin
      if (left_list[k] != right_list[k]) return left_list[k] < right_list[k];
    end
    return 1'b0;
  endfunction

  // Sets are bucketed by weight first, so that only sets of one weight are
  // compared and elaboration stays within the step limit.
  function automatic within_table_t within_ranks();
    within_table_t table_out;
    int            weight_of [  SETS];
    int            first     [SUMS+1];
    int            fill      [  SUMS];
    int            member    [  SETS];
    int            total;
    int            other;
    for (int sum = 0; sum <= SUMS; sum++) first[sum] = 0;
    for (int set = 0; set < SETS; set++) begin
      weight_of[set] = set_weight(set);
      first[weight_of[set]+1]++;
    end
    for (int sum = 0; sum < SUMS; sum++) begin
      first[sum+1] += first[sum];
      fill[sum] = first[sum];
    end
    for (int set = 0; set < SETS; set++) begin
      member[fill[weight_of[set]]] = set;
      fill[weight_of[set]]++;
    end
    for (int set = 0; set < SETS; set++) begin
      total = 0;
      for (int slot = first[weight_of[set]]; slot < first[weight_of[set]+1]; slot++) begin
        other = member[slot];
        if (list_before(other, set)) total++;
      end
      table_out[set] = COUNT_W'(total);
    end
    return table_out;
  endfunction

  function automatic below_table_t below_ranks();
    below_table_t table_out;
    int           weight_of [  SETS];
    int           top_of    [  SETS];
    int           ways      [SUMS+1];
    for (int set = 0; set < SETS; set++) begin
      weight_of[set] = set_weight(set);
      top_of[set]    = set_top(set);
    end
    for (int cap_value = 0; cap_value < CAPS; cap_value++) begin
      for (int sum = 0; sum < SUMS; sum++) ways[sum] = 0;
      for (int set = 0; set < SETS; set++) begin
        if (top_of[set] <= cap_value) ways[weight_of[set]]++;
      end
      table_out[cap_value][0] = '0;
      for (int sum = 1; sum < SUMS; sum++) begin
        table_out[cap_value][sum] = table_out[cap_value][sum-1] + COUNT_W'(ways[sum-1]);
      end
    end
    return table_out;
  endfunction

  // Weights from 9 up to the heaviest head that have no head under the cap,
  // counted below each weight. The walk spends one cycle on each.
  function automatic below_table_t gap_ranks(below_table_t below_in);
    below_table_t table_out;
    int           top;
    for (int cap_value = 0; cap_value < CAPS; cap_value++) begin
      top = 0;
      for (int part = HEAD_PART_MIN; part <= cap_value && part <= N; part++) top += part;
      table_out[cap_value][0] = '0;
      for (int sum = 1; sum < SUMS; sum++) begin
        table_out[cap_value][sum] = table_out[cap_value][sum-1];
        if (sum - 1 >= HEAD_PART_MIN && sum - 1 <= top &&
            below_in[cap_value][sum] == below_in[cap_value][sum-1]) begin
          table_out[cap_value][sum] = table_out[cap_value][sum-1] + COUNT_W'(1);
        end
      end
    end
    return table_out;
  endfunction

  // Head and gap counts by LIM, from a partition count of their own
  function automatic count_table_t head_counts(int want_gaps);
    count_table_t table_out;
    int           ways      [SUMS];
    int           cap_value;
    int           top;
    int           total;
    for (int limit = 0; limit < SUMS; limit++) begin
      cap_value = (N < limit) ? N : limit;
      for (int sum = 0; sum < SUMS; sum++) ways[sum] = (sum == 0);
      top = 0;
      for (int part = HEAD_PART_MIN; part <= cap_value; part++) begin
        for (int sum = SUMS - 1; sum >= part; sum--) ways[sum] += ways[sum-part];
        if (part > cap_value - LEVELS) top += part;
      end
      total = 0;
      for (int sum = 0; sum <= limit; sum++) begin
        if (want_gaps == 0) total += ways[sum];
        else if (sum >= HEAD_PART_MIN && sum <= top && ways[sum] == 0) total++;
      end
      table_out[limit] = COUNT_W'(total);
    end
    return table_out;
  endfunction

  localparam within_table_t WITHIN = within_ranks();
  localparam below_table_t BELOW = below_ranks();
  localparam below_table_t GAPS_BELOW = gap_ranks(BELOW);
  localparam count_table_t HEADS = head_counts(0);
  localparam count_table_t GAPS = head_counts(1);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                               rst_n;
  logic [     PART_W-1:0]             cap;
  logic [      LIM_W-1:0]             lim;
  logic                               head_valid;
  logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part;
  logic [       LW_W-1:0]             head_weight;
  logic                               busy;

  hdo_grand_search_enum #(
      .WEIGHT_W(WEIGHT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (start),
      .cap        (cap),
      .bound      (bound),
      .head_valid (head_valid),
      .head_part  (head_part),
      .head_weight(head_weight),
      .busy       (busy)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset holds in the first cycle only. Start, flush, LIM and the bound are
  // free in every cycle, and the cap is taken at start as the search unit
  // takes it.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  always_ff @(posedge clk) begin
    if (start) begin
      lim <= start_lim;
      cap <= (N < int'(start_lim)) ? PART_W'(N) : start_lim;
    end
  end

  // ---------------------------------------------------------------------------
  // Head shape and rank
  // ---------------------------------------------------------------------------
  logic [      PARTS-1:0] head_set;
  logic [      SUM_W-1:0] head_sum;
  logic                   head_shape;
  logic [       LW_W-1:0] weight_index;
  logic [CAP_INDEX_W-1:0] cap_index;
  logic [    COUNT_W-1:0] head_rank;

  always_comb begin
    head_set   = '0;
    head_sum   = '0;
    head_shape = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      head_sum = head_sum + SUM_W'(head_part[level]);
      for (int i = 0; i < PARTS; i++) begin
        if (head_part[level] == PART_W'(HEAD_PART_MIN + i)) head_set[i] = 1'b1;
      end
      if (head_part[level] != 0) begin
        if (head_part[level] < PART_W'(HEAD_PART_MIN) || head_part[level] > cap) begin
          head_shape = 1'b0;
        end
        if (level > 0 && head_part[level] >= head_part[level-1]) head_shape = 1'b0;
      end
      if (level > 0 && head_part[level] != 0 && head_part[level-1] == 0) head_shape = 1'b0;
    end
  end

  // Indices are held to the table sizes, so that no read falls outside a table
  assign cap_index    = cap[CAP_INDEX_W-1:0];
  assign weight_index = (dut.weight >= WEIGHT_W'(SUMS)) ? LW_W'(SUMS - 1) : dut.weight[LW_W-1:0];
  assign head_rank    = BELOW[cap_index][weight_index] + WITHIN[head_set];

  // ---------------------------------------------------------------------------
  // Walk record
  // ---------------------------------------------------------------------------
  // heads counts the heads since start and cycles the busy cycles. A walk is
  // capped while its bound has been at most LIM + 1 in every cycle, and fixed
  // while it has been exactly LIM + 1. A walk ends by its bound when busy
  // falls with no flush or start in the cycle before.
  logic [ COUNT_W-1:0] heads;
  logic [ COUNT_W-1:0] cycles;
  logic [WEIGHT_W-1:0] full_bound;
  logic [WEIGHT_W-1:0] last_bound;
  logic                capped_q;
  logic                fixed_q;
  logic                bound_capped;
  logic                bound_fixed;
  logic                stepping;
  logic                walk_end;
  logic [    LW_W-1:0] bound_index;

  assign full_bound   = WEIGHT_W'(lim) + WEIGHT_W'(1);
  assign bound_capped = capped_q && bound <= full_bound;
  assign bound_fixed  = fixed_q && bound == full_bound;
  assign walk_end     = stepping && !busy;
  assign bound_index  = (last_bound >= WEIGHT_W'(SUMS)) ? LW_W'(SUMS - 1) : last_bound[LW_W-1:0];

  always_ff @(posedge clk) begin
    stepping   <= rst_n && busy && !flush && !start;
    last_bound <= bound;
    if (start) begin
      heads    <= '0;
      cycles   <= '0;
      capped_q <= 1'b1;
      fixed_q  <= 1'b1;
    end else begin
      if (head_valid) heads <= heads + COUNT_W'(1);
      if (busy) cycles <= cycles + COUNT_W'(1);
      capped_q <= bound_capped;
      fixed_q  <= bound_fixed;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Each head has the rank of the heads emitted before it in its walk, so the
  // heads come in head order with none skipped or repeated. A walk ended by its
  // bound has emitted every head below the bound it ended on.
  always_comb begin
    if (rst_n) begin
      p_head_busy : assert (!head_valid || busy);
    end
    if (rst_n && head_valid) begin
      p_rank : assert (head_rank == heads);
      p_bound : assert (WEIGHT_W'(head_weight) < bound);
      p_shape : assert (head_shape && head_sum == SUM_W'(head_weight));
    end
    if (rst_n && busy && capped_q) begin
      p_walk_time : assert (cycles <= HEADS[lim] + GAPS[lim]);
    end
    if (rst_n && walk_end) begin
      p_complete : assert (heads >= BELOW[cap_index][bound_index]);
    end
    if (rst_n && walk_end && fixed_q) begin
      p_head_count : assert (heads == HEADS[lim]);
    end
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------------
  // While busy, the registered state is the one that the walk would reach from
  // its start: the head of the weight is a head of rank heads, every prepared
  // field of a level is its table entry for the level's rem and the parts
  // around it, and the copies equal their source. A weight with no head under
  // the cap has every flag clear.
  localparam int GROUPS = 4;
  localparam int COPIES = LEVELS + 1;
  localparam int TOP_END = (N < HEAD_PART_MIN) ? HEAD_PART_MIN :
      ((N - HEAD_PART_MIN + 1) * (N + HEAD_PART_MIN)) / 2 + 1;

  logic [SUM_W-1:0] prefix[LEVELS+1];
  logic [WEIGHT_W-1:0] reach;

  always_comb begin
    prefix[0] = '0;
    for (int level = 0; level < LEVELS; level++) begin
      prefix[level+1] = prefix[level] + SUM_W'(dut.stack[level].part);
    end
  end

  // Last weight that a walk held to LIM + 1 can reach
  assign reach = (lim < LIM_W'(HEAD_PART_MIN)) ? WEIGHT_W'(HEAD_PART_MIN) : full_bound;

  always_comb begin
    if (rst_n && busy) begin
      i_cap : assert (cap == ((N < int'(lim)) ? PART_W'(N) : lim));
      i_weight :
      assert (dut.weight == '0 ||
          (dut.weight >= WEIGHT_W'(HEAD_PART_MIN) && dut.weight <= WEIGHT_W'(TOP_END)));
      i_head_ok : assert (dut.head_ok == (dut.FILL_PART[weight_index][0] <= cap));
      i_heads :
      assert (heads == BELOW[cap_index][weight_index] + (dut.head_ok ? WITHIN[head_set] : '0));
      i_cycles : assert (cycles == heads + GAPS_BELOW[cap_index][weight_index]);
      i_start_flags :
      assert (dut.start_flags == ((dut.START_STACK[dut.weight][0].part <= cap) ? dut.level_flags(
          dut.START_STACK[dut.weight][0].part,
          dut.START_STACK[dut.weight][0].rem,
          dut.START_STACK[dut.weight][1].rem,
          (PART_W + 1)'(cap),
          0,
          dut.INFO[dut.START_STACK[dut.weight][0].rem],
          1'b1
      ) : '0));
      i_ahead :
      assert (dut.ahead == ((dut.weight == '0) ? dut.FIRST_AHEAD :
          dut.AHEAD[dut.weight-WEIGHT_W'(1)]));
      if (dut.weight != '0) begin
        i_start_gate : assert (dut.start_gate == (dut.START_STACK[dut.weight][0].part <= cap));
      end
      if (dut.head_ok) begin
        i_shape : assert (head_shape && head_sum == SUM_W'(dut.weight));
      end
      i_fixed : assert (!fixed_q || capped_q);
      if (capped_q) begin
        i_reach : assert (dut.weight <= reach);
        if (dut.weight >= full_bound) begin
          i_reach_first : assert (heads == BELOW[cap_index][weight_index]);
        end
      end
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic [PART_W-1:0] rem;
    logic [PART_W-1:0] below;
    logic [  PART_W:0] above;

    assign rem = dut.stack[level].rem;

    if (level < LEVELS - 1) begin : g_below
      assign below = dut.stack[level+1].rem;
    end else begin : g_last
      assign below = '0;
    end

    if (level == 0) begin : g_top
      assign above = (PART_W + 1)'(cap);
    end else begin : g_inner
      assign above = (PART_W + 1)'(dut.stack[level-1].part);
    end

    always_comb begin
      if (rst_n && busy) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          assert (dut.rem_copy[level][copy] == dut.stack_q[level].rem);
          assert (dut.refill_copy[level][copy] == dut.stack_q[level].rem);
        end
        for (int group = 1; group < GROUPS; group++) begin
          assert (dut.flags_copy[group][level] == dut.stack_q[level].flags);
        end
        if (dut.head_ok) begin
          i_rem : assert (SUM_W'(rem) + prefix[level] == SUM_W'(dut.weight));
          i_info : assert (dut.stack[level].info == (dut.INFO[rem] & dut.USED[level].info));
          i_refill :
          assert (dut.stack[level].refill == (dut.REFILL[level][rem] & dut.USED[level].refill));
          i_flags :
          assert (dut.stack[level].flags == dut.level_flags(
              dut.stack[level].part, rem, below, above, level, dut.INFO[rem], level == 0
          ));
        end else begin
          i_gap_flags : assert (dut.stack[level].flags == '0);
        end
      end
    end
  end

endmodule
