// =============================================================================
// hdo_grand_search_chk.sv : assertions for the guess search
// =============================================================================

module hdo_grand_search_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter  int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter  int RMAX = hdo_grand_pkg::GRAND_RMAX,
    localparam int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic         gather_search_valid,
    input logic         search_gather_ready,
    input grand_token_t gather_search_token,

    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][RMAX-1:0] gather_all_column,
    input logic [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_syndrome,

    input logic          search_ctrl_start,
    input logic          search_ctrl_valid,
    input logic          ctrl_search_ready,
    input grand_record_t search_ctrl_record,

    // Enumerator and pipeline taps
    input logic                               head_valid,
    input logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part,
    input logic [       LW_W-1:0]             head_weight,
    input logic [         LW_W:0]             best_lw,
    input logic                               valid_s3,
    input logic [       RMAX-1:0]             syndrome_s3,

    // Taps for the cover points only
    input logic                                valid_s1,
    input logic                                valid_s2,
    input logic                                valid_s4,
    input logic                                valid_s5,
    input logic                                valid_s6,
    input logic [TAILS-1:0]                    hit_s4,
    input logic [TAILS-1:0][TAIL_WEIGHT_W-1:0] order_weight,
    input logic                                found_s6,
    input logic [ LW_W-1:0]                    weight_s6,
    input logic [ LW_W-1:0]                    guess_lw,
    input logic                                best_found,

    // Walk and job taps
    input logic enum_busy,
    input logic job_active,
    input logic job_done,
    input logic record_load
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int SYNDROME_DELAY = 3;

  logic accept;
  logic deliver;

  assign accept  = gather_search_valid && search_gather_ready;
  assign deliver = search_ctrl_valid && ctrl_search_ready;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_start == accept)
  else $error("search: start pulse does not match the token handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush
      |=> search_ctrl_valid && $stable(
      search_ctrl_record
  ))
  else $error("search: record changed or dropped while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> !search_ctrl_valid)
  else $error("search: record after a flush");

  // ---------------------------------------------------------------------------
  // Jobs jobs_inside
  // ---------------------------------------------------------------------------
  logic         [       1:0] jobs_inside;
  grand_token_t [       1:0] queue;
  logic                      search_ctx;
  logic         [PART_W-1:0] search_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_inside <= '0;
    end else if (ctrl_all_flush) begin
      jobs_inside <= '0;
    end else begin
      jobs_inside <= jobs_inside + 2'(accept) - 2'(deliver);
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      queue[0] <= queue[1];
    end
    if (accept) begin
      queue[2'(jobs_inside)-2'(deliver)] <= gather_search_token;
      search_ctx <= gather_search_token.ctx;
      if (gather_search_token.slot_param.n < NPOS_W'(gather_search_token.job_word.lim)) begin
        search_cap <= PART_W'(gather_search_token.slot_param.n);
      end else begin
        search_cap <= gather_search_token.job_word.lim;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> jobs_inside < 2)
  else $error("search: token taken with two jobs jobs_inside");

  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_valid |-> jobs_inside != 0)
  else $error("search: record without a token");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid |-> search_ctrl_record.token == queue[0])
  else $error("search: record out of job order");

  // ---------------------------------------------------------------------------
  // Record contents
  // ---------------------------------------------------------------------------
  grand_guess_t            guess;
  logic         [LW_W+1:0] guess_sum;
  logic         [HW_W-1:0] guess_count;
  logic                    guess_shape;

  assign guess = search_ctrl_record.guess;

  always_comb begin
    guess_sum   = '0;
    guess_count = '0;
    guess_shape = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      guess_sum = guess_sum + (LW_W + 2)'(guess.parts[level]);
      if (guess.parts[level] != 0) begin
        guess_count = guess_count + HW_W'(1);
        if (guess.parts[level] < PART_W'(HEAD_PART_MIN)) guess_shape = 1'b0;
        if (level > 0 && guess.parts[level] >= guess.parts[level-1]) guess_shape = 1'b0;
      end
      if (level > 0 && guess.parts[level] != 0 && guess.parts[level-1] == 0) begin
        guess_shape = 1'b0;
      end
    end
    for (int bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin
      if (guess.tail[bit_index]) begin
        guess_sum   = guess_sum + (LW_W + 2)'(bit_index + 1);
        guess_count = guess_count + HW_W'(1);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && (search_ctrl_record.token.cause != CAUSE_NONE || !guess.found)
      |-> guess == '0)
  else $error("search: guess on an unsearched or abandoned job");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && guess.found
      |-> guess_shape && guess_sum == (LW_W + 2)'(guess.lw) && guess_count == guess.hw
          && guess.lw <= search_ctrl_record.token.job_word.lim)
  else $error("search: record lw or hw does not match its parts and tail");

  // ---------------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------------
  logic                     head_seen;
  logic [         LW_W-1:0] last_weight;
  logic [LEVELS*PART_W-1:0] last_key;
  logic [LEVELS*PART_W-1:0] head_key;
  logic [         LW_W+1:0] head_sum;
  logic                     head_shape;
  logic [         RMAX-1:0] head_shadow;

  always_comb begin
    head_sum    = '0;
    head_shape  = 1'b1;
    head_shadow = gather_all_syndrome[search_ctx];
    for (int level = 0; level < LEVELS; level++) begin
      head_key[(LEVELS-1-level)*PART_W+:PART_W] = head_part[level];
      head_sum = head_sum + (LW_W + 2)'(head_part[level]);
      if (head_part[level] != 0) begin
        if (head_part[level] < PART_W'(HEAD_PART_MIN) || head_part[level] > search_cap) begin
          head_shape = 1'b0;
        end
        if (level > 0 && head_part[level] >= head_part[level-1]) head_shape = 1'b0;
        for (int rank = 0; rank < BANK; rank++) begin
          if (head_part[level] == PART_W'(rank + 1)) begin
            head_shadow = head_shadow ^ gather_all_column[search_ctx][rank];
          end
        end
      end
      if (level > 0 && head_part[level] != 0 && head_part[level-1] == 0) head_shape = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen <= 1'b0;
    end else if (accept || ctrl_all_flush) begin
      head_seen <= 1'b0;
    end else if (head_valid) begin
      head_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      last_weight <= head_weight;
      last_key    <= head_key;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_seen
      |-> head_weight > last_weight || (head_weight == last_weight && head_key > last_key))
  else $error("search: heads out of head order");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> (LW_W + 1)'(head_weight) < best_lw && head_shape && head_sum == (LW_W + 2)'(head_weight))
  else $error("search: head outside its bound or malformed");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> $past(
      head_valid, SYNDROME_DELAY
  ) && syndrome_s3 == $past(
      head_shadow, SYNDROME_DELAY
  ))
  else $error("search: head syndrome differs from its columns");

  // ---------------------------------------------------------------------------
  // Walk length and head count
  // ---------------------------------------------------------------------------
  // Heads of a job are the sets of distinct parts from 9 to min(n, LIM) with a
  // sum of at most LIM. The walk spends a cycle on each head, on each empty
  // weight from 9 up to LIM and below the heaviest head, and one to stop. The
  // job ends at most DRAIN cycles after its walk, not counting cycles in which
  // its record waits for the one ahead.
  localparam int COUNT_W = 20;
  localparam int SUMS = HEAD_SUMS;
  localparam int DRAIN = 6;

  function automatic logic [2*COUNT_W-1:0] walk_counts(int n, int lim);
    longint ways  [SUMS];
    int     cap;
    int     top;
    longint heads;
    int     gaps;
    cap = (n < lim) ? n : lim;
    for (int sum = 0; sum < SUMS; sum++) ways[sum] = longint'(sum == 0);
    top = 0;
    for (int part = HEAD_PART_MIN; part <= cap; part++) begin
      for (int sum = SUMS - 1; sum >= part; sum--) ways[sum] += ways[sum-part];
      if (part > cap - LEVELS) top += part;
    end
    heads = 0;
    gaps  = 0;
    for (int sum = 0; sum <= lim; sum++) begin
      heads += ways[sum];
      if (ways[sum] == 0 && sum >= HEAD_PART_MIN && sum <= top) gaps++;
    end
    return {COUNT_W'(heads), COUNT_W'(gaps)};
  endfunction

  logic               walk_open;
  logic [COUNT_W-1:0] walk_heads;
  logic [COUNT_W-1:0] walk_gaps;
  logic [COUNT_W-1:0] walk_count;
  logic [COUNT_W-1:0] walk_cycles;
  logic [COUNT_W-1:0] job_age;
  logic [     LW_W:0] job_full_bound;
  logic [     LW_W:0] walk_last_bound;
  logic               walk_kept_q;
  logic               walk_full_q;
  logic               walk_kept;
  logic               walk_full;
  logic               job_waiting;

  assign walk_kept   = walk_kept_q && best_lw <= walk_last_bound;
  assign walk_full   = walk_full_q && best_lw == job_full_bound;
  assign job_waiting = job_done && !record_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open <= 1'b0;
    end else if (ctrl_all_flush) begin
      walk_open <= 1'b0;
    end else if (accept) begin
      walk_open <= gather_search_token.cause == CAUSE_NONE;
    end else if (!enum_busy) begin
      walk_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      {walk_heads, walk_gaps} <= walk_counts(
          int'(gather_search_token.slot_param.n), int'(gather_search_token.job_word.lim)
      );
      job_full_bound <= (LW_W + 1)'(gather_search_token.job_word.lim) + (LW_W + 1)'(1);
      walk_last_bound <= (LW_W + 1)'(gather_search_token.job_word.lim) + (LW_W + 1)'(1);
      walk_count <= '0;
      walk_cycles <= '0;
      job_age <= '0;
      walk_kept_q <= 1'b1;
      walk_full_q <= 1'b1;
    end else begin
      walk_count      <= walk_count + COUNT_W'(head_valid);
      walk_cycles     <= walk_cycles + COUNT_W'(1);
      job_age         <= job_age + COUNT_W'(job_active && !job_waiting);
      walk_last_bound <= best_lw;
      walk_kept_q     <= walk_kept;
      walk_full_q     <= walk_full;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_open && enum_busy && walk_kept |-> walk_cycles <= walk_heads + walk_gaps)
  else $error("search: walk longer than its heads and empty weights");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_open && !enum_busy && !ctrl_all_flush && walk_full |-> walk_count == walk_heads)
  else $error("search: head count of a walk without a match differs from the partition count");

  assert property (@(posedge clk) disable iff (!rst_n)
      job_active |-> job_age <= walk_heads + walk_gaps + COUNT_W'(1 + DRAIN))
  else $error("search: job outlasts its walk bound");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic                     better;
  logic                     tie_later_head;
  logic [         LW_W-1:0] best_head_weight;
  logic                     first_hit_seen;
  logic [TAIL_WEIGHT_W-1:0] first_hit_weight;
  logic                     tail_tie;
  logic                     tail_tie_s5;
  logic                     tail_tie_s6;

  assign better = valid_s6 && found_s6 && (LW_W + 1)'(guess_lw) < best_lw;
  assign tie_later_head = valid_s6 && found_s6 && best_found && (LW_W + 1)'(guess_lw) == best_lw;

  always_ff @(posedge clk) begin
    if (better) best_head_weight <= weight_s6;
  end

  // Two hits of one head with the lowest tail weight
  always_comb begin
    first_hit_seen   = 1'b0;
    first_hit_weight = '0;
    tail_tie         = 1'b0;
    for (int position = 0; position < TAILS; position++) begin
      if (hit_s4[position]) begin
        if (!first_hit_seen) begin
          first_hit_seen   = 1'b1;
          first_hit_weight = order_weight[position];
        end else if (order_weight[position] == first_hit_weight) begin
          tail_tie = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tail_tie_s5 <= valid_s4 && tail_tie;
    tail_tie_s6 <= tail_tie_s5;
  end

  c_nine_part_head :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_part[LEVELS-1] != 0);

  c_lim_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && gather_search_token.cause == CAUSE_NONE && gather_search_token.job_word.lim == 0);

  c_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      deliver && search_ctrl_record.token.cause == CAUSE_NONE && !guess.found);

  c_tie_head_order :
  cover property (@(posedge clk) disable iff (!rst_n) tie_later_head);

  c_tie_head_same_weight :
  cover property (@(posedge clk) disable iff (!rst_n)
      tie_later_head && weight_s6 == best_head_weight);

  c_tie_tail_index :
  cover property (@(posedge clk) disable iff (!rst_n) better && tail_tie_s6);

  c_match_heads_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
      better && (valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5));

  c_abort_in_search :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && head_valid);

