// =============================================================================
// tb_grand_rank.sv : self-checking testbench of the ORBGRAND ranking unit
// =============================================================================

module tb_grand_rank;
  import hdo_pkg::*;
  import hdo_grand_pkg::*;

  localparam int NMAX = hdo_grand_pkg::GRAND_NMAX;
  localparam int ROWS_MAX = frame_rows(NMAX);
  localparam longint WATCHDOG_CYCLES = 500_000;
  localparam int JOB_WAIT_MAX = 2000;
  localparam int RANDOM_JOBS = 400;

  // Cycles from token accept to the last placement row at n = 256, with the
  // memory port and gather ready
  localparam int PLACE_CYCLES_256 = 36;

  typedef logic [NMAX-1:0][MAG_W-1:0] mag_bank_t;
  typedef int rank_list_t[NMAX];

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  logic   rst_n_ram;
  longint cycle;
  int     errors;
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

  // RAM reset as the synchronizer gives it: low from the second edge after
  // rst_n falls, and high again with rst_n
  logic [1:0] ram_reset_stages;

  always @(posedge clk) ram_reset_stages <= {ram_reset_stages[0], rst_n};

  assign rst_n_ram = rst_n || ram_reset_stages[1];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                    ctrl_all_flush;
  logic                                                    ingest_rank_hist_valid;
  logic                                                    ingest_rank_hist_first;
  logic         [ SYMS_PER_BEAT-1:0]                       ingest_rank_hist_used;
  logic         [ SYMS_PER_BEAT-1:0][MAG_W-1:0]            ingest_rank_hist_mag;
  logic                                                    ingest_rank_valid;
  logic                                                    rank_ingest_ready;
  grand_token_t                                            ingest_rank_token;
  logic         [GRAND_CONTEXTS-1:0][ NMAX-1:0][MAG_W-1:0] ingest_all_mag;
  logic                                                    rank_ctrl_mem_claim;
  logic                                                    ctrl_rank_mem_ready;
  logic                                                    rank_ctrl_read_valid;
  logic         [    COL_ADDR_W-1:0]                       rank_ctrl_read_addr;
  logic                                                    rank_gather_valid;
  logic                                                    gather_rank_ready;
  grand_token_t                                            rank_gather_token;
  logic                                                    rank_gather_rows;
  logic                                                    rank_gather_place_valid;
  grand_place_t                                            rank_gather_place;

  hdo_grand_rank #(
      .NMAX(NMAX)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_n_ram              (rst_n_ram),
      .ctrl_all_flush         (ctrl_all_flush),
      .ingest_rank_hist_valid (ingest_rank_hist_valid),
      .ingest_rank_hist_first (ingest_rank_hist_first),
      .ingest_rank_hist_used  (ingest_rank_hist_used),
      .ingest_rank_hist_mag   (ingest_rank_hist_mag),
      .ingest_rank_valid      (ingest_rank_valid),
      .rank_ingest_ready      (rank_ingest_ready),
      .ingest_rank_token      (ingest_rank_token),
      .ingest_all_mag         (ingest_all_mag),
      .rank_ctrl_mem_claim    (rank_ctrl_mem_claim),
      .ctrl_rank_mem_ready    (ctrl_rank_mem_ready),
      .rank_ctrl_read_valid   (rank_ctrl_read_valid),
      .rank_ctrl_read_addr    (rank_ctrl_read_addr),
      .rank_gather_valid      (rank_gather_valid),
      .gather_rank_ready      (gather_rank_ready),
      .rank_gather_token      (rank_gather_token),
      .rank_gather_rows       (rank_gather_rows),
      .rank_gather_place_valid(rank_gather_place_valid),
      .rank_gather_place      (rank_gather_place)
  );

  // ---------------------------------------------------------------------------
  // Reference: stable ascending sort by magnitude
  // ---------------------------------------------------------------------------
  // Zero-based rank of every position below n
  function automatic rank_list_t reference_ranks(input mag_bank_t mag, input int n);
    rank_list_t ranks;
    int order[$];
    for (int position = 0; position < n; position++) begin
      int slot;
      slot = order.size();
      while (slot > 0 && mag[order[slot-1]] > mag[position]) slot--;
      order.insert(slot, position);
    end
    for (int position = 0; position < NMAX; position++) ranks[position] = 0;
    for (int rank = 0; rank < n; rank++) ranks[order[rank]] = rank;
    return ranks;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory port and gather models
  // ---------------------------------------------------------------------------
  // Column accesses start only while the port is not claimed and hold the
  // port for a few cycles. Ready is low while one is in progress.
  int   apb_percent;
  int   apb_left;
  int   gather_percent;
  logic apb_busy;

  assign apb_busy = (apb_left != 0);
  assign ctrl_rank_mem_ready = !apb_busy;

  always @(negedge clk) begin
    if (!rst_n) begin
      apb_left <= 0;
    end else if (apb_left != 0) begin
      apb_left <= apb_left - 1;
    end else if (!rank_ctrl_mem_claim && $urandom_range(99) < apb_percent) begin
      apb_left <= $urandom_range(12, 1);
    end
    gather_rank_ready <= ($urandom_range(99) < gather_percent);
  end

  // ---------------------------------------------------------------------------
  // Expected jobs and output monitor
  // ---------------------------------------------------------------------------
  typedef struct {
    grand_token_t token;
    logic         rows;
    rank_list_t   ranks;
  } expect_t;

  expect_t pending          [       $];
  expect_t current;
  logic    current_valid;
  int      next_read_row;
  int      next_place_row;
  longint  read_cycle       [ROWS_MAX];
  longint  accept_cycle;
  longint  last_place_cycle;
  int      jobs_checked;
  int      rows_checked;

  function automatic int job_rows(input logic [NPOS_W-1:0] n);
    return (int'(n) + COLS_PER_ROW - 1) / COLS_PER_ROW;
  endfunction

  function automatic void forget_jobs();
    pending.delete();
    current_valid = 1'b0;
  endfunction

  function automatic void report(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  initial begin
    current_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n || ctrl_all_flush) continue;

      if (ingest_rank_valid && rank_ingest_ready) accept_cycle = cycle;

      // token to gather
      if (rank_gather_valid && gather_rank_ready) begin
        if (current_valid) begin
          report("token handed while the previous job still has rows to place");
        end else if (pending.size() == 0) begin
          report("token with no job outstanding");
        end else begin
          current = pending.pop_front();
          if (rank_gather_token !== current.token) begin
            report($sformatf("token %h, expected %h", rank_gather_token, current.token));
          end
          if (rank_gather_rows !== current.rows) begin
            report($sformatf("rows flag %b, expected %b", rank_gather_rows, current.rows));
          end
          current_valid  = current.rows;
          next_read_row  = 0;
          next_place_row = 0;
          if (!current.rows) jobs_checked++;
        end
      end

      // row reads: claimed, port free, consecutive, after the token
      if (rank_ctrl_read_valid) begin
        if (!current_valid) begin
          report("row read with no job in gather");
        end else begin
          if (!rank_ctrl_mem_claim) report("row read without the claim");
          if (apb_busy) report("row read while a column access holds the port");
          if (rank_ctrl_read_addr !== {current.token.job_word.slot, GRAND_ROW_W'(next_read_row)}) begin
            report($sformatf(
                   "read address %h, expected slot %0d row %0d",
                   rank_ctrl_read_addr,
                   current.token.job_word.slot,
                   next_read_row
                   ));
          end
          if (next_read_row > 0 && read_cycle[next_read_row-1] != cycle - 1) begin
            report("gap between row reads");
          end
          if (next_read_row < ROWS_MAX) read_cycle[next_read_row] = cycle;
          next_read_row++;
        end
      end

      // placement rows, GRAND_MEM_LATENCY cycles after their reads
      if (rank_gather_place_valid) begin
        if (!current_valid) begin
          report("placement row with no job in gather");
        end else begin
          int rows;
          rows = job_rows(current.token.slot_param.n);
          if (next_place_row >= next_read_row ||
              read_cycle[next_place_row] != cycle - longint'(GRAND_MEM_LATENCY)) begin
            report(
                $sformatf(
                "placement row %0d not %0d cycles after its read", next_place_row, GRAND_MEM_LATENCY
                ));
          end
          if (int'(rank_gather_place.row) != next_place_row ||
              rank_gather_place.first !== (next_place_row == 0) ||
              rank_gather_place.last !== (next_place_row == rows - 1)) begin
            report($sformatf(
                   "placement row %0d first %b last %b, expected row %0d of %0d",
                   rank_gather_place.row,
                   rank_gather_place.first,
                   rank_gather_place.last,
                   next_place_row,
                   rows
                   ));
          end
          for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
            int position;
            position = next_place_row * COLS_PER_ROW + lane;
            if (rank_gather_place.used[lane] !== (position < int'(current.token.slot_param.n))) begin
              report($sformatf("position %0d used %b", position, rank_gather_place.used[lane]));
            end else if (rank_gather_place.used[lane] &&
                         int'(rank_gather_place.rank[lane]) != current.ranks[position]) begin
              report($sformatf(
                     "position %0d rank %0d, expected %0d",
                     position,
                     rank_gather_place.rank[lane],
                     current.ranks[position]
                     ));
            end
          end
          rows_checked++;
          next_place_row++;
          if (next_place_row == rows) begin
            current_valid = 1'b0;
            last_place_cycle = cycle;
            jobs_checked++;
          end
        end
      end
    end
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
    SHAPE_HIGH,
    SHAPE_DESCENDING
  } shape_e;

  int hist_gap_percent;
  int token_delay_min;
  int token_delay_max;

  // Positions at and above n read zero, as ingest clears them at admission
  function automatic mag_bank_t make_magnitudes(input int n, input shape_e shape);
    mag_bank_t mag;
    logic [MAG_W-1:0] level_value;
    level_value = MAG_W'($urandom_range(31));
    mag = '0;
    for (int position = 0; position < n; position++) begin
      unique case (shape)
        SHAPE_UNIFORM: mag[position] = MAG_W'($urandom_range(31));
        SHAPE_FEW_LEVELS: mag[position] = MAG_W'(4 * $urandom_range(3) + 7);
        SHAPE_EQUAL: mag[position] = level_value;
        SHAPE_ZERO: mag[position] = '0;
        SHAPE_SPARSE_ZERO:
        mag[position] = ($urandom_range(3) == 0) ? MAG_W'($urandom_range(31)) : '0;
        SHAPE_DESCENDING: mag[position] = MAG_W'(31 - (position * 32) / n);
        default: mag[position] = MAG_W'(31 - $urandom_range(3));
      endcase
    end
    return mag;
  endfunction

  function automatic grand_token_t make_token(input logic ctx, input logic [NPOS_W-1:0] n,
                                              input cause_e cause);
    grand_token_t token;
    token = grand_token_t'({$urandom, $urandom, $urandom});
    token.ctx = ctx;
    token.slot_param.n = n;
    token.cause = cause;
    return token;
  endfunction

  // Scribble on the other context while a job ranks to catch a wrong bank read
  logic scribble;
  logic scribble_ctx;

  always @(negedge clk) begin
    if (scribble) ingest_all_mag[!scribble_ctx] <= make_magnitudes(NMAX, SHAPE_UNIFORM);
  end

  task automatic idle_inputs();
    ingest_rank_hist_valid = 1'b0;
    ingest_rank_hist_first = 1'($urandom_range(1));
    ingest_rank_hist_used  = SYMS_PER_BEAT'($urandom);
    ingest_rank_hist_mag   = (SYMS_PER_BEAT * MAG_W)'({$urandom, $urandom});
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!rank_ingest_ready) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_WAIT_MAX) begin
        $display("ERROR cycle %0d: ranking never ready", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (pending.size() != 0 || current_valid || rank_gather_valid) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_WAIT_MAX) begin
        $display("ERROR cycle %0d: job never completed", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
  endtask

  // One job as ingest presents it: histogram beats of the beats sent, then
  // the token, at the earliest in the cycle of the last beat
  task automatic run_job(input logic ctx, input int n, input mag_bank_t mag, input int sent_beats,
                         input cause_e cause);
    grand_token_t token;
    expect_t      expected;
    int           delay;
    mag_bank_t    bank;
    token = make_token(ctx, NPOS_W'(n), cause);
    expected.token = token;
    expected.rows = (cause != CAUSE_CONFIG);
    bank = '0;
    for (int position = 0; position < n && position < sent_beats * COLS_PER_ROW; position++) begin
      bank[position] = mag[position];
    end
    expected.ranks = reference_ranks(bank, n);

    wait_ready();
    @(negedge clk);
    ingest_all_mag[ctx] = bank;
    scribble_ctx = ctx;
    pending.push_back(expected);

    if (cause != CAUSE_CONFIG) begin
      for (int beat = 0; beat < sent_beats; beat++) begin
        while ($urandom_range(
            99
        ) < hist_gap_percent) begin
          idle_inputs();
          @(negedge clk);
        end
        ingest_rank_hist_valid = 1'b1;
        ingest_rank_hist_first = (beat == 0);
        for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
          int position;
          position = beat * COLS_PER_ROW + lane;
          ingest_rank_hist_used[lane] = (position < n);
          ingest_rank_hist_mag[lane] = (position < n) ? bank[position] : MAG_W'($urandom);
        end
        if (beat != sent_beats - 1) @(negedge clk);
      end
      delay = $urandom_range(token_delay_max, token_delay_min);
      if (delay > 0) begin
        @(negedge clk);
        idle_inputs();
        repeat (delay - 1) @(negedge clk);
      end
    end

    ingest_rank_valid = 1'b1;
    ingest_rank_token = token;
    while (!rank_ingest_ready) begin
      @(negedge clk);
      idle_inputs();
    end
    @(negedge clk);
    idle_inputs();
    ingest_rank_valid = 1'b0;
    ingest_rank_token = make_token(1'($urandom), NPOS_W'($urandom_range(NMAX)), CAUSE_NONE);
  endtask

  function automatic int beats_of(input int n);
    return (n + COLS_PER_ROW - 1) / COLS_PER_ROW;
  endfunction

  task automatic random_job();
    int     n;
    int     sent;
    shape_e shape;
    cause_e cause;
    logic   ctx;
    n     = ($urandom_range(3) == 0) ? NMAX : $urandom_range(NMAX, GRAND_NMIN);
    shape = shape_e'($urandom_range(SHAPE_DESCENDING));
    ctx   = 1'($urandom_range(1));
    sent  = beats_of(n);
    cause = CAUSE_NONE;
    unique case ($urandom_range(
        9
    ))
      0: cause = CAUSE_CONFIG;
      1: begin
        cause = CAUSE_LENGTH;
        sent  = $urandom_range(sent, 1);
      end
      default: ;
    endcase
    run_job(ctx, n, make_magnitudes(n, shape), sent, cause);
    wait_idle();
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    ctrl_all_flush = 1'b1;
    @(negedge clk);
    ctrl_all_flush = 1'b0;
    forget_jobs();
  endtask

  // Flush after a delay from the token. Nothing of the job may appear after.
  task automatic flush_job(input int n, input int delay);
    run_job(1'($urandom_range(1)), n, make_magnitudes(n, SHAPE_UNIFORM), beats_of(n), CAUSE_NONE);
    repeat (delay) @(negedge clk);
    pulse_flush();
    repeat (6) begin
      @(negedge clk);
      if (rank_ctrl_read_valid || rank_gather_place_valid || rank_gather_valid ||
          rank_ctrl_mem_claim) begin
        report("output after flush");
        break;
      end
    end
  endtask

  // Cycles from token accept to the last placement row, all ready, with the
  // token one cycle after the last histogram beat as ingest sends it
  task automatic measure(input int n, output int cycles);
    apb_percent     = 0;
    gather_percent  = 100;
    token_delay_min = 1;
    token_delay_max = 1;
    run_job(1'b0, n, make_magnitudes(n, SHAPE_UNIFORM), beats_of(n), CAUSE_NONE);
    wait_idle();
    cycles = int'(last_place_cycle - accept_cycle);
    token_delay_min = 0;
    token_delay_max = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int cycles_full;
    int cycles_short;

    rst_n             = 1'b0;
    errors            = 0;
    jobs_checked      = 0;
    rows_checked      = 0;
    seed              = 1;
    ctrl_all_flush    = 1'b0;
    apb_percent       = 0;
    gather_percent    = 100;
    hist_gap_percent  = 0;
    token_delay_min   = 0;
    token_delay_max   = 0;
    scribble          = 1'b0;
    scribble_ctx      = 1'b0;
    ingest_all_mag    = '0;
    ingest_rank_valid = 1'b0;
    ingest_rank_token = '0;
    idle_inputs();
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // cycle counts with everything ready
    measure(NMAX, cycles_full);
    measure(GRAND_NMIN, cycles_short);
    $display("token accept to last placement row: n = %0d %0d cycles, n = %0d %0d cycles", NMAX,
             cycles_full, GRAND_NMIN, cycles_short);
    if (NMAX == 256 && cycles_full > PLACE_CYCLES_256) begin
      report($sformatf("n = 256 took %0d cycles, budget %0d", cycles_full, PLACE_CYCLES_256));
    end

    scribble = 1'b1;

    // magnitude shapes at both ends of the range
    for (int shape = SHAPE_UNIFORM; shape <= SHAPE_DESCENDING; shape++) begin
      run_job(1'(shape), NMAX, make_magnitudes(NMAX, shape_e'(shape)), beats_of(NMAX), CAUSE_NONE);
      run_job(1'(shape + 1), GRAND_NMIN, make_magnitudes(GRAND_NMIN, shape_e'(shape)), beats_of(
              GRAND_NMIN), CAUSE_NONE);
    end
    wait_idle();

    // lengths that are not a multiple of a row, short frames, config errors
    token_delay_max = 3;
    run_job(1'b0, 17, make_magnitudes(17, SHAPE_UNIFORM), beats_of(17), CAUSE_NONE);
    run_job(1'b1, 127, make_magnitudes(127, SHAPE_FEW_LEVELS), beats_of(127), CAUSE_NONE);
    run_job(1'b0, NMAX - 1, make_magnitudes(NMAX - 1, SHAPE_UNIFORM), beats_of(NMAX - 1),
            CAUSE_NONE);
    run_job(1'b1, NMAX, make_magnitudes(NMAX, SHAPE_HIGH), 1, CAUSE_LENGTH);
    run_job(1'b0, 100, make_magnitudes(100, SHAPE_UNIFORM), 5, CAUSE_LENGTH);
    run_job(1'b1, 0, make_magnitudes(0, SHAPE_UNIFORM), 0, CAUSE_CONFIG);
    run_job(1'b0, NMAX, make_magnitudes(NMAX, SHAPE_UNIFORM), 0, CAUSE_CONFIG);
    wait_idle();

    // port held by column accesses and a slow gather
    apb_percent    = 30;
    gather_percent = 20;
    for (int job = 0; job < 20; job++) random_job();

    // flush in every phase
    apb_percent    = 20;
    gather_percent = 70;
    for (int delay = 0; delay < 45; delay++) begin
      flush_job(NMAX, delay);
      random_job();
    end

    // random jobs, gaps between histogram beats, random port and gather
    hist_gap_percent = 20;
    for (int job = 0; job < RANDOM_JOBS; job++) begin
      apb_percent    = $urandom_range(40);
      gather_percent = $urandom_range(100, 10);
      random_job();
    end
    hist_gap_percent = 0;

    // reset in mid-job, then a job in the first cycles after it
    for (int trial = 0; trial < 10; trial++) begin
      run_job(1'b0, NMAX, make_magnitudes(NMAX, SHAPE_UNIFORM), beats_of(NMAX), CAUSE_NONE);
      repeat ($urandom_range(40)) @(negedge clk);
      rst_n = 1'b0;
      forget_jobs();
      // The shortest reset that the synchronizer gives the unit
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      random_job();
    end

    repeat (10) @(negedge clk);
    if (pending.size() != 0 || current_valid) report("jobs never completed");
    $display("jobs checked: %0d, rows checked: %0d, errors: %0d", jobs_checked, rows_checked,
             errors);
    if (errors == 0 && rows_checked > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
