// =============================================================================
// tb_comb_ingest.sv : self-checking testbench of the combining buffer input
// =============================================================================

module tb_comb_ingest;
  import hdo_pkg::*;
  import hdo_comb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int DRAIN_CYCLES_MAX = 2000;
  localparam int RANDOM_FRAMES = 2500;
  localparam int RESET_TRIALS = 20;

  // Acceptance to FIFO push, and end token to commit, in cycles
  localparam int PUSH_DELAY = 3;
  localparam int COMMIT_DELAY = 4;

  // Same-process target, D + 4
  localparam int SAME_PROCESS_MAX = 7;

  localparam int JOB_W = $bits(comb_job_t);

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n_in;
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

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic        [      BEAT_W-1:0] s_axis_tdata;
  logic                           s_axis_tlast;
  logic        [COMB_TUSER_W-1:0] s_axis_tuser;
  comb_entry_t [  COMB_PROCS-1:0] ctrl_ingest_entry;
  logic        [  COMB_PROCS-1:0] ctrl_ingest_busy;
  logic                           egress_ingest_pop;
  logic                           ingest_all_token_valid_s0;
  comb_token_t                    ingest_all_token_s0;
  logic                           ingest_store_read_s0;
  logic                           ingest_store_bank_s0;
  logic        [ WORD_ADDR_W-1:0] ingest_store_addr_s0;

  // The unit sees the resets of the top: rst_n and rst_n_ram rise together,
  // two cycles after rst_n_in
  hdo_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n_in),
      .rst_n_sync(rst_n),
      .rst_n_ram (rst_n_ram)
  );

  hdo_comb_ingest dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_n_ram                (rst_n_ram),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tlast             (s_axis_tlast),
      .s_axis_tuser             (s_axis_tuser),
      .ctrl_ingest_entry        (ctrl_ingest_entry),
      .ctrl_ingest_busy         (ctrl_ingest_busy),
      .egress_ingest_pop        (egress_ingest_pop),
      .ingest_all_token_valid_s0(ingest_all_token_valid_s0),
      .ingest_all_token_s0      (ingest_all_token_s0),
      .ingest_store_read_s0     (ingest_store_read_s0),
      .ingest_store_bank_s0     (ingest_store_bank_s0),
      .ingest_store_addr_s0     (ingest_store_addr_s0)
  );

  // ---------------------------------------------------------------------------
  // Neighbors: commit queue, entry file and output FIFO
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BEAT_W-1:0]       data;
    logic                    last;
    logic [COMB_TUSER_W-1:0] user;
  } beat_t;

  typedef struct {
    logic      valid;
    comb_job_t job;
    logic      frame_error;
  } commit_t;

  comb_entry_t entries         [  COMB_PROCS];
  int          in_flight       [  COMB_PROCS];
  commit_t     commit_line     [COMMIT_DELAY];
  logic        push_line       [  PUSH_DELAY];
  int          fifo_count;
  int          ready_percent;
  int          release_percent;

  function automatic void neighbors_reset();
    for (int proc = 0; proc < COMB_PROCS; proc++) begin
      entries[proc]   = '0;
      in_flight[proc] = 0;
    end
    for (int stage = 0; stage < COMMIT_DELAY; stage++) commit_line[stage].valid = 1'b0;
    for (int stage = 0; stage < PUSH_DELAY; stage++) push_line[stage] = 1'b0;
    fifo_count = 0;
  endfunction

  // Entry after a commit, as the specification's operation table gives it
  function automatic void commit_entry(input commit_t commit);
    comb_entry_t entry;
    entry = entries[commit.job.proc];
    unique case (commit.job.op)
      OP_STORE: entry = '{valid: 1'b1, nb_m1: commit.job.nb_m1, copies: COPIES_W'(1)};
      OP_COMBINE: begin
        entry.copies = (entry.valid && entry.nb_m1 == commit.job.nb_m1 &&
                        entry.copies != COPIES_W'(COMB_COPIES_MAX)) ? entry.copies + 1'b1 :
            COPIES_W'(1);
        entry.valid = 1'b1;
        entry.nb_m1 = commit.job.nb_m1;
      end
      OP_FINAL: entry = '0;
      default:  ;
    endcase
    if (commit.frame_error && commit.job.op != OP_PASS) entry = '0;
    entries[commit.job.proc] = entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of admission
  // ---------------------------------------------------------------------------
  beat_t      held               [         $];
  longint     since_reset;
  logic       taken_flag;
  logic       model_open;
  int         model_index;
  comb_job_t  model_job;
  comb_copy_e model_copy;
  int         credits;

  // tallies, so that a run that never reaches a case fails
  int         tokens;
  int         closes;
  int         short_errors;
  int         long_errors;
  int         passed_beats;
  int         copy_seen          [         4];
  int         bank_waits;
  int         credit_waits;
  int         busy_waits;
  longint     first_beat_cycle;
  longint     last_beat_cycle;
  longint     end_cycle          [COMB_PROCS];
  int         same_process_worst;

  function automatic comb_copy_e decide(input comb_op_e op, input logic [PROC_W-1:0] proc,
                                        input logic [NB_W-1:0] nb_m1);
    if (!(op inside {OP_COMBINE, OP_FINAL})) return COPY_NONE;
    if (!ctrl_ingest_entry[proc].valid) return COPY_MISSING;
    if (ctrl_ingest_entry[proc].nb_m1 != nb_m1) return COPY_MISMATCH;
    return COPY_USED;
  endfunction

  function automatic void fail(input string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // Expected token of the held beat, and whether the rules admit it now
  comb_token_t expected;
  logic        close;
  logic        allowed;

  function automatic void expect_token();
    beat_t       beat;
    comb_tuser_t user;
    logic        phase;
    logic        bank;
    logic        needs_bank;
    logic        final_beat;
    beat     = held[0];
    user     = comb_tuser_t'(beat.user);
    phase    = since_reset[0];
    expected = '0;
    close    = user.down[0] && model_open;
    if (close) begin
      expected.end_packet  = 1'b1;
      expected.frame_error = 1'b1;
      expected.job         = model_job;
      expected.copy        = model_copy;
      allowed              = 1'b1;
      return;
    end
    expected.beat = 1'b1;
    expected.data = beat.data;
    expected.last = beat.last;
    expected.down = user.down;
    if (user.down[0]) begin
      expected.first = 1'b1;
      expected.job   = user.job;
      expected.index = '0;
      expected.copy  = decide(user.job.op, user.job.proc, user.job.nb_m1);
    end else if (model_open) begin
      expected.job   = model_job;
      expected.index = NB_W'(model_index);
      expected.copy  = model_copy;
    end else begin
      expected.pass = 1'b1;
      allowed       = (credits > 0);
      if (credits == 0) credit_waits++;
      return;
    end
    final_beat           = (expected.index == expected.job.nb_m1);
    expected.pass        = (expected.job.op == OP_PASS);
    expected.read        = (expected.copy == COPY_USED);
    expected.write       = expected.job.op inside {OP_STORE, OP_COMBINE};
    expected.end_packet  = beat.last || final_beat;
    expected.frame_error = beat.last != final_beat;
    needs_bank           = expected.read || expected.write;
    bank                 = expected.index[0];
    allowed              = (credits > 0);
    if (credits == 0) credit_waits++;
    if (allowed && needs_bank && phase != bank) begin
      allowed = 1'b0;
      bank_waits++;
    end
    if (allowed && expected.first && (expected.job.op inside {OP_COMBINE, OP_FINAL}) &&
        ctrl_ingest_busy[expected.job.proc]) begin
      allowed = 1'b0;
      busy_waits++;
    end
  endfunction

  // The bank read request goes with an admitted token that reads, at the
  // token's bank and word
  function automatic void check_read_request(input bit read);
    logic [WORD_ADDR_W-1:0] word;
    word = {
      expected.job.proc[comb_process_w(COMB_PROCS)-1:0],
      expected.index[comb_index_w(COMB_BEATS_MAX)-1:1]
    };
    if (ingest_store_read_s0 !== read) begin
      fail($sformatf("bank read request %b, expected %b", ingest_store_read_s0, read));
    end else if (read && {ingest_store_bank_s0, ingest_store_addr_s0} !== {expected.index[0], word})
    begin
      fail($sformatf(
           "bank read of %b %h, expected %b %h",
           ingest_store_bank_s0,
           ingest_store_addr_s0,
           expected.index[0],
           word
           ));
    end
  endfunction

  function automatic void check_fields();
    comb_token_t got;
    got = ingest_all_token_s0;
    if (!close && (got.data !== expected.data || got.last !== expected.last ||
                   got.down !== expected.down)) begin
      fail($sformatf("beat contents %h, expected %h", got, expected));
    end
    if ({got.beat, got.pass, got.read, got.write, got.first, got.end_packet, got.frame_error} !==
        {expected.beat, expected.pass, expected.read, expected.write, expected.first,
         expected.end_packet, expected.frame_error}) begin
      fail($sformatf("token flags %h, expected %h", got, expected));
    end
    if ((close || expected.first || model_open) &&
        (got.job !== expected.job || got.copy !== expected.copy)) begin
      fail($sformatf("job or copy %h, expected %h", got, expected));
    end
    if (!close && (expected.first || model_open) && got.index !== expected.index) begin
      fail($sformatf("index %0d, expected %0d", got.index, expected.index));
    end
  endfunction

  function automatic void model_take();
    tokens++;
    if (close) begin
      closes++;
      model_open = 1'b0;
      return;
    end
    void'(held.pop_front());
    credits--;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;
    last_beat_cycle = cycle;
    if (expected.pass) passed_beats++;
    if (expected.frame_error) begin
      if (expected.last) short_errors++;
      else long_errors++;
    end
    if (expected.first) begin
      copy_seen[expected.copy]++;
      if (end_cycle[expected.job.proc] >= 0 && expected.job.op == OP_COMBINE) begin
        int wait_cycles;
        wait_cycles = int'(cycle - end_cycle[expected.job.proc]);
        if (wait_cycles > same_process_worst) same_process_worst = wait_cycles;
      end
      model_job   = expected.job;
      model_copy  = expected.copy;
      model_open  = !expected.end_packet;
      model_index = 1;
    end else if (model_open) begin
      if (expected.end_packet) model_open = 1'b0;
      else model_index++;
    end
  endfunction

  // Every check samples the values of the cycle that ends at this edge
  always @(posedge clk) begin
    logic    beat_taken;
    commit_t commit;
    commit_t ended;
    if (rst_n) begin
      beat_taken  = 1'b0;
      ended.valid = 1'b0;

      // admission
      if (held.size() == 0) begin
        if (ingest_all_token_valid_s0) fail("token with no beat held");
        check_read_request(1'b0);
      end else begin
        expect_token();
        check_read_request(allowed && !close && expected.read);
        if (ingest_all_token_valid_s0 !== allowed) begin
          fail($sformatf(
               "token valid %b, expected %b (close %b)", ingest_all_token_valid_s0, allowed, close
               ));
        end else if (allowed) begin
          check_fields();
          if (!close && expected.first && expected.job.op inside {OP_COMBINE, OP_FINAL}) begin
            if (ctrl_ingest_busy[expected.job.proc]) fail("interlock");
          end
          if (!close) begin
            in_flight[expected.job.proc] += int'(expected.first);
            beat_taken = 1'b1;
          end
          if (expected.end_packet) begin
            ended = '{1'b1, expected.job, expected.frame_error};
            end_cycle[expected.job.proc] = cycle;
          end
          model_take();
        end
      end

      // input register
      if (s_axis_tready !== ((since_reset > 0) && (held.size() == 0 || beat_taken))) begin
        fail($sformatf("s_axis_tready %b with %0d held", s_axis_tready, held.size()));
      end
      taken_flag = s_axis_tvalid && s_axis_tready;
      if (taken_flag) begin
        if (held.size() != 0) fail("input register overwritten");
        held.push_back('{s_axis_tdata, s_axis_tlast, s_axis_tuser});
      end

      // output FIFO, pushed three cycles after acceptance
      if (egress_ingest_pop) begin
        if (fifo_count == 0) fail("pop from an empty FIFO");
        fifo_count--;
        credits++;
      end
      if (push_line[PUSH_DELAY-1]) fifo_count++;
      if (fifo_count > COMB_FIFO_DEPTH) fail("output FIFO overflow");
      for (int stage = PUSH_DELAY - 1; stage > 0; stage--) push_line[stage] = push_line[stage-1];
      push_line[0] = beat_taken;

      // commits, four cycles after the end token
      commit = commit_line[COMMIT_DELAY-1];
      for (int stage = COMMIT_DELAY - 1; stage > 0; stage--) begin
        commit_line[stage] = commit_line[stage-1];
      end
      commit_line[0] = ended;
      if (commit.valid) begin
        in_flight[commit.job.proc]--;
        commit_entry(commit);
      end

      // releases of idle processes
      if ($urandom_range(99) < release_percent) begin
        logic [PROC_W-1:0] proc;
        proc = PROC_W'($urandom_range(COMB_PROCS - 1));
        if (in_flight[proc] == 0) entries[proc] = '0;
      end

      since_reset++;
    end else begin
      // The reset held from time zero has no falling edge, so the design
      // under test leaves its random start values only at the first clock
      taken_flag = 1'b0;
      if (cycle > 1 && s_axis_tready !== 1'b0) fail("s_axis_tready high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  beat_t source_queue[$];
  int    source_gap_percent;

  always @(negedge clk) begin
    for (int proc = 0; proc < COMB_PROCS; proc++) begin
      ctrl_ingest_entry[proc] = entries[proc];
      ctrl_ingest_busy[proc]  = (in_flight[proc] != 0);
    end
    egress_ingest_pop = rst_n && (fifo_count != 0) && ($urandom_range(99) < ready_percent);
    if (!rst_n) begin
      s_axis_tvalid = 1'b0;
    end else if (!s_axis_tvalid || taken_flag) begin
      if (source_queue.size() != 0 && $urandom_range(99) >= source_gap_percent) begin
        beat_t beat;
        beat = source_queue.pop_front();
        s_axis_tvalid = 1'b1;
        s_axis_tdata = beat.data;
        s_axis_tlast = beat.last;
        s_axis_tuser = beat.user;
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = BEAT_W'({$urandom, $urandom});
        s_axis_tuser  = COMB_TUSER_W'({$urandom, $urandom});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  typedef enum int {
    FRAME_GOOD,
    FRAME_SHORT,
    FRAME_LONG,
    FRAME_CUT,
    FRAME_OUTSIDE
  } frame_kind_e;

  // Beats of one frame, shaped by kind; a cut frame has no TLAST
  task automatic queue_frame(input frame_kind_e kind, input comb_job_t job);
    int          beats;
    comb_tuser_t user;
    beat_t       beat;
    unique case (kind)
      FRAME_SHORT:   beats = (job.nb_m1 == '0) ? 1 : $urandom_range(int'(job.nb_m1), 1);
      FRAME_LONG:    beats = int'(job.nb_m1) + 1 + $urandom_range(3, 1);
      FRAME_CUT:     beats = $urandom_range(int'(job.nb_m1) + 2, 1);
      FRAME_OUTSIDE: beats = $urandom_range(3, 1);
      default:       beats = int'(job.nb_m1) + 1;
    endcase
    for (int index = 0; index < beats; index++) begin
      user         = comb_tuser_t'(COMB_TUSER_W'({$urandom, $urandom}));
      user.job     = (index == 0) ? job : comb_job_t'(JOB_W'($urandom));
      user.down[0] = (index == 0) && (kind != FRAME_OUTSIDE);
      beat.user    = user;
      beat.data    = BEAT_W'({$urandom, $urandom});
      beat.last    = (index == beats - 1) && (kind inside {FRAME_GOOD, FRAME_SHORT, FRAME_LONG});
      if (kind == FRAME_SHORT && job.nb_m1 == '0) beat.last = 1'b1;
      if (kind == FRAME_OUTSIDE) beat.last = ($urandom_range(1) == 0);
      source_queue.push_back(beat);
    end
  endtask

  // Processes keep their length most of the time, so copies are used
  logic [NB_W-1:0] process_nb_m1[COMB_PROCS];

  function automatic comb_job_t random_job(input int procs);
    comb_job_t job;
    job.proc  = PROC_W'($urandom_range(procs - 1));
    job.op    = comb_op_e'($urandom_range(3));
    job.shift = SHIFT_W'($urandom_range(3));
    if ($urandom_range(7) == 0) process_nb_m1[job.proc] = NB_W'($urandom_range(31));
    job.nb_m1 = process_nb_m1[job.proc];
    return job;
  endfunction

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (source_queue.size() != 0 || s_axis_tvalid || held.size() != 0 || fifo_count != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES_MAX) begin
        $display("ERROR cycle %0d: traffic never drained", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
    repeat (8) @(negedge clk);
  endtask

  task automatic model_reset();
    held.delete();
    neighbors_reset();
    since_reset = 0;
    taken_flag  = 1'b0;
    model_open  = 1'b0;
    model_index = 0;
    model_job   = '0;
    model_copy  = COPY_NONE;
    credits     = COMB_FIFO_DEPTH;
    for (int proc = 0; proc < COMB_PROCS; proc++) end_cycle[proc] = -1;
  endtask

  // Back-to-back COMBINE packets of distinct processes with no gap and the
  // output always ready: beats per cycle over the run
  task automatic rate_run(input int nb, output longint span);
    comb_job_t job;
    wait_drained();
    first_beat_cycle = -1;
    for (int packet = 0; packet < 8; packet++) begin
      job = '{nb_m1: NB_W'(nb - 1), shift: SHIFT_W'(1), op: OP_COMBINE, proc: PROC_W'(packet)};
      queue_frame(FRAME_GOOD, job);
    end
    wait_drained();
    span = last_beat_cycle - first_beat_cycle + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    longint    even_span;
    longint    odd_span;
    int        same_process_wait;
    comb_job_t job;
    rst_n_in           = 1'b0;
    errors             = 0;
    seed               = 1;
    tokens             = 0;
    closes             = 0;
    short_errors       = 0;
    long_errors        = 0;
    passed_beats       = 0;
    bank_waits         = 0;
    credit_waits       = 0;
    busy_waits         = 0;
    same_process_worst = 0;
    copy_seen          = '{default: 0};
    source_gap_percent = 0;
    ready_percent      = 100;
    release_percent    = 0;
    s_axis_tvalid      = 1'b0;
    s_axis_tdata       = '0;
    s_axis_tlast       = 1'b0;
    s_axis_tuser       = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int proc = 0; proc < COMB_PROCS; proc++) process_nb_m1[proc] = NB_W'($urandom_range(31));
    model_reset();
    repeat (4) @(negedge clk);
    rst_n_in = 1'b1;

    // rate with the output always ready
    rate_run(4, even_span);
    if (even_span != 32) fail($sformatf("32 beats of even packets took %0d cycles", even_span));
    rate_run(3, odd_span);
    if (odd_span > 24 + 7) fail($sformatf("24 beats of odd packets took %0d cycles", odd_span));

    // a COMBINE right behind one of its own process
    same_process_worst = 0;
    for (int proc = 0; proc < COMB_PROCS; proc++) end_cycle[proc] = -1;
    for (int packet = 0; packet < 6; packet++) begin
      job = '{nb_m1: NB_W'(packet % 3), shift: SHIFT_W'(0), op: OP_COMBINE, proc: PROC_W'(5)};
      queue_frame(FRAME_GOOD, job);
    end
    wait_drained();
    same_process_wait = same_process_worst;
    if (same_process_wait > SAME_PROCESS_MAX) begin
      fail($sformatf("same-process COMBINE waited %0d cycles", same_process_wait));
    end

    // every frame kind, then random traffic with gaps, backpressure and releases
    for (int kind = FRAME_GOOD; kind <= FRAME_OUTSIDE; kind++) begin
      queue_frame(FRAME_GOOD, random_job(4));
      queue_frame(frame_kind_e'(kind), random_job(4));
      queue_frame(FRAME_GOOD, random_job(4));
    end
    wait_drained();
    source_gap_percent = 25;
    ready_percent      = 40;
    release_percent    = 2;
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      if (frame % 500 == 250) ready_percent = 100;
      if (frame % 500 == 0) ready_percent = 40;
      queue_frame(($urandom_range(3) == 0) ? frame_kind_e'($urandom_range(FRAME_OUTSIDE
                  )) : FRAME_GOOD, random_job((frame % 3 == 0) ? COMB_PROCS : 3));
      while (source_queue.size() > 8) @(negedge clk);
    end
    wait_drained();

    // reset in mid-traffic, with the source sending from the first cycle
    for (int trial = 0; trial < RESET_TRIALS; trial++) begin
      repeat (3) queue_frame(FRAME_GOOD, random_job(2));
      repeat ($urandom_range(40, 1)) @(negedge clk);
      rst_n_in = 1'b0;
      model_reset();
      repeat ($urandom_range(3, 2)) @(negedge clk);
      rst_n_in = 1'b1;
      wait_drained();
    end

    // every case reached
    if (closes == 0 || short_errors == 0 || long_errors == 0 || passed_beats == 0 ||
        bank_waits == 0 || credit_waits == 0 || busy_waits == 0 || copy_seen[COPY_USED] == 0 ||
        copy_seen[COPY_MISMATCH] == 0 || copy_seen[COPY_MISSING] == 0) begin
      fail("a case was never reached");
    end
    $display("tokens: %0d, closes: %0d, passed beats: %0d", tokens, closes, passed_beats);
    $display("frame errors: %0d with early TLAST, %0d with TLAST missing", short_errors,
             long_errors);
    $display(
        "waits: %0d bank, %0d credit, %0d interlock; copies used %0d, mismatch %0d, missing %0d",
        bank_waits, credit_waits, busy_waits, copy_seen[COPY_USED], copy_seen[COPY_MISMATCH],
        copy_seen[COPY_MISSING]);
    $display("rate: %0d cycles for 32 even beats, %0d for 24 odd; same-process wait %0d cycles",
             even_span, odd_span, same_process_wait);
    $display("errors: %0d", errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
