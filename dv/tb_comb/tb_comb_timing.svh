// =============================================================================
// tb_comb_timing.svh : measurements and release sweep of the testbench
// =============================================================================

// Included in the body of tb_comb_top, whose ports, components, tracker and
// case commands it uses.

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  int unsigned latency_count = 0;
  longint      latency_worst = -1;
  int          latency_beat = -1;

  int          rate_previous = -1;
  longint      rate_tokens = 0;
  bit          rate_fed = 0;
  int          rate_window = -1;
  int unsigned rate_count = 0;
  longint      rate_worst = -1;
  int          rate_packet = -1;

  int unsigned same_count = 0;
  longint      same_worst = -1;
  int          same_packet = -1;

  function automatic void measure_latency(input tb_flow_t flow);
    longint latency;
    if (flow.window < 0 || flow.window != window || !window_open) return;
    latency = flow.presented - flow.accepted;
    latency_count++;
    if (latency > latency_worst) begin
      latency_worst = latency;
      latency_beat  = int'(scoreboard.received) - 1;
    end
    if (check_latency && latency > longint'(max_latency))
      fail($sformatf(
           "beat %0d presented %0d cycles after its acceptance, limit %0d",
           scoreboard.received - 1,
           latency,
           max_latency
           ));
  endfunction

  function automatic void measure_rate_cycle(input bit token);
    rate_tokens += longint'(token);
    rate_fed &= s_axis_tvalid;
  endfunction

  // At the admission of a packet: the idle accepting cycles since the SOF of
  // the packet before it, and the same-process bound
  function automatic void admit(input int id);
    tb_packet_t packet;
    tb_packet_t previous;
    longint     idle;
    longint     limit;
    longint     gap;
    bit         fresh;

    packet            = tracker.packets[id];
    cover_next.admit  = 1'b1;
    cover_next.op     = packet.job.op;
    cover_next.entry  = packet.entry;
    cover_next.nb_one = packet.job.nb_m1 == '0;
    cover_next.nb_max = packet.job.nb_m1 == '1;
    if (id == 0) return;
    previous = tracker.packets[id-1];

    // Rate over STORE and COMBINE packets, each frame exactly its packet, and
    // the next packet of a process that none of the four before it has
    fresh = 1;
    for (int back = 1; back <= 4 && back <= id; back++)
      fresh &= tracker.packets[id-back].job.proc != packet.job.proc;
    if (rate_previous == id - 1 && rate_fed && window_open && rate_window == window && fresh
      && packet.job.op inside {OP_STORE, OP_COMBINE}
      && previous.job.op inside {OP_STORE, OP_COMBINE} && previous.frame_error == FRAME_OK
      && !previous.trailing) begin
      idle  = cycle - previous.admitted - rate_tokens;
      limit = previous.job.nb_m1[0] ? 0 : longint'(max_idle);
      rate_count++;
      if (idle > rate_worst) begin
        rate_worst  = idle;
        rate_packet = id - 1;
      end
      if (check_rate && idle > limit)
        fail($sformatf(
             "packet %0d (%s): %0d idle accepting cycles before the next SOF, limit %0d",
             id - 1,
             job_text(
                 previous.job
             ),
             idle,
             limit
             ));
    end
    rate_previous = id;
    rate_tokens   = 0;
    rate_fed      = 1;
    rate_window   = window_open ? window : -1;

    // A COMBINE whose SOF was waiting when the packet before it, of the same
    // process, took its last beat or its close
    if (packet.job.op == OP_COMBINE && previous.job.proc == packet.job.proc
      && previous.end_accepted >= 0 && packet.sof_taken <= previous.end_accepted
      && previous.end_window == window && window_open) begin
      gap = cycle - previous.end_accepted;
      same_count++;
      if (gap > same_worst) begin
        same_worst  = gap;
        same_packet = id;
      end
      if (check_same && gap > longint'(max_same))
        fail($sformatf(
             "packet %0d (%s): SOF accepted %0d cycles after the last beat before it, limit %0d",
             id,
             job_text(
                 packet.job
             ),
             gap,
             max_same
             ));
    end
  endfunction

  function automatic string limit_text(input bit given, input int unsigned limit);
    return given ? $sformatf("limit %0d", limit) : "no limit";
  endfunction

  function automatic void report_measurements();
    if (latency_count != 0)
      $display(
          "latency: worst %0d cycles (beat %0d) over %0d beats, %s",
          latency_worst,
          latency_beat,
          latency_count,
          limit_text(
              check_latency, max_latency
          )
      );
    else $display("latency: not measured");
    if (rate_count != 0)
      $display(
          "rate: worst %0d idle cycles (packet %0d) over %0d packets, %s after odd NB",
          rate_worst,
          rate_packet,
          rate_count,
          limit_text(
              check_rate, max_idle
          )
      );
    else $display("rate: not measured");
    if (same_count != 0)
      $display(
          "same process: worst %0d cycles (packet %0d) over %0d packets, %s",
          same_worst,
          same_packet,
          same_count,
          limit_text(
              check_same, max_same
          )
      );
    else $display("same process: not measured");

    // A limit that was given must have been applied
    if (failure_count != 0) return;
    if (check_latency && latency_count == 0) fail("latency limit given but no beat was measured");
    if (check_rate && rate_count == 0) fail("idle limit given but no packet was measured");
    if (check_same && same_count == 0) fail("same-process limit given but no packet was measured");
  endfunction

  // ---------------------------------------------------------------------------
  // Release sweep
  // ---------------------------------------------------------------------------
  // From a state with nothing valid, two STORE packets of NB 2 and one
  // process are sent back to back, and a RELEASE of that process reaches its
  // access cycle at an offset from the first SOF's s_axis transfer. A second
  // sweep releases one process while a packet of another one commits. The
  // expected entries come from the release rule applied by the tracker
  // to the cycles seen.
  longint unsigned sweep_state;
  int unsigned     meet_count         [Meetings];
  int unsigned     sweep_releases = 0;

  task automatic register_check(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] data,
                                input logic [APB_DATA_W-1:0] mask);
    command_t command;
    command      = comb_command(write ? CMD_WRITE : CMD_READ, 0, 0);
    command.addr = addr;
    command.data = data;
    command.mask = mask;
    apb_command(command);
  endtask

  // STORE packets of NB 2 with random data, DOWN and SHIFT, and their output
  function automatic void store_packets(input logic [PROC_W-1:0] proc, input int count,
                                        output comb_beat_t beats[$]);
    comb_tuser_t user;
    comb_beat_t  beat;
    comb_out_t   output_beat;
    int          shift;
    beats.delete();
    shift = 0;
    for (int index = 0; index < 2 * count; index++) begin
      sweep_state  = random_next(sweep_state);
      beat.data    = sweep_state;
      sweep_state  = random_next(sweep_state);
      user         = comb_tuser_t'(sweep_state[COMB_TUSER_W-1:0]);
      user.down[0] = index % 2 == 0;
      if (index % 2 == 0) begin
        shift    = int'(sweep_state[40+:SHIFT_W]);
        user.job = '{nb_m1: NB_W'(1), shift: SHIFT_W'(shift), op: OP_STORE, proc: proc};
      end
      beat.user = user;
      beat.last = index % 2 == 1;
      beats.push_back(beat);
      output_beat = '{
          line: 0,
          reset: 0,
          data: store_beat(beat.data, shift),
          last: beat.last,
          user: user.down
      };
      scoreboard.expected.push_back(output_beat);
    end
  endfunction

  task automatic sweep_release(input int offset, input int delay, input logic [PROC_W-1:0] proc,
                               input int other);
    comb_beat_t                  beats     [$];
    int                          first;
    logic       [    PROC_W-1:0] target;
    longint                      start;
    string                       text;
    // Only the error flag of the RELEASE write is checked
    /* verilator lint_off UNUSEDSIGNAL */
    logic       [APB_DATA_W-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                        error;

    wait_out();
    register_check(1, AddrRelease, ReleaseAll, '0);
    register_check(0, AddrStatus, '0, StatusMask);
    if (other >= 0) begin
      store_packets(proc, 1, beats);
      queue_beats(beats);
      wait_out();
    end
    target = other >= 0 ? PROC_W'(other) : proc;
    store_packets(target, other >= 0 ? 1 : 2, beats);
    first = tracker.packets.size();

    @(negedge clk);
    repeat (delay) @(negedge clk);
    fork
      begin
        repeat (offset < 1 ? 1 - offset : 0) @(negedge clk);
        foreach (beats[b]) u_source.queue_beat(beats[b]);
      end
      begin
        repeat (offset > 1 ? offset - 1 : 0) @(negedge clk);
        u_apb.post(1'b1, AddrRelease, release_sweep == 2 ? ReleaseAll : APB_DATA_W'(proc), '1);
        u_apb.collect(read_data, error);
        if (error !== 1'b0) fail("release sweep: RELEASE write gave PSLVERR");
      end
    join
    wait_out();

    // Cycles counted from the s_axis transfer of the first SOF
    start = tracker.packets[first].sof_taken;
    text  = $sformatf("release sweep: process %0d", proc);
    if (other >= 0) text = {text, $sformatf(" while process %0d commits", other)};
    for (int id = first; id < tracker.packets.size(); id++)
      text = {
        text,
        $sformatf(
            ", SOF %0d admitted %0d committed %0d",
            id - first,
            tracker.packets[id].admitted - start,
            tracker.packets[id].committed - start
        )
      };
    $display("%s, access %0d, entry %08h", text, release_cycle - start, entry_word(
             tracker.entries[proc]));
    sweep_releases++;
    for (int m = 0; m < Meetings; m++) meet_count[m] += int'(release_meet[m]);

    register_check(0, AddrEntry + APB_ADDR_W'(4 * proc), entry_word(tracker.entries[proc]), '1);
    if (other >= 0)
      register_check(0, AddrEntry + APB_ADDR_W'(4 * other), entry_word(tracker.entries[other]), '1);
    register_check(0, AddrStatus, APB_DATA_W'(tracker.valid_count()) << 8, StatusMask);
  endtask

  task automatic run_sweep();
    int proc;
    sweep_state = random_seed(seed, 3);
    proc        = 0;
    for (int delay = 0; delay < 2; delay++) begin
      for (int offset = SweepFirst; offset <= SweepLast; offset++) begin
        sweep_release(offset, delay, PROC_W'(proc), -1);
        proc = (proc + 5) % COMB_PROCS;
      end
    end
    for (int delay = 0; delay < 2 && release_sweep == 1; delay++) begin
      for (int offset = OtherFirst; offset <= OtherLast; offset++) begin
        sweep_release(offset, delay, PROC_W'(proc), (proc + 1) % COMB_PROCS);
        proc = (proc + 5) % COMB_PROCS;
      end
    end

    $display("%s%s",
             $sformatf(
                 "release meetings: %0d at a SOF acceptance, %0d at a commit, %0d with two packets",
                 meet_count[MeetAdmit], meet_count[MeetCommit], meet_count[MeetTwo]),
             $sformatf(" in flight, %0d at a commit of another process, over %0d releases",
                       meet_count[MeetOther], sweep_releases));
    if (meet_count[MeetAdmit] == 0)
      fail("release sweep: no access in the cycle of a SOF acceptance");
    if (meet_count[MeetCommit] == 0) fail("release sweep: no access in the cycle of a commit");
    if (meet_count[MeetTwo] == 0) fail("release sweep: no access with two packets in flight");
    if (release_sweep == 1 && meet_count[MeetOther] == 0)
      fail("release sweep: no access in the cycle of another process's commit");
  endtask
