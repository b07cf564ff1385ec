// =============================================================================
// tb_grand_search_env.sv : search unit, stimulus and checks at one size
// =============================================================================

module tb_grand_search_env
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
  import tb_grand_search_ref::*;
#(
    parameter int    NMAX        = 16,
    parameter int    RMAX        = 4,
    parameter int    RANDOM_JOBS = 100,
    parameter string NAME        = "n16 r4"
) (
    input  logic   clk,
    input  longint cycle,
    output logic   done,
    output int     errors,
    output int     jobs_checked
);

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int BANK = bank_ranks(NMAX);
  localparam bit FULL = (NMAX > 2 * GRAND_NMIN);

  // Cycles from a token to its record on an idle unit, beyond one per head
  localparam int HEAD_MARGIN = 40;

  localparam int JOB_TIMEOUT = 40_000;
  localparam int TIMED_RANDOM = 40;
  localparam int FLUSH_QUIET = 64;
  localparam longint LONG_SEARCH = 200_000;

  // Top bit of r = 20 where the size has it
  localparam int WIDE_BIT = (RMAX > 19) ? 19 : RMAX - 1;

  // Head counts of the specification for n >= LIM
  localparam int TIMED_LIMITS = 4;
  localparam int TIMED_LIM[TIMED_LIMITS] = '{16, 32, 48, 64};
  localparam int TIMED_HEADS[TIMED_LIMITS] = '{9, 85, 582, 3126};
  localparam int TIMED_GUESSES[TIMED_LIMITS] = '{169, 2765, 24661, 158745};

  typedef logic [RMAX-1:0] bank_word_t;

  typedef struct {
    string        label;
    grand_token_t token;
    bank_word_t   column[BANK];
    bank_word_t   s0;
    grand_guess_t expected;
    longint       heads;
    longint       spec_heads;
    logic         timed;
    longint       accept_cycle;
    longint       valid_cycle;
  } job_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                   rst_n;
  logic                                                   ctrl_all_flush;
  logic                                                   gather_search_valid;
  logic                                                   search_gather_ready;
  grand_token_t                                           gather_search_token;
  logic          [GRAND_CONTEXTS-1:0][BANK-1:0][RMAX-1:0] gather_all_column;
  logic          [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_syndrome;
  logic                                                   search_ctrl_start;
  logic                                                   search_ctrl_valid;
  logic                                                   ctrl_search_ready;
  grand_record_t                                          search_ctrl_record;

  hdo_grand_search #(
      .NMAX(NMAX),
      .RMAX(RMAX)
  ) dut (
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
      .search_ctrl_record (search_ctrl_record)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  job_t   send_q          [             $];
  job_t   accepted_q      [             $];
  job_t   offered;
  logic   offer_taken;
  logic   owned           [GRAND_CONTEXTS];
  logic   scribble_ok     [GRAND_CONTEXTS];
  logic   flush_request;
  int     reset_request;
  int     reset_left;
  int     gap_left;
  int     gap_max;
  int     ready_percent;
  int     next_ctx;

  int     decoded_count;
  int     abandoned_count;
  int     error_count;
  int     dropped_count;
  int     intent_count;
  int     timed_count;
  int     overlap_count;
  longint worst_over;
  longint worst_heads;
  string  worst_label;

  // ---------------------------------------------------------------------------
  // Random values
  // ---------------------------------------------------------------------------
  function automatic bank_word_t low_mask(input int width);
    bank_word_t mask;
    mask = '0;
    for (int bit_index = 0; bit_index < RMAX; bit_index++) mask[bit_index] = (bit_index < width);
    return mask;
  endfunction

  function automatic bank_word_t random_word(input int width);
    return bank_word_t'($urandom) & low_mask(width);
  endfunction

  function automatic grand_token_t random_token();
    logic [$bits(grand_token_t)-1:0] bits;
    for (int bit_index = 0; bit_index < $bits(grand_token_t); bit_index++) begin
      bits[bit_index] = 1'($urandom_range(1));
    end
    return bits;
  endfunction

  function automatic int random_lim();
    int pick;
    pick = $urandom_range(99);
    if (pick < 50) return $urandom_range(20);
    if (pick < 80) return $urandom_range(64, 21);
    return $urandom_range(LIM_MAX, 65);
  endfunction

  function automatic int job_n(input job_t job);
    return int'(job.token.slot_param.n);
  endfunction

  function automatic int job_r(input job_t job);
    return int'(job.token.slot_param.r);
  endfunction

  function automatic int job_lim(input job_t job);
    return int'(job.token.job_word.lim);
  endfunction

  // ---------------------------------------------------------------------------
  // Job construction
  // ---------------------------------------------------------------------------
  // Bank entries at and above n hold whatever an older job left there, so
  // they get junk in every bit.
  function automatic job_t new_job(input string label, input int n, input int r, input int lim,
                                   input cause_e cause);
    job_t job;
    if (lim < 0 || lim > LIM_MAX) begin
      $display("ERROR %s %s: LIM %0d out of range", NAME, label, lim);
      errors++;
    end
    job.label              = label;
    job.token              = random_token();
    job.token.ctx          = 1'(next_ctx);
    job.token.job_word.lim = LIM_W'(lim);
    job.token.slot_param.n = NPOS_W'(n);
    job.token.slot_param.r = R_W'(r);
    job.token.cause        = cause;
    job.expected           = '0;
    job.heads              = 0;
    job.spec_heads         = 0;
    job.timed              = 1'b0;
    job.accept_cycle       = -1;
    job.valid_cycle        = -1;
    next_ctx               = 1 - next_ctx;
    for (int entry = 0; entry < BANK; entry++) begin
      job.column[entry] = (entry < n) ? random_word(r) : random_word(RMAX);
    end
    job.s0 = random_word(r);
    return job;
  endfunction

  function automatic bank_word_t column_of(input job_t job, input int rank);
    return job.column[rank-1];
  endfunction

  function automatic void plant(inout job_t job, input int ranks[$]);
    job.s0 = '0;
    foreach (ranks[index]) job.s0 ^= column_of(job, ranks[index]);
  endfunction

  // Planted ranks own one low bit each and every other column has those bits
  // clear, so a match holds every planted rank and the planted set is the
  // first match. The upper bits stay random.
  function automatic void isolate(inout job_t job, input int ranks[$]);
    int         count;
    bank_word_t low;
    count = ranks.size();
    low   = low_mask(count);
    if (count > job_r(job)) begin
      $display("ERROR %s %s: %0d planted ranks need r >= %0d", NAME, job.label, count, count);
      errors++;
    end
    for (int entry = 0; entry < job_n(job) && entry < BANK; entry++) begin
      job.column[entry] = random_word(job_r(job)) & ~low;
    end
    foreach (ranks[index]) job.column[ranks[index]-1][index] = 1'b1;
    plant(job, ranks);
  endfunction

  // Random set of distinct ranks no larger than high with the given sum.
  // A rank is taken when the smaller ones cannot make up the rest.
  function automatic void random_set(input int sum, input int high, output int ranks[$]);
    int remaining;
    ranks     = {};
    remaining = sum;
    for (int rank = (high < sum) ? high : sum; rank >= 1 && remaining > 0; rank--) begin
      if (rank > remaining) continue;
      if (remaining > rank * (rank - 1) / 2 || $urandom_range(2) == 0) begin
        ranks.push_back(rank);
        remaining -= rank;
      end
    end
  endfunction

  function automatic grand_guess_t empty_guess();
    grand_guess_t guess;
    guess       = '0;
    guess.found = 1'b1;
    return guess;
  endfunction

  function automatic grand_guess_t guess_of(input int ranks[$]);
    grand_guess_t guess;
    int           sorted[$];
    int           level;
    guess  = '0;
    sorted = ranks;
    sorted.rsort();
    guess.found = 1'b1;
    guess.hw    = HW_W'(sorted.size());
    level       = 0;
    foreach (sorted[index]) begin
      guess.lw += LW_W'(sorted[index]);
      if (sorted[index] >= HEAD_PART_MIN) begin
        guess.parts[level] = PART_W'(sorted[index]);
        level++;
      end else begin
        guess.tail[sorted[index]-1] = 1'b1;
      end
    end
    return guess;
  endfunction

  // Expected record from the reference, and the head count of its bound
  function automatic void predict(inout job_t job);
    int     cap;
    int     bound;
    longint guesses;
    job.expected = '0;
    job.heads    = 0;
    if (job.token.cause != CAUSE_NONE) return;
    for (int rank = 1; rank <= BANK_RANKS; rank++) begin
      ref_column[rank] = (rank <= BANK) ? column_t'(job.column[rank-1]) : '0;
    end
    ref_s0         = column_t'(job.s0);
    job.expected   = ref_search(job_n(job), job_lim(job));
    cap            = (job_n(job) < job_lim(job)) ? job_n(job) : job_lim(job);
    bound          = job.expected.found ? int'(job.expected.lw) - 1 : job_lim(job);
    job.heads      = count_sets(HEAD_PART_MIN, cap, bound);

    // A result with no tail has a head of weight LW, and the heads of that
    // weight up to it are searched as well.
    job.spec_heads = job.heads;
    if (job.expected.found && job.expected.tail == '0 && job.expected.lw != '0) begin
      job.heads += heads_at_weight_through(job.expected.parts, cap);
    end
    guesses = count_sets(1, cap, job_lim(job));
    if (!job.expected.found && ref_tested != guesses) begin
      $display("ERROR %s %s: reference tested %0d guesses, %0d exist", NAME, job.label, ref_tested,
               guesses);
      errors++;
    end
  endfunction

  // A directed case is checked against what it was built for as well
  function automatic void check_intent(input job_t job, input grand_guess_t intent);
    string given;
    string built;
    intent_count++;
    given = guess_text(job.expected);
    built = guess_text(intent);
    if (job.expected !== intent) begin
      $display("ERROR %s %s: reference gives %s, case built for %s", NAME, job.label, given, built);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Every input changes on the falling edge in this one process, so the
  // scribbling of free banks, the pulses and the offers never race.
  initial begin
    rst_n               = 1'b0;
    ctrl_all_flush      = 1'b0;
    gather_search_valid = 1'b0;
    gather_search_token = random_token();
    gather_all_column   = '0;
    gather_all_syndrome = '0;
    offer_taken         = 1'b0;
    flush_request       = 1'b0;
    reset_request       = 0;
    reset_left          = 4;
    gap_left            = 0;
    gap_max             = 0;
    next_ctx            = 0;
    foreach (owned[ctx]) begin
      owned[ctx]       = 1'b0;
      scribble_ok[ctx] = 1'b0;
    end
    forever begin
      @(negedge clk);

      // end of pulses
      ctrl_all_flush = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end

      // accepted offer
      if (gather_search_valid && offer_taken) begin
        gather_search_valid = 1'b0;
        gather_search_token = random_token();
      end

      // scribble on free banks
      for (int ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin
        if ((!owned[ctx] || scribble_ok[ctx]) && $urandom_range(3) == 0) begin
          for (int entry = 0; entry < BANK; entry++) begin
            gather_all_column[ctx][entry] = random_word(RMAX);
          end
          gather_all_syndrome[ctx] = random_word(RMAX);
        end
      end

      // flush and reset wait for the offer to end
      if (!gather_search_valid && flush_request) begin
        ctrl_all_flush = 1'b1;
        flush_request  = 1'b0;
        gap_left       = 0;
        continue;
      end
      if (!gather_search_valid && reset_request > 0) begin
        rst_n         = 1'b0;
        reset_left    = reset_request;
        reset_request = 0;
        gap_left      = 0;
        continue;
      end

      // next offer
      if (rst_n && !gather_search_valid && send_q.size() != 0 && !flush_request &&
          reset_request == 0 && !owned[send_q[0].token.ctx]) begin
        if (gap_left > 0) begin
          gap_left--;
        end else begin
          job_t job;
          int   ctx;
          job                    = send_q.pop_front();
          ctx                    = int'(job.token.ctx);
          owned[ctx]             = 1'b1;
          scribble_ok[ctx]       = (job.token.cause != CAUSE_NONE);
          gather_all_column[ctx] = '0;
          for (int entry = 0; entry < BANK; entry++) begin
            gather_all_column[ctx][entry] = job.column[entry];
          end
          gather_all_syndrome[ctx] = job.s0;
          offered                  = job;
          offer_taken              = 1'b0;
          gather_search_token      = job.token;
          gather_search_valid      = 1'b1;
          gap_left                 = $urandom_range(gap_max);
        end
      end
    end
  end

  // Random backpressure on the record side
  always @(negedge clk) begin
    ctrl_search_ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  function automatic void check_record(input job_t job);
    grand_guess_t got;
    got = search_ctrl_record.guess;
    jobs_checked++;
    if (search_ctrl_record.token !== job.token) begin
      $display("ERROR %s %s cycle %0d: token %h, expected %h", NAME, job.label, cycle,
               search_ctrl_record.token, job.token);
      errors++;
    end
    if (got !== job.expected) begin
      $display("ERROR %s %s cycle %0d: n %0d r %0d LIM %0d cause %0d ctx %0d", NAME, job.label,
               cycle, job_n(job), job_r(job), job_lim(job), job.token.cause, job.token.ctx);
      $display("  expected %s", guess_text(job.expected));
      $display("  got      %s", guess_text(got));
      errors++;
    end
    if (job.token.cause != CAUSE_NONE) error_count++;
    else if (job.expected.found) decoded_count++;
    else abandoned_count++;
    if (job.timed) begin
      longint cycles;
      cycles = job.valid_cycle - job.accept_cycle;
      timed_count++;

      // random timed jobs go into the summary only
      if (job.label.substr(0, 4) != "timed") begin
        string result;
        int    n;
        int    lim;
        result = guess_text(job.expected);
        n      = job_n(job);
        lim    = job_lim(job);
        $display("%s %s: n %0d LIM %0d, %s, %0d heads (H %0d), %0d cycles", NAME, job.label, n,
                 lim, result, job.heads, job.spec_heads, cycles);
      end

      if (cycles - job.heads > worst_over) begin
        worst_over  = cycles - job.heads;
        worst_heads = job.heads;
        worst_label = job.label;
      end
      if (cycles > job.heads + longint'(HEAD_MARGIN)) begin
        $display("ERROR %s %s: %0d cycles for %0d heads, budget %0d", NAME, job.label, cycles,
                 job.heads, job.heads + longint'(HEAD_MARGIN));
        errors++;
      end
    end
  endfunction

  initial begin
    logic          hold;
    logic          reset_reported;
    grand_record_t held;
    hold           = 1'b0;
    reset_reported = 1'b0;
    held           = '0;

    // The reset low at time zero may give no edge, so the design is first
    // cleared by the clock edge that this skips.
    @(posedge clk);
    forever begin
      logic accept;
      @(posedge clk);

      // no transfer in reset, reported once a reset
      if (!rst_n) begin
        if ((search_gather_ready !== 1'b0 || search_ctrl_valid !== 1'b0 ||
             search_ctrl_start !== 1'b0) && !reset_reported) begin
          $display("ERROR %s cycle %0d: in reset, ready %b valid %b start %b", NAME, cycle,
                   search_gather_ready, search_ctrl_valid, search_ctrl_start);
          errors++;
          reset_reported = 1'b1;
        end
        dropped_count += accepted_q.size();
        accepted_q.delete();
        foreach (owned[ctx]) owned[ctx] = 1'b0;
        hold = 1'b0;
        continue;
      end
      reset_reported = 1'b0;

      if ($isunknown({search_gather_ready, search_ctrl_valid, search_ctrl_start})) begin
        $display("ERROR %s cycle %0d: unknown control output", NAME, cycle);
        errors++;
      end

      // start pulse with every accepted token
      accept = gather_search_valid && search_gather_ready;
      if (search_ctrl_start !== accept) begin
        $display("ERROR %s cycle %0d: start %b, token accepted %b", NAME, cycle, search_ctrl_start,
                 accept);
        errors++;
      end

      if (ctrl_all_flush) begin
        dropped_count += accepted_q.size();
        accepted_q.delete();
        foreach (owned[ctx]) owned[ctx] = 1'b0;
        hold = 1'b0;
        continue;
      end

      // record held while not ready
      if (hold && (search_ctrl_valid !== 1'b1 || search_ctrl_record !== held)) begin
        $display("ERROR %s cycle %0d: record withdrawn or changed while held", NAME, cycle);
        errors++;
      end

      // record out
      if (search_ctrl_valid && accepted_q.size() != 0 && accepted_q[0].valid_cycle < 0) begin
        accepted_q[0].valid_cycle = cycle;
      end
      if (search_ctrl_valid && ctrl_search_ready) begin
        if (accepted_q.size() == 0) begin
          $display("ERROR %s cycle %0d: record with no job outstanding, token %h guess %s", NAME,
                   cycle, search_ctrl_record.token, guess_text(search_ctrl_record.guess));
          errors++;
        end else begin
          job_t job;
          job = accepted_q.pop_front();
          check_record(job);
          owned[job.token.ctx] = 1'b0;
        end
      end
      hold = search_ctrl_valid && !ctrl_search_ready;
      held = search_ctrl_record;

      // token in
      if (accept && hold) overlap_count++;
      if (accept) begin
        job_t job;
        job              = offered;
        job.accept_cycle = cycle;
        accepted_q.push_back(job);
        offer_taken = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------
  task automatic fail_now(input string reason);
    $display("ERROR %s cycle %0d: %s", NAME, cycle, reason);
    $display("FAIL");
    $fatal(1);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || gather_search_valid || accepted_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_TIMEOUT) fail_now($sformatf("%0d jobs never completed", accepted_q.size()));
    end
  endtask

  task automatic wait_accepted();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || gather_search_valid) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_TIMEOUT) fail_now("token never accepted");
    end
  endtask

  task automatic run_intent(input job_t job, input grand_guess_t intent);
    predict(job);
    check_intent(job, intent);
    send_q.push_back(job);
    wait_idle();
  endtask

  // Idle unit with the record side always ready
  task automatic run_timed(input job_t job);
    int saved;
    saved = ready_percent;
    wait_idle();
    ready_percent = 100;
    repeat (2) @(negedge clk);
    job.timed = 1'b1;
    predict(job);
    send_q.push_back(job);
    wait_idle();
    ready_percent = saved;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic int small_r();
    return (RMAX < GRAND_NMIN - 1) ? RMAX : GRAND_NMIN - 1;
  endfunction

  task automatic directed_basic();
    job_t job;
    int   r;
    int   rank_21;
    r       = small_r();
    rank_21 = 21;

    // codeword and rank 1
    job     = new_job("s0 zero", NMAX, r, random_lim(), CAUSE_NONE);
    job.s0  = '0;
    run_intent(job, empty_guess());

    job = new_job("rank 1", NMAX, r, $urandom_range(LIM_MAX, 1), CAUSE_NONE);
    job.column[0][0] = 1'b1;
    plant(job, '{1});
    run_intent(job, guess_of('{1}));

    // LIM 0
    job = new_job("LIM 0 s0 zero", NMAX, r, 0, CAUSE_NONE);
    job.s0 = '0;
    run_intent(job, empty_guess());

    job = new_job("LIM 0 s0 nonzero", NMAX, r, 0, CAUSE_NONE);
    job.s0[0] = 1'b1;
    run_intent(job, '0);

    // single flips in the head
    job = new_job("rank 16", NMAX, r, LIM_MAX, CAUSE_NONE);
    isolate(job, '{16});
    run_intent(job, guess_of('{16}));

    job = new_job("rank 9", NMAX, r, 9, CAUSE_NONE);
    isolate(job, '{9});
    run_intent(job, guess_of('{9}));

    job = new_job("rank 8", NMAX, r, 9, CAUSE_NONE);
    isolate(job, '{8});
    run_intent(job, guess_of('{8}));

    // LW at LIM and one above it
    job = new_job("LW at LIM", NMAX, r, 22, CAUSE_NONE);
    isolate(job, '{12, 7, 3});
    run_intent(job, guess_of('{12, 7, 3}));

    job.label = "LW at LIM + 1";
    job.token.job_word.lim = LIM_W'(21);
    run_intent(job, '0);

    // ties in tail index: {2 3}, {1 4} and {5} all match at LW 5
    job = new_job("tie in tail", NMAX, r, 5 + $urandom_range(LIM_MAX - 5), CAUSE_NONE);
    for (int entry = 0; entry < BANK; entry++) job.column[entry] &= ~low_mask(3);
    job.column[0] = bank_word_t'(3'b100);
    job.column[1] = bank_word_t'(3'b010);
    job.column[2] = bank_word_t'(3'b011);
    job.column[3] = bank_word_t'(3'b101);
    job.column[4] = bank_word_t'(3'b001);
    job.s0 = bank_word_t'(3'b001);
    run_intent(job, guess_of('{3, 2}));

    // ties in head order: (11 10) ahead of (12 9) and (21) at LW 21
    job = new_job("tie in head", NMAX, r, 21 + $urandom_range(LIM_MAX - 21), CAUSE_NONE);
    for (int entry = 0; entry < BANK; entry++) job.column[entry] &= ~low_mask(3);
    job.column[8]  = bank_word_t'(3'b100);
    job.column[9]  = bank_word_t'(3'b010);
    job.column[10] = bank_word_t'(3'b011);
    job.column[11] = bank_word_t'(3'b101);
    if (NMAX >= 21) job.column[rank_21-1] = bank_word_t'(3'b001);
    job.s0 = bank_word_t'(3'b001);
    run_intent(job, guess_of('{11, 10}));

    // head () ahead of head (9) at LW 11
    job = new_job("empty head first", NMAX, r, 11 + $urandom_range(20), CAUSE_NONE);
    for (int entry = 0; entry < BANK; entry++) job.column[entry] &= ~low_mask(3);
    job.column[8] = bank_word_t'(3'b010);
    job.column[1] = bank_word_t'(3'b011);
    job.column[2] = bank_word_t'(3'b100);
    job.column[7] = bank_word_t'(3'b101);
    job.s0 = bank_word_t'(3'b001);
    run_intent(job, guess_of('{8, 3}));

    // error tokens are not searched, whatever n and r they carry
    for (int cause = 1; cause < 8; cause++) begin
      string label;
      int    n;
      int    wide;
      label = $sformatf("cause %0d", cause);
      n     = $urandom_range(511);
      wide  = $urandom_range(63);
      job   = new_job(label, n, wide, random_lim(), cause_e'(cause));
      run_intent(job, '0);
    end
  endtask

  // A nine-part head can be the first match only where its nine columns are
  // independent, so r >= 9. The case with two tail ranks needs r >= 11.
  task automatic directed_nine_parts();
    job_t job;
    int   r;
    r   = (RMAX < 16) ? RMAX : 16;
    job = new_job("nine-part head", 17, r, 117 + $urandom_range(10), CAUSE_NONE);
    isolate(job, '{17, 16, 15, 14, 13, 12, 11, 10, 9});
    run_intent(job, guess_of('{17, 16, 15, 14, 13, 12, 11, 10, 9}));

    job = new_job("nine-part head with tail", 17, r, 120, CAUSE_NONE);
    isolate(job, '{17, 16, 15, 14, 13, 12, 11, 10, 9, 2, 1});
    run_intent(job, guess_of('{17, 16, 15, 14, 13, 12, 11, 10, 9, 2, 1}));

    job.label = "nine-part head above LIM";
    job.token.job_word.lim = LIM_W'(119);
    run_intent(job, '0);
  endtask

  // Full-size cases on random columns, where the reference alone decides
  task automatic directed_full();
    job_t   job;
    int     ranks   [$];
    int     rank_21;
    longint heads;
    longint guesses;
    rank_21 = 21;

    job = new_job("rank 16 random", NMAX, RMAX, 64, CAUSE_NONE);
    plant(job, '{16});
    predict(job);
    check_intent(job, guess_of('{16}));
    run_timed(job);

    job = new_job("rank 18 random", NMAX, RMAX, 64, CAUSE_NONE);
    plant(job, '{18});
    predict(job);
    check_intent(job, guess_of('{18}));
    run_timed(job);

    job = new_job("rank 18", NMAX, RMAX, LIM_MAX, CAUSE_NONE);
    isolate(job, '{18});
    run_intent(job, guess_of('{18}));

    job = new_job("LW at LIM random", NMAX, RMAX, 46, CAUSE_NONE);
    plant(job, '{30, 11, 5});
    run_intent(job, guess_of('{30, 11, 5}));

    job.label = "LW at LIM + 1 random";
    job.token.job_word.lim = LIM_W'(45);
    run_intent(job, '0);

    job = new_job("tie in head random", NMAX, RMAX, 40, CAUSE_NONE);
    plant(job, '{11, 10});
    job.column[11] = job.s0 ^ job.column[8];
    job.column[rank_21-1] = job.s0;
    run_intent(job, guess_of('{11, 10}));

    job = new_job("tie in tail random", NMAX, RMAX, 30, CAUSE_NONE);
    plant(job, '{12, 4, 1});
    job.column[2] = job.s0 ^ job.column[11] ^ job.column[1];
    run_intent(job, guess_of('{12, 3, 2}));

    // head order ahead of tail index: (11 10) with {3} before (12 9) with {2 1}
    job = new_job("head before tail random", NMAX, RMAX, 24 + $urandom_range(30), CAUSE_NONE);
    plant(job, '{11, 10, 3});
    job.column[11] = job.s0 ^ job.column[8] ^ job.column[1] ^ job.column[0];
    run_intent(job, guess_of('{11, 10, 3}));

    // a head of weight LW is found only after the heads of that weight before it
    job = new_job("rank 64 random", NMAX, RMAX, 64, CAUSE_NONE);
    plant(job, '{64});
    predict(job);
    check_intent(job, guess_of('{64}));
    run_timed(job);

    // high ranks on the first two levels
    job = new_job("rank 80 random", NMAX, RMAX, 80, CAUSE_NONE);
    plant(job, '{80});
    predict(job);
    check_intent(job, guess_of('{80}));
    run_timed(job);

    job = new_job("head (71 9)", NMAX, RMAX, LIM_MAX, CAUSE_NONE);
    isolate(job, '{71, 9});
    predict(job);
    check_intent(job, guess_of('{71, 9}));
    run_timed(job);

    // parts above n are out even under a high LIM
    job = new_job("n below LIM", 18, 20, LIM_MAX, CAUSE_NONE);
    job.s0[WIDE_BIT] = 1'b1;
    for (int entry = 0; entry < 18; entry++) job.column[entry][WIDE_BIT] = 1'b0;
    run_timed(job);

    job = new_job("n 40 deep", 40, RMAX, 100, CAUSE_NONE);
    random_set(52, 40, ranks);
    isolate(job, ranks);
    run_intent(job, guess_of(ranks));

    // abandoned searches on columns that never match
    for (int index = 0; index < TIMED_LIMITS; index++) begin
      job = new_job($sformatf("abandoned LIM %0d", TIMED_LIM[index]), NMAX, RMAX, TIMED_LIM[index],
                    CAUSE_NONE);
      for (int entry = 0; entry < BANK; entry++) job.column[entry][RMAX-1] = 1'b0;
      job.s0[RMAX-1] = 1'b1;
      run_timed(job);
      heads   = count_sets(HEAD_PART_MIN, TIMED_LIM[index], TIMED_LIM[index]);
      guesses = count_sets(1, TIMED_LIM[index], TIMED_LIM[index]);
      if (heads != longint'(TIMED_HEADS[index]) || guesses != longint'(TIMED_GUESSES[index])) begin
        $display("ERROR %s: head or guess count at LIM %0d differs from the specification", NAME,
                 TIMED_LIM[index]);
        errors++;
      end
    end
  endtask

  task automatic directed_small_timed();
    job_t job;
    job = new_job("abandoned LIM 127", NMAX, RMAX, LIM_MAX, CAUSE_NONE);
    for (int entry = 0; entry < BANK; entry++) job.column[entry][RMAX-1] = 1'b0;
    job.s0[RMAX-1] = 1'b1;
    run_timed(job);

    job = new_job("rank 16 timed", NMAX, RMAX, LIM_MAX, CAUSE_NONE);
    isolate(job, '{16});
    run_timed(job);
  endtask

  // ---------------------------------------------------------------------------
  // Random jobs
  // ---------------------------------------------------------------------------
  function automatic job_t random_job();
    job_t job;
    int n;
    int r;
    int lim;
    int shape;
    int ranks[$];
    cause_e cause;

    if (FULL && $urandom_range(9) < 6) n = NMAX;
    else n = $urandom_range(NMAX, GRAND_NMIN);
    r     = $urandom_range((RMAX < n - 1) ? RMAX : n - 1, 1);
    lim   = random_lim();
    cause = ($urandom_range(99) < 8) ? cause_e'($urandom_range(7, 1)) : CAUSE_NONE;
    shape = $urandom_range(9);
    job   = new_job($sformatf("random %0d", shape), n, r, lim, cause);

    // A wide code with random s0 would search up to LIM, and so would a
    // search with no match. Where that is long, a guess of LW 60 or less is
    // planted instead.
    if (FULL && (r >= 10 || count_sets(1, (n < lim) ? n : lim, lim) > LONG_SEARCH)) shape = 9;
    // sparse columns
    if (shape == 4 || shape == 5) begin
      for (int entry = 0; entry < n && entry < BANK; entry++) begin
        if ($urandom_range(1) == 0) job.column[entry] = '0;
      end
    end

    // s0 outside the span of the columns
    if (shape == 6) begin
      for (int entry = 0; entry < n && entry < BANK; entry++) job.column[entry][r-1] = 1'b0;
      job.s0[r-1] = 1'b1;
    end

    // planted guess
    if (shape >= 7) begin
      int high;
      int sum;
      high = (n < BANK) ? n : BANK;
      sum  = $urandom_range((lim + 4 < 60) ? lim + 4 : 60);
      if (sum > high * (high + 1) / 2) sum = high;
      random_set(sum, high, ranks);
      plant(job, ranks);
    end
    return job;
  endfunction

  task automatic random_traffic(input int count);
    for (int index = 0; index < count; index++) begin
      job_t job;
      if (index % 20 == 0) begin
        ready_percent = $urandom_range(100, 20);
        gap_max       = $urandom_range(6);
      end
      job = random_job();
      predict(job);
      send_q.push_back(job);
      wait_accepted();
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flush and reset in mid-search
  // ---------------------------------------------------------------------------
  function automatic job_t long_job(input string label);
    job_t job;
    job = new_job(label, NMAX, RMAX, FULL ? 64 : LIM_MAX, CAUSE_NONE);
    for (int entry = 0; entry < NMAX && entry < BANK; entry++) job.column[entry][RMAX-1] = 1'b0;
    job.s0[RMAX-1] = 1'b1;
    return job;
  endfunction

  // Stop after delay cycles, with zero, one or two jobs inside, then check
  // that nothing comes out and that the next job decodes.
  task automatic interrupt(input string kind, input int jobs, input int delay, input logic held);
    job_t job;
    wait_idle();
    gap_max       = 0;
    ready_percent = held ? 0 : 100;
    for (int index = 0; index < jobs; index++) begin
      job = long_job($sformatf("%s victim %0d", kind, index));
      if (index == 0 && held) begin
        job = new_job($sformatf("%s held", kind), NMAX, small_r(), 5, CAUSE_NONE);
        job.s0 = '0;
      end
      predict(job);
      send_q.push_back(job);
      wait_accepted();
    end
    repeat (delay) @(negedge clk);

    // the next job is offered in the first cycle after
    job = new_job($sformatf("after %s", kind), NMAX, small_r(), 30, CAUSE_NONE);
    isolate(job, '{13, 6});
    predict(job);
    check_intent(job, guess_of('{13, 6}));
    send_q.push_back(job);
    if (kind == "flush") flush_request = 1'b1;
    else reset_request = 1 + $urandom_range(3);
    while (flush_request || reset_request > 0) @(negedge clk);
    ready_percent = 100;
    wait_idle();
    if (kind == "flush") begin
      repeat (FLUSH_QUIET) begin
        @(negedge clk);
        if (search_ctrl_valid) begin
          $display("ERROR %s cycle %0d: record after %s", NAME, cycle, kind);
          errors++;
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    done            = 1'b0;
    errors          = 0;
    jobs_checked    = 0;
    ready_percent   = 100;
    decoded_count   = 0;
    abandoned_count = 0;
    error_count     = 0;
    dropped_count   = 0;
    intent_count    = 0;
    timed_count     = 0;
    overlap_count   = 0;
    worst_over      = -1;
    worst_heads     = 0;
    worst_label     = "none";
    wait (!rst_n);
    wait (rst_n);
    repeat (2) @(negedge clk);

    directed_basic();
    if (RMAX >= HEAD_LEVELS + 2) directed_nine_parts();
    if (FULL) directed_full();
    else directed_small_timed();

    // search time of decoded jobs against the heads below their bound
    for (int index = 0; index < TIMED_RANDOM; index++) begin
      job_t job;
      int   ranks[$];
      int   high;
      job  = new_job($sformatf("timed %0d", index), NMAX, RMAX, random_lim(), CAUSE_NONE);
      high = (NMAX < BANK) ? NMAX : BANK;
      random_set($urandom_range(FULL ? 60 : 40), high, ranks);
      plant(job, ranks);
      run_timed(job);
    end

    ready_percent = 70;
    random_traffic(RANDOM_JOBS);

    for (int index = 0; index < 8; index++) begin
      interrupt("flush", index % 3, $urandom_range(FULL ? 600 : 200), index % 3 == 2);
      interrupt("reset", index % 3, $urandom_range(FULL ? 600 : 200), index % 3 == 2);
    end
    interrupt("flush", 1, 0, 1'b0);
    interrupt("reset", 1, 0, 1'b0);

    ready_percent = 50;
    gap_max = 3;
    random_traffic(RANDOM_JOBS / 4);

    // nothing left to come out
    ready_percent = 100;
    repeat (FLUSH_QUIET) begin
      @(negedge clk);
      if (search_ctrl_valid) begin
        $display("ERROR %s cycle %0d: record after the last job", NAME, cycle);
        errors++;
        break;
      end
    end

    $display("%s: %0d jobs checked (%0d decoded, %0d abandoned, %0d error tokens), %0d dropped",
             NAME, jobs_checked, decoded_count, abandoned_count, error_count, dropped_count);
    $display("%s: %0d tokens taken while a record waited, %0d directed results built", NAME,
             overlap_count, intent_count);
    $display("%s: %0d timed jobs, worst %0d cycles over %0d heads (%s)", NAME, timed_count,
             worst_over, worst_heads, worst_label);
    done = 1'b1;
  end

endmodule
