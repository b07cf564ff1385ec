// =============================================================================
// hdo_grand_search.sv : ORBGRAND guess search and best record
// =============================================================================

module hdo_grand_search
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

    // Jobs from gather
    input  logic         gather_search_valid,
    output logic         search_gather_ready,
    input  grand_token_t gather_search_token,

    // Column banks and syndromes
    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][RMAX-1:0] gather_all_column,
    input logic [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_syndrome,

    // Records to control
    output logic          search_ctrl_start,
    output logic          search_ctrl_valid,
    input  logic          ctrl_search_ready,
    output grand_record_t search_ctrl_record
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int HALF = TAIL_RANKS / 2;
  localparam int SUBSETS = 1 << HALF;
  localparam int GROUP = 16;
  localparam int GROUPS = TAILS / GROUP;

  // ---------------------------------------------------------------------------
  // Tail order
  // ---------------------------------------------------------------------------
  // Position p of the priority encoder holds the tail of rank p in the order
  // (w(t), t), so the first hit of a head is its best guess.
  typedef logic [TAILS-1:0][TAIL_RANKS-1:0] tail_table_t;
  typedef logic [TAILS-1:0][TAIL_WEIGHT_W-1:0] weight_table_t;

  function automatic int tail_weight(int tail);
    int sum;
    sum = 0;
    for (int bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin
      if (tail[bit_index]) sum = sum + bit_index + 1;
    end
    return sum;
  endfunction

  function automatic tail_table_t tail_order();
    tail_table_t table_out;
    int position;
    table_out = '0;
    position  = 0;
    for (int sum = 0; sum <= TAIL_WEIGHT_MAX; sum++) begin
      for (int tail = 0; tail < TAILS; tail++) begin
        if (tail_weight(tail) == sum) begin
          table_out[position] = TAIL_RANKS'(tail);
          position++;
        end
      end
    end
    return table_out;
  endfunction

  function automatic weight_table_t order_weight(tail_table_t order_in);
    weight_table_t table_out;
    for (int position = 0; position < TAILS; position++) begin
      table_out[position] = TAIL_WEIGHT_W'(tail_weight(int'(order_in[position])));
    end
    return table_out;
  endfunction

  localparam tail_table_t TAIL_ORDER = tail_order();
  localparam weight_table_t ORDER_WEIGHT = order_weight(TAIL_ORDER);

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  logic                       out_of_reset;
  logic                       accept;
  logic                       job_active;
  grand_token_t               job_token;
  logic          [PART_W-1:0] job_cap;
  logic          [ LIM_W-1:0] job_lim;
  logic                       job_tails_load;
  logic                       job_done;
  logic                       record_load;

  logic                       out_valid;
  grand_record_t              out_record;

  logic                       pipe_busy;
  logic                       enum_busy;

  assign search_gather_ready = out_of_reset && !job_active && !ctrl_all_flush;
  assign accept              = gather_search_valid && search_gather_ready;
  assign search_ctrl_start   = accept;

  assign job_done            = job_active && !job_tails_load && !enum_busy && !pipe_busy;
  assign record_load         = job_done && (!out_valid || ctrl_search_ready);

  // Ready stays low in reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active     <= 1'b0;
      job_tails_load <= 1'b0;
    end else if (ctrl_all_flush) begin
      job_active     <= 1'b0;
      job_tails_load <= 1'b0;
    end else begin
      job_tails_load <= accept;
      if (accept) begin
        job_active <= 1'b1;
      end else if (record_load) begin
        job_active <= 1'b0;
      end
    end
  end

  // The cap is min(n, LIM), the largest rank that a head part can take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_lim <= '0;
      job_cap <= '0;
    end else if (accept) begin
      job_lim <= gather_search_token.job_word.lim;
      if (gather_search_token.slot_param.n < NPOS_W'(gather_search_token.job_word.lim)) begin
        job_cap <= PART_W'(gather_search_token.slot_param.n);
      end else begin
        job_cap <= gather_search_token.job_word.lim;
      end
    end
  end

  // The token is read only while job_active is set, and is loaded with it
  always_ff @(posedge clk) begin
    if (accept) begin
      job_token <= gather_search_token;
    end
  end

  // ---------------------------------------------------------------------------
  // Context bank
  // ---------------------------------------------------------------------------
  // The banks hold still for the whole job, so this select settles long
  // before any head reads it.
  logic [BANK-1:0][RMAX-1:0] bank;
  logic [RMAX-1:0]           bank_syndrome;

  assign bank    = gather_all_column[job_token.ctx];
  assign bank_syndrome = gather_all_syndrome[job_token.ctx];

  // ---------------------------------------------------------------------------
  // Tail syndromes
  // ---------------------------------------------------------------------------
  // Lower subsets cover ranks 1 to 4 and upper subsets ranks 5 to 8
  logic [SUBSETS-1:0][RMAX-1:0] lower_syndrome;
  logic [SUBSETS-1:0][RMAX-1:0] upper_syndrome;
  logic [SUBSETS-1:0][RMAX-1:0] lower_next;
  logic [SUBSETS-1:0][RMAX-1:0] upper_next;

  always_comb begin
    for (int subset = 0; subset < SUBSETS; subset++) begin
      lower_next[subset] = '0;
      upper_next[subset] = '0;
      for (int bit_index = 0; bit_index < HALF; bit_index++) begin
        if (subset[bit_index]) begin
          lower_next[subset] = lower_next[subset] ^ bank[bit_index];
          upper_next[subset] = upper_next[subset] ^ bank[HALF+bit_index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_tails_load) begin
      lower_syndrome <= lower_next;
      upper_syndrome <= upper_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Head enumeration
  // ---------------------------------------------------------------------------
  logic                           enum_start;
  logic                           head_valid;
  logic [ LEVELS-1:0][PART_W-1:0] head_part;
  logic [   LW_W-1:0]             head_weight;
  logic [BOUND_W-1:0]             best_lw;

  assign enum_start = accept && gather_search_token.cause == CAUSE_NONE;

  hdo_grand_search_enum #(
      .WEIGHT_W(BOUND_W)
  ) u_enum (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (ctrl_all_flush),
      .start      (enum_start),
      .cap        (job_cap),
      .bound      (best_lw),
      .head_valid (head_valid),
      .head_part  (head_part),
      .head_weight(head_weight),
      .busy       (enum_busy)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: head register
  // ---------------------------------------------------------------------------
  logic                          valid_s1;
  logic [LEVELS-1:0][PART_W-1:0] part_s1;
  logic [  LW_W-1:0]             weight_s1;

  always_ff @(posedge clk) begin
    if (head_valid) begin
      part_s1   <= head_part;
      weight_s1 <= head_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: column reads
  // ---------------------------------------------------------------------------
  // A part on level l is at most (127 - l (l - 1) / 2) / l, so the deeper
  // read ports decode only the low ranks.
  function automatic int level_reach(int level);
    int reach;
    reach = 0;
    while ((reach + 1) * (level + 1) + (((level + 1) * level) >> 1) <= LIM_MAX) reach++;
    return (reach < BANK) ? reach : BANK;
  endfunction

  logic                          valid_s2;
  logic [LEVELS-1:0][PART_W-1:0] part_s2;
  logic [  LW_W-1:0]             weight_s2;
  logic [  LW_W-1:0]             slack_s2;
  logic [LEVELS-1:0][  RMAX-1:0] column_s2;
  logic [LEVELS-1:0][  RMAX-1:0] column_read;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      column_read[level] = '0;
      for (int rank = 0; rank < level_reach(level); rank++) begin
        if (part_s1[level] == PART_W'(rank + 1)) begin
          column_read[level] = column_read[level] | bank[rank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      part_s2   <= part_s1;
      weight_s2 <= weight_s1;
      slack_s2  <= job_lim - weight_s1;
      column_s2 <= column_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: head syndrome and tail weight limit
  // ---------------------------------------------------------------------------
  logic                                 valid_s3;
  logic [       LEVELS-1:0][PART_W-1:0] part_s3;
  logic [         LW_W-1:0]             weight_s3;
  logic [         RMAX-1:0]             syndrome_s3;
  logic [TAIL_WEIGHT_MAX:0]             allowed_s3;
  logic [         RMAX-1:0]             syndrome_next;
  logic [TAIL_WEIGHT_MAX:0]             allowed_next;

  always_comb begin
    syndrome_next = bank_syndrome;
    for (int level = 0; level < LEVELS; level++) begin
      syndrome_next = syndrome_next ^ column_s2[level];
    end
    for (int sum = 0; sum <= TAIL_WEIGHT_MAX; sum++) begin
      allowed_next[sum] = LW_W'(sum) <= slack_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      part_s3     <= part_s2;
      weight_s3   <= weight_s2;
      syndrome_s3 <= syndrome_next;
      allowed_s3  <= allowed_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: tail compares
  // ---------------------------------------------------------------------------
  logic                           valid_s4;
  logic [ LEVELS-1:0][PART_W-1:0] part_s4;
  logic [   LW_W-1:0]             weight_s4;
  logic [  TAILS-1:0]             hit_s4;
  logic [SUBSETS-1:0][  RMAX-1:0] shifted;
  logic [  TAILS-1:0]             hit_next;

  always_comb begin
    for (int subset = 0; subset < SUBSETS; subset++) begin
      shifted[subset] = syndrome_s3 ^ upper_syndrome[subset];
    end
    for (int position = 0; position < TAILS; position++) begin
      hit_next[position] = allowed_s3[ORDER_WEIGHT[position]]
          && shifted[TAIL_ORDER[position][TAIL_RANKS-1:HALF]]
          == lower_syndrome[TAIL_ORDER[position][HALF-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      part_s4   <= part_s3;
      weight_s4 <= weight_s3;
      hit_s4    <= hit_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first hit in each group
  // ---------------------------------------------------------------------------
  logic                                 valid_s5;
  logic [LEVELS-1:0][       PART_W-1:0] part_s5;
  logic [  LW_W-1:0]                    weight_s5;
  logic [GROUPS-1:0]                    group_hit_s5;
  logic [GROUPS-1:0][   TAIL_RANKS-1:0] group_tail_s5;
  logic [GROUPS-1:0][TAIL_WEIGHT_W-1:0] group_weight_s5;
  logic [GROUPS-1:0]                    group_hit;
  logic [GROUPS-1:0][   TAIL_RANKS-1:0] group_tail;
  logic [GROUPS-1:0][TAIL_WEIGHT_W-1:0] group_weight;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_hit[group]    = 1'b0;
      group_tail[group]   = '0;
      group_weight[group] = '0;
      for (int slot = GROUP - 1; slot >= 0; slot--) begin
        if (hit_s4[group*GROUP+slot]) begin
          group_hit[group]    = 1'b1;
          group_tail[group]   = TAIL_ORDER[group*GROUP+slot];
          group_weight[group] = ORDER_WEIGHT[group*GROUP+slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      part_s5         <= part_s4;
      weight_s5       <= weight_s4;
      group_hit_s5    <= group_hit;
      group_tail_s5   <= group_tail;
      group_weight_s5 <= group_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: first hit of the head
  // ---------------------------------------------------------------------------
  logic                                 valid_s6;
  logic [       LEVELS-1:0][PART_W-1:0] part_s6;
  logic [         LW_W-1:0]             weight_s6;
  logic                                 found_s6;
  logic [   TAIL_RANKS-1:0]             tail_s6;
  logic [TAIL_WEIGHT_W-1:0]             tail_weight_s6;
  logic [   TAIL_RANKS-1:0]             first_tail;
  logic [TAIL_WEIGHT_W-1:0]             first_weight;

  always_comb begin
    first_tail   = '0;
    first_weight = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_hit_s5[group]) begin
        first_tail   = group_tail_s5[group];
        first_weight = group_weight_s5[group];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      part_s6        <= part_s5;
      weight_s6      <= weight_s5;
      found_s6       <= group_hit_s5 != 0;
      tail_s6        <= first_tail;
      tail_weight_s6 <= first_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: best guess of the job
  // ---------------------------------------------------------------------------
  // best_lw starts at LIM + 1 and is the bound of the enumerator, which stops
  // at the first weight not below it. Only a strictly lower guess replaces the
  // best, so ties keep the earlier head.
  logic                              best_found;
  logic [    LEVELS-1:0][PART_W-1:0] best_part;
  logic [TAIL_RANKS-1:0]             best_tail;
  logic [      LW_W-1:0]             guess_lw;
  logic                              better;

  assign guess_lw = weight_s6 + LW_W'(tail_weight_s6);
  assign better   = valid_s6 && found_s6 && BOUND_W'(guess_lw) < best_lw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
      best_lw    <= '0;
    end else if (accept) begin
      best_found <= 1'b0;
      best_lw    <= BOUND_W'(gather_search_token.job_word.lim) + BOUND_W'(1);
    end else if (better) begin
      best_found <= 1'b1;
      best_lw    <= BOUND_W'(guess_lw);
    end
  end

  // The best guess is read only while best_found is set
  always_ff @(posedge clk) begin
    if (better) begin
      best_part <= part_s6;
      best_tail <= tail_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage valids
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else if (ctrl_all_flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= head_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  assign pipe_busy = valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5 || valid_s6;

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  grand_guess_t guess;
  logic [HW_W-1:0] guess_hw;

  always_comb begin
    guess_hw = '0;
    for (int level = 0; level < LEVELS; level++) begin
      guess_hw = guess_hw + HW_W'(best_part[level] != 0);
    end
    for (int bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin
      guess_hw = guess_hw + HW_W'(best_tail[bit_index]);
    end

    guess = '0;
    if (best_found) begin
      guess.found = 1'b1;
      guess.lw    = best_lw[LW_W-1:0];
      guess.hw    = guess_hw;
      guess.parts = best_part;
      guess.tail  = best_tail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ctrl_all_flush) begin
      out_valid <= 1'b0;
    end else if (record_load) begin
      out_valid <= 1'b1;
    end else if (ctrl_search_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      out_record.token <= job_token;
      out_record.guess <= guess;
    end
  end

  assign search_ctrl_valid  = out_valid;
  assign search_ctrl_record = out_record;

endmodule
