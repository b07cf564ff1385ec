// =============================================================================
// tb_grand_top.sv : ORBGRAND top-level testbench replaying one case
// =============================================================================

module tb_grand_top;

  import hdo_pkg::*;
  import hdo_grand_pkg::*;
  import tb_top_pkg::*;
  import tb_grand_pkg::*;

  `include "tb_grand_bench.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ControlAddr = 12'h004;
  localparam logic [APB_DATA_W-1:0] ControlAbort = 32'h1;
  localparam logic [APB_ADDR_W-1:0] MemCmdAddr = 12'h034;
  localparam logic [APB_DATA_W-1:0] MemCmdWrite = 32'h1;

  int unsigned max_latency_base = 0;
  int unsigned max_interval = 0;
  bit          check_latency = 0;
  bit          check_interval = 0;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  longint      cycle = 0;
  int unsigned results_lost = 0;

  // Per job, in job order: the cycle of its last input beat and the cycle in
  // which the control unit took its search record (-1 while not seen)
  longint      job_last_beat              [$];
  longint      job_record                 [$];

  // Jobs admitted so far and the job that the next search record belongs to.
  // An abort drops every admitted job that has no record yet.
  int unsigned admitted = 0;
  int unsigned record_job = 0;

  longint      first_result_cycle = -1;
  longint      last_result_cycle = -1;
  int unsigned results_scored = 0;
  int unsigned latency_count = 0;
  longint      worst_latency = -1;
  int          worst_latency_result = -1;
  longint      worst_excess = 0;
  int          worst_excess_result = -1;

  `include "tb_sweep.svh"

  // Jobs, search records, results and the watchdog, once per rising edge
  initial begin
    forever begin
      @(posedge clk);
      count_frame();
      track_jobs();
      track_admission();
      track_access();
      track_records();
      time_result(score_result());
      check_progress();
      cycle++;
    end
  end

  // The last input beat of each job
  function automatic void track_jobs();
    int last;
    if (!rst_n || !(s_axis_tvalid && s_axis_tready)) return;
    if (s_axis_tuser[0]) begin
      job_last_beat.push_back(-1);
      job_record.push_back(-1);
    end
    last = job_last_beat.size() - 1;
    if (s_axis_tlast && last >= 0 && job_last_beat[last] < 0) job_last_beat[last] = cycle;
  endfunction

  // The end of each job's search, seen at the top-level record handshake
  function automatic void track_records();
    if (!rst_n) return;
    if (dut.ingest_ctrl_admit === 1'b1) admitted++;
    if (dut.search_ctrl_valid === 1'b1 && dut.ctrl_search_ready === 1'b1) begin
      if (record_job < job_record.size()) job_record[record_job] = cycle;
      record_job++;
    end
    if (dut.ctrl_all_flush === 1'b1) record_job = admitted;
  endfunction

  // Time every scored result, and check the latency of those that carry a
  // codeword
  function automatic void time_result(input int index);
    longint start;
    longint latency;
    longint excess;
    longint limit;
    if (index < 0) return;

    // The sink registers a result one cycle after its last beat
    if (first_result_cycle < 0) first_result_cycle = cycle - 1;
    last_result_cycle = cycle - 1;
    results_scored++;

    if (result_beats < 2 || index >= scoreboard.expected.size()) return;
    if (index >= job_last_beat.size() || job_last_beat[index] < 0) begin
      if (check_latency)
        fail($sformatf("result %0d: the last input beat of its job was not seen", index));
      return;
    end
    start = job_last_beat[index];
    if (index > 0 && job_record[index-1] > start) start = job_record[index-1];
    latency = cycle - 1 - start;
    excess  = latency - longint'(scoreboard.expected[index].heads);
    latency_count++;
    if (latency > worst_latency) begin
      worst_latency        = latency;
      worst_latency_result = index;
    end
    if (worst_excess_result < 0 || excess > worst_excess) begin
      worst_excess        = excess;
      worst_excess_result = index;
    end
    limit = longint'(max_latency_base) + longint'(scoreboard.expected[index].heads);
    if (check_latency && latency > limit)
      fail($sformatf(
           "result %0d: latency %0d cycles exceeds %0d + H = %0d",
           index,
           latency,
           max_latency_base,
           limit
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Resets and memory bit flips
  // ---------------------------------------------------------------------------
  task automatic flip_bit(input command_t command);
    @(negedge clk);
    dut.u_ctrl.u_mem.u_ram.u_model.mem[command.word][command.bit_index] =
        ~dut.u_ctrl.u_mem.u_ram.u_model.mem[command.word][command.bit_index];
  endtask

  // Jobs whose result has not fully left by now are lost, together with the
  // queued frames, so their expected results are skipped.
  function automatic void assert_reset(input int unsigned cycles);
    rst_n = 1'b0;
    u_source.flush();
    frame_beat = 0;
    if (sof_queued > results_done)
      $display(
          "reset at cycle %0d for %0d cycles skips results %0d to %0d",
          cycle,
          cycles,
          results_done,
          sof_queued - 1
      );
    else $display("reset at cycle %0d for %0d cycles", cycle, cycles);
    results_lost += sof_queued - results_done;
    scoreboard.received = sof_queued;
    results_done        = sof_queued;
    sof_accepted        = sof_queued;
    while (job_last_beat.size() > int'(sof_queued)) begin
      void'(job_last_beat.pop_back());
      void'(job_record.pop_back());
    end
    while (job_last_beat.size() < int'(sof_queued)) begin
      job_last_beat.push_back(-1);
      job_record.push_back(-1);
    end
    admitted   = sof_queued;
    record_job = sof_queued;
  endfunction

  // The next command starts in the first cycle after reset
  task automatic apply_reset(input int unsigned cycles);
    do @(negedge clk); while (result_valid);
    assert_reset(cycles);
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The frame and the access after RSTA are both presented at the first
  // rising edge after rst_n rises, which falls in the synchronizer cycles.
  task automatic reset_with_access(input int unsigned cycles, input command_t first,
                                   input command_t second);
    command_t access;
    command_t frame;
    frame  = first.kind == CMD_FRAME ? first : second;
    access = first.kind == CMD_FRAME ? second : first;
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
    admitted += frames;
    record_job += frames;
    repeat (frames) begin
      job_last_beat.push_back(-1);
      job_record.push_back(-1);
    end
  endfunction

  // Beats first to first + count - 1 of a frame command
  task automatic queue_beats(input command_t command, input int unsigned first,
                             input int unsigned count);
    grand_beat_t beat;
    for (int unsigned b = first; b < first + count; b++) begin
      beat = test_case.beats[command.first_beat+b];
      u_source.queue_beat(beat);
      if (beat.user[0]) sof_queued++;
    end
  endtask

  task automatic run_other_command(input command_t command, inout int index);
    case (command.kind)
      CMD_RESET: apply_reset(command.count);
      CMD_RESET_ACCESS: begin
        reset_with_access(command.count, test_case.commands[index], test_case.commands[index+1]);
        index += 2;
      end
      CMD_RESET_WRITE, CMD_ADMIT, CMD_ABORT_PAIR, CMD_STEP, CMD_SWEEP_END:
        run_sweep_command(command, index);
      default: flip_bit(command);
    endcase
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
    if (latency_count != 0) begin
      $display("latency: worst %0d cycles (result %0d) over %0d results with a codeword",
               worst_latency, worst_latency_result, latency_count);
      $display("latency minus H: worst %0d cycles (result %0d)", worst_excess, worst_excess_result);
    end else begin
      $display("latency: no result with a codeword measured");
    end
    span     = last_result_cycle - first_result_cycle;
    interval = 0.0;
    if (results_scored >= 2) begin
      interval = real'(span) / real'(results_scored - 1);
      $display("interval: %0.2f cycles per result over %0d results (%0d cycles)", interval,
               results_scored, span);
    end else begin
      $display("interval: fewer than two results");
    end

    if (failure_count == 0 && check_latency && latency_count == 0)
      fail("latency limit given but no result with a codeword was measured");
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
    if (load_case()) begin
      check_latency  = test_case.get_number("max_latency_base", max_latency_base);
      check_interval = test_case.get_number("max_interval", max_interval);
      check_case();
    end
    run_case();
  end

endmodule
