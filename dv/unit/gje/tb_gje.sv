// =============================================================================
// tb_gje.sv : self-checking testbench of the reduction unit
// =============================================================================

module tb_gje;
  import hdo_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int POS_W = $clog2(NMAX);
  localparam int ROW_W = $clog2(KMAX);

  // Accept to valid is the columns processed plus this many cycles
  localparam int REDUCE_LATENCY = 6;
  localparam int SKIP_LATENCY = 1;

  localparam int RANDOM_JOBS = 400;
  localparam int JOB_TIMEOUT = 4 * NMAX + 200;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  localparam int BCH_N = 15;
  localparam int BCH_K = 7;
  localparam int BCH_INDEPENDENT = 3240;

  localparam int FLUSH_NONE = 0;
  localparam int FLUSH_LOADED = 1;
  localparam int FLUSH_RUN = 2;
  localparam int FLUSH_OUT = 3;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  logic                                        ctrl_all_flush;
  logic                                        ctrl_gje_load_start;
  logic                                        ctrl_gje_load_valid;
  logic   [   ROW_W-1:0]                       ctrl_gje_load_row;
  logic   [    NMAX-1:0]                       ctrl_gje_load_data;
  logic                                        ctrl_gje_load_done;
  cause_e                                      ctrl_gje_load_cause;
  logic                                        rank_gje_valid;
  logic                                        gje_rank_ready;
  token_t                                      rank_gje_token;
  logic   [CONTEXTS-1:0][ NMAX-1:0][POS_W-1:0] rank_all_perm;
  logic                                        gje_reenc_valid;
  logic                                        reenc_gje_ready;
  token_t                                      gje_reenc_token;
  logic   [    KMAX-1:0][ NMAX-1:0]            gje_reenc_array;
  logic   [    KMAX-1:0][ROW_W-1:0]            gje_reenc_pivot_row;
  logic   [    KMAX-1:0][POS_W-1:0]            gje_reenc_pivot_col;

  hdo_gje #(
      .NMAX(NMAX),
      .KMAX(KMAX)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_flush     (ctrl_all_flush),
      .ctrl_gje_load_start(ctrl_gje_load_start),
      .ctrl_gje_load_valid(ctrl_gje_load_valid),
      .ctrl_gje_load_row  (ctrl_gje_load_row),
      .ctrl_gje_load_data (ctrl_gje_load_data),
      .ctrl_gje_load_done (ctrl_gje_load_done),
      .ctrl_gje_load_cause(ctrl_gje_load_cause),
      .rank_gje_valid     (rank_gje_valid),
      .gje_rank_ready     (gje_rank_ready),
      .rank_gje_token     (rank_gje_token),
      .rank_all_perm      (rank_all_perm),
      .gje_reenc_valid    (gje_reenc_valid),
      .reenc_gje_ready    (reenc_gje_ready),
      .gje_reenc_token    (gje_reenc_token),
      .gje_reenc_array    (gje_reenc_array),
      .gje_reenc_pivot_row(gje_reenc_pivot_row),
      .gje_reenc_pivot_col(gje_reenc_pivot_col)
  );

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // A local xorshift keeps both simulators on the same draws
  longint unsigned rng_state;

  function automatic longint unsigned xorshift(input longint unsigned state);
    longint unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    return next ^ (next << 17);
  endfunction

  function automatic int unsigned draw();
    rng_state = xorshift(rng_state);
    return rng_state[31:0];
  endfunction

  function automatic int below(input int limit);
    return int'(draw() % 32'(limit));
  endfunction

  function automatic logic [NMAX-1:0] draw_row();
    logic [NMAX-1:0] row;
    for (int word = 0; word < (NMAX + 31) / 32; word++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < NMAX) begin
          row[word*32+bit_index] = draw() % 2 == 1;
        end
      end
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Current job
  // ---------------------------------------------------------------------------
  logic   [NMAX-1:0] job_gen          [KMAX];
  int                job_perm         [NMAX];
  int                job_n;
  int                job_k;
  logic              job_ctx;
  cause_e            job_token_cause;
  cause_e            job_load_cause;
  bit                job_config_error;
  bit                job_early_token;
  int                job_flush;
  int                job_flush_delay;

  function automatic logic [NMAX-1:0] width_mask(input int n);
    logic [NMAX-1:0] mask;
    for (int column = 0; column < NMAX; column++) begin
      mask[column] = column < n;
    end
    return mask;
  endfunction

  function automatic void clear_job(input int n, input int k);
    job_n            = n;
    job_k            = k;
    job_token_cause  = CAUSE_NONE;
    job_load_cause   = CAUSE_NONE;
    job_config_error = 1'b0;
    job_early_token  = 1'b0;
    job_flush        = FLUSH_NONE;
    job_flush_delay  = 0;
    for (int row = 0; row < KMAX; row++) begin
      job_gen[row] = '0;
    end
    for (int rank = 0; rank < NMAX; rank++) begin
      job_perm[rank] = rank;
    end
  endfunction

  // Systematic on columns 0 to k-1 with random parity
  function automatic void random_systematic();
    for (int row = 0; row < job_k; row++) begin
      job_gen[row] = draw_row() & width_mask(job_n);
      for (int column = 0; column < job_k; column++) begin
        job_gen[row][column] = column == row;
      end
    end
  endfunction

  function automatic void random_dense();
    for (int row = 0; row < job_k; row++) begin
      job_gen[row] = draw_row() & width_mask(job_n);
    end
  endfunction

  // Ranks 0 to n-1 shuffled, the rest of the bank filled with the unused positions
  function automatic void random_perm();
    logic [POS_W-1:0] swap;
    int               held;
    for (int rank = 0; rank < NMAX; rank++) begin
      job_perm[rank] = rank;
    end
    for (int rank = job_n - 1; rank > 0; rank--) begin
      swap           = POS_W'(below(rank + 1));
      held           = job_perm[rank];
      job_perm[rank] = job_perm[swap];
      job_perm[swap] = held;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference reduction
  // ---------------------------------------------------------------------------
  logic [NMAX-1:0] ref_rows      [KMAX];
  int              ref_pivot_row [KMAX];
  int              ref_pivot_col [KMAX];
  int              ref_pivots;
  int              ref_columns;
  bit              ref_shortfall;

  function automatic void reference_reduce();
    bit [KMAX-1:0] used;
    int            column;
    int            pivot;
    used        = '0;
    ref_pivots  = 0;
    ref_columns = 0;
    for (int row = 0; row < KMAX; row++) begin
      ref_rows[row] = row < job_k ? job_gen[row] : '0;
    end
    for (int rank = 0; rank < job_n && ref_pivots < job_k; rank++) begin
      column = job_perm[rank];
      ref_columns++;
      pivot = -1;
      for (int row = 0; row < KMAX; row++) begin
        if (pivot < 0 && !used[row] && ref_rows[row][column]) begin
          pivot = row;
        end
      end
      if (pivot >= 0) begin
        used[pivot]               = 1'b1;
        ref_pivot_row[ref_pivots] = pivot;
        ref_pivot_col[ref_pivots] = column;
        ref_pivots++;
        for (int row = 0; row < KMAX; row++) begin
          if (row != pivot && ref_rows[row][column]) begin
            ref_rows[row] = ref_rows[row] ^ ref_rows[pivot];
          end
        end
      end
    end
    ref_shortfall = ref_pivots < job_k;
  endfunction

  function automatic cause_e merged_cause(input cause_e first, input cause_e second);
    if (first == CAUSE_NONE) begin
      return second;
    end
    if (second == CAUSE_NONE) begin
      return first;
    end
    return first < second ? first : second;
  endfunction

  // ---------------------------------------------------------------------------
  // Output side
  // ---------------------------------------------------------------------------
  int     ready_percent;
  bit     ready_hold_low;
  bit     expect_output;
  bit     expect_reduced;
  bit     expect_array_loaded;
  token_t expect_token;
  int     job_serial;
  int     accept_serial;
  int     valid_serial;
  int     done_serial;
  longint accept_cycle;
  longint first_valid_cycle;
  bit     accepted;
  bit     seen_valid;
  bit     out_done;
  int     out_latency;
  int     dut_pivot_col       [KMAX];
  cause_e dut_cause;
  int     jobs_checked;
  int     jobs_reduced;
  int     jobs_shortfall;
  int     jobs_flushed;

  assign accepted   = accept_serial == job_serial;
  assign seen_valid = valid_serial == job_serial;
  assign out_done   = done_serial == job_serial;

  // Backpressure draws from its own generator, so job data do not depend on
  // the order in which the simulator runs the two processes
  longint unsigned ready_state;

  always @(negedge clk) begin
    ready_state     <= xorshift(ready_state);
    reenc_gje_ready <= !ready_hold_low && int'(ready_state[31:0] % 100) < ready_percent;
  end

  // Token source, which drops valid the cycle after a handshake
  bit     token_offer;
  token_t token_offered;

  always @(negedge clk) begin
    rank_gje_valid <= token_offer && !accepted;
    rank_gje_token <= token_offer && !accepted ? token_offered : '0;
  end

  always @(posedge clk) begin
    if (rst_n && rank_gje_valid && gje_rank_ready) begin
      accept_serial <= job_serial;
      accept_cycle  <= cycle;
    end
    if (rst_n && gje_reenc_valid && !seen_valid) begin
      valid_serial      <= job_serial;
      first_valid_cycle <= cycle;
    end
    if (rst_n && gje_reenc_valid && reenc_gje_ready) begin
      check_output();
      done_serial <= job_serial;
    end
  end

  task automatic check_output();
    int latency;
    if (!expect_output || out_done) begin
      fail("output token without a job");
      return;
    end
    latency = int'((seen_valid ? first_valid_cycle : cycle) - accept_cycle);
    out_latency = latency;
    if (gje_reenc_token != expect_token) begin
      fail($sformatf("token cause %0d expected %0d", gje_reenc_token.cause, expect_token.cause));
    end
    if (expect_reduced) begin
      if (latency != ref_columns + REDUCE_LATENCY) begin
        fail($sformatf("latency %0d for %0d columns", latency, ref_columns));
      end
      for (int row = 0; row < KMAX; row++) begin
        if (gje_reenc_array[row] != ref_rows[row]) begin
          fail($sformatf("row %0d differs from the reference", row));
        end
      end
      for (int entry = 0; entry < ref_pivots; entry++) begin
        if (int'(gje_reenc_pivot_row[entry]) != ref_pivot_row[entry] ||
            int'(gje_reenc_pivot_col[entry]) != ref_pivot_col[entry]) begin
          fail($sformatf(
               "pivot %0d is (%0d, %0d), expected (%0d, %0d)",
               entry,
               gje_reenc_pivot_row[entry],
               gje_reenc_pivot_col[entry],
               ref_pivot_row[entry],
               ref_pivot_col[entry]
               ));
        end
      end
    end else begin
      if (latency != SKIP_LATENCY) begin
        fail($sformatf("latency %0d for a skipped token", latency));
      end
      if (expect_array_loaded) begin
        for (int row = 0; row < KMAX; row++) begin
          if (gje_reenc_array[row] != (row < job_k ? job_gen[row] : '0)) begin
            fail($sformatf("skipped job changed row %0d", row));
          end
        end
      end
    end
    for (int entry = 0; entry < KMAX; entry++) begin
      dut_pivot_col[entry] = int'(gje_reenc_pivot_col[entry]);
    end
    dut_cause = gje_reenc_token.cause;
  endtask

  // ---------------------------------------------------------------------------
  // Load-before-accept check
  // ---------------------------------------------------------------------------
  bit load_seen;

  always @(posedge clk) begin
    if (rst_n && gje_rank_ready && !load_seen) begin
      fail("token ready before the load finished");
    end
  end

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    ctrl_all_flush      = 1'b0;
    ctrl_gje_load_start = 1'b0;
    ctrl_gje_load_valid = 1'b0;
    ctrl_gje_load_row   = '0;
    ctrl_gje_load_data  = '0;
    ctrl_gje_load_done  = 1'b0;
    ctrl_gje_load_cause = CAUSE_NONE;
    token_offer         = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic token_t make_token();
    token_t token;
    token                         = '0;
    token.ctx                     = job_ctx;
    token.desc.slot_param.n       = N_W'(job_n);
    token.desc.slot_param.k       = K_W'(job_k);
    token.desc.slot_param.d       = D_W'(draw());
    token.desc.job_word.tag       = TAG_W'(draw());
    token.desc.job_word.budget_m1 = PAT_W'(draw());
    token.desc.mag_bits           = MAG_BITS_W'(3 + below(3));
    token.sat_count               = SAT_W'(draw());
    token.mag_sum                 = METRIC_W'(draw());
    token.cause                   = job_token_cause;
    return token;
  endfunction

  task automatic drive_load();
    if (!job_config_error) begin
      ctrl_gje_load_start = 1'b1;
      @(negedge clk);
      ctrl_gje_load_start = 1'b0;
      for (int row = 0; row < job_k; row++) begin
        if (below(4) == 0) begin
          wait_cycles(1 + below(3));
        end
        ctrl_gje_load_valid = 1'b1;
        ctrl_gje_load_row   = ROW_W'(row);
        ctrl_gje_load_data  = job_gen[row];
        @(negedge clk);
        ctrl_gje_load_valid = 1'b0;
      end
    end
    ctrl_gje_load_done  = 1'b1;
    ctrl_gje_load_cause = job_load_cause;
    @(negedge clk);
    ctrl_gje_load_done  = 1'b0;
    ctrl_gje_load_cause = CAUSE_NONE;
    load_seen           = 1'b1;
  endtask

  // Upstream drops its token one cycle after the flush, as a flushed unit does
  task automatic flush_now();
    ctrl_all_flush = 1'b1;
    expect_output  = 1'b0;
    @(negedge clk);
    ctrl_all_flush = 1'b0;
    load_seen      = 1'b0;
    token_offer    = 1'b0;
    jobs_flushed++;
  endtask

  // Runs one job from load to output and checks it against the reference
  task automatic run_job();
    token_t token;
    cause_e cause;
    int     waited;

    for (int rank = 0; rank < NMAX; rank++) begin
      rank_all_perm[job_ctx][rank] = POS_W'(job_perm[rank]);
    end
    reference_reduce();
    token               = make_token();
    cause               = merged_cause(job_token_cause, job_load_cause);
    expect_token        = token;
    expect_token.cause  = cause;
    expect_reduced      = cause == CAUSE_NONE;
    expect_array_loaded = !job_config_error;
    if (expect_reduced && ref_shortfall) begin
      expect_token.cause = CAUSE_RANK;
    end
    job_serial++;
    ready_hold_low = job_flush == FLUSH_OUT;
    @(negedge clk);

    token_offered = token;
    expect_output = 1'b1;
    if (job_early_token) begin
      token_offer = 1'b1;
    end
    drive_load();

    if (job_flush == FLUSH_LOADED) begin
      wait_cycles(job_flush_delay);
      flush_now();
      wait_cycles(4);
      return;
    end

    if (!job_early_token) begin
      wait_cycles(below(3));
      token_offer = 1'b1;
    end
    waited = 0;
    while (!accepted && waited < JOB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    token_offer = 1'b0;
    if (!accepted) begin
      fail("token never accepted");
      return;
    end

    if (job_flush == FLUSH_RUN) begin
      wait_cycles(job_flush_delay);
      flush_now();
      wait_cycles(ref_columns + REDUCE_LATENCY + 4);
      return;
    end

    if (job_flush == FLUSH_OUT) begin
      waited = 0;
      while (!gje_reenc_valid && waited < JOB_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      wait_cycles(job_flush_delay);
      flush_now();
      ready_hold_low = 1'b0;
      wait_cycles(4);
      return;
    end

    waited = 0;
    while (!out_done && waited < JOB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!out_done) begin
      fail("no output token");
      return;
    end
    jobs_checked++;
    if (expect_reduced) begin
      jobs_reduced++;
      jobs_shortfall += int'(ref_shortfall);
    end
    load_seen = 1'b0;
    wait_cycles(below(3));
  endtask

  // ---------------------------------------------------------------------------
  // Directed codes
  // ---------------------------------------------------------------------------
  // Hamming (7,4) generator from Gortan, "Otimização de algoritmos de
  // decodificação de códigos de bloco por conjuntos de informação visando sua
  // implementação em hardware", UTFPR 2011, section 2.2.2. Its columns are
  // numbered from 1, so bit j holds column j+1.
  function automatic void hamming_generator();
    clear_job(7, 4);
    job_gen[0] = NMAX'(7'b0110001);
    job_gen[1] = NMAX'(7'b1100010);
    job_gen[2] = NMAX'(7'b1110100);
    job_gen[3] = NMAX'(7'b1011000);
  endfunction

  // BCH (15,7,5) from g(x) = x^8 + x^7 + x^6 + x^4 + 1, reflected so that it
  // is systematic on columns 0 to 6
  function automatic void bch_generator();
    logic [BCH_N-1:0] word;
    logic [BCH_N-1:0] reflected;
    clear_job(BCH_N, BCH_K);
    for (int row = 0; row < BCH_K; row++) begin
      word = BCH_N'(1) << (8 + row);
      for (int degree = BCH_N - 1; degree >= 8; degree--) begin
        if (word[degree]) begin
          word = word ^ (BCH_N'(9'b111010001) << (degree - 8));
        end
      end
      word = word | (BCH_N'(1) << (8 + row));
      for (int column = 0; column < BCH_N; column++) begin
        reflected[column] = word[BCH_N-1-column];
      end
      job_gen[BCH_K-1-row] = NMAX'(reflected);
    end
  endfunction

  task automatic test_hamming();
    int order_dependent  [7] = '{0, 1, 4, 6, 2, 3, 5};
    int order_independent[7] = '{3, 4, 5, 6, 0, 1, 2};

    hamming_generator();
    for (int rank = 0; rank < 7; rank++) begin
      job_perm[rank] = order_dependent[rank];
    end
    run_job();
    if (!(dut_pivot_col[0] == 0 && dut_pivot_col[1] == 1 && dut_pivot_col[2] == 4 &&
          dut_pivot_col[3] == 2)) begin
      fail("Hamming columns 1, 2, 5, 7 not found dependent");
    end

    hamming_generator();
    for (int rank = 0; rank < 7; rank++) begin
      job_perm[rank] = order_independent[rank];
    end
    run_job();
    if (!(dut_pivot_col[0] == 3 && dut_pivot_col[1] == 4 && dut_pivot_col[2] == 5 &&
          dut_pivot_col[3] == 6 && out_latency == 4 + REDUCE_LATENCY)) begin
      fail("Hamming columns 4, 5, 6, 7 not found independent");
    end
    $display("Hamming (7,4) directed cases done");
  endtask

  task automatic test_bch_subsets();
    int subset[BCH_K];
    int count_dut;
    int count_ref;
    int subsets;
    int position;
    int rank;
    bit independent;
    bit member[BCH_N];

    count_dut = 0;
    count_ref = 0;
    subsets   = 0;
    for (int index = 0; index < BCH_K; index++) begin
      subset[index] = index;
    end
    forever begin
      bch_generator();
      job_ctx = subsets[0];
      for (int column = 0; column < BCH_N; column++) begin
        member[column] = 1'b0;
      end
      for (int index = 0; index < BCH_K; index++) begin
        job_perm[index] = subset[index];
        member[subset[index]] = 1'b1;
      end
      rank = BCH_K;
      for (int column = 0; column < BCH_N; column++) begin
        if (!member[column]) begin
          job_perm[rank] = column;
          rank++;
        end
      end
      run_job();
      subsets++;
      independent = 1'b1;
      for (int index = 0; index < BCH_K; index++) begin
        if (dut_pivot_col[index] != subset[index]) begin
          independent = 1'b0;
        end
      end
      count_dut += int'(independent && dut_cause == CAUSE_NONE);
      count_ref += int'(ref_columns == BCH_K && !ref_shortfall);

      // Next subset in lexicographic order
      position = BCH_K - 1;
      while (position >= 0 && subset[position] == BCH_N - BCH_K + position) begin
        position--;
      end
      if (position < 0) begin
        break;
      end
      subset[position]++;
      for (int index = position + 1; index < BCH_K; index++) begin
        subset[index] = subset[index-1] + 1;
      end
    end
    $display("BCH (15,7,5): %0d subsets, %0d independent (reference %0d)", subsets, count_dut,
             count_ref);
    if (subsets != 6435 || count_dut != BCH_INDEPENDENT || count_ref != BCH_INDEPENDENT) begin
      fail("BCH (15,7,5) independent subset count");
    end
  endtask

  // Parity columns that depend on the first three basis columns only
  task automatic test_dependent_run(input int n, input int k, input int run);
    int rank;
    clear_job(n, k);
    random_systematic();
    for (int column = k; column < k + run; column++) begin
      for (int row = 0; row < k; row++) begin
        job_gen[row][column] = row < 3 ? (row == column % 3 || draw() % 2 == 1) : 1'b0;
      end
    end
    random_perm();
    job_perm[0] = 0;
    job_perm[1] = 1;
    job_perm[2] = 2;
    for (int index = 0; index < run; index++) begin
      job_perm[3+index] = k + index;
    end
    rank = 3 + run;
    for (int column = 3; column < n; column++) begin
      if (column < k || column >= k + run) begin
        job_perm[rank] = column;
        rank++;
      end
    end
    run_job();
    if (!(dut_pivot_col[0] == 0 && dut_pivot_col[1] == 1 && dut_pivot_col[2] == 2 &&
          dut_pivot_col[3] == job_perm[3+run])) begin
      fail($sformatf("run of %0d dependent columns not deferred", run));
    end
  endtask

  task automatic test_shortfall(input int n, input int k);
    clear_job(n, k);
    random_systematic();
    job_gen[k-1] = job_gen[0] ^ job_gen[1];
    random_perm();
    run_job();
    if (!ref_shortfall || dut_cause != CAUSE_RANK) begin
      fail("rank shortfall not reported");
    end
  endtask

  task automatic test_causes();
    cause_e causes[5] = '{CAUSE_NONE, CAUSE_LENGTH, CAUSE_CONFIG, CAUSE_CODE_MEM, CAUSE_ABORTED};
    for (int token_index = 0; token_index < 5; token_index++) begin
      for (int load_index = 0; load_index < 5; load_index++) begin
        clear_job(24 + below(40), 12);
        random_systematic();
        random_perm();
        job_ctx          = below(2) == 1;
        job_token_cause  = causes[token_index];
        job_load_cause   = causes[load_index] == CAUSE_CONFIG ? CAUSE_NONE : causes[load_index];
        job_config_error = causes[token_index] == CAUSE_CONFIG;
        job_early_token  = below(2) == 1;
        run_job();
      end
    end
    $display("load-cause merge cases done");
  endtask

  task automatic test_flush();
    for (int mode = FLUSH_LOADED; mode <= FLUSH_OUT; mode++) begin
      for (int trial = 0; trial < 6; trial++) begin
        clear_job(32 + below(NMAX - 31), 1 + below(KMAX));
        if (job_k > job_n) begin
          job_k = job_n;
        end
        random_systematic();
        random_perm();
        job_ctx         = below(2) == 1;
        job_flush       = mode;
        job_flush_delay = mode == FLUSH_RUN ? below(job_k + 4) : below(3);
        run_job();

        // Next job runs normally
        clear_job(job_n, job_k);
        random_systematic();
        random_perm();
        run_job();
      end
    end
    $display("flush cases done");
  endtask

  task automatic test_random(input int jobs);
    for (int job = 0; job < jobs; job++) begin
      job_k = 1 + below(KMAX);
      job_n = job_k + below(NMAX - job_k + 1);
      clear_job(job_n, job_k);
      if (below(4) == 0) begin
        random_dense();
      end else begin
        random_systematic();
      end
      random_perm();
      job_ctx         = job[0];
      job_early_token = below(3) == 0;
      ready_percent   = 20 + below(81);
      run_job();
    end
    $display("%0d random jobs done", jobs);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    seed = 64'h5eed_0000_0000_0001;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    rng_state      = seed == 0 ? 64'h1 : seed;

    cycle          = 0;
    errors         = 0;
    jobs_checked   = 0;
    jobs_reduced   = 0;
    jobs_shortfall = 0;
    jobs_flushed   = 0;
    ready_percent  = 100;
    ready_hold_low = 1'b0;
    expect_output  = 1'b0;
    load_seen      = 1'b0;
    job_ctx        = 1'b0;
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      for (int rank = 0; rank < NMAX; rank++) begin
        rank_all_perm[context_index][rank] = POS_W'(NMAX - 1 - rank);
      end
    end
    idle_inputs();
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    test_hamming();
    ready_percent = 60;
    test_bch_subsets();
    test_dependent_run(40, 16, 6);
    test_dependent_run(NMAX, KMAX, 20);
    test_shortfall(20, 8);
    test_shortfall(NMAX, KMAX);
    test_causes();
    test_flush();
    test_random(RANDOM_JOBS);

    wait_cycles(10);
    $display("%0d jobs checked, %0d reduced, %0d rank shortfalls, %0d flushed", jobs_checked,
             jobs_reduced, jobs_shortfall, jobs_flushed);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_gje failed");
    end
  end

endmodule
