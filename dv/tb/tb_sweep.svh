// =============================================================================
// tb_sweep.svh : abort pairs and memory-write reset sweeps
// =============================================================================

  // ---------------------------------------------------------------------------
  // Timed commands
  // ---------------------------------------------------------------------------
  // APB access cycles, for the spacing of abort pairs
  function automatic void track_access();
    if (rst_n && psel && penable && pready) begin
      previous_access_cycle = access_cycle;
      access_cycle          = cycle;
      access_count++;
      if (pslverr) access_errors++;
    end
  endfunction

  // Wait for the admission of the given number of frames, then the delay
  task automatic wait_admitted(input command_t command);
    int unsigned target;
    target  = frames_admitted + command.count;
    waiting = 1;
    do @(negedge clk); while (frames_admitted < target);
    waiting = 0;
    repeat (command.delay) @(negedge clk);
  endtask

  // Two CONTROL.ABORT writes whose access cycles are delay cycles apart, and
  // the frame after the command. Its first beat is presented so that it is
  // taken count cycles after the first access cycle, and the rest once the
  // second abort has taken effect. The expected results hold for these
  // cycles only, so they are checked.
  task automatic abort_pair(input command_t command, input command_t frame);
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [APB_DATA_W-1:0] read_data;
    logic                         error;
    /* verilator lint_on UNUSEDSIGNAL */
    string                        where;
    int unsigned                  accesses;
    int unsigned                  errors;
    int unsigned                  first_beats;

    where = $sformatf("stim.txt line %0d", command.line);
    if (src_gap != 0 || sink_stall != 0) fail({where, ": AB2 needs src_gap and sink_stall 0"});
    @(negedge clk);
    accesses    = access_count;
    errors      = access_errors;
    first_beats = sof_accepted;
    u_apb.post(1'b1, ControlAddr, ControlAbort, '1);
    while (!(psel && penable && pready)) @(negedge clk);

    // Falling edge k lies in the k-th cycle after the first access cycle,
    // and the second abort takes effect in cycle delay + 1
    for (int k = 0; k <= int'(command.delay) + 1; k++) begin
      if (k > 0) @(negedge clk);
      if (k == int'(command.delay) - 2) u_apb.post(1'b1, ControlAddr, ControlAbort, '1);
      if (k == int'(command.count) - 1) begin
        queue_beats(frame, 0, 1);
        u_source.present_next();
      end
    end
    queue_beats(frame, 1, frame.count - 1);
    u_apb.collect(read_data, error);
    if (sof_accepted == first_beats)
      fail($sformatf("%s: first beat not taken before the second abort took effect", where));
    $display("abort pair: accesses in cycles %0d and %0d, first beat taken in cycle %0d",
             previous_access_cycle, access_cycle, sof_cycle);

    if (access_count != accesses + 2 || access_errors != errors)
      fail($sformatf(
           "%s: %0d CONTROL.ABORT accesses, %0d with PSLVERR, expected 2 without",
           where,
           access_count - accesses,
           access_errors - errors
           ));
    else if (access_cycle - previous_access_cycle != longint'(command.delay)
             || sof_cycle - previous_access_cycle != longint'(command.count))
      fail($sformatf(
           "%s: second access and first beat at +%0d and +%0d cycles, expected +%0d and +%0d",
           where,
           access_cycle - previous_access_cycle,
           sof_cycle - previous_access_cycle,
           command.delay,
           command.count
           ));
  endtask

  // A sweep of resets in a memory write ends at the first step whose reset
  // fell after the write had completed. Its later steps are skipped, and the
  // results of their frames with them.
  task automatic skip_sweep(inout int index);
    command_t    skipped;
    int unsigned frames;
    int unsigned steps;
    frames  = 0;
    steps   = 1;
    skipped = test_case.commands[index-1];
    if (!source_idle || results_done != sof_queued)
      fail($sformatf("stim.txt line %0d: sweep skipped with frames in flight", skipped.line));
    while (test_case.commands[index].kind != CMD_SWEEP_END) begin
      skipped = test_case.commands[index];
      if (skipped.kind == CMD_STEP) steps++;
      if (skipped.kind == CMD_FRAME) begin
        for (int b = 0; b < int'(skipped.count); b++) begin
          frames += int'(test_case.beats[skipped.first_beat+b].user[0]);
        end
      end
      index++;
    end
    sweep_skipped += steps;
    sweep_results += frames;
    skip_results(frames);
  endtask

  function automatic void end_sweep(input command_t command);
    $display("sweep ending at stim.txt line %0d: %0d steps run, %0d skipped with %0d results",
             command.line, sweep_steps, sweep_skipped, sweep_results);
    if (!sweep_done)
      fail($sformatf(
           "stim.txt line %0d: sweep ended before a reset fell after the write's end", command.line
           ));
    sweep_open    = 0;
    sweep_done    = 0;
    sweep_steps   = 0;
    sweep_skipped = 0;
    sweep_results = 0;
  endfunction
