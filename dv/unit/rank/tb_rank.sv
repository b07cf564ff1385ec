// =============================================================================
// tb_rank.sv : self-checking testbench of the ranking unit
// =============================================================================

module tb_rank;
  import hdo_pkg::*;

  localparam int NMAX = hdo_pkg::NMAX;
  localparam int POS_W = $clog2(NMAX);
  localparam int RANK_CYCLES_128 = 72;
  localparam int JOB_WAIT_MAX = 2000;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_JOBS = 300;

  typedef logic [NMAX-1:0][MAG_W-1:0] mag_bank_t;
  typedef logic [NMAX-1:0][POS_W-1:0] perm_bank_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  int     jobs_checked;
  int     ready_percent;
  int     seed;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = !clk;
      if (clk) cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: %0d cycles", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                       ctrl_all_flush;
  logic                                       ingest_rank_valid;
  logic                                       rank_ingest_ready;
  token_t                                     ingest_rank_token;
  logic   [CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag;
  logic   [CONTEXTS-1:0][NMAX-1:0][POS_W-1:0] rank_all_perm;
  logic   [CONTEXTS-1:0][NMAX-1:0][POS_W-1:0] rank_all_rank_of;
  logic                                       rank_gje_valid;
  logic                                       gje_rank_ready;
  token_t                                     rank_gje_token;

  hdo_rank #(
      .NMAX(NMAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_flush   (ctrl_all_flush),
      .ingest_rank_valid(ingest_rank_valid),
      .rank_ingest_ready(rank_ingest_ready),
      .ingest_rank_token(ingest_rank_token),
      .ingest_all_mag   (ingest_all_mag),
      .rank_all_perm    (rank_all_perm),
      .rank_all_rank_of (rank_all_rank_of),
      .rank_gje_valid   (rank_gje_valid),
      .gje_rank_ready   (gje_rank_ready),
      .rank_gje_token   (rank_gje_token)
  );

  // ---------------------------------------------------------------------------
  // Reference: insertion sort on (level descending, position ascending)
  // ---------------------------------------------------------------------------
  function automatic int coarse_level(input int magnitude, input int mag_bits);
    return magnitude >> (5 - mag_bits);
  endfunction

  function automatic perm_bank_t reference_perm(input mag_bank_t mag, input int n,
                                                input int mag_bits);
    perm_bank_t perm;
    int order[$];
    perm = '0;
    for (int position = 0; position < n; position++) begin
      int slot;
      slot = order.size();
      while (slot > 0 && coarse_level(
          int'(mag[order[slot-1]]), mag_bits
      ) < coarse_level(
          int'(mag[position]), mag_bits
      )) begin
        slot--;
      end
      order.insert(slot, position);
    end
    for (int rank = 0; rank < n; rank++) perm[rank] = POS_W'(order[rank]);
    return perm;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results and output monitor
  // ---------------------------------------------------------------------------
  typedef struct {
    token_t     token;
    perm_bank_t perm;
  } expect_t;

  expect_t    pending   [       $];
  logic       bank_known[CONTEXTS];
  perm_bank_t bank_perm [CONTEXTS];
  int         bank_n    [CONTEXTS];

  function automatic void check_bank(input int ctx);
    if (!bank_known[ctx]) return;
    for (int rank = 0; rank < bank_n[ctx]; rank++) begin
      if (rank_all_perm[ctx][rank] !== bank_perm[ctx][rank]) begin
        $display("ERROR cycle %0d ctx %0d rank %0d: perm %0d, expected %0d", cycle, ctx, rank,
                 rank_all_perm[ctx][rank], bank_perm[ctx][rank]);
        errors++;
        return;
      end
      if (rank_all_rank_of[ctx][bank_perm[ctx][rank]] !== POS_W'(rank)) begin
        $display("ERROR cycle %0d ctx %0d position %0d: rank_of %0d, expected %0d", cycle, ctx,
                 bank_perm[ctx][rank], rank_all_rank_of[ctx][bank_perm[ctx][rank]], rank);
        errors++;
        return;
      end
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && !ctrl_all_flush && rank_gje_valid && gje_rank_ready) begin
        if (pending.size() == 0) begin
          $display("ERROR cycle %0d: token with no job outstanding", cycle);
          errors++;
        end else begin
          expect_t expected;
          expected = pending.pop_front();
          if (rank_gje_token !== expected.token) begin
            $display("ERROR cycle %0d: token %h, expected %h", cycle, rank_gje_token,
                     expected.token);
            errors++;
          end
          if (expected.token.cause == CAUSE_NONE) begin
            bank_known[expected.token.ctx] = 1'b1;
            bank_perm[expected.token.ctx] = expected.perm;
            bank_n[expected.token.ctx] = int'(expected.token.desc.slot_param.n);
          end
          for (int ctx = 0; ctx < CONTEXTS; ctx++) check_bank(ctx);
          jobs_checked++;
        end
      end
    end
  end

  // Random backpressure on the reduction side
  always @(negedge clk) begin
    gje_rank_ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum int {
    SHAPE_UNIFORM,
    SHAPE_FEW_LEVELS,
    SHAPE_EQUAL,
    SHAPE_ZERO,
    SHAPE_SPARSE_ZERO,
    SHAPE_HIGH
  } shape_e;

  function automatic mag_bank_t make_magnitudes(input int n, input shape_e shape);
    mag_bank_t mag;
    logic [MAG_W-1:0] level_value;
    level_value = MAG_W'($urandom_range(31));
    for (int position = 0; position < NMAX; position++) begin
      // positions at and above n carry junk that must be ignored
      if (position >= n) begin
        mag[position] = MAG_W'($urandom);
        continue;
      end
      unique case (shape)
        SHAPE_UNIFORM: mag[position] = MAG_W'($urandom_range(31));
        SHAPE_FEW_LEVELS: mag[position] = MAG_W'(4 * $urandom_range(3) + 7);
        SHAPE_EQUAL: mag[position] = level_value;
        SHAPE_ZERO: mag[position] = '0;
        SHAPE_SPARSE_ZERO:
        mag[position] = ($urandom_range(3) == 0) ? MAG_W'($urandom_range(31)) : '0;
        default: mag[position] = MAG_W'(31 - $urandom_range(3));
      endcase
    end
    return mag;
  endfunction

  function automatic token_t random_token();
    logic [$bits(token_t)-1:0] bits;
    for (int bit_index = 0; bit_index < $bits(token_t); bit_index++) begin
      bits[bit_index] = 1'($urandom_range(1));
    end
    return bits;
  endfunction

  function automatic token_t make_token(input logic ctx, input logic [N_W-1:0] n,
                                        input logic [MAG_BITS_W-1:0] mag_bits, input cause_e cause);
    token_t token;
    token                   = random_token();
    token.ctx               = ctx;
    token.desc.slot_param.n = n;
    token.desc.mag_bits     = mag_bits;
    token.cause             = cause;
    return token;
  endfunction

  // Scribble on the other context while a job ranks to catch a wrong bank read
  logic scribble = 1'b0;
  logic scribble_ctx = 1'b0;

  always @(negedge clk) begin
    if (scribble) begin
      ingest_all_mag[!scribble_ctx] <= make_magnitudes(0, SHAPE_UNIFORM);
    end
  end

  task automatic send_token(input token_t token);
    int waited;
    waited = 0;
    @(negedge clk);
    ingest_rank_valid = 1'b1;
    ingest_rank_token = token;
    while (!rank_ingest_ready) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_WAIT_MAX) begin
        $display("ERROR cycle %0d: ranking never ready", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
    @(negedge clk);
    ingest_rank_valid = 1'b0;
    ingest_rank_token = random_token();
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (pending.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_WAIT_MAX) begin
        $display("ERROR cycle %0d: job never completed", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
  endtask

  task automatic run_job(input int ctx, input int n, input int mag_bits, input mag_bank_t mag,
                         input cause_e cause, input logic wait_done);
    token_t  token;
    expect_t expected;
    token = make_token(ctx[0], N_W'(n), MAG_BITS_W'(mag_bits), cause);
    @(negedge clk);
    ingest_all_mag[ctx] = mag;
    expected.token = token;
    expected.perm = reference_perm(mag, n, mag_bits);
    pending.push_back(expected);
    scribble_ctx = ctx[0];
    scribble = wait_done;
    send_token(token);
    if (wait_done) begin
      wait_idle();
      scribble = 1'b0;
    end
  endtask

  task automatic random_job(input int ctx);
    int    n;
    int    mag_bits;
    shape_e shape;
    n        = $urandom_range(NMAX, 1);
    mag_bits = $urandom_range(5, 3);
    shape    = shape_e'($urandom_range(SHAPE_HIGH));
    run_job(ctx, n, mag_bits, make_magnitudes(n, shape), CAUSE_NONE, 1'b1);
  endtask

  // Cycles from token accept to valid at the output, with the output ready
  task automatic measure_rank(input int n, output int cycles);
    token_t token;
    expect_t expected;
    mag_bank_t mag;
    ready_percent = 100;
    mag = make_magnitudes(n, SHAPE_UNIFORM);
    token = make_token(1'b0, N_W'(n), MAG_BITS_W'(5), CAUSE_NONE);
    @(negedge clk);
    ingest_all_mag[0] = mag;
    expected.token = token;
    expected.perm = reference_perm(mag, n, 5);
    pending.push_back(expected);
    send_token(token);
    cycles = 1;
    while (!rank_gje_valid) begin
      @(negedge clk);
      cycles++;
    end
    wait_idle();
  endtask

  // Flush after a delay. The flushed job must never appear.
  task automatic flush_job(input int ctx, input int n, input int delay);
    token_t token;
    expect_t expected;
    mag_bank_t mag;
    mag   = make_magnitudes(n, SHAPE_UNIFORM);
    token = make_token(ctx[0], N_W'(n), MAG_BITS_W'(5), CAUSE_NONE);
    @(negedge clk);
    ingest_all_mag[ctx] = mag;
    expected.token = token;
    expected.perm = reference_perm(mag, n, 5);
    pending.push_back(expected);
    send_token(token);
    repeat (delay) @(negedge clk);
    ctrl_all_flush = 1'b1;
    @(negedge clk);
    ctrl_all_flush = 1'b0;
    if (pending.size() != 0) begin
      bank_known[ctx] = 1'b0;
      pending.delete();
    end
    repeat (3 * n + 20) begin
      @(negedge clk);
      if (rank_gje_valid) begin
        $display("ERROR cycle %0d: output after flush", cycle);
        errors++;
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int        cycles_128;
    mag_bank_t mag;

    rst_n             = 1'b0;
    errors            = 0;
    jobs_checked      = 0;
    ready_percent     = 100;
    seed              = 1;
    ctrl_all_flush    = 1'b0;
    ingest_rank_valid = 1'b0;
    ingest_rank_token = '0;
    ingest_all_mag    = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int ctx = 0; ctx < CONTEXTS; ctx++) bank_known[ctx] = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // cycle count at full length
    measure_rank(NMAX, cycles_128);
    $display("rank of %0d symbols: %0d cycles", NMAX, cycles_128);
    if (NMAX == 128 && cycles_128 > RANK_CYCLES_128) begin
      $display("ERROR rank of 128 symbols took %0d cycles, budget %0d", cycles_128,
               RANK_CYCLES_128);
      errors++;
    end

    ready_percent = 60;

    // equal and zero magnitudes
    run_job(0, NMAX, 5, make_magnitudes(NMAX, SHAPE_EQUAL), CAUSE_NONE, 1'b1);
    run_job(1, 24, 5, make_magnitudes(24, SHAPE_ZERO), CAUSE_NONE, 1'b1);
    run_job(0, NMAX, 4, make_magnitudes(NMAX, SHAPE_SPARSE_ZERO), CAUSE_NONE, 1'b1);
    run_job(1, NMAX, 3, make_magnitudes(NMAX, SHAPE_HIGH), CAUSE_NONE, 1'b1);

    // one frame at each magnitude width
    mag = make_magnitudes(NMAX, SHAPE_UNIFORM);
    for (int mag_bits = 3; mag_bits <= 5; mag_bits++) begin
      run_job(mag_bits % 2, NMAX, mag_bits, mag, CAUSE_NONE, 1'b1);
    end

    // code lengths of the supported codes and the ends of the range
    run_job(0, 1, 5, make_magnitudes(1, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);
    run_job(1, 7, 5, make_magnitudes(7, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);
    run_job(0, 15, 4, make_magnitudes(15, SHAPE_FEW_LEVELS), CAUSE_NONE, 1'b1);
    run_job(1, 24, 3, make_magnitudes(24, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);
    run_job(0, 48, 5, make_magnitudes(48, SHAPE_FEW_LEVELS), CAUSE_NONE, 1'b1);
    run_job(1, NMAX - 1, 5, make_magnitudes(NMAX - 1, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);
    run_job(0, NMAX, 5, make_magnitudes(NMAX, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);

    // errored tokens pass through and leave both banks alone
    run_job(1, 24, 5, make_magnitudes(24, SHAPE_UNIFORM), CAUSE_LENGTH, 1'b1);
    run_job(0, 0, 5, make_magnitudes(0, SHAPE_UNIFORM), CAUSE_CONFIG, 1'b1);
    run_job(1, NMAX, 4, make_magnitudes(NMAX, SHAPE_UNIFORM), CAUSE_ABORTED, 1'b1);

    // back to back in both contexts, next token offered at once
    for (int job = 0; job < 8; job++) begin
      int n;
      n = (job % 2 == 0) ? NMAX : 24;
      run_job(job % 2, n, 3 + job % 3, make_magnitudes(n, SHAPE_UNIFORM), CAUSE_NONE, 1'b0);
      if (job % 3 == 2) begin
        run_job((job + 1) % 2, 7, 5, make_magnitudes(7, SHAPE_UNIFORM), CAUSE_CONFIG, 1'b0);
      end
    end
    wait_idle();
    scribble = 1'b0;

    // flush in every phase, including the held output
    ready_percent = 0;
    for (int delay = 0; delay < 80; delay++) begin
      flush_job(delay % 2, NMAX, delay);
      ready_percent = 60;
      random_job(delay % 2);
      ready_percent = 0;
    end
    ready_percent = 60;
    flush_job(0, 7, 1);
    run_job(0, 7, 5, make_magnitudes(7, SHAPE_UNIFORM), CAUSE_NONE, 1'b1);

    // random jobs with random backpressure
    for (int job = 0; job < RANDOM_JOBS; job++) begin
      ready_percent = $urandom_range(100, 10);
      random_job($urandom_range(1));
    end

    repeat (10) @(negedge clk);
    if (pending.size() != 0) begin
      $display("ERROR %0d jobs never completed", pending.size());
      errors++;
    end
    $display("jobs checked: %0d, errors: %0d", jobs_checked, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
