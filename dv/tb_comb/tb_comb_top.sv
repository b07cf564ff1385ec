// =============================================================================
// tb_comb_top.sv : combining buffer top-level testbench replaying one case
// =============================================================================

module tb_comb_top;

  import hdo_pkg::*;
  import hdo_comb_pkg::*;
  import tb_top_pkg::*;
  import tb_comb_pkg::*;
  import tb_comb_track_pkg::*;

  `include "tb_comb_bench.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Release offsets from the first SOF's s_axis transfer to the access cycle
  localparam int SweepFirst = -2;
  localparam int SweepLast = 12;
  localparam int OtherFirst = 3;
  localparam int OtherLast = 10;

  // Acceptance of a packet beat to the write of its codes
  localparam int WriteDistance = 3;

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The monitor sets the events of a rising edge, and they are handed over at
  // the falling edge so that the cover points sample them without a race.
  tb_cover_t cover_next = '0;
  tb_cover_t cover_seen = '0;

  always @(negedge clk) cover_seen = cover_next;

  tb_comb_cov u_cov (
      .clk (clk),
      .seen(cover_seen)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  tb_comb_tracker                tracker;
  tb_flow_t                      outgoing           [$];

  longint                        cycle = 0;
  longint                        last_token = -8;
  int                            window = 0;
  bit                            window_open = 0;
  int unsigned                   idle_cycles = 0;

  // The last RELEASE access
  longint                        release_cycle = -1;
  logic           [Meetings-1:0] release_meet = '0;

  // The last beats accepted that write a bank
  typedef struct {
    longint accepted;
    int     bank;
  } tb_write_beat_t;

  tb_write_beat_t write_beats[$];

  initial begin
    tracker = new();
    forever begin
      @(posedge clk);
      cover_next = '0;
      if (rst_n) begin
        track_window();
        take_input();
        accept_token();
        commit_packet();
        register_access();
        send_output();
        check_progress();
      end else begin
        idle_cycles = 0;
      end
      cycle++;
    end
  end

  function automatic int unsigned in_block();
    return tracker.waiting.size() + outgoing.size();
  endfunction

  // The window opens with m_axis_tready held high and nothing on its way out
  function automatic void track_window();
    if (window_open && !(steady && m_axis_tready)) begin
      window_open = 0;
      window++;
    end else if (!window_open && steady && m_axis_tready && outgoing.size() == 0) begin
      window_open = 1;
    end
  endfunction

  function automatic void take_input();
    comb_beat_t beat;
    if (!(s_axis_tvalid && s_axis_tready)) return;
    beat.data        = s_axis_tdata;
    beat.last        = s_axis_tlast;
    beat.user        = s_axis_tuser;
    cover_next.frame = tracker.take(beat, cycle);
  endfunction

  function automatic logic [WORD_W-1:0] bank_word(input int unsigned bank,
                                                  input logic [WORD_ADDR_W-1:0] word);
    if (bank == 0) return u_dut.u_store.g_bank[0].u_ram.u_model.mem[word];
    return u_dut.u_store.g_bank[1].u_ram.u_model.mem[word];
  endfunction

  function automatic void accept_token();
    tb_input_t               entry;
    tb_packet_t              packet;
    logic       [WORD_W-1:0] word;
    string                   reason;

    if ($isunknown(u_dut.ingest_all_token_valid_s0)) fail("acceptance probe unknown");
    if (u_dut.ingest_all_token_valid_s0 !== 1'b1) begin
      measure_rate_cycle(0);
      return;
    end
    if (u_dut.ingest_all_token_s0.beat !== 1'b1) begin
      reason = tracker.close(cycle, window_open ? window : -1);
      if (reason != "") fail(reason);
      measure_rate_cycle(1);
      last_token = cycle;
      return;
    end

    reason =
        tracker.accept(u_dut.ingest_all_token_s0.first, cycle, window_open ? window : -1, entry);
    if (reason != "") begin
      fail(reason);
      return;
    end
    if (entry.packet >= 0) begin
      packet = tracker.packets[entry.packet];
      if (entry.index == 0) admit(entry.packet);

      if (packet.job.op inside {OP_STORE, OP_COMBINE}) begin
        write_beats.push_back('{accepted: cycle, bank: entry.index % COMB_BANKS});
        if (write_beats.size() > WriteDistance + 1) void'(write_beats.pop_front());
      end

      // A memory beat that waited one cycle with credits to spare, other than
      // a SOF that the interlock may hold
      if ((packet.job.op inside {OP_STORE, OP_COMBINE} || packet.copy == COPY_USED)
          && !(entry.index == 0 && packet.job.op inside {OP_COMBINE, OP_FINAL})
          && entry.taken <= cycle - 2 && last_token < cycle - 1 && outgoing.size() <= 4)
        cover_next.phase_slip = 1'b1;

      if (packet.copy == COPY_USED) begin
        word =
            bank_word(entry.index % 2, {packet.job.proc, (WORD_ADDR_W - PROC_W)'(entry.index / 2)});
        cover_next.parity = {
          ^{word[CODES_W+1], word[CODES_W-1:CODES_W/2]}, ^{word[CODES_W], word[CODES_W/2-1:0]}
        };
      end
    end
    measure_rate_cycle(1);
    outgoing.push_back('{accepted: cycle, presented: -1, window: window_open ? window : -1,
                       packet: entry.packet});
    last_token = cycle;
  endfunction

  function automatic void commit_packet();
    string reason;
    if ($isunknown(u_dut.merge_ctrl_commit_valid_s4)) fail("commit probe unknown");
    if (u_dut.merge_ctrl_commit_valid_s4 !== 1'b1) return;
    reason = tracker.commit(u_dut.merge_ctrl_commit_s4.job, cycle);
    if (reason != "") fail(reason);
  endfunction

  // A RELEASE write with PSTRB[0] set, in its access cycle
  function automatic void register_access();
    if (!(psel && penable && pready && pwrite && pstrb[0]
          && paddr[APB_ADDR_W-1:2] == AddrRelease[APB_ADDR_W-1:2]))
      return;
    release_cycle   = cycle;
    release_meet    = tracker.release_access(pwdata[8] && pstrb[1], pwdata[PROC_W-1:0], cycle);
    cover_next.meet = release_meet;
  endfunction

  function automatic void send_output();
    int       packet;
    int       shift;
    tb_flow_t flow;
    string    reason;
    if (m_axis_tvalid !== 1'b1) return;
    if (outgoing.size() != 0 && outgoing[0].presented < 0) outgoing[0].presented = cycle;
    if (m_axis_tready !== 1'b1) return;

    // Output scaling of each SHIFT, from the expected beat
    if (outgoing.size() != 0 && outgoing[0].packet >= 0 && scoreboard.due() != 0) begin
      packet = outgoing[0].packet;
      shift  = int'(tracker.packets[packet].job.shift);
      if (tracker.packets[packet].job.op != OP_PASS) begin
        cover_next.shift_seen[shift] = 1'b1;
        for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
          if (lane_value(
                  scoreboard.expected[0].data[lane*LANE_W+:SOFT_W]
              ) inside {output_limit(
                  shift
              ), -output_limit(
                  shift
              )})
            cover_next.shift_limit[shift] = 1'b1;
        end
      end
    end

    reason = scoreboard.check(m_axis_tdata, m_axis_tlast, m_axis_tuser);
    if (reason != "") fail(reason);
    if (outgoing.size() == 0) return;
    flow = outgoing.pop_front();
    measure_latency(flow);
  endfunction

  // Cycle watchdog, and the credit cover point
  function automatic void check_progress();
    bit moved;
    bit pending;
    cover_next.credits_out = tracker.waiting.size() != 0 && !s_axis_tready
        && outgoing.size() >= COMB_FIFO_DEPTH && cycle - last_token > 4 && m_axis_tvalid;
    moved = s_axis_tvalid && s_axis_tready || last_token == cycle
        || m_axis_tvalid && m_axis_tready || apb_done;
    pending = waiting || !source_idle || apb_busy || in_block() != 0;
    if (moved || !pending) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles == watchdog && !ending)
      fail($sformatf(
           "watchdog: nothing moved for %0d cycles, %0d beats in the block, %0d expected beats due",
           watchdog,
           in_block(),
           scoreboard.due()
           ));
  endfunction

  `include "tb_comb_timing.svh"

  // ---------------------------------------------------------------------------
  // Commands on the RTL
  // ---------------------------------------------------------------------------
  // Every beat given so far has left m_axis
  task automatic wait_out();
    waiting = 1;
    do @(negedge clk); while (!source_idle || in_block() != 0 || apb_busy);
    waiting = 0;
  endtask

  task automatic flip_bit(input command_t command);
    @(negedge clk);
    if (command.memory == 0)
      u_dut.u_store.g_bank[0].u_ram.u_model.mem[command.word][command.bit_index] =
        ~u_dut.u_store.g_bank[0].u_ram.u_model.mem[command.word][command.bit_index];
    else
      u_dut.u_store.g_bank[1].u_ram.u_model.mem[command.word][command.bit_index] =
        ~u_dut.u_store.g_bank[1].u_ram.u_model.mem[command.word][command.bit_index];
  endtask

  // Beats that have not left m_axis when rst_n falls are dropped up to the
  // matching X of expect.txt, and the traffic in flight is forgotten
  function automatic int cut_traffic(input command_t command);
    int dropped;
    dropped = scoreboard.drop_to_reset();
    if (dropped < 0)
      fail($sformatf("stim.txt line %0d: reset without its X in expect.txt", command.line));
    tracker.clear();
    outgoing.delete();
    write_beats.delete();
    u_source.flush();
    rate_previous = -1;
    if (window_open) window++;
    window_open = 0;
    return dropped;
  endfunction

  // The next command starts in the first cycle after
  task automatic apply_reset(input command_t command);
    int dropped;
    if (test_case.at_edge(command)) begin
      reset_at_edge(command, test_case.reset_points[command.line]);
      return;
    end
    @(negedge clk);
    rst_n   = 1'b0;
    dropped = cut_traffic(command);
    if (dropped >= 0)
      $display(
          "reset at cycle %0d for %0d cycles, %0d expected beats dropped",
          cycle,
          command.count,
          dropped
      );
    repeat (command.count) @(negedge clk);
    rst_n  = 1'b1;
    prompt = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Resets at an edge
  // ---------------------------------------------------------------------------
  logic        [WORD_W-1:0] banks_before        [COMB_BANKS] [     BANK_WORDS];
  bit                       write_age_met       [COMB_BANKS] [WriteDistance+1];
  int unsigned              reset_writes        [COMB_BANKS];
  bit                       counting_writes = 0;
  int unsigned              edge_resets = 0;
  int unsigned              words_changed = 0;

  function automatic bit bank_write_pins(input int unsigned bank);
    if (bank == 0)
      return u_dut.u_store.g_bank[0].u_ram.ce === 1'b1 && u_dut.u_store.g_bank[0].u_ram.we === 1'b1;
    return u_dut.u_store.g_bank[1].u_ram.ce === 1'b1 && u_dut.u_store.g_bank[1].u_ram.we === 1'b1;
  endfunction

  // Bank writes that the RAMs take at edges in reset
  always @(posedge clk) begin
    if (counting_writes && !rst_n) begin
      for (int bank = 0; bank < COMB_BANKS; bank++) begin
        reset_writes[bank] += int'(bank_write_pins(bank));
      end
    end
  end

  // Words that differ from the start of the command must hold a listed write
  function automatic int unsigned check_banks(input command_t command, input tb_reset_point point);
    logic        [WORD_W-1:0] word;
    bit                       listed;
    int unsigned              changed;
    int unsigned              wrong;
    changed = 0;
    wrong   = 0;
    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      for (int address = 0; address < BANK_WORDS; address++) begin
        word = bank_word(bank, WORD_ADDR_W'(address));
        if (word === banks_before[bank][address]) continue;
        listed = 0;
        foreach (point.writes[i]) begin
          listed |= point.writes[i].bank == bank && point.writes[i].word == address
              && point.writes[i].value === word;
        end
        if (listed) begin
          changed++;
          continue;
        end
        wrong++;
        $display("  bank %0d word %02h: %09h before the reset, %09h after it", bank, address,
                 banks_before[bank][address], word);
        if (wrong == 1)
          fail($sformatf(
               "stim.txt line %0d: bank %0d word %02h changed across the reset to a value that no listed write gives",
               command.line,
               bank,
               address
               ));
      end
    end
    return changed;
  endfunction

  // rst_n falls a quarter cycle after the edge, so that the asynchronous reset
  // meets the pipeline between edges, and rises at a falling edge a quarter
  // cycle more than the command's cycles later. The banks are compared with
  // their contents at the start of the command, so the traffic ahead of the
  // swept packets must have finished its writes by then.
  task automatic reset_at_edge(input command_t command, input tb_reset_point point);
    longint            admitted;
    longint            reached;
    longint            reset_edge;
    longint            age;
    int                dropped;
    int unsigned       changed;
    string             pipeline;
    logic        [1:0] pins;

    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      for (int address = 0; address < BANK_WORDS; address++) begin
        banks_before[bank][address] = bank_word(bank, WORD_ADDR_W'(address));
      end
    end

    // The edge, counted from the packet's admission
    waiting = 1;
    forever begin
      @(posedge clk);
      #(HalfPeriod / 2);
      if (failure_count != 0) return;
      if (tracker.packets.size() <= int'(point.packet)) continue;
      admitted = tracker.packets[point.packet].admitted;
      if (admitted < 0) continue;
      reached = cycle - 1 - admitted;
      if (reached < longint'(point.offset)) continue;
      if (reached == longint'(point.offset)) break;
      fail($sformatf(
           "stim.txt line %0d: edge %0d after the admission of packet %0d had passed when XE started",
           command.line,
           point.offset,
           point.packet
           ));
      return;
    end
    waiting    = 0;

    // Pending writes and pins at the moment of reset
    rst_n      = 1'b0;
    reset_edge = cycle - 1;
    pipeline   = "";
    foreach (write_beats[i]) begin
      age = reset_edge - write_beats[i].accepted;
      if (age > longint'(WriteDistance)) continue;
      write_age_met[write_beats[i].bank][int'(age)] = 1;
      pipeline = {pipeline, $sformatf(" %0d:%0d", write_beats[i].bank, age)};
    end
    pins            = {bank_write_pins(1), bank_write_pins(0)};
    reset_writes    = '{default: 0};
    counting_writes = 1;
    dropped         = cut_traffic(command);

    repeat (command.count + 1) @(negedge clk);
    counting_writes = 0;
    changed = check_banks(command, point);
    $display(
        "reset after edge %0d of packet %0d at cycle %0d: %0d beats dropped, pending writes (bank:age)%s, write pins %b, RAM writes in reset %0d and %0d, %0d of %0d listed words changed",
        point.offset, point.packet, reset_edge, dropped, pipeline == "" ? " none" : pipeline, pins,
        reset_writes[0], reset_writes[1], changed, point.writes.size());
    edge_resets++;
    words_changed += changed;
    rst_n  = 1'b1;
    prompt = 1;
  endtask

  // Every bank must have met a reset with a write at each distance from it
  function automatic void report_edge_resets();
    if (edge_resets == 0) return;
    $display("edge resets: %0d, %0d listed words changed across them", edge_resets, words_changed);
    if (failure_count != 0) return;
    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      for (int age = 0; age <= WriteDistance; age++) begin
        if (!write_age_met[bank][age])
          fail(
              $sformatf(
              "no edge reset met a bank %0d write of a beat accepted %0d edges before it", bank, age
              ));
      end
    end
  endfunction

  `include "tb_comb_commands.svh"

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------
  function automatic void finish_case();
    ending = 1;
    report_measurements();
    report_edge_resets();
    if (failure_count == 0) begin
      $display("CASE %s PASS", test_case.name);
      $finish;
    end else begin
      if (failure_count > 1) $display("%0d errors in all", failure_count);
      $display("CASE %s FAIL: %s", test_case.name, first_failure);
      $fatal(1, "case failed");
    end
  endfunction

  initial begin
    if (load_case()) check_case();
    run_case();
  end

endmodule
