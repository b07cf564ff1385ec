// =============================================================================
// tb_comb_bench.svh : combining buffer ports, components and case loading
// =============================================================================

// Included in the body of each combining buffer testbench that replays a case,
// ahead of tb_comb_commands.svh. The including module imports the packages and
// gives finish_case, wait_out, flip_bit, apply_reset and run_sweep.

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;

  int unsigned                    seed = 1;
  int unsigned                    src_gap = 0;
  int unsigned                    sink_stall = 0;
  int unsigned                    watchdog = 5000;
  int unsigned                    drain = 200;
  int unsigned                    max_latency = 0;
  int unsigned                    max_idle = 0;
  int unsigned                    max_same = 0;
  int unsigned                    release_sweep = 0;
  bit                             check_latency = 0;
  bit                             check_rate = 0;
  bit                             check_same = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  // The clock starts low by declaration, because a random start value would
  // make an edge at time 0, before the first reset.
  logic                           clk = 1'b0;
  logic                           rst_n;

  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic        [      BEAT_W-1:0] s_axis_tdata;
  logic                           s_axis_tlast;
  logic        [COMB_TUSER_W-1:0] s_axis_tuser;

  logic                           m_axis_tvalid;
  logic                           m_axis_tready;
  logic        [      BEAT_W-1:0] m_axis_tdata;
  logic                           m_axis_tlast;
  logic        [      DOWN_W-1:0] m_axis_tuser;

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [  APB_ADDR_W-1:0] paddr;
  logic        [  APB_DATA_W-1:0] pwdata;
  logic        [  APB_STRB_W-1:0] pstrb;
  logic        [             2:0] pprot;
  logic        [  APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;

  initial forever #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design and components
  // ---------------------------------------------------------------------------
  hdo_comb_top u_dut (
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
      .m_axis_tuser (m_axis_tuser),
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

  logic        source_idle;
  bit          steady = 0;
  int unsigned stall_now;

  // T 1 holds m_axis_tready high
  assign stall_now = steady ? 0 : sink_stall;

  tb_axis_source #(
      .USER_W(COMB_TUSER_W),
      .BEAT_T(comb_beat_t)
  ) u_source (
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

  // Beats are scored at the handshake, so the sink's collected results are
  // not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          sink_result_valid;
  int unsigned                   sink_result_beats;
  logic                          sink_result_last;
  logic        [0:0][BEAT_W-1:0] sink_result_words;
  logic                          sink_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  tb_axis_sink #(
      .RESULT_BEATS(1)
  ) u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed         (seed),
      .stall_percent(stall_now),
      .tvalid       (m_axis_tvalid),
      .tready       (m_axis_tready),
      .tdata        (m_axis_tdata),
      .tlast        (m_axis_tlast),
      .result_valid (sink_result_valid),
      .result_beats (sink_result_beats),
      .result_last  (sink_result_last),
      .result_words (sink_result_words),
      .beat_accepted(sink_beat)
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
  // Port checks
  // ---------------------------------------------------------------------------
  // rst_n at the last two rising edges, kept without reset because it must
  // show the reset itself. It is read from the third edge on.
  logic [1:0] reset_trail;
  bit         trail_known = 0;
  logic       refused;

  always @(posedge clk) reset_trail <= {reset_trail[0], rst_n};

  initial begin
    repeat (2) @(posedge clk);
    trail_known = 1;
  end

  assign refused = trail_known && (!rst_n || reset_trail != 2'b11);

  function automatic string refusal_text();
    return {
      "port open in reset or in the two cycles after it",
      $sformatf(
          ": s_axis_tready %b m_axis_tvalid %b pready %b",
          $sampled(
              s_axis_tready
          ),
          $sampled(
              m_axis_tvalid
          ),
          $sampled(
              pready
          )
      )
    };
  endfunction

  assert property (@(posedge clk) refused |-> !s_axis_tready && !m_axis_tvalid && !pready)
  else fail(refusal_text());

  // A transfer begun during the refusal window completes one cycle after it
  logic refused_last;

  always @(posedge clk) refused_last <= refused;

  assert property (@(posedge clk) psel && penable && !refused && !refused_last |-> pready)
  else fail("APB access phase with a wait state");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tuser
  ))
  else fail("m_axis_tuser changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, m_axis_tvalid, irq}
  ) && (!m_axis_tvalid || !$isunknown(
      m_axis_tuser
  )))
  else fail("s_axis_tready, m_axis_tvalid, m_axis_tuser or irq unknown");

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------
  tb_comb_case       test_case;
  tb_comb_scoreboard scoreboard;

  bit                waiting = 0;
  bit                ending = 0;
  bit                prompt = 0;

  // End on the first failure
  always @(negedge clk) if (failure_count != 0 && !ending) finish_case();

  function automatic bit load_case();
    string folder;
    scoreboard = new();
    if (!$value$plusargs("case=%s", folder)) begin
      test_case = new("unknown");
      fail("no +case=<folder> given");
      return 0;
    end
    test_case = new(folder);
    if (test_case.read_plusargs() && test_case.read_stim()) void'(test_case.read_expect());
    void'(test_case.get_number("seed", seed));
    void'(test_case.get_number("src_gap", src_gap));
    void'(test_case.get_number("sink_stall", sink_stall));
    void'(test_case.get_number("watchdog", watchdog));
    void'(test_case.get_number("drain", drain));
    void'(test_case.get_number("release_sweep", release_sweep));
    check_latency = test_case.get_number("max_latency", max_latency);
    check_rate    = test_case.get_number("max_idle", max_idle);
    check_same    = test_case.get_number("max_same_process", max_same);
    return 1;
  endfunction

  function automatic void check_case();
    int resets;
    int marks;
    if (test_case.error != "") fail(test_case.error);
    if (src_gap > 99 || sink_stall > 99) fail("src_gap and sink_stall must be below 100");
    if (watchdog == 0) fail("watchdog must be at least one cycle");
    if (release_sweep > 2) fail("release_sweep must be 0, 1 or 2");
    if (test_case.commands.size() == 0) fail("stim.txt has no command");
    resets = 0;
    marks  = 0;
    foreach (test_case.commands[i]) resets += int'(test_case.commands[i].kind == CMD_RESET);
    foreach (test_case.outputs[i]) marks += int'(test_case.outputs[i].reset);
    if (resets != marks)
      fail($sformatf("stim.txt has %0d X commands and expect.txt %0d X lines", resets, marks));
    foreach (test_case.outputs[i]) scoreboard.expected.push_back(test_case.outputs[i]);
  endfunction

  // Reset drops before the first edge, so that the asynchronous resets see a
  // falling edge. A case that did not load ends at the first falling edge.
  task automatic run_case();
    rst_n = 1'b1;
    #(HalfPeriod / 2) rst_n = 1'b0;
    if (failure_count != 0) return;
    $display("case %s: %0d commands, %0d beats, %0d expected beats", test_case.name,
             test_case.commands.size(), test_case.stream.size(), scoreboard.expected.size());
    $display("seed %0d, src_gap %0d, sink_stall %0d, watchdog %0d", seed, src_gap, sink_stall,
             watchdog);
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    run_commands();
    waiting = 1;
    while (!source_idle || scoreboard.due() != 0) @(negedge clk);
    waiting = 0;
    if (release_sweep != 0) run_sweep();

    // Extra beats, then missing ones
    repeat (drain) @(negedge clk);
    if (scoreboard.expected.size() != 0)
      fail($sformatf(
           "%0d expected beats missing, the first at expect.txt line %0d",
           scoreboard.expected.size(),
           scoreboard.expected[0].line
           ));
    finish_case();
  endtask
