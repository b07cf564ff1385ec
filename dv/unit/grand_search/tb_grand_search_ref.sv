// =============================================================================
// tb_grand_search_ref.sv : ORBGRAND reference search for the testbench
// =============================================================================

package tb_grand_search_ref;
  import hdo_grand_pkg::*;

  typedef logic [GRAND_RMAX-1:0] column_t;

  // Order key of a guess: head weight, head parts largest first, tail index
  localparam int KEY_W = LW_W + HEAD_LEVELS * PART_W + TAIL_RANKS;
  typedef logic [KEY_W-1:0] key_t;

  // Distinct parts summing to at most LIM_MAX
  localparam int PARTS_MAX = 16;

  // ---------------------------------------------------------------------------
  // Set counts
  // ---------------------------------------------------------------------------
  // Sets of distinct parts from low to high with a sum of at most limit. With
  // low = 9 this counts heads, with low = 1 it counts guesses.
  function automatic longint count_sets(input int low, input int high, input int limit);
    longint ways  [LIM_MAX+1];
    longint total;
    if (limit < 0) return 0;
    foreach (ways[sum]) ways[sum] = 0;
    ways[0] = 1;
    for (int part = low; part <= high; part++) begin
      for (int sum = limit; sum >= part; sum--) ways[sum] += ways[sum-part];
    end
    total = 0;
    for (int sum = 0; sum <= limit; sum++) total += ways[sum];
    return total;
  endfunction

  // Heads of weight w, no part above high, that come before the given head or
  // are that head, by the largest-first lexicographic order
  int head_target[HEAD_LEVELS];
  int head_walk[HEAD_LEVELS];

  function automatic longint heads_up_to(input int remaining, input int largest, input int count);
    longint total;
    int     first;
    if (remaining == 0) begin
      for (int level = 0; level < HEAD_LEVELS; level++) begin
        int walk;
        walk = (level < count) ? head_walk[level] : 0;
        if (walk != head_target[level]) return (walk < head_target[level]) ? 1 : 0;
      end
      return 1;
    end
    total = 0;
    first = (largest < remaining) ? largest : remaining;
    for (int part = first; part >= HEAD_PART_MIN; part--) begin
      if (count == HEAD_LEVELS) break;
      head_walk[count] = part;
      total += heads_up_to(remaining - part, part - 1, count + 1);
    end
    return total;
  endfunction

  function automatic longint heads_at_weight_through(
      input logic [HEAD_LEVELS-1:0][PART_W-1:0] parts, input int high);
    int weight;
    weight = 0;
    for (int level = 0; level < HEAD_LEVELS; level++) begin
      head_target[level] = int'(parts[level]);
      weight += head_target[level];
    end
    return heads_up_to(weight, high, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference search
  // ---------------------------------------------------------------------------
  // Every partition of w into distinct parts no larger than min(n, LIM) is
  // tested, for w from 0 up. The first weight with a match ends the search,
  // and the match with the lowest order key at that weight is the result.
  column_t ref_column[1:BANK_RANKS];
  column_t ref_s0;
  longint ref_tested;
  int ref_parts[PARTS_MAX];
  logic ref_found;
  key_t ref_best_key;
  int ref_best_parts[PARTS_MAX];
  int ref_best_count;

  function automatic key_t order_key(input int count);
    key_t key;
    int   weight;
    int   level;
    weight = 0;
    level  = 0;
    key    = '0;
    for (int index = 0; index < count; index++) begin
      if (ref_parts[index] >= HEAD_PART_MIN) begin
        weight += ref_parts[index];
        key[TAIL_RANKS+(HEAD_LEVELS-1-level)*PART_W+:PART_W] = PART_W'(ref_parts[index]);
        level++;
      end else begin
        key[ref_parts[index]-1] = 1'b1;
      end
    end
    key[KEY_W-1-:LW_W] = LW_W'(weight);
    return key;
  endfunction

  // Parts are placed largest first
  function automatic void ref_visit(input int remaining, input int largest, input int count,
                                    input column_t syndrome);
    if (remaining == 0) begin
      key_t key;
      ref_tested++;
      if (syndrome != '0) return;
      key = order_key(count);
      if (!ref_found || key < ref_best_key) begin
        ref_found      = 1'b1;
        ref_best_key   = key;
        ref_best_count = count;
        for (int index = 0; index < PARTS_MAX; index++) begin
          ref_best_parts[index] = (index < count) ? ref_parts[index] : 0;
        end
      end
      return;
    end
    for (int part = (largest < remaining) ? largest : remaining; part >= 1; part--) begin
      if (part * (part + 1) / 2 < remaining) break;
      ref_parts[count] = part;
      ref_visit(remaining - part, part - 1, count + 1, syndrome ^ ref_column[part]);
    end
  endfunction

  // Columns and s0 are taken from ref_column and ref_s0
  function automatic grand_guess_t ref_search(input int n, input int lim);
    grand_guess_t guess;
    int           cap;
    int           level;
    int           weight;
    cap        = (n < lim) ? n : lim;
    ref_found  = 1'b0;
    ref_tested = 0;
    guess      = '0;
    weight     = 0;
    while (!ref_found && weight <= lim) begin
      ref_visit(weight, cap, 0, ref_s0);
      if (!ref_found) weight++;
    end
    if (!ref_found) return guess;

    guess.found = 1'b1;
    guess.lw    = LW_W'(weight);
    guess.hw    = HW_W'(ref_best_count);
    level       = 0;
    for (int index = 0; index < ref_best_count; index++) begin
      if (ref_best_parts[index] >= HEAD_PART_MIN) begin
        guess.parts[level] = PART_W'(ref_best_parts[index]);
        level++;
      end else begin
        guess.tail[ref_best_parts[index]-1] = 1'b1;
      end
    end
    return guess;
  endfunction

  // ---------------------------------------------------------------------------
  // Printing
  // ---------------------------------------------------------------------------
  function automatic string guess_text(input grand_guess_t guess);
    string text;
    if (!guess.found) begin
      return (guess == '0) ? "abandoned" : $sformatf("abandoned with nonzero fields %h", guess);
    end
    text = $sformatf("lw %0d hw %0d head (", guess.lw, guess.hw);
    for (int level = 0; level < HEAD_LEVELS; level++) begin
      if (guess.parts[level] != '0) begin
        text = {text, $sformatf("%s%0d", (level == 0) ? "" : " ", guess.parts[level])};
      end
    end
    return {text, $sformatf(") tail %02h", guess.tail)};
  endfunction

endpackage
