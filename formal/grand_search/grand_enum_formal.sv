// =============================================================================
// grand_enum_formal.sv : head enumerator proof harness
// =============================================================================

module grand_enum_formal
  import hdo_grand_pkg::*;
#(
    parameter int N = 16,
    parameter int ONE_WALK = 0
) (
    input logic             clk,
    input logic             flush,
    input logic             start,
    input logic [LIM_W-1:0] start_lim,
    input logic [   LW_W:0] bound
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int WEIGHT_W = LW_W + 1;
  localparam int KEY_W = LEVELS * PART_W;
  localparam int COUNT_W = 10;
  localparam int SUMS = LIM_MAX + 1;

  // ---------------------------------------------------------------------------
  // Head counts
  // ---------------------------------------------------------------------------
  // Sets of distinct parts from 9 to min(N, LIM) with a sum of at most LIM,
  // and the weights from 9 up to LIM that have no such set but lie below the
  // heaviest head. The walk spends one cycle on each of either.
  typedef logic [SUMS-1:0][COUNT_W-1:0] count_table_t;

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
  // Reset holds in the first cycle only, and the cap is taken at start as the
  // search unit takes it. Start, flush, LIM and the bound are free, and the
  // bound may move either way in any cycle. With ONE_WALK set, one walk of
  // any LIM starts in the first cycle after reset and runs with its bound at
  // LIM + 1, so that LIM alone decides the trace and deep walks stay cheap.
  logic started = 1'b0;
  logic first_cycle = 1'b1;
  logic walking;
  logic walk_end;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (started) first_cycle <= 1'b0;
  end

  assign rst_n    = started;
  assign walk_end = walking && !busy;

  always_comb begin
    if (ONE_WALK != 0) begin
      assume (start == (started && first_cycle) && !flush);
      if (!first_cycle) assume (bound == WEIGHT_W'(lim) + WEIGHT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lim <= start_lim;
      cap <= (N < int'(start_lim)) ? PART_W'(N) : start_lim;
    end
  end

  // ---------------------------------------------------------------------------
  // Head shape
  // ---------------------------------------------------------------------------
  logic [ KEY_W-1:0] head_key;
  logic [WEIGHT_W:0] head_sum;
  logic              head_shape;

  always_comb begin
    head_sum   = '0;
    head_shape = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      head_key[(LEVELS-1-level)*PART_W+:PART_W] = head_part[level];
      head_sum = head_sum + (WEIGHT_W + 1)'(head_part[level]);
      if (head_part[level] != 0) begin
        if (head_part[level] < PART_W'(HEAD_PART_MIN) || head_part[level] > cap) begin
          head_shape = 1'b0;
        end
        if (level > 0 && head_part[level] >= head_part[level-1]) head_shape = 1'b0;
      end
      if (level > 0 && head_part[level] != 0 && head_part[level-1] == 0) head_shape = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk record
  // ---------------------------------------------------------------------------
  // A walk is timed while its bound has stayed at or below LIM + 1 and never
  // risen, as in a job of the search unit. Its heads are counted against the
  // table when the bound has been LIM + 1 in every cycle.
  logic                head_seen;
  logic [    LW_W-1:0] last_weight;
  logic [   KEY_W-1:0] last_key;
  logic [ COUNT_W-1:0] head_count;
  logic [ COUNT_W-1:0] cycles;
  logic [WEIGHT_W-1:0] full_bound;
  logic [WEIGHT_W-1:0] last_bound;
  logic                kept_q;
  logic                fixed_q;
  logic                bound_kept;
  logic                bound_fixed;

  assign full_bound  = WEIGHT_W'(lim) + WEIGHT_W'(1);
  assign bound_kept  = kept_q && bound <= last_bound;
  assign bound_fixed = fixed_q && bound == full_bound;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walking   <= 1'b0;
      head_seen <= 1'b0;
    end else if (start) begin
      walking    <= 1'b1;
      head_seen  <= 1'b0;
      head_count <= '0;
      cycles     <= '0;
      kept_q     <= 1'b1;
      fixed_q    <= 1'b1;
      last_bound <= WEIGHT_W'(start_lim) + WEIGHT_W'(1);
    end else begin
      if (!busy) walking <= 1'b0;
      if (head_valid) begin
        head_seen   <= 1'b1;
        last_weight <= head_weight;
        last_key    <= head_key;
        head_count  <= head_count + COUNT_W'(1);
      end
      if (cycles != '1) cycles <= cycles + COUNT_W'(1);
      kept_q     <= bound_kept;
      fixed_q    <= bound_fixed;
      last_bound <= bound;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The walk takes one cycle a head, one for each empty weight and one to
  // stop. A walk that ends by its bound at LIM + 1 emits exactly HEADS[LIM].
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_busy_walk : assert (!busy || walking);
      p_head_busy : assert (!head_valid || busy);
    end
    if (rst_n && head_valid) begin
      p_order :
      assert (!head_seen || head_weight > last_weight
          || (head_weight == last_weight && head_key > last_key));
      p_bound : assert (WEIGHT_W'(head_weight) < bound);
      p_shape : assert (head_shape && head_sum == (WEIGHT_W + 1)'(head_weight));
    end
    if (rst_n && walking && busy && !flush && bound_kept) begin
      p_walk_time : assert (cycles <= HEADS[lim] + GAPS[lim]);
    end
    if (rst_n && walk_end && !flush && bound_fixed) begin
      p_head_count : assert (head_count == HEADS[lim]);
    end
  end

endmodule
