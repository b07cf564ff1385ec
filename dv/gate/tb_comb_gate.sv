// =============================================================================
// tb_comb_gate.sv : combining buffer netlist testbench replaying one case
// =============================================================================

module tb_comb_gate;

  import hdo_pkg::*;
  import hdo_comb_pkg::*;
  import tb_top_pkg::*;
  import tb_comb_pkg::*;

  `include "tb_comb_bench.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Beats inside the netlist cannot be counted at the ports, so a sync ends
  // once m_axis_tvalid has stayed low for this many cycles with the source and
  // APB idle. A taken beat is presented well within that, and a sync that
  // ended early would show as a wrong register read.
  localparam int QuietCycles = 64;

  // ---------------------------------------------------------------------------
  // Scoring and watchdog
  // ---------------------------------------------------------------------------
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    string reason;
    bit    moved;
    bit    pending;
    if (!rst_n) begin
      idle_cycles = 0;
    end else begin
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        reason = scoreboard.check(m_axis_tdata, m_axis_tlast, m_axis_tuser);
        if (reason != "") fail(reason);
      end

      moved   = s_axis_tvalid && s_axis_tready || m_axis_tvalid && m_axis_tready || apb_done;
      pending = waiting || !source_idle || apb_busy || m_axis_tvalid;
      if (moved || !pending) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles == watchdog && !ending)
        fail($sformatf(
             "watchdog: nothing moved for %0d cycles, %0d expected beats due",
             watchdog,
             scoreboard.due()
             ));
    end
  end

  // ---------------------------------------------------------------------------
  // Commands on the netlist
  // ---------------------------------------------------------------------------
  task automatic wait_out();
    int unsigned quiet;
    quiet   = 0;
    waiting = 1;
    do begin
      @(negedge clk);
      if (!source_idle || apb_busy || m_axis_tvalid !== 1'b0) quiet = 0;
      else quiet++;
    end while (quiet < QuietCycles);
    waiting = 0;
  endtask

  // The macros keep the flattened instance names of the RAM wrapper, and each
  // holds the behavioral model that the RTL tests flip bits in.
  task automatic flip_bit(input command_t command);
    @(negedge clk);
    if (command.memory == 0)
      u_dut.\u_store.g_bank[0].u_ram.g_bank_macro.u_macro .u_model.mem[command.word][command.bit_index] =
        ~u_dut.\u_store.g_bank[0].u_ram.g_bank_macro.u_macro .u_model.mem[command.word][command.bit_index];
    else
      u_dut.\u_store.g_bank[1].u_ram.g_bank_macro.u_macro .u_model.mem[command.word][command.bit_index] =
        ~u_dut.\u_store.g_bank[1].u_ram.g_bank_macro.u_macro .u_model.mem[command.word][command.bit_index];
  endtask

  // A reset cuts the beats in flight, which the RTL testbench tracks inside
  // the block, so cases with one stay with it.
  task automatic apply_reset(input command_t command);
    fail($sformatf("stim.txt line %0d: command X is not run on the netlist", command.line));
  endtask

  task automatic run_sweep();
    fail("the release sweep is not run on the netlist");
  endtask

  `include "tb_comb_commands.svh"

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------
  function automatic void finish_case();
    ending = 1;
    if (failure_count == 0) begin
      $display("GATE CASE %s PASS: %0d beats", test_case.name, scoreboard.received);
      $finish;
    end else begin
      if (failure_count > 1) $display("%0d errors in all", failure_count);
      $display("GATE CASE %s FAIL: %s", test_case.name, first_failure);
      $fatal(1, "case failed");
    end
  endfunction

  // Acceptance is seen inside the block, so the case's latency, rate and
  // same-process limits are named and left untimed.
  initial begin
    if (load_case()) begin
      check_case();
      if (sink_stall == 0) fail("the netlist case must run with backpressure");
      if (check_latency || check_rate || check_same)
        $display("NOTE: latency, rate and same-process limits of the case are not timed");
    end
    run_case();
  end

endmodule
