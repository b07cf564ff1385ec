// =============================================================================
// tb_top.sv : top-level testbench replaying one case folder
// =============================================================================

module tb_top;

  import hdo_pkg::*;
  import tb_top_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;
  localparam logic [APB_ADDR_W-1:0] ControlAddr = 12'h004;
  localparam logic [APB_DATA_W-1:0] ControlAbort = 32'h1;
  localparam logic [APB_ADDR_W-1:0] MemCmdAddr = 12'h034;
  localparam logic [APB_DATA_W-1:0] MemCmdWrite = 32'h1;

  int unsigned                  seed = 1;
  int unsigned                  src_gap = 20;
  int unsigned                  sink_stall = 20;
  int unsigned                  watchdog = 20000;
  int unsigned                  drain = 1000;
  int unsigned                  max_latency = 0;
  int unsigned                  max_interval = 0;
  bit                           check_latency = 0;
  bit                           check_interval = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  // The clock starts low by declaration, because a random start value would
  // make an edge at time 0, before the first reset.
  logic                         clk = 1'b0;
  // The bound checker samples reset on the clock to time the synchronizer
  /* verilator lint_off SYNCASYNCNET */
  logic                         rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic        [    BEAT_W-1:0] s_axis_tdata;
  logic                         s_axis_tlast;
  logic        [   TUSER_W-1:0] s_axis_tuser;

  logic                         m_axis_tvalid;
  logic                         m_axis_tready;
  logic        [    BEAT_W-1:0] m_axis_tdata;
  logic                         m_axis_tlast;

  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] pwdata;
  logic        [APB_STRB_W-1:0] pstrb;
  logic        [           2:0] pprot;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;

  initial forever #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design and components
  // ---------------------------------------------------------------------------
  hdo_top dut (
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

  tb_axis_source u_source (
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

  logic                                         result_valid;
  int unsigned                                  result_beats;
  logic                                         result_last;
  logic        [MaxResultBeats-1:0][BEAT_W-1:0] result_words;
  logic                                         result_beat_accepted;

  tb_axis_sink u_sink (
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
  // Bookkeeping
  // ---------------------------------------------------------------------------
  tb_case       test_case;
  tb_scoreboard scoreboard;

  longint       cycle;
  int unsigned  sof_queued = 0;
  int unsigned  sof_accepted;
  bit           waiting = 0;
  int unsigned  idle_cycles;
  bit           ending = 0;

  // Last input beat of every job, by job order
  longint       job_last_beat              [$];

  longint       first_result_cycle;
  longint       last_result_cycle;
  int unsigned  results_done;
  longint       worst_latency;
  int           worst_latency_result;
  int unsigned  latency_count;
  int unsigned  results_lost = 0;
  int unsigned  results_scored = 0;

  `include "tb_sweep.svh"

  // Jobs, results and the watchdog, once per rising edge
  initial begin
    cycle                = 0;
    sof_accepted         = 0;
    idle_cycles          = 0;
    first_result_cycle   = -1;
    last_result_cycle    = -1;
    results_done         = 0;
    worst_latency        = -1;
    worst_latency_result = -1;
    latency_count        = 0;
    forever begin
      @(posedge clk);
      track_jobs();
      track_admission();
      track_access();
      score_result();
      check_progress();
      cycle++;
    end
  end

  // Every start of frame that is accepted becomes one job
  function automatic void track_jobs();
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (s_axis_tuser[0]) begin
        job_last_beat.push_back(-1);
        sof_accepted++;
      end
      if (s_axis_tlast && job_last_beat.size() != 0 && job_last_beat[job_last_beat.size()-1] < 0)
        job_last_beat[job_last_beat.size()-1] = cycle;
    end
  endfunction

  // Score each result and time the four-beat ones
  function automatic void score_result();
    string  reason;
    int     index;
    longint latency;
    if (!rst_n || !result_valid || scoreboard == null) return;
    index  = int'(scoreboard.received);
    reason = scoreboard.check(result_beats, result_last, result_words);
    if (reason != "") fail(reason);

    // The sink registers a result one cycle after its last beat
    if (first_result_cycle < 0) first_result_cycle = cycle - 1;
    last_result_cycle = cycle - 1;
    results_done++;
    results_scored++;
    if (result_beats == 4 && result_last && index < job_last_beat.size()
        && job_last_beat[index] >= 0) begin
      latency = cycle - 1 - job_last_beat[index];
      latency_count++;
      if (latency > worst_latency) begin
        worst_latency        = latency;
        worst_latency_result = index;
      end
    end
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
  // Commands
  // ---------------------------------------------------------------------------
  // Choice of the last run of R2 reads: 0 none yet, 1 first value, 2 second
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
    where  = $sformatf("stim.txt line %0d", command.line);
    masked = read_data & command.mask;
    if (command.kind == CMD_READ_EITHER) begin
      choice = 0;
      if (masked === command.data) choice = 1;
      if (masked === command.other && command.other !== command.data) choice = 2;
      if (error !== 1'b0) fail($sformatf("%s: read %03h gave PSLVERR", where, command.addr));
      else if (choice == 0)
        fail($sformatf(
             "%s: read %03h gave %08h, masked %08h, expected %08h or %08h under mask %08h",
             where,
             command.addr,
             read_data,
             masked,
             command.data,
             command.other,
             command.mask
             ));
      else if (command.other !== command.data && either_choice != 0 && choice != either_choice)
        fail($sformatf(
             "%s: read %03h gave value %0d of two, the reads before it value %0d",
             where,
             command.addr,
             choice,
             either_choice
             ));
      if (command.other !== command.data && choice != 0) begin
        if (either_choice == 0)
          $display("%s: read %03h gave value %0d of two", where, command.addr, choice);
        either_choice = choice;
      end
    end else if (command.kind == CMD_WRITE) begin
      if (error !== command.expect_error)
        fail($sformatf(
             "%s: write %03h data %08h strobes %h gave PSLVERR %b, expected %b",
             where,
             command.addr,
             command.data,
             command.strb,
             error,
             command.expect_error
             ));
    end else begin
      if (error !== command.expect_error)
        fail($sformatf(
             "%s: read %03h gave PSLVERR %b, expected %b",
             where,
             command.addr,
             error,
             command.expect_error
             ));
      else if (!command.expect_error && masked !== command.data)
        fail($sformatf(
             "%s: read %03h gave %08h, masked %08h, expected %08h under mask %08h",
             where,
             command.addr,
             read_data,
             read_data & command.mask,
             command.data,
             command.mask
             ));
    end
  endfunction

  task automatic flip_bit(input command_t command);
    @(negedge clk);
    case (command.memory)
      0: begin
        dut.u_ctrl.u_mem.u_slot0_ram.u_model.mem[command.word][command.bit_index] =
            ~dut.u_ctrl.u_mem.u_slot0_ram.u_model.mem[command.word][command.bit_index];
      end
      1: begin
        dut.u_ctrl.u_mem.u_slot1_ram.u_model.mem[command.word][command.bit_index] =
            ~dut.u_ctrl.u_mem.u_slot1_ram.u_model.mem[command.word][command.bit_index];
      end
      default: begin
        dut.u_ctrl.u_mem.u_pattern_ram.u_model.mem[command.word][command.bit_index] =
            ~dut.u_ctrl.u_mem.u_pattern_ram.u_model.mem[command.word][command.bit_index];
      end
    endcase
  endtask

  // Jobs whose result has not fully left by now are lost, together with the
  // queued frames, so their expected results are skipped.
  function automatic void assert_reset(input int unsigned cycles);
    rst_n = 1'b0;
    u_source.flush();
    frame_beat = 0;
    $display("reset at cycle %0d for %0d cycles skips results %0d to %0d", cycle, cycles,
             results_done, int'(sof_queued) - 1);
    results_lost += sof_queued - results_done;
    scoreboard.received = sof_queued;
    results_done = sof_queued;
    sof_accepted = sof_queued;
    while (job_last_beat.size() > int'(sof_queued)) void'(job_last_beat.pop_back());
    while (job_last_beat.size() < int'(sof_queued)) job_last_beat.push_back(-1);
  endfunction

  // The next command starts in the first cycle after reset
  task automatic apply_reset(input int unsigned cycles);
    do @(negedge clk); while (result_valid);
    assert_reset(cycles);
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The frame and the APB access after RSTA are both presented at the first
  // rising edge after rst_n rises, which falls in the synchronizer cycles.
  task automatic reset_with_access(input int unsigned cycles, input command_t first,
                                   input command_t second);
    command_t access;
    command_t frame;
    if (first.kind == CMD_FRAME) begin
      frame  = first;
      access = second;
    end else begin
      frame  = second;
      access = first;
    end
    do @(negedge clk); while (result_valid);
    assert_reset(cycles);
    repeat (cycles) @(negedge clk);
    queue_frame(frame);
    u_source.present_next();
    rst_n = 1'b1;
    fork
      apb_command(access, 1);
      begin
        @(negedge clk);
        if (!(psel && s_axis_tvalid))
          fail($sformatf(
               "stim.txt line %0d: first access after reset not presented (psel %b tvalid %b)",
               access.line,
               psel,
               s_axis_tvalid
               ));
      end
    join
  endtask

  // Frames of the skipped steps of a sweep, whose results never come
  function automatic void skip_results(input int unsigned frames);
    sof_queued += frames;
    sof_accepted += frames;
    results_done += frames;
    scoreboard.received += frames;
    repeat (frames) job_last_beat.push_back(-1);
  endfunction

  // Beats first to first + count - 1 of a frame command
  task automatic queue_beats(input command_t command, input int unsigned first,
                             input int unsigned count);
    for (int unsigned b = first; b < first + count; b++) begin
      u_source.queue_beat(test_case.beats[command.first_beat+b]);
      if (test_case.beats[command.first_beat+b].user[0]) sof_queued++;
    end
  endtask

  task automatic queue_frame(input command_t command);
    for (int b = 0; b < int'(command.count); b++) begin
      u_source.queue_beat(test_case.beats[command.first_beat+b]);
      if (test_case.beats[command.first_beat+b].user[0]) sof_queued++;
    end
  endtask

  task automatic check_irq(input command_t command);
    @(negedge clk);
    if (irq !== command.data[0])
      fail($sformatf(
           "stim.txt line %0d: irq is %b, expected %0d", command.line, irq, command.data[0]));
  endtask

  task automatic run_commands();
    int unsigned limit;
    command_t    command;
    int          index;
    index = 0;
    while (index < test_case.commands.size()) begin
      command = test_case.commands[index];
      index++;
      if (command.kind != CMD_READ_EITHER) either_choice = 0;
      case (command.kind)
        CMD_WRITE, CMD_READ, CMD_READ_EITHER: apb_command(command);
        CMD_FRAME: begin
          @(negedge clk);
          queue_frame(command);
        end
        CMD_SYNC: begin
          limit   = sof_queued < test_case.results.size() ? sof_queued : test_case.results.size();
          waiting = 1;
          do @(negedge clk); while (!source_idle || results_done < limit);
          waiting = 0;
        end
        CMD_SENT: begin
          waiting = 1;
          do @(negedge clk); while (!source_idle);
          waiting = 0;
        end
        CMD_WAIT: repeat (command.count) @(negedge clk);
        CMD_RESET: apply_reset(command.count);
        CMD_RESET_ACCESS: begin
          reset_with_access(command.count, test_case.commands[index], test_case.commands[index+1]);
          index += 2;
        end
        CMD_RESET_WRITE, CMD_ADMIT, CMD_ABORT_PAIR, CMD_STEP, CMD_SWEEP_END:
          run_sweep_command(command, index);
        CMD_IRQ: check_irq(command);
        CMD_SINK: begin
          @(negedge clk);
          if (command.data[0]) u_sink.release_hold();
          else u_sink.hold_after(command.count);
        end
        default: flip_bit(command);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of case
  // ---------------------------------------------------------------------------
  function automatic void finish_case();
    longint span;
    real    interval;
    string  name;
    ending = 1;
    name   = test_case == null ? "unknown" : test_case.name;

    if (results_lost != 0) $display("reset: %0d expected results skipped", results_lost);
    if (scoreboard != null && scoreboard.aborted != 0)
      $display("abort: %0d results aborted in place of the expected ones", scoreboard.aborted);
    if (latency_count != 0)
      $display(
          "latency: worst %0d cycles (result %0d) over %0d four-beat results",
          worst_latency,
          worst_latency_result,
          latency_count
      );
    else $display("latency: no four-beat result measured");
    span = last_result_cycle - first_result_cycle;
    if (results_scored >= 2) begin
      interval = real'(span) / real'(results_scored - 1);
      $display("interval: %0.2f cycles per result over %0d results (%0d cycles)", interval,
               results_scored, span);
    end else begin
      $display("interval: fewer than two results");
    end

    if (failure_count == 0 && check_latency) begin
      if (latency_count == 0) fail("latency limit given but no four-beat result was measured");
      else if (worst_latency > longint'(max_latency))
        fail($sformatf("latency %0d cycles exceeds %0d", worst_latency, max_latency));
    end
    if (failure_count == 0 && check_interval) begin
      if (results_scored < 2) fail("interval limit given but fewer than two results");
      else if (span > longint'(max_interval) * (longint'(results_scored) - 1))
        fail($sformatf("interval %0.2f cycles exceeds %0d", interval, max_interval));
    end

    if (failure_count == 0) begin
      $display("CASE %s PASS", name);
      $finish;
    end else begin
      if (failure_count > 1) $display("%0d errors in all", failure_count);
      $display("CASE %s FAIL: %s", name, first_failure);
      $fatal(1, "case failed");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    string folder;

    rst_n = 1'b1;
    if (!$value$plusargs("case=%s", folder)) begin
      test_case = new("unknown");
      fail("no +case=<folder> given");
    end else begin
      test_case  = new(folder);
      scoreboard = new();
      if (test_case.read_plusargs() && test_case.read_stim()) void'(test_case.read_expect());
      void'(test_case.get_number("seed", seed));
      void'(test_case.get_number("src_gap", src_gap));
      void'(test_case.get_number("sink_stall", sink_stall));
      void'(test_case.get_number("watchdog", watchdog));
      void'(test_case.get_number("drain", drain));
      check_latency  = test_case.get_number("max_latency", max_latency);
      check_interval = test_case.get_number("max_interval", max_interval);
      if (test_case.error != "") fail(test_case.error);
      if (src_gap > 99 || sink_stall > 99) fail("src_gap and sink_stall must be below 100");
      foreach (test_case.results[i]) scoreboard.expected.push_back(test_case.results[i]);
    end

    // Drop reset before the first edge, so that asynchronous resets see a
    // falling edge rather than a flop sampling its start value.
    #(HalfPeriod / 2) rst_n = 1'b0;

    if (failure_count == 0) begin
      $display(
          "case %s: %0d commands, %0d beats, %0d results, seed %0d, src_gap %0d, sink_stall %0d",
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
             "%0d start-of-frame beats for %0d expected results",
             sof_queued,
             test_case.results.size()
             ));
      finish_case();
    end
  end

endmodule
