// =============================================================================
// tb_sweep.svh : admission and access tracking, abort pairs and memory-write
// reset sweeps, shared by the decoder and ORBGRAND testbenches
// =============================================================================
// Included in the module body after the bench's bookkeeping, whose names it
// uses. The bench defines fail, assert_reset, queue_beats and skip_results.

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Frames seen admitted (their second beat taken), the cycle of the last
  // first beat taken and of the last APB access cycle
  int unsigned frames_admitted = 0;
  int unsigned frame_beat = 0;
  longint      sof_cycle = -1;
  longint      access_cycle = -1;
  longint      previous_access_cycle = -1;
  int unsigned access_count = 0;
  int unsigned access_errors = 0;

  // Steps of the open sweep of memory-write resets
  bit          sweep_open = 0;
  bit          sweep_done = 0;
  int unsigned sweep_steps = 0;
  int unsigned sweep_skipped = 0;
  int unsigned sweep_results = 0;

  // ---------------------------------------------------------------------------
  // Tracking, once per rising edge
  // ---------------------------------------------------------------------------
  // The second beat is taken only once the first has been admitted
  function automatic void track_admission();
    if (!rst_n || !(s_axis_tvalid && s_axis_tready)) return;
    if (s_axis_tuser[0]) begin
      sof_cycle  = cycle;
      frame_beat = 1;
    end else if (frame_beat == 1) begin
      frames_admitted++;
      frame_beat = 2;
    end
    if (s_axis_tlast) frame_beat = 0;
  endfunction

  // APB access cycles, for the spacing of abort pairs
  function automatic void track_access();
    if (rst_n && psel && penable && pready) begin
      previous_access_cycle = access_cycle;
      access_cycle          = cycle;
      access_count++;
      if (pslverr) access_errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic run_sweep_command(input command_t command, inout int index);
    case (command.kind)
      CMD_RESET_WRITE: reset_in_write(command);
      CMD_ADMIT:       wait_admitted(command);
      CMD_ABORT_PAIR: begin
        abort_pair(command, test_case.commands[index]);
        index++;
      end
      CMD_STEP: begin
        if (!sweep_open) sweep_done = 0;
        sweep_open = 1;
        if (sweep_done) skip_sweep(index);
        else sweep_steps++;
      end
      CMD_SWEEP_END:   end_sweep(command);
      default: fail($sformatf("stim.txt line %0d: not a sweep command", command.line));
    endcase
  endtask

  // MEM_CMD write cut by a reset that asserts a quarter period after the
  // given rising edge of the transfer, counted from its setup phase. The
  // response is checked only where the transfer has completed, and such a
  // reset ends the open sweep.
  task automatic reset_in_write(input command_t command);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [APB_DATA_W-1:0] read_data;
    logic                  error;
    /* verilator lint_on UNUSEDSIGNAL */
    @(negedge clk);
    u_apb.post(1'b1, MemCmdAddr, MemCmdWrite, '1);
    @(posedge clk);
    repeat (command.delay) @(posedge clk);
    #(HalfPeriod / 2);
    $display("reset during a memory write, %0d edges into the transfer (psel %b penable %b%s)",
             command.delay, psel, penable, u_apb.outstanding() == 0 ? ", completed" : "");
    if (u_apb.outstanding() == 0) begin
      sweep_done = 1;
      if (u_apb.response_error !== 1'b0)
        fail($sformatf("stim.txt line %0d: memory write refused with PSLVERR", command.line));
    end
    assert_reset(command.count);
    u_apb.collect(read_data, error);
    repeat (command.count) @(negedge clk);
    rst_n = 1'b1;
  endtask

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