endmodule

bind hdo_grand_search hdo_grand_search_chk #(
    .NMAX(NMAX),
    .RMAX(RMAX)
) u_search_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_flush     (ctrl_all_flush),
    .gather_search_valid(gather_search_valid),
    .search_gather_ready(search_gather_ready),
    .gather_search_token(gather_search_token),
    .gather_all_column  (gather_all_column),
    .gather_all_syndrome(gather_all_syndrome),
    .search_ctrl_start  (search_ctrl_start),
    .search_ctrl_valid  (search_ctrl_valid),
    .ctrl_search_ready  (ctrl_search_ready),
    .search_ctrl_record (search_ctrl_record),
    .head_valid         (head_valid),
    .head_part          (head_part),
    .head_weight        (head_weight),
    .best_lw            (best_lw),
    .valid_s3           (valid_s3),
    .syndrome_s3        (syndrome_s3),
    .valid_s1           (valid_s1),
    .valid_s2           (valid_s2),
    .valid_s4           (valid_s4),
    .valid_s5           (valid_s5),
    .valid_s6           (valid_s6),
    .hit_s4             (hit_s4),
    .order_weight       (ORDER_WEIGHT),
    .found_s6           (found_s6),
    .weight_s6          (weight_s6),
    .guess_lw           (guess_lw),
    .best_found         (best_found),
    .enum_busy          (enum_busy),
    .job_active         (job_active),
    .job_done           (job_done),
    .record_load        (record_load)
);
