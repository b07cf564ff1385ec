// =============================================================================
// tb_grand_bench.svh : ORBGRAND ports, components and case commands
// =============================================================================

// Included in the body of each ORBGRAND testbench that replays a case. The
// including module imports the packages and gives finish_case and
// run_other_command.

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;

  int unsigned                     seed = 1;
  int unsigned                     src_gap = 20;
  int unsigned                     sink_stall = 20;
  int unsigned                     watchdog = 20000;
  int unsigned                     drain = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  // The clock starts low by declaration, because a random start value would
  // make an edge at time 0, before the first reset.
  logic                            clk = 1'b0;
  // The bound checker samples reset on the clock to time the synchronizer
  /* verilator lint_off SYNCASYNCNET */
  logic                            rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic                            s_axis_tvalid;
  logic                            s_axis_tready;
  logic        [       BEAT_W-1:0] s_axis_tdata;
  logic                            s_axis_tlast;
  logic        [GRAND_TUSER_W-1:0] s_axis_tuser;

  logic                            m_axis_tvalid;
  logic                            m_axis_tready;
  logic        [       BEAT_W-1:0] m_axis_tdata;
  logic                            m_axis_tlast;

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic        [   APB_ADDR_W-1:0] paddr;
  logic        [   APB_DATA_W-1:0] pwdata;
  logic        [   APB_STRB_W-1:0] pstrb;
  logic        [              2:0] pprot;
  logic        [   APB_DATA_W-1:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  initial forever #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design and components
  // ---------------------------------------------------------------------------
  hdo_grand_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  logic source_idle;

  tb_axis_source #(
      .USER_W(GRAND_TUSER_W),
      .BEAT_T(grand_beat_t)
  ) u_source (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .gap_percent(src_gap),
      .tvalid     (s_axis_tvalid),
      .tready     (s_axis_tready),
      .tdata      (s_axis_tdata),
      .tlast      (s_axis_tlast),
      .tuser      (s_axis_tuser),
      .idle       (source_idle)
  );

  logic          result_valid;
  int unsigned   result_beats;
  logic          result_last;
  result_words_t result_words;
  logic          result_beat_accepted;

  tb_axis_sink #(
      .RESULT_BEATS(GRAND_RESULT_BEATS)
  ) u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed         (seed),
      .stall_percent(sink_stall),
      .tvalid       (m_axis_tvalid),
      .tready       (m_axis_tready),
      .tdata        (m_axis_tdata),
      .tlast        (m_axis_tlast),
      .result_valid (result_valid),
      .result_beats (result_beats),
      .result_last  (result_last),
      .result_words (result_words),
      .beat_accepted(result_beat_accepted)
  );

  logic apb_busy;
  logic apb_done;

  tb_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .busy   (apb_busy),
      .done   (apb_done)
  );

  // ---------------------------------------------------------------------------
  // Scoring and watchdog
  // ---------------------------------------------------------------------------
  tb_grand_case       test_case;
  tb_grand_scoreboard scoreboard;

  int unsigned        sof_queued = 0;
  int unsigned        sof_accepted = 0;
  int unsigned        results_done = 0;
  int unsigned        idle_cycles = 0;
  bit                 waiting = 0;
  bit                 ending = 0;

  // Every start of frame that is accepted becomes one job
  function automatic void count_frame();
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tuser[0]) sof_accepted++;
  endfunction

  // Score the result that the sink has just taken and give its index, or -1
  // when there is none
  function automatic int score_result();
    string reason;
    int    index;
    if (!rst_n || !result_valid || scoreboard == null) return -1;
    index  = int'(scoreboard.received);
    reason = scoreboard.check(result_beats, result_last, result_words);
    if (reason != "") fail(reason);
    results_done++;
    return index;
  endfunction

  // Cycle watchdog
  function automatic void check_progress();
    if (s_axis_tvalid && s_axis_tready || result_beat_accepted || apb_done) idle_cycles = 0;
    else if (waiting || !source_idle || apb_busy || results_done < sof_accepted) idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles == watchdog && !ending)
      fail($sformatf(
           "watchdog: nothing moved for %0d cycles with %0d of %0d results received",
           watchdog,
           results_done,
           scoreboard == null ? 0 : scoreboard.expected.size()
           ));
  endfunction

  // End on the first failure
  always @(negedge clk) if (failure_count != 0 && !ending) finish_case();

  // ---------------------------------------------------------------------------
  // Register commands
  // ---------------------------------------------------------------------------
  // Choice of the current run of R2 reads: 0 none yet, 1 first value, 2 second
  int unsigned either_choice = 0;

  task automatic apb_command(input command_t command, input bit posted = 0);
    logic [APB_DATA_W-1:0] read_data;
    logic                  error;
    if (!posted) @(negedge clk);
    if (command.kind == CMD_WRITE) u_apb.post(1'b1, command.addr, command.data, command.strb);
    else u_apb.post(1'b0, command.addr, '0, '0);
    u_apb.collect(read_data, error);
    check_response(command, read_data, error);
  endtask

  function automatic void check_response(input command_t command,
                                         input logic [APB_DATA_W-1:0] read_data, input logic error);
    string                        where;
    logic        [APB_DATA_W-1:0] masked;
    int unsigned                  choice;
    where = $sformatf(
        "stim.txt line %0d: %s %03h",
        command.line,
        command.kind == CMD_WRITE ? "write" : "read",
        command.addr
    );
    masked = read_data & command.mask;

    if (command.kind == CMD_WRITE || command.expect_error) begin
      if (error !== command.expect_error)
        fail($sformatf("%s gave PSLVERR %b, expected %b", where, error, command.expect_error));
      else if (command.kind == CMD_READ && read_data !== '0)
        fail($sformatf("%s gave %08h with PSLVERR, expected zero", where, read_data));
      return;
    end
    if (error !== 1'b0) begin
      fail($sformatf("%s gave PSLVERR", where));
      return;
    end

    if (command.kind == CMD_READ) begin
      if (masked !== command.data)
        fail($sformatf(
             "%s gave %08h, masked %08h, expected %08h under mask %08h",
             where,
             read_data,
             masked,
             command.data,
             command.mask
             ));
      return;
    end

    // R2: one of two values, and the same one through a run of R2 reads
    choice = masked === command.data ? 1 : masked === command.other ? 2 : 0;
    if (choice == 0)
      fail($sformatf(
           "%s gave %08h, masked %08h, expected %08h or %08h under mask %08h",
           where,
           read_data,
           masked,
           command.data,
           command.other,
           command.mask
           ));
    else if (command.other !== command.data) begin
      if (either_choice == 0) $display("%s gave value %0d of two", where, choice);
      else if (choice != either_choice)
        fail($sformatf(
             "%s gave value %0d of two, the reads before it value %0d", where, choice, either_choice
             ));
      either_choice = choice;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Other commands
  // ---------------------------------------------------------------------------
  task automatic queue_frame(input command_t command);
    grand_beat_t beat;
    for (int b = 0; b < int'(command.count); b++) begin
      beat = test_case.beats[command.first_beat+b];
      u_source.queue_beat(beat);
      if (beat.user[0]) sof_queued++;
    end
  endtask

  task automatic check_irq(input command_t command);
    @(negedge clk);
    if (irq !== command.data[0])
      fail($sformatf(
           "stim.txt line %0d: irq is %b, expected %0d", command.line, irq, command.data[0]));
  endtask

  task automatic wait_until_sent(input bit results_too);
    int unsigned limit;
    limit   = sof_queued < test_case.results.size() ? sof_queued : test_case.results.size();
    waiting = 1;
    do @(negedge clk); while (!source_idle || results_too && results_done < limit);
    waiting = 0;
  endtask

  // Resets and memory bit flips go to the testbench's own run_other_command
  task automatic run_commands();
    command_t command;
    int       index;
    index = 0;
    while (index < test_case.commands.size()) begin
      command = test_case.commands[index];
      index++;
      if (!(command.kind inside {CMD_READ_EITHER, CMD_PROT})) either_choice = 0;
      case (command.kind)
        CMD_WRITE, CMD_READ, CMD_READ_EITHER: apb_command(command);
        CMD_FRAME: begin
          @(negedge clk);
          queue_frame(command);
        end
        CMD_SYNC: wait_until_sent(1);
        CMD_SENT: wait_until_sent(0);
        CMD_WAIT: repeat (command.count) @(negedge clk);
        CMD_IRQ: check_irq(command);
        CMD_PROT: u_apb.set_prot(command.data[2:0]);
        CMD_SINK: begin
          @(negedge clk);
          if (command.data[0]) u_sink.release_hold();
          else u_sink.hold_after(command.count);
        end
        default: run_other_command(command, index);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------
  // The folder and the settings that every testbench takes from it
  function automatic bit load_case();
    string folder;
    if (!$value$plusargs("case=%s", folder)) begin
      test_case = new("unknown");
      fail("no +case=<folder> given");
      return 0;
    end
    test_case  = new(folder);
    scoreboard = new();
    if (test_case.read_plusargs() && test_case.read_stim()) void'(test_case.read_expect());
    void'(test_case.get_number("seed", seed));
    void'(test_case.get_number("src_gap", src_gap));
    void'(test_case.get_number("sink_stall", sink_stall));
    void'(test_case.get_number("watchdog", watchdog));
    void'(test_case.get_number("drain", drain));
    return 1;
  endfunction

  function automatic void check_case();
    if (test_case.error != "") fail(test_case.error);
    if (src_gap > 99 || sink_stall > 99) fail("src_gap and sink_stall must be below 100");
    if (watchdog == 0) fail("watchdog must be at least one cycle");
    // A case that reads no command or no result would pass without a check
    if (test_case.commands.size() == 0 || test_case.results.size() == 0)
      fail("the case has no command or no expected result");
    foreach (test_case.results[i]) scoreboard.expected.push_back(test_case.results[i]);
  endfunction

  // Reset, every command, every result and the drain time. Reset drops
  // before the first edge, so that asynchronous resets see a falling edge
  // rather than a flop sampling its start value. A case that did not load
  // ends at the first falling edge.
  task automatic run_case();
    rst_n = 1'b1;
    #(HalfPeriod / 2) rst_n = 1'b0;
    if (failure_count != 0) return;

    $display("case %s: %0d commands, %0d beats, %0d results, seed %0d, src_gap %0d, sink_stall %0d",
             test_case.name, test_case.commands.size(), test_case.beats.size(),
             test_case.results.size(), seed, src_gap, sink_stall);
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    run_commands();

    // Wait for every result, then watch for extra beats
    waiting = 1;
    while (!source_idle || results_done < test_case.results.size()) @(negedge clk);
    waiting = 0;
    repeat (drain) @(negedge clk);
    // Every start of frame becomes exactly one job, so a frame queued
    // without an expected result is a fault of the case
    if (sof_queued != test_case.results.size())
      fail($sformatf(
           "%0d start-of-frame beats for %0d expected results", sof_queued, test_case.results.size()
           ));
    if (results_done != test_case.results.size())
      fail($sformatf("%0d results for %0d expected", results_done, test_case.results.size()));
    finish_case();
  endtask
