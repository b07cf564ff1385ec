// =============================================================================
// hdo_grand_search_enum.sv : head enumerator, one head a cycle
// =============================================================================

module hdo_grand_search_enum
  import hdo_grand_pkg::*;
#(
    parameter int WEIGHT_W = BOUND_W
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
  localparam int SUMS = HEAD_SUMS;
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
  // Level records
  // ---------------------------------------------------------------------------
  // Each level holds, beside its part and rem, whether it can grow and which
  // move it would take, so the one-cycle loop only picks the deepest growing
  // level and selects precomputed next states. It also holds every table
  // entry of its rem that a move needs, so no table lookup sits in the loop.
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

  // Growth terms of a level that do not depend on the part above it
  typedef struct packed {
    logic [PART_W-1:0]           part;
    logic                        merge;
    logic [SPREAD:1]             fits;
    logic [SPREAD:1]             jump;
    logic [SPREAD:1][PART_W-1:0] least;
  } view_t;

  // info is the spread of rem. refill is the level as the step of the level
  // above leaves it, the minimal completion of rem - 1.
  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [PART_W-1:0] rem;
    flags_t            flags;
    rem_info_t         info;
    view_t             refill;
  } level_t;

  typedef level_t [LEVELS-1:0] stack_t;
  typedef stack_t [SUMS-1:0] stack_table_t;
  typedef stack_t [WEIGHTS-1:0] weight_stack_table_t;

  function automatic rem_info_t rem_info(logic [PART_W-1:0] rem);
    rem_info_t info;
    for (int j = 1; j <= SPREAD; j++) begin
      info.least[j] = SPREAD_LEAST[j][rem];
      info.open[j]  = SPREAD_OPEN[j][rem];
    end
    return info;
  endfunction

  // A level grows to the least value above its part that leaves a sum the
  // levels below can still hold. Level l is given only the j that its lower
  // levels can hold, since a tenth part would take the weight past 127.
  function automatic view_t level_view(logic [PART_W-1:0] part, logic [PART_W-1:0] below, int level,
                                       rem_info_t info);
    view_t              view;
    logic  [PART_W-1:0] part_step;

    part_step  = part + PART_W'(1);
    view.part  = part;
    view.merge = part != 0 && below != 0;
    for (int j = 1; j <= SPREAD; j++) begin
      view.fits[j]  = part != 0 && info.open[j] && j < LEVELS - level && int'(below) > least_sum(j);
      view.jump[j]  = info.least[j] > part_step;
      view.least[j] = info.least[j];
    end
    return view;
  endfunction

  // Larger j gives the smaller value, so the last open j wins. Level 0 is
  // bounded by the cap itself (at_most) rather than by a part above it.
  function automatic flags_t view_flags(view_t view, logic [PART_W-1:0] rem,
                                        logic [ABOVE_W-1:0] above, bit at_most = 1'b0);
    flags_t              flags;
    logic   [PART_W-1:0] part_step;
    logic                merge;
    logic   [  SPREAD:1] fits;
    logic   [  SPREAD:1] pick;

    part_step = view.part + PART_W'(1);
    if (at_most) begin
      merge = view.merge && ABOVE_W'(rem) <= above;
      for (int j = 1; j <= SPREAD; j++) begin
        fits[j] = view.fits[j] && ABOVE_W'(part_step) <= above && ABOVE_W'(view.least[j]) <= above;
      end
    end else begin
      merge = view.merge && ABOVE_W'(rem) < above;
      for (int j = 1; j <= SPREAD; j++) begin
        fits[j] = view.fits[j] && ABOVE_W'(part_step) < above && ABOVE_W'(view.least[j]) < above;
      end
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
        flags.choice[STEP+j] = pick[j] && view.jump[j];
      end
      flags.choice[STEP] = (pick & view.jump) == 0;
    end
    return flags;
  endfunction

  function automatic flags_t level_flags(logic [PART_W-1:0] part, logic [PART_W-1:0] rem,
                                         logic [PART_W-1:0] below, logic [ABOVE_W-1:0] above,
                                         int level, rem_info_t info, bit at_most = 1'b0);
    return view_flags(level_view(part, below, level, info), rem, above, at_most);
  endfunction

  // Table entries held with a rem. A level with no part has none.
  typedef rem_info_t [SUMS-1:0] info_table_t;
  typedef view_t [LEVELS-1:0][SUMS-1:0] refill_table_t;

  function automatic info_table_t info_table();
    info_table_t table_out;
    table_out[0] = '0;
    for (int rem = 1; rem < SUMS; rem++) begin
      table_out[rem] = rem_info(PART_W'(rem));
    end
    return table_out;
  endfunction

  function automatic refill_table_t refill_table();
    refill_table_t              table_out;
    logic          [PART_W-1:0] below;
    for (int level = 0; level < LEVELS; level++) begin
      table_out[level][0] = '0;
      for (int rem = 1; rem < SUMS; rem++) begin
        below = (level < LEVELS - 1) ? FILL_REM[rem-1][1] : '0;
        table_out[level][rem] =
            level_view(FILL_PART[rem-1][0], below, level, rem_info(PART_W'(rem - 1)));
      end
    end
    return table_out;
  endfunction

  localparam info_table_t INFO = info_table();
  localparam refill_table_t REFILL = refill_table();

  // Minimal completion of sum on levels first and below. The flags of the
  // first level depend on the part above it and are left clear here.
  function automatic stack_t fill_stack(int sum, int first);
    stack_t fill;
    logic [PART_W-1:0] below;
    fill = '0;
    for (int level = first; level < LEVELS; level++) begin
      fill[level].part   = FILL_PART[sum][level-first];
      fill[level].rem    = FILL_REM[sum][level-first];
      fill[level].info   = INFO[fill[level].rem];
      fill[level].refill = REFILL[level][fill[level].rem];
    end
    for (int level = first + 1; level < LEVELS; level++) begin
      below = (level < LEVELS - 1) ? fill[level+1].rem : '0;
      fill[level].flags = level_flags(
          fill[level].part,
          fill[level].rem,
          below,
          ABOVE_W'(fill[level-1].part),
          level,
          INFO[fill[level].rem]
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

  // Lower levels after a step of level grown, by the rem of the level below.
  // The flags of the level below are left to the refill view.
  function automatic stack_table_t step_table(int grown);
    stack_table_t table_out;
    table_out[0] = '0;
    for (int rem = 1; rem < SUMS; rem++) begin
      table_out[rem] = fill_stack(rem - 1, grown + 1);
    end
    return table_out;
  endfunction

  // Weights 1 to 8 have no head, so weight 0 is followed by 9
  function automatic int following_of(int weight_now);
    logic [WEIGHT_W-1:0] following;
    following = (weight_now == 0) ? WEIGHT_W'(HEAD_PART_MIN) : WEIGHT_W'(weight_now + 1);
    return int'(following);
  endfunction

  function automatic int start_sum_of(int weight_now);
    logic [WEIGHT_W-1:0] following;
    following = WEIGHT_W'(following_of(weight_now));
    return following[WEIGHT_W-1] ? LIM_MAX : int'(following[PART_W-1:0]);
  endfunction

  function automatic weight_stack_table_t start_table();
    weight_stack_table_t table_out;
    for (int weight_now = 0; weight_now < WEIGHTS; weight_now++) begin
      table_out[weight_now] = fill_stack(start_sum_of(weight_now), 0);
    end
    return table_out;
  endfunction

  // Level 0 of the start two weights on, loaded when the weight moves so
  // that its flags can be worked out from flops a cycle ahead
  typedef struct packed {
    view_t             view;
    logic [PART_W-1:0] part;
    logic [PART_W-1:0] rem;
  } ahead_t;

  typedef ahead_t [WEIGHTS-1:0] ahead_table_t;

  function automatic ahead_t ahead_of(logic [PART_W-1:0] part, logic [PART_W-1:0] rem,
                                      logic [PART_W-1:0] below);
    ahead_t entry;
    entry.view = level_view(part, below, 0, rem_info(rem));
    entry.part = part;
    entry.rem  = rem;
    return entry;
  endfunction

  function automatic ahead_table_t ahead_table(weight_stack_table_t start_in);
    ahead_table_t table_out;
    int           following;
    for (int weight_now = 0; weight_now < WEIGHTS; weight_now++) begin
      following = following_of(following_of(weight_now));
      table_out[weight_now] = ahead_of(start_in[following][0].part, start_in[following][0].rem,
                                       start_in[following][1].rem);
    end
    return table_out;
  endfunction

  // Fields that no move reads: the refill of level 0, the spread of the last
  // level and every j that a level cannot take
  function automatic stack_t used_fields();
    stack_t used;
    used = '1;
    used[0].refill = '0;
    used[LEVELS-1].info = '0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int j = 1; j <= SPREAD; j++) begin
        if (j >= LEVELS - level) begin
          used[level].info.least[j]   = '0;
          used[level].info.open[j]    = 1'b0;
          used[level].refill.fits[j]  = 1'b0;
          used[level].refill.jump[j]  = 1'b0;
          used[level].refill.least[j] = '0;
        end
      end
    end
    return used;
  endfunction

  localparam weight_stack_table_t START_STACK = start_table();
  localparam ahead_table_t AHEAD = ahead_table(START_STACK);
  localparam ahead_t FIRST_AHEAD = ahead_of(
      START_STACK[HEAD_PART_MIN][0].part,
      START_STACK[HEAD_PART_MIN][0].rem,
      START_STACK[HEAD_PART_MIN][1].rem
  );
  localparam stack_t USED = used_fields();

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                  running;
  logic                  head_ok;
  logic   [WEIGHT_W-1:0] weight;
  stack_t                stack_q;
  stack_t                stack;

  // Copies of each rem, one per table that it indexes, keep the fan-out of
  // these flops low. Copy 0 of a rem feeds the level's own moves, copy j the
  // jump by j parts and the last copy the step of the level above. The refill
  // fields of each table are indexed by a second set.
  localparam int COPIES = SPREAD + 2;
  logic [LEVELS-1:0][COPIES-1:0][PART_W-1:0] rem_copy;
  logic [LEVELS-1:0][COPIES-1:0][PART_W-1:0] refill_copy;

  logic                                      in_bound;

  // Unread fields are masked off so synthesis removes their flops
  assign stack = stack_q & USED;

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
  // parallel. Lower levels come from tables of a registered rem, and the moved
  // level and the one below it compare registered table entries against the
  // part above.
  logic   [LEVELS-1:0]              grow;
  stack_t [LEVELS-1:0][CHOICES-1:0] move_stack;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign grow[level] = stack[level].flags.grow;

    // Merge into one part
    always_comb begin
      move_stack[level][MERGE] = '0;
      move_stack[level][MERGE][level] = stack[level];
      move_stack[level][MERGE][level].part = stack[level].rem;
      move_stack[level][MERGE][level].flags = '0;
    end

    // The last level has no level below to take from, so it never grows
    if (level < LEVELS - 1) begin : g_moves
      localparam stack_table_t STEP_STACK = step_table(level);
      logic   [ABOVE_W-1:0] above;
      logic   [ PART_W-1:0] rem;
      logic   [ PART_W-1:0] below;
      logic   [ PART_W-1:0] step_part;
      logic   [ PART_W-1:0] refill_rem;
      stack_t               fill;
      stack_t               fill_refill;

      assign above = (level == 0) ? ABOVE_W'(cap) : ABOVE_W'(stack[(level+LEVELS-1)%LEVELS].part);
      assign rem = rem_copy[level][0];
      assign below = rem_copy[level+1][COPIES-1];

      // Step by one, lower levels refilled with the rem less one
      assign step_part = stack[level].part + PART_W'(1);
      assign refill_rem = rem_copy[level+1][0] - PART_W'(1);
      assign fill = STEP_STACK[below];
      assign fill_refill = STEP_STACK[refill_copy[level+1][COPIES-1]];

      always_comb begin
        move_stack[level][STEP] = fill;
        for (int lower = level + 1; lower < LEVELS; lower++) begin
          move_stack[level][STEP][lower].refill = fill_refill[lower].refill;
        end
        move_stack[level][STEP][level] = stack[level];
        move_stack[level][STEP][level].part = step_part;
        move_stack[level][STEP][level].flags = level_flags(
            step_part, rem, below - PART_W'(1), above, level, stack[level].info, level == 0);
        move_stack[level][STEP][level+1].flags =
            view_flags(stack[level+1].refill, refill_rem, ABOVE_W'(step_part));
      end

      // Jump to the least value that leaves room for j parts below. A jump is
      // only taken when it is open, so the least value is within the rem.
      for (genvar j = 1; j <= SPREAD; j++) begin : g_jump
        if (j < LEVELS - level) begin : g_open
          localparam stack_table_t JUMP_STACK = jump_table(level, j);
          logic   [PART_W-1:0] least;
          stack_t              jump_refill;

          assign least = stack[level].info.least[j];
          assign jump_refill = JUMP_STACK[refill_copy[level][j]];

          always_comb begin
            move_stack[level][STEP+j] = JUMP_STACK[rem_copy[level][j]];
            for (int lower = level + 1; lower < LEVELS; lower++) begin
              move_stack[level][STEP+j][lower].refill = jump_refill[lower].refill;
            end
            move_stack[level][STEP+j][level] = stack[level];
            move_stack[level][STEP+j][level].part = least;
            move_stack[level][STEP+j][level].flags =
                level_flags(least, rem, rem - least, above, level, stack[level].info, level == 0);
          end
        end else begin : g_closed
          assign move_stack[level][STEP+j] = '0;
        end
      end
    end else begin : g_last
      for (genvar choice = STEP; choice < CHOICES; choice++) begin : g_none
        assign move_stack[level][choice] = '0;
      end
    end
  end

  // Next weight from its minimal completion
  // The level-0 flags of a start compare the table against the cap, which is
  // too slow in front of the select. They are worked out a weight ahead from
  // the table entry held in ahead and kept in start_flags, since the weight
  // only moves on when no level grows.
  stack_t start_stack;
  logic   start_ok;
  ahead_t ahead;
  logic   ahead_ok;
  flags_t ahead_flags;
  flags_t start_flags;
  logic   start_gate;

  always_comb begin
    start_stack = START_STACK[weight];
    start_ok = start_stack[0].part <= cap;
    start_stack[0].flags = start_flags;
    for (int level = 1; level < LEVELS; level++) begin
      if (!start_gate) start_stack[level].flags = '0;
    end
  end

  always_comb begin
    ahead_ok = ahead.part <= cap;
    ahead_flags = view_flags(ahead.view, ahead.rem, ABOVE_W'(cap), 1'b1);
    if (!ahead_ok) ahead_flags = '0;
  end

  // ---------------------------------------------------------------------------
  // Successor
  // ---------------------------------------------------------------------------
  // The deepest growing level wins. Levels above it keep their state and
  // flags, which depend only on themselves and the levels above.
  //
  // The spread and refill fields take their select from their own copies of
  // the level flags. One set of select nets for the whole record would drive
  // over a thousand loads each.
  localparam int CORE = 0;
  localparam int SPREADS = 1;
  localparam int REFILL_LEAST = 2;
  localparam int REFILL_TERMS = 3;
  localparam int GROUPS = 4;

  flags_t [  GROUPS-1:1][LEVELS-1:0] flags_copy;
  logic                              next_weight;
  logic   [WEIGHT_W-1:0]             weight_next;
  stack_t [  GROUPS-1:0]             group_next;
  stack_t                            stack_next;

  assign next_weight = grow == 0;
  assign weight_next = (weight == 0) ? WEIGHT_W'(HEAD_PART_MIN) : weight + WEIGHT_W'(1);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    flags_t [LEVELS-1:0]              flags;
    logic   [LEVELS-1:0]              deeper;
    logic   [LEVELS-1:0]              winner;
    logic   [LEVELS-1:0][CHOICES-1:0] select;
    logic                             restart;

    for (genvar level = 0; level < LEVELS; level++) begin : g_flags
      if (group == CORE) begin : g_core
        assign flags[level] = stack[level].flags;
      end else begin : g_copy
        assign flags[level] = flags_copy[group][level];
      end
    end

    always_comb begin
      for (int level = 0; level < LEVELS; level++) begin
        deeper[level] = 1'b0;
        for (int lower = level + 1; lower < LEVELS; lower++) begin
          deeper[level] |= flags[lower].grow;
        end
        winner[level] = flags[level].grow && !deeper[level];
        for (int choice = 0; choice < CHOICES; choice++) begin
          select[level][choice] = winner[level] && flags[level].choice[choice];
        end
      end
      restart = !deeper[0] && !flags[0].grow;
    end

    // One-hot AND-OR select of the next state of every level
    always_comb begin
      for (int level = 0; level < LEVELS; level++) begin
        group_next[group][level] = {$bits(level_t) {deeper[level]}} & stack[level];
        group_next[group][level] |= {$bits(level_t) {restart}} & start_stack[level];
        for (int grown = 0; grown <= level; grown++) begin
          for (int choice = 0; choice < CHOICES; choice++) begin
            group_next[group][level] |= {$bits(level_t) {select[grown][choice]}} &
                move_stack[grown][choice][level];
          end
        end
      end
    end
  end

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      stack_next[level]              = group_next[CORE][level];
      stack_next[level].info         = group_next[SPREADS][level].info;
      stack_next[level].refill       = group_next[REFILL_TERMS][level].refill;
      stack_next[level].refill.least = group_next[REFILL_LEAST][level].refill.least;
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

  // The cap is only valid from the cycle after start. The weight-0 start is a
  // single part with no level below, so its flags are clear under any cap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight      <= '0;
      head_ok     <= 1'b0;
      start_flags <= '0;
      start_gate  <= 1'b0;
    end else if (start) begin
      weight      <= '0;
      head_ok     <= 1'b1;
      start_flags <= '0;
      start_gate  <= 1'b0;
    end else if (running && next_weight) begin
      weight      <= weight_next;
      head_ok     <= start_ok;
      start_flags <= ahead_flags;
      start_gate  <= ahead_ok;
    end
  end

  // The stack, its copies and the table entry held in ahead are loaded on
  // start and read only while running, so they are left without reset.
  always_ff @(posedge clk) begin
    if (start) begin
      ahead <= FIRST_AHEAD;
    end else if (running && next_weight) begin
      ahead <= AHEAD[weight];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stack_q <= '0;
      flags_copy <= '0;
      rem_copy <= '0;
      refill_copy <= '0;
    end else if (running) begin
      stack_q <= stack_next;
      for (int group = 1; group < GROUPS; group++) begin
        for (int level = 0; level < LEVELS; level++) begin
          flags_copy[group][level] <= stack_next[level].flags;
        end
      end
      for (int level = 0; level < LEVELS; level++) begin
        rem_copy[level] <= {COPIES{stack_next[level].rem}};
        refill_copy[level] <= {COPIES{stack_next[level].rem}};
      end
    end
  end

endmodule
