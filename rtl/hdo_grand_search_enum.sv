// =============================================================================
// hdo_grand_search_enum.sv : head enumerator, one head a cycle
// =============================================================================

module hdo_grand_search_enum
  import hdo_grand_pkg::*;
#(
    parameter int WEIGHT_W = LW_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job
    input logic                start,
    input logic [  PART_W-1:0] cap,
    input logic [WEIGHT_W-1:0] bound,

    // Heads
    output logic                               head_valid,
    output logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part,
    output logic [       LW_W-1:0]             head_weight,
    output logic                               busy
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int SUMS = LIM_MAX + 1;
  localparam int SPREAD = LEVELS - 1;
  localparam int ABOVE_W = PART_W + 1;

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  typedef logic [SUMS-1:0][LEVELS-1:0][PART_W-1:0] fill_table_t;
  typedef logic [SPREAD:1][SUMS-1:0][PART_W-1:0] spread_table_t;
  typedef logic [SPREAD:1][SUMS-1:0] open_table_t;

  function automatic int least_sum(int parts);
    return HEAD_PART_MIN * parts + ((parts * (parts - 1)) >> 1);
  endfunction

  // Minimal completion of each sum, largest part first. Parts start at
  // 9, 10, 11 and the excess is dealt one unit at a time from the top.
  function automatic fill_table_t fill_parts();
    fill_table_t table_out;
    int count;
    int slot;
    int value[LEVELS];
    table_out = '0;
    for (int sum = HEAD_PART_MIN; sum < SUMS; sum++) begin
      count = 0;
      for (int parts = 1; parts <= LEVELS; parts++) begin
        if (least_sum(parts) <= sum) count = parts;
      end
      for (int i = 0; i < LEVELS; i++) begin
        value[i] = (i < count) ? HEAD_PART_MIN + count - 1 - i : 0;
      end
      slot = 0;
      for (int unit = 0; unit < sum - least_sum(count); unit++) begin
        value[slot] = value[slot] + 1;
        slot = (slot == count - 1) ? 0 : slot + 1;
      end
      for (int i = 0; i < LEVELS; i++) begin
        table_out[sum][i] = PART_W'(value[i]);
      end
    end
    return table_out;
  endfunction

  // Sum still to place at each level of the minimal completion
  function automatic fill_table_t fill_rems(fill_table_t parts_in);
    fill_table_t table_out;
    int left;
    table_out = '0;
    for (int sum = HEAD_PART_MIN; sum < SUMS; sum++) begin
      left = sum;
      for (int i = 0; i < LEVELS; i++) begin
        table_out[sum][i] = PART_W'(left);
        left = left - int'(parts_in[sum][i]);
      end
    end
    return table_out;
  endfunction

  // Least part a that leaves rem - a for j more parts below a:
  // (j + 1) a >= rem + j (j + 1) / 2, found by search at elaboration
  function automatic spread_table_t spread_least();
    spread_table_t table_out;
    int value;
    table_out = '0;
    for (int j = 1; j <= SPREAD; j++) begin
      for (int sum = 0; sum < SUMS; sum++) begin
        value = 0;
        while ((j + 1) * value < sum + ((j * (j + 1)) >> 1)) value++;
        table_out[j][sum] = PART_W'(value);
      end
    end
    return table_out;
  endfunction

  function automatic spread_table_t spread_rest(spread_table_t least_in);
    spread_table_t table_out;
    table_out = '0;
    for (int j = 1; j <= SPREAD; j++) begin
      for (int sum = 0; sum < SUMS; sum++) begin
        if (int'(least_in[j][sum]) <= sum) begin
          table_out[j][sum] = PART_W'(sum - int'(least_in[j][sum]));
        end
      end
    end
    return table_out;
  endfunction

  // The least part is also small enough to leave j parts of 9 and up
  function automatic open_table_t spread_open(spread_table_t least_in);
    open_table_t table_out;
    table_out = '0;
    for (int j = 1; j <= SPREAD; j++) begin
      for (int sum = 0; sum < SUMS; sum++) begin
        table_out[j][sum] = int'(least_in[j][sum]) + least_sum(j) <= sum;
      end
    end
    return table_out;
  endfunction

  // Heaviest head under each cap: the nine largest parts from 9 up to the
  // cap, held at 255
  typedef logic [SUMS-1:0][WEIGHT_W-1:0] top_table_t;

  function automatic top_table_t top_weights();
    top_table_t table_out;
    int sum;
    for (int cap_value = 0; cap_value < SUMS; cap_value++) begin
      sum = 0;
      for (int i = 0; i < LEVELS; i++) begin
        if (cap_value - i >= HEAD_PART_MIN) sum = sum + cap_value - i;
      end
      table_out[cap_value] = (sum < (1 << WEIGHT_W)) ? WEIGHT_W'(sum) : '1;
    end
    return table_out;
  endfunction

  localparam top_table_t TOP_WEIGHT = top_weights();
  localparam fill_table_t FILL_PART = fill_parts();
  localparam fill_table_t FILL_REM = fill_rems(FILL_PART);
  localparam spread_table_t SPREAD_LEAST = spread_least();
  localparam spread_table_t SPREAD_REST = spread_rest(SPREAD_LEAST);
  localparam open_table_t SPREAD_OPEN = spread_open(SPREAD_LEAST);

  // ---------------------------------------------------------------------------
  // Level flags
  // ---------------------------------------------------------------------------
  // Each level holds, beside its part and rem, whether it can grow and which
  // move it would take, so the one-cycle loop only picks the deepest growing
  // level and selects precomputed next states.
  localparam int CHOICES = LEVELS + 1;
  localparam int MERGE = 0;
  localparam int STEP = 1;
  localparam int WEIGHTS = 1 << WEIGHT_W;

  typedef struct packed {
    logic [SPREAD:1][PART_W-1:0] least;
    logic [SPREAD:1]             open;
  } rem_info_t;

  typedef struct packed {
    logic               grow;
    logic [CHOICES-1:0] choice;
  } flags_t;

  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [PART_W-1:0] rem;
    flags_t            flags;
  } level_t;

  typedef level_t [LEVELS-1:0] stack_t;
  typedef stack_t [SUMS-1:0] stack_table_t;
  typedef stack_t [WEIGHTS-1:0] weight_stack_table_t;
  typedef rem_info_t [SUMS-1:0] info_table_t;
  typedef rem_info_t [WEIGHTS-1:0] weight_info_table_t;

  function automatic rem_info_t rem_info(logic [PART_W-1:0] rem);
    rem_info_t info;
    for (int j = 1; j <= SPREAD; j++) begin
      info.least[j] = SPREAD_LEAST[j][rem];
      info.open[j]  = SPREAD_OPEN[j][rem];
    end
    return info;
  endfunction

  // A level grows to the least value above its part that leaves a sum the
  // levels below can still hold. Larger j gives the smaller value, so the
  // last open j wins. Level l is given only the j that its lower levels can
  // hold, since a tenth part would take the weight past 127.
  function automatic flags_t level_flags(logic [PART_W-1:0] part, logic [PART_W-1:0] rem,
                                         logic [PART_W-1:0] below, logic [ABOVE_W-1:0] above,
                                         int level, rem_info_t info);
    flags_t              flags;
    logic   [PART_W-1:0] part_step;
    logic                merge;
    logic   [  SPREAD:1] fits;
    logic   [  SPREAD:1] jump;
    logic   [  SPREAD:1] pick;

    part_step = part + PART_W'(1);
    merge = part != 0 && below != 0 && ABOVE_W'(rem) < above;
    for (int j = 1; j <= SPREAD; j++) begin
      fits[j] = part != 0 && info.open[j] && j < LEVELS - level && int'(below) > least_sum(j) &&
          ABOVE_W'(part_step) < above && ABOVE_W'(info.least[j]) < above;
      jump[j] = info.least[j] > part_step;
    end
    for (int j = 1; j <= SPREAD; j++) begin
      pick[j] = fits[j] && (fits >> j) == 0;
    end

    flags = '0;
    if (fits == 0) begin
      flags.grow          = merge;
      flags.choice[MERGE] = merge;
    end else begin
      flags.grow = 1'b1;
      for (int j = 1; j <= SPREAD; j++) begin
        flags.choice[STEP+j] = pick[j] && jump[j];
      end
      flags.choice[STEP] = (pick & jump) == 0;
    end
    return flags;
  endfunction

  // Minimal completion of sum on levels first and below. The flags of the
  // first level depend on the part above it and are left clear here.
  function automatic stack_t fill_stack(int sum, int first);
    stack_t fill;
    logic [PART_W-1:0] below;
    fill = '0;
    for (int level = first; level < LEVELS; level++) begin
      fill[level].part = FILL_PART[sum][level-first];
      fill[level].rem  = FILL_REM[sum][level-first];
    end
    for (int level = first + 1; level < LEVELS; level++) begin
      below = (level < LEVELS - 1) ? fill[level+1].rem : '0;
      fill[level].flags = level_flags(
          fill[level].part,
          fill[level].rem,
          below,
          ABOVE_W'(fill[level-1].part),
          level,
          rem_info(
              fill[level].rem)
      );
    end
    return fill;
  endfunction

  // Lower levels after a jump of level grown by j further parts, by its rem
  function automatic stack_t jump_stack(int rem, int grown, int j);
    stack_t              fill;
    logic   [PART_W-1:0] least;
    logic   [PART_W-1:0] rest;
    logic   [PART_W-1:0] below;
    least = SPREAD_LEAST[j][rem];
    rest = SPREAD_REST[j][rem];
    fill = fill_stack(int'(rest), grown + 1);
    below = (grown + 1 < LEVELS - 1) ? fill[grown+2].rem : '0;
    fill[grown+1].flags =
        level_flags(fill[grown+1].part, rest, below, ABOVE_W'(least), grown + 1, rem_info(rest));
    return fill;
  endfunction

  function automatic stack_table_t jump_table(int grown, int j);
    stack_table_t table_out;
    for (int rem = 0; rem < SUMS; rem++) begin
      table_out[rem] = SPREAD_OPEN[j][rem] ? jump_stack(rem, grown, j) : '0;
    end
    return table_out;
  endfunction

  // Lower levels after a step of level grown, by the rem of the level below
  function automatic stack_table_t step_table(int grown);
    stack_table_t table_out;
    table_out[0] = '0;
    for (int rem = 1; rem < SUMS; rem++) begin
      table_out[rem] = fill_stack(rem - 1, grown + 1);
    end
    return table_out;
  endfunction

  function automatic info_table_t step_info();
    info_table_t table_out;
    table_out = '0;
    for (int rem = 1; rem < SUMS; rem++) begin
      table_out[rem] = rem_info(PART_W'(rem - 1));
    end
    return table_out;
  endfunction

  // Weights 1 to 8 have no head, so weight 0 is followed by 9
  function automatic int start_sum_of(int weight_now);
    logic [WEIGHT_W-1:0] following;
    following = (weight_now == 0) ? WEIGHT_W'(HEAD_PART_MIN) : WEIGHT_W'(weight_now + 1);
    return following[WEIGHT_W-1] ? LIM_MAX : int'(following[PART_W-1:0]);
  endfunction

  function automatic weight_stack_table_t start_table();
    weight_stack_table_t table_out;
    for (int weight_now = 0; weight_now < WEIGHTS; weight_now++) begin
      table_out[weight_now] = fill_stack(start_sum_of(weight_now), 0);
    end
    return table_out;
  endfunction

  function automatic weight_info_table_t start_info();
    weight_info_table_t table_out;
    for (int weight_now = 0; weight_now < WEIGHTS; weight_now++) begin
      table_out[weight_now] = rem_info(PART_W'(start_sum_of(weight_now)));
    end
    return table_out;
  endfunction

  localparam info_table_t STEP_INFO = step_info();
  localparam weight_stack_table_t START_STACK = start_table();
  localparam weight_info_table_t START_INFO = start_info();

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                  running;
  logic                  head_ok;
  logic   [WEIGHT_W-1:0] weight;
  stack_t                stack;

  // Copies of each rem, one per table that it indexes,
  // keep the fan-out of these flops low. Copy 0 of a rem feeds the level's
  // own moves, copy j the jump by j parts and the last copy the step of the
  // level above.
  localparam int COPIES = SPREAD + 2;
  logic [LEVELS-1:0][COPIES-1:0][PART_W-1:0] rem_copy;

  logic                                      in_bound;

  // A small cap leaves the top weights without heads, so the walk also ends
  // above the heaviest head instead of stepping through them.
  assign in_bound = weight < bound && weight <= TOP_WEIGHT[cap];
  assign head_valid = running && head_ok && in_bound;
  assign head_weight = weight[LW_W-1:0];
  assign busy = running;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      head_part[level] = stack[level].part;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate next states
  // ---------------------------------------------------------------------------
  // Every move of every level is worked out from the registered state in
  // parallel, as a table of a registered rem where it can be, so no table
  // lookup follows the winner select.
  logic   [LEVELS-1:0]              grow;
  stack_t [LEVELS-1:0][CHOICES-1:0] move_stack;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign grow[level] = stack[level].flags.grow;

    // Merge into one part
    always_comb begin
      move_stack[level][MERGE] = '0;
      move_stack[level][MERGE][level].part = stack[level].rem;
      move_stack[level][MERGE][level].rem = stack[level].rem;
    end

    // The last level has no level below to take from, so it never grows
    if (level < LEVELS - 1) begin : g_moves
      localparam stack_table_t STEP_STACK = step_table(level);
      logic      [ABOVE_W-1:0] above;
      logic      [ PART_W-1:0] below;
      rem_info_t               info;
      logic      [ PART_W-1:0] step_part;
      logic      [ PART_W-1:0] fill_below;
      stack_t                  fill;

      assign above = (level == 0) ? ABOVE_W'(cap) + ABOVE_W'(1)
                                  : ABOVE_W'(stack[(level+LEVELS-1)%LEVELS].part);
      assign below = rem_copy[level+1][COPIES-1];
      assign info = rem_info(rem_copy[level][0]);

      // Step by one, lower levels refilled with the rem less one
      assign step_part = stack[level].part + PART_W'(1);
      assign fill = STEP_STACK[below];
      assign fill_below = (level + 1 < LEVELS - 1) ? fill[(level+2)%LEVELS].rem : '0;

      always_comb begin
        move_stack[level][STEP] = fill;
        move_stack[level][STEP][level].part = step_part;
        move_stack[level][STEP][level].rem = stack[level].rem;
        move_stack[level][STEP][level].flags =
            level_flags(step_part, stack[level].rem, below - PART_W'(1), above, level, info);
        move_stack[level][STEP][level+1].flags = level_flags(
          fill[level+1].part,
          fill[level+1].rem,
          fill_below,
          ABOVE_W'(step_part),
          level + 1,
          STEP_INFO[below]
        );
      end

      // Jump to the least value that leaves room for j parts below
      for (genvar j = 1; j <= SPREAD; j++) begin : g_jump
        if (j < LEVELS - level) begin : g_open
          localparam stack_table_t JUMP_STACK = jump_table(level, j);

          always_comb begin
            move_stack[level][STEP+j] = JUMP_STACK[rem_copy[level][j]];
            move_stack[level][STEP+j][level].part = info.least[j];
            move_stack[level][STEP+j][level].rem = stack[level].rem;
            move_stack[level][STEP+j][level].flags = level_flags(
              info.least[j],
              stack[level].rem,
              SPREAD_REST[j][rem_copy[level][j]],
              above,
              level,
              info
            );
          end
        end else begin : g_closed
          assign move_stack[level][STEP+j] = '0;
        end
      end
    end else begin : g_last
      assign move_stack[level][CHOICES-1:STEP] = '0;
    end
  end

  // Next weight from its minimal completion
  stack_t start_stack;
  logic   start_ok;

  always_comb begin
    start_stack = START_STACK[weight];
    start_ok = start_stack[0].part <= cap;
    start_stack[0].flags = level_flags(
      start_stack[0].part,
      start_stack[0].rem,
      start_stack[1].rem,
      ABOVE_W'(cap) + ABOVE_W'(1),
      0,
      START_INFO[weight]
    );
    for (int level = 0; level < LEVELS; level++) begin
      if (!start_ok) start_stack[level].flags = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Successor
  // ---------------------------------------------------------------------------
  // The deepest growing level wins. Levels above it keep their state and
  // flags, which depend only on themselves and the levels above.
  logic   [  LEVELS-1:0]              winner;
  logic   [  LEVELS-1:0]              deeper;
  logic                               next_weight;
  logic   [  LEVELS-1:0][CHOICES-1:0] select;
  logic   [WEIGHT_W-1:0]              weight_next;
  stack_t                             stack_next;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      deeper[level] = (grow >> (level + 1)) != 0;
      winner[level] = grow[level] && !deeper[level];
      for (int choice = 0; choice < CHOICES; choice++) begin
        select[level][choice] = winner[level] && stack[level].flags.choice[choice];
      end
    end
    next_weight = grow == 0;
  end

  assign weight_next = (weight == 0) ? WEIGHT_W'(HEAD_PART_MIN) : weight + WEIGHT_W'(1);

  // One-hot AND-OR select of the next state of every level
  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      stack_next[level] = {$bits(level_t) {deeper[level]}} & stack[level];
      stack_next[level] |= {$bits(level_t) {next_weight}} & start_stack[level];
      for (int grown = 0; grown <= level; grown++) begin
        for (int choice = 0; choice < CHOICES; choice++) begin
          stack_next[level] |= {$bits(level_t) {select[grown][choice]}} &
              move_stack[grown][choice][level];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (flush) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (running && !in_bound) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      weight <= '0;
      head_ok <= 1'b1;
      stack <= '0;
      rem_copy <= '0;
    end else if (running) begin
      weight  <= next_weight ? weight_next : weight;
      head_ok <= next_weight ? start_ok : head_ok;
      stack   <= stack_next;
      for (int level = 0; level < LEVELS; level++) begin
        rem_copy[level] <= {COPIES{stack_next[level].rem}};
      end
    end
  end

endmodule
