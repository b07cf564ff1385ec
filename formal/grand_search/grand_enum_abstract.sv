// =============================================================================
// grand_enum_abstract.sv : free head source for the search unit proofs
// =============================================================================

// Stands in for the enumerator in the unit proofs. Heads and the end of the
// walk are free, held only to what the enumerator proofs assert: heads while
// busy, below the bound, parts from 9 to the cap, descending and summing to
// the weight, and a walk of at most one cycle a head, one an empty weight and
// one to stop.
module hdo_grand_search_enum
  import hdo_grand_pkg::*;
#(
    parameter int WEIGHT_W = BOUND_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                start,
    input logic [  PART_W-1:0] cap,
    input logic [WEIGHT_W-1:0] bound,

    output logic                               head_valid,
    output logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part,
    output logic [       LW_W-1:0]             head_weight,
    output logic                               busy
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int CAP_TOP = 17;
  localparam int SUMS = HEAD_SUMS;
  localparam int COUNT_W = 10;

  // ---------------------------------------------------------------------------
  // Walk length by cap and LIM
  // ---------------------------------------------------------------------------
  typedef logic [CAP_TOP:0][SUMS-1:0][COUNT_W-1:0] walk_table_t;

  function automatic walk_table_t walk_lengths();
    walk_table_t table_out;
    int          ways      [SUMS];
    int          top;
    int          total;
    table_out = '0;
    for (int cap_value = 0; cap_value <= CAP_TOP; cap_value++) begin
      for (int sum = 0; sum < SUMS; sum++) ways[sum] = (sum == 0);
      top = 0;
      for (int part = HEAD_PART_MIN; part <= cap_value; part++) begin
        for (int sum = SUMS - 1; sum >= part; sum--) ways[sum] += ways[sum-part];
        if (part > cap_value - LEVELS) top += part;
      end
      for (int lim = 0; lim < SUMS; lim++) begin
        total = 1;
        for (int sum = 0; sum <= lim; sum++) begin
          if (ways[sum] != 0) total += ways[sum];
          else if (sum >= HEAD_PART_MIN && sum <= top) total++;
        end
        table_out[cap_value][lim] = COUNT_W'(total);
      end
    end
    return table_out;
  endfunction

  localparam walk_table_t WALK = walk_lengths();

  // ---------------------------------------------------------------------------
  // Free choices
  // ---------------------------------------------------------------------------
  // Taken from free inputs of the harness, because an undriven net read in a
  // procedural block elaborates to a constant x and would void the
  // assumptions below.
  logic                          free_valid;
  logic                          free_stop;
  logic [LEVELS-1:0][PART_W-1:0] free_part;

  assign free_valid = grand_search_formal.head_free_valid;
  assign free_stop  = grand_search_formal.head_free_stop;
  assign free_part  = grand_search_formal.head_free_part;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  // The bound is LIM + 1 in the first cycle of a walk, since the unit loads
  // it with the cap in the cycle of start.
  logic               running;
  logic               first;
  logic [COUNT_W-1:0] cycles;
  logic [COUNT_W-1:0] length;
  logic [COUNT_W-1:0] walk_limit;
  logic [ WEIGHT_W:0] part_sum;
  logic               shape;

  assign walk_limit = first ? WALK[cap][bound[LW_W-1:0]-LW_W'(1)] : length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (flush) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (running && (free_stop || cycles + COUNT_W'(1) >= walk_limit)) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first  <= 1'b1;
      cycles <= '0;
    end else if (running) begin
      first  <= 1'b0;
      cycles <= cycles + COUNT_W'(1);
      if (first) length <= walk_limit;
    end
  end

  always_comb begin
    part_sum = '0;
    shape    = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      part_sum = part_sum + (WEIGHT_W + 1)'(free_part[level]);
      if (free_part[level] != 0) begin
        if (free_part[level] < PART_W'(HEAD_PART_MIN) || free_part[level] > cap) shape = 1'b0;
        if (level > 0 && free_part[level] >= free_part[level-1]) shape = 1'b0;
      end
      if (level > 0 && free_part[level] != 0 && free_part[level-1] == 0) shape = 1'b0;
    end
  end

  always_comb begin
    if (running && first) assume (bound != 0 && int'(cap) <= CAP_TOP);
    if (free_valid) assume (shape && part_sum < (WEIGHT_W + 1)'(bound));
  end

  assign busy        = running;
  assign head_valid  = running && free_valid;
  assign head_part   = free_part;
  assign head_weight = part_sum[LW_W-1:0];

endmodule
