// =============================================================================
// gate_reset.svh : reset sequence and control output checks from X
// =============================================================================

// Included in the body of each netlist reset testbench, after its clock, its
// ports under the top-level names and the netlist instance.

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  localparam int ResetCycles = 8;
  localparam int SyncCycles = 2;
  localparam int CheckCycles = 64;

  int unsigned errors = 0;

  function automatic string outputs_text();
    return $sformatf(
        "s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b pready %b pslverr %b irq %b",
        s_axis_tready,
        m_axis_tvalid,
        m_axis_tlast,
        pready,
        pslverr,
        irq
    );
  endfunction

  // Ready, valid and PREADY stay low in reset and in the synchronizer cycles
  function automatic void check(input string phase, input int cycle, input bit quiet);
    string problem;
    problem = "";
    if ($isunknown({s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq}))
      problem = "unknown control output";
    else if (quiet && (s_axis_tready || m_axis_tvalid || pready)) problem = "port high in reset";
    if (problem != "") begin
      $display("ERROR: %s cycle %0d: %s: %s", phase, cycle, problem, outputs_text());
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // rst_n falls before the first rising edge, and the outputs are sampled on
  // every falling edge from then on.
  initial begin
    #(HalfPeriod / 2) rst_n = 1'b0;
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check("reset", cycle, 1);
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check("after reset", cycle, cycle < SyncCycles);
    end

    if (errors == 0) begin
      $display("GATE RESET PASS: control outputs known in %0d reset and %0d later cycles",
               ResetCycles, CheckCycles);
      $finish;
    end else begin
      $display("GATE RESET FAIL: %0d checks failed", errors);
      $fatal(1, "reset check failed");
    end
  end
