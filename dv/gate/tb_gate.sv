// =============================================================================
// tb_gate.sv : netlist testbench replaying one case folder
// =============================================================================

module tb_gate;

  import hdo_pkg::*;
  import tb_top_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;

  int unsigned                  seed = 1;
  int unsigned                  src_gap = 20;
  int unsigned                  sink_stall = 20;
  int unsigned                  watchdog = 20000;
  int unsigned                  drain = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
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
  // Netlist and components
  // ---------------------------------------------------------------------------
  hdo_top dut (.*);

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
  // Scoring and watchdog
  // ---------------------------------------------------------------------------
  tb_case       test_case;
  tb_scoreboard scoreboard;

  int unsigned  sof_queued = 0;
  int unsigned  sof_accepted = 0;
  int unsigned  results_done = 0;
  int unsigned  idle_cycles = 0;
  bit           waiting = 0;
  bit           ending = 0;

  always @(posedge clk) begin
    string reason;
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tuser[0]) sof_accepted++;

    if (rst_n && result_valid && scoreboard != null) begin
      reason = scoreboard.check(result_beats, result_last, result_words);
      if (reason != "") fail(reason);
      results_done++;
    end

    if (s_axis_tvalid && s_axis_tready || result_beat_accepted || apb_done) idle_cycles = 0;
    else if (waiting || !source_idle || apb_busy || results_done < sof_accepted) idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles == watchdog && !ending)
      fail(
          $sformatf(
          "watchdog: nothing moved for %0d cycles with %0d results received", watchdog, results_done
          ));
  end

  always @(negedge clk) if (failure_count != 0 && !ending) finish_case();

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic apb_command(input command_t command);
    logic  [APB_DATA_W-1:0] read_data;
    logic                   error;
    string                  where;
    @(negedge clk);
    if (command.kind == CMD_WRITE) u_apb.post(1'b1, command.addr, command.data, command.strb);
    else u_apb.post(1'b0, command.addr, '0, '0);
    u_apb.collect(read_data, error);

    where = $sformatf("stim.txt line %0d", command.line);
    if (error !== command.expect_error)
      fail($sformatf(
           "%s: access to %03h gave PSLVERR %b, expected %b",
           where,
           command.addr,
           error,
           command.expect_error
           ));
    else if (command.kind == CMD_READ && !command.expect_error
             && (read_data & command.mask) !== command.data)
      fail($sformatf(
           "%s: read %03h gave %08h, expected %08h under mask %08h",
           where,
           command.addr,
           read_data,
           command.data,
           command.mask
           ));
  endtask

  task automatic queue_frame(input command_t command);
    for (int b = 0; b < int'(command.count); b++) begin
      u_source.queue_beat(test_case.beats[command.first_beat+b]);
      if (test_case.beats[command.first_beat+b].user[0]) sof_queued++;
    end
  endtask

  // Memory faults and resets reach into the RTL hierarchy or cut results,
  // so cases that use them stay with the RTL testbench.
  task automatic run_commands();
    int unsigned limit;
    foreach (test_case.commands[index]) begin
      command_t command;
      command = test_case.commands[index];
      case (command.kind)
        CMD_WRITE, CMD_READ: apb_command(command);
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
        CMD_IRQ: begin
          @(negedge clk);
          if (irq !== command.data[0])
            fail($sformatf(
                 "stim.txt line %0d: irq is %b, expected %0d", command.line, irq, command.data[0]));
        end
        default: begin
          fail($sformatf(
               "stim.txt line %0d: command %s is not run on the netlist",
               command.line,
               command.kind.name()
               ));
          return;
        end
      endcase
    end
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
      if (test_case.error != "") fail(test_case.error);
      if (src_gap > 99 || sink_stall > 99) fail("src_gap and sink_stall must be below 100");
      if (sink_stall == 0) fail("the netlist case must run with backpressure");
      foreach (test_case.results[i]) scoreboard.expected.push_back(test_case.results[i]);
    end

    #(HalfPeriod / 2) rst_n = 1'b0;

    if (failure_count == 0) begin
      $display("case %s: %0d commands, %0d results, seed %0d, src_gap %0d, sink_stall %0d",
               test_case.name, test_case.commands.size(), test_case.results.size(), seed, src_gap,
               sink_stall);
      repeat (ResetCycles) @(negedge clk);
      rst_n = 1'b1;

      run_commands();

      waiting = 1;
      while (failure_count == 0 && (!source_idle || results_done < test_case.results.size()))
      @(negedge clk);
      waiting = 0;
      repeat (drain) @(negedge clk);
      if (sof_queued != test_case.results.size())
        fail($sformatf(
             "%0d start-of-frame beats for %0d expected results",
             sof_queued,
             test_case.results.size()
             ));
      if (results_done != test_case.results.size())
        fail($sformatf("%0d results for %0d expected", results_done, test_case.results.size()));
      finish_case();
    end
  end

endmodule
