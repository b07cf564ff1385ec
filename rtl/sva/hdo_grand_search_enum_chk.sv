// =============================================================================
// hdo_grand_search_enum_chk.sv : head rank assertions for the enumerator
// =============================================================================

module hdo_grand_search_enum_chk
  import hdo_grand_pkg::*;
#(
    parameter int WEIGHT_W  = BOUND_W,
    parameter int RECORDS_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                start,
    input logic [  PART_W-1:0] cap,
    input logic [WEIGHT_W-1:0] bound,

    input logic                               head_valid,
    input logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part,
    input logic [       LW_W-1:0]             head_weight,
    input logic                               busy,

    // Registers without reset
    input logic [RECORDS_W-1:0] records
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int SUMS = HEAD_SUMS;
  localparam int COUNT_W = 20;

  // ---------------------------------------------------------------------------
  // Partition counts
  // ---------------------------------------------------------------------------
  // SETS[m][s] is the number of sets of distinct parts from 9 to m with sum s,
  // and BELOW[c][w] the number of heads under cap c with a weight below w.
  // The rank of a head, the number of heads before it in head order, is
  // BELOW[c][W] plus, for each part a_l with rem_l still to place, the sets of
  // rem_l whose largest part is below a_l: SETS[a_l - 1][rem_l].
  typedef logic [SUMS-1:0][SUMS-1:0][COUNT_W-1:0] set_table_t;
  typedef logic [SUMS-1:0][SUMS:0][COUNT_W-1:0] below_table_t;

  function automatic set_table_t set_counts();
    set_table_t table_out;
    for (int sum = 0; sum < SUMS; sum++) table_out[0][sum] = COUNT_W'(sum == 0);
    for (int top = 1; top < SUMS; top++) begin
      for (int sum = 0; sum < SUMS; sum++) begin
        table_out[top][sum] = table_out[top-1][sum];
        if (top >= HEAD_PART_MIN && sum >= top) begin
          table_out[top][sum] = table_out[top][sum] + table_out[top-1][sum-top];
        end
      end
    end
    return table_out;
  endfunction

  function automatic below_table_t below_counts(set_table_t sets_in);
    below_table_t table_out;
    for (int cap_value = 0; cap_value < SUMS; cap_value++) begin
      table_out[cap_value][0] = '0;
      for (int sum = 1; sum <= SUMS; sum++) begin
        table_out[cap_value][sum] = table_out[cap_value][sum-1] + sets_in[cap_value][sum-1];
      end
    end
    return table_out;
  endfunction

  localparam set_table_t SETS = set_counts();
  localparam below_table_t BELOW = below_counts(SETS);

  // ---------------------------------------------------------------------------
  // Head rank and walk record
  // ---------------------------------------------------------------------------
  logic [ COUNT_W-1:0] head_rank;
  logic [ COUNT_W-1:0] head_count;
  logic [      LW_W:0] rem;
  logic [WEIGHT_W-1:0] last_bound;
  logic [WEIGHT_W-1:0] bound_index;
  logic                stepping;

  always_comb begin
    head_rank = BELOW[cap][head_weight];
    rem       = (LW_W + 1)'(head_weight);
    for (int level = 0; level < LEVELS; level++) begin
      if (head_part[level] != 0 && rem >= (LW_W + 1)'(head_part[level])) begin
        head_rank = head_rank + SETS[head_part[level]-PART_W'(1)][rem[LW_W-1:0]];
        rem       = rem - (LW_W + 1)'(head_part[level]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      head_count <= '0;
    end else if (head_valid) begin
      head_count <= head_count + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepping <= 1'b0;
    end else begin
      stepping <= busy && !flush && !start;
    end
  end

  always_ff @(posedge clk) last_bound <= bound;

  assign bound_index = (last_bound > WEIGHT_W'(SUMS)) ? WEIGHT_W'(SUMS) : last_bound;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Each head has the rank of the heads emitted before it in its walk, so the
  // walk is in head order and skips or repeats no head. A walk that its bound
  // ends has emitted every head below the bound of its last cycle.
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_rank == head_count)
  else $error("search enum: head rank %0d after %0d heads", head_rank, head_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      stepping && !busy |-> head_count >= BELOW[cap][bound_index])
  else $error("search enum: walk ended before every head below its bound");

  // The records have no reset and load only on start or while running, so a
  // reset must find both low and leave the records as they were. A flop whose
  // random start value is already low sees no falling edge of the reset and
  // clears only at the first clock edge, so the checks start after two edges.
  logic started;

  initial begin
    started = 1'b0;
    repeat (2) @(posedge clk);
    started = 1'b1;
  end

  assert property (@(posedge clk) started && !rst_n |-> !start && !busy)
  else $error("search enum: start or running in reset");

  assert property (@(posedge clk) started && !start && !busy |=> $stable(records))
  else $error("search enum: records changed while idle");

endmodule

bind hdo_grand_search_enum hdo_grand_search_enum_chk #(
    .WEIGHT_W (WEIGHT_W),
    .RECORDS_W($bits({stack_q, flags_copy, rem_copy, refill_copy, ahead}))
) u_search_enum_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .start      (start),
    .cap        (cap),
    .bound      (bound),
    .head_valid (head_valid),
    .head_part  (head_part),
    .head_weight(head_weight),
    .busy       (busy),
    .records    ({stack_q, flags_copy, rem_copy, refill_copy, ahead})
);
