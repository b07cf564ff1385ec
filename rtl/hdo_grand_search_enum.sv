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
  // State
  // ---------------------------------------------------------------------------
  logic                             running;
  logic                             head_ok;
  logic [WEIGHT_W-1:0]              weight;
  logic [  LEVELS-1:0][ PART_W-1:0] part;
  logic [  LEVELS-1:0][ PART_W-1:0] rem;
  logic [  LEVELS-1:0][ABOVE_W-1:0] above;

  logic                             in_bound;

  // A small cap leaves the top weights without heads, so the walk also ends
  // above the heaviest head instead of stepping through them.
  assign in_bound    = weight < bound && weight <= TOP_WEIGHT[cap];
  assign head_valid  = running && head_ok && in_bound;
  assign head_part   = part;
  assign head_weight = weight[LW_W-1:0];
  assign busy        = running;

  // ---------------------------------------------------------------------------
  // Growth of each level
  // ---------------------------------------------------------------------------
  // A level grows to the least value above its part that leaves a sum the
  // levels below can still hold. Larger j gives the smaller value, so the
  // last open j wins. The pick is one-hot rather than a chain of overrides,
  // because this select sits in the one-cycle loop. Level l is given only the
  // j that its lower levels can hold, since a tenth part would take the
  // weight past 127.
  logic [LEVELS-1:0]                         grow;
  logic [LEVELS-1:0][PART_W-1:0]             grow_part;
  logic [LEVELS-1:0][PART_W-1:0]             grow_rest;
  logic [LEVELS-1:0][PART_W-1:0]             below;
  logic [LEVELS-1:0][PART_W-1:0]             part_step;
  logic [LEVELS-1:0]                         merge;
  logic [LEVELS-1:0][  SPREAD:1][PART_W-1:0] least;
  logic [LEVELS-1:0][  SPREAD:1]             fits;
  logic [LEVELS-1:0][  SPREAD:1]             pick;
  logic [LEVELS-1:0][  SPREAD:1]             jump;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      below[level] = (level < LEVELS - 1) ? rem[(level+1)%LEVELS] : '0;
      part_step[level] = part[level] + PART_W'(1);
      merge[level] = head_ok && part[level] != 0 && below[level] != 0
          && ABOVE_W'(rem[level]) < above[level];

      for (int j = 1; j <= SPREAD; j++) begin
        least[level][j] = SPREAD_LEAST[j][rem[level]];
        fits[level][j] = head_ok && part[level] != 0 && SPREAD_OPEN[j][rem[level]]
            && j < LEVELS - level && int'(below[level]) > least_sum(j) &&
            ABOVE_W'(part_step[level]) < above[level] && ABOVE_W'(least[level][j]) < above[level];
        jump[level][j] = least[level][j] > part_step[level];
      end

      for (int j = 1; j <= SPREAD; j++) begin
        pick[level][j] = fits[level][j] && (fits[level] >> j) == 0;
      end

      grow[level] = merge[level] || fits[level] != 0;
      if (fits[level] == 0) begin
        grow_part[level] = rem[level];
        grow_rest[level] = '0;
      end else begin
        grow_part[level] = '0;
        grow_rest[level] = '0;
        for (int j = 1; j <= SPREAD; j++) begin
          if (pick[level][j] && jump[level][j]) begin
            grow_part[level] = grow_part[level] | least[level][j];
            grow_rest[level] = grow_rest[level] | SPREAD_REST[j][rem[level]];
          end
        end
        if ((pick[level] & jump[level]) == 0) begin
          grow_part[level] = part_step[level];
          grow_rest[level] = below[level] - PART_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Successor
  // ---------------------------------------------------------------------------
  // Every level refills its own lower levels from its own table copy, so the
  // winner only drives a one-hot select and no shifter sits in the loop.
  logic [  LEVELS-1:0]              winner;
  logic [WEIGHT_W-1:0]              weight_next;
  logic [  PART_W-1:0]              start_sum;
  logic [  LEVELS-1:0][ PART_W-1:0] part_next_state;
  logic [  LEVELS-1:0][ PART_W-1:0] rem_next_state;
  logic [  LEVELS-1:0][ABOVE_W-1:0] above_next_state;
  logic                             head_ok_next;

  always_comb begin
    winner = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (grow[level] && (grow >> (level + 1)) == 0) winner[level] = 1'b1;
    end
  end

  // Weights 1 to 8 have no head, so weight 0 is followed by 9
  assign weight_next = (weight == 0) ? WEIGHT_W'(HEAD_PART_MIN) : weight + WEIGHT_W'(1);
  assign start_sum   = weight_next[WEIGHT_W-1] ? PART_W'(LIM_MAX) : weight_next[PART_W-1:0];

  always_comb begin
    part_next_state  = part;
    rem_next_state   = rem;
    above_next_state = above;
    head_ok_next     = head_ok;

    if (grow == 0) begin
      for (int level = 0; level < LEVELS; level++) begin
        part_next_state[level] = FILL_PART[start_sum][level];
        rem_next_state[level]  = FILL_REM[start_sum][level];
        if (level == 0) begin
          above_next_state[level] = ABOVE_W'(cap) + ABOVE_W'(1);
        end else begin
          above_next_state[level] = ABOVE_W'(FILL_PART[start_sum][level-1]);
        end
      end
      head_ok_next = FILL_PART[start_sum][0] <= cap;
    end else begin
      for (int level = 0; level < LEVELS; level++) begin
        if (winner[level]) begin
          part_next_state[level] = grow_part[level];
          for (int lower = level + 1; lower < LEVELS; lower++) begin
            part_next_state[lower] = FILL_PART[grow_rest[level]][lower-level-1];
            rem_next_state[lower]  = FILL_REM[grow_rest[level]][lower-level-1];
            if (lower == level + 1) begin
              above_next_state[lower] = ABOVE_W'(grow_part[level]);
            end else begin
              above_next_state[lower] = ABOVE_W'(FILL_PART[grow_rest[level]][lower-level-2]);
            end
          end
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
      weight  <= '0;
      head_ok <= 1'b1;
      part    <= '0;
      rem     <= '0;
      above   <= '0;
    end else if (running) begin
      weight  <= (grow == 0) ? weight_next : weight;
      head_ok <= head_ok_next;
      part    <= part_next_state;
      rem     <= rem_next_state;
      above   <= above_next_state;
    end
  end

endmodule
