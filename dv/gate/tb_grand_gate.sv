// =============================================================================
// tb_grand_gate.sv : ORBGRAND netlist testbench replaying one case
// =============================================================================

module tb_grand_gate;

  import hdo_pkg::*;
  import hdo_grand_pkg::*;
  import tb_top_pkg::*;
  import tb_grand_pkg::*;

  `include "tb_grand_bench.svh"

  // ---------------------------------------------------------------------------
  // Scoring
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    count_frame();
    void'(score_result());
    check_progress();
  end

  // Memory bit flips reach into the RTL hierarchy and resets cut results, so
  // cases that use them stay with the RTL testbench.
  task automatic run_other_command(input command_t command, inout int index);
    string kind;
    kind = command.kind.name();
    fail($sformatf("stim.txt line %0d: command %s is not run on the netlist", command.line, kind));
  endtask

  // ---------------------------------------------------------------------------
  // End of case
  // ---------------------------------------------------------------------------
  function automatic void finish_case();
    string name;
    ending = 1;
    name   = test_case == null ? "unknown" : test_case.name;
    if (failure_count == 0) begin
      $display("GATE CASE %s PASS: %0d results", name, results_done);
      $finish;
    end else begin
      if (failure_count > 1) $display("%0d errors in all", failure_count);
      $display("GATE CASE %s FAIL: %s", name, first_failure);
      $fatal(1, "case failed");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  // The search record that latency is timed from lies inside the netlist, so
  // a case's latency and interval limits are named and left untimed.
  initial begin
    int unsigned limit;
    bit          limited;
    if (load_case()) begin
      check_case();
      if (sink_stall == 0) fail("the netlist case must run with backpressure");
      limited = test_case.get_number("max_latency_base", limit);
      limited |= test_case.get_number("max_interval", limit);
      if (limited)
        $display("NOTE: latency and interval limits of the case are not timed on the netlist");
    end
    run_case();
  end

endmodule
