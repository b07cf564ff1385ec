// =============================================================================
// tb_comb_chain_top.sv : combining buffer in front of a decoder
// =============================================================================

module tb_comb_chain_top;

  import hdo_pkg::*;
  import hdo_comb_pkg::COMB_TUSER_W;
  import hdo_grand_pkg::GRAND_RESULT_BEATS;
  import tb_top_pkg::*;
  import tb_grand_pkg::*;
  import tb_comb_chain_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;

  int unsigned                    seed = 1;
  int unsigned                    src_gap = 20;
  int unsigned                    sink_stall = 20;
  int unsigned                    watchdog = 20000;
  int unsigned                    drain = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  // The clock starts low by declaration, because a random start value would
  // make an edge at time 0, before the first reset.
  logic                           clk = 1'b0;
  // The bound checkers sample reset on the clock to time the synchronizers
  /* verilator lint_off SYNCASYNCNET */
  logic                           rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // The decoder is chosen at time 0, before the first edge
  logic                           osd_on = 1'b0;
  logic                           grand_on = 1'b0;

  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic        [      BEAT_W-1:0] s_axis_tdata;
  logic                           s_axis_tlast;
  logic        [COMB_TUSER_W-1:0] s_axis_tuser;

  logic                           m_axis_tvalid;
  logic                           m_axis_tready;
  logic        [      BEAT_W-1:0] m_axis_tdata;
  logic                           m_axis_tlast;

  logic                           comb_psel;
  logic                           comb_penable;
  logic                           comb_pwrite;
  logic        [  APB_ADDR_W-1:0] comb_paddr;
  logic        [  APB_DATA_W-1:0] comb_pwdata;
  logic        [  APB_STRB_W-1:0] comb_pstrb;
  logic        [             2:0] comb_pprot;
  logic        [  APB_DATA_W-1:0] comb_prdata;
  logic                           comb_pready;
  logic                           comb_pslverr;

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

  logic                           link_beat;

  initial forever #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Designs and components
  // ---------------------------------------------------------------------------
  tb_comb_chain_dut u_designs (
      .clk          (clk),
      .rst_n        (rst_n),
      .osd_on       (osd_on),
      .grand_on     (grand_on),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .comb_psel    (comb_psel),
      .comb_penable (comb_penable),
      .comb_pwrite  (comb_pwrite),
      .comb_paddr   (comb_paddr),
      .comb_pwdata  (comb_pwdata),
      .comb_pstrb   (comb_pstrb),
      .comb_pprot   (comb_pprot),
      .comb_prdata  (comb_prdata),
      .comb_pready  (comb_pready),
      .comb_pslverr (comb_pslverr),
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
      .link_beat    (link_beat)
  );

  logic source_idle;

  tb_axis_source #(
      .USER_W(COMB_TUSER_W),
      .BEAT_T(chain_beat_t)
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

  // Wide enough for either decoder's longest result
  logic          result_valid;
  int unsigned   result_beats;
  logic          result_last;
  result_words_t result_words;
  logic          result_beat_accepted;

  tb_axis_sink #(
      .RESULT_BEATS(GRAND_RESULT_BEATS)
  ) u_sink (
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

  logic comb_apb_busy;
  logic comb_apb_done;

  tb_apb_master u_comb_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (comb_psel),
      .penable(comb_penable),
      .pwrite (comb_pwrite),
      .paddr  (comb_paddr),
      .pwdata (comb_pwdata),
      .pstrb  (comb_pstrb),
      .pprot  (comb_pprot),
      .prdata (comb_prdata),
      .pready (comb_pready),
      .pslverr(comb_pslverr),
      .busy   (comb_apb_busy),
      .done   (comb_apb_done)
  );

  // ---------------------------------------------------------------------------
  // Scoring and watchdog
  // ---------------------------------------------------------------------------
  tb_chain_case       test_case;
  tb_case             osd_case;
  tb_grand_case       grand_case;
  tb_scoreboard       osd_scoreboard;
  tb_grand_scoreboard grand_scoreboard;

  longint             cycle = 0;
  int unsigned        expected_results = 0;
  int unsigned        sof_queued = 0;
  int unsigned        sof_accepted = 0;
  int unsigned        results_done = 0;
  int unsigned        idle_cycles = 0;
  longint             first_beat_cycle = -1;
  longint             last_result_cycle = -1;
  bit                 waiting = 0;
  bit                 ending = 0;

  initial begin
    forever begin
      @(posedge clk);
      count_frame();
      score_result();
      check_progress();
      cycle++;
    end
  end

  // Every start of frame reaches the decoder and becomes one job
  function automatic void count_frame();
    if (!rst_n || !(s_axis_tvalid && s_axis_tready)) return;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;
    if (s_axis_tuser[0]) sof_accepted++;
  endfunction

  // hdo_top results are at most four beats, so a fifth is reported as a
  // length error by its scoreboard
  function automatic void score_result();
    string reason;
    if (!rst_n || !result_valid) return;
    if (osd_scoreboard != null)
      reason = osd_scoreboard.check(result_beats, result_last, result_words[MaxResultBeats-1:0]);
    else if (grand_scoreboard != null)
      reason = grand_scoreboard.check(result_beats, result_last, result_words);
    else return;
    if (reason != "") fail(reason);
    results_done++;
    last_result_cycle = cycle - 1;
  endfunction

  function automatic void check_progress();
    bit moved;
    moved = s_axis_tvalid && s_axis_tready || link_beat || result_beat_accepted || apb_done
        || comb_apb_done;
    if (moved) idle_cycles = 0;
    else if (waiting || !source_idle || apb_busy || comb_apb_busy || results_done < sof_accepted)
      idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles == watchdog && !ending)
      fail($sformatf(
           "watchdog: nothing moved for %0d cycles with %0d of %0d results received",
           watchdog,
           results_done,
           expected_results
           ));
  endfunction

  // End on the first failure
  always @(negedge clk) if (failure_count != 0 && !ending) finish_case();

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic apb_command(input chain_command_t step);
    logic     [APB_DATA_W-1:0] read_data;
    logic                      error;
    string                     where;
    command_t                  command;
    command = step.command;

    // Every earlier beat is taken first
    waiting = 1;
    do @(negedge clk); while (!source_idle);
    waiting = 0;

    where = $sformatf(
        "stim.txt line %0d: %s %s %03h",
        command.line,
        step.buffer ? "buffer" : "decoder",
        command.kind == CMD_WRITE ? "write" : "read",
        command.addr
    );
    if (step.buffer) begin
      if (command.kind == CMD_WRITE)
        u_comb_apb.post(1'b1, command.addr, command.data, command.strb);
      else u_comb_apb.post(1'b0, command.addr, '0, '0);
      u_comb_apb.collect(read_data, error);
    end else begin
      if (command.kind == CMD_WRITE) u_apb.post(1'b1, command.addr, command.data, command.strb);
      else u_apb.post(1'b0, command.addr, '0, '0);
      u_apb.collect(read_data, error);
    end

    if (error !== command.expect_error)
      fail($sformatf("%s gave PSLVERR %b, expected %b", where, error, command.expect_error));
    else if (command.kind == CMD_READ && (read_data & command.mask) !== command.data)
      fail($sformatf(
           "%s gave %08h, masked %08h, expected %08h under mask %08h",
           where,
           read_data,
           read_data & command.mask,
           command.data,
           command.mask
           ));
  endtask

  task automatic queue_beats(input command_t command);
    chain_beat_t beat;
    @(negedge clk);
    for (int b = 0; b < int'(command.count); b++) begin
      beat = test_case.stream[command.first_beat+b];
      u_source.queue_beat(beat);
      if (beat.user[0]) sof_queued++;
    end
  endtask

  task automatic wait_for_results();
    int unsigned limit;
    limit   = sof_queued < expected_results ? sof_queued : expected_results;
    waiting = 1;
    do @(negedge clk); while (!source_idle || results_done < limit);
    waiting = 0;
  endtask

  task automatic run_commands();
    foreach (test_case.steps[i]) begin
      case (test_case.steps[i].command.kind)
        CMD_FRAME: queue_beats(test_case.steps[i].command);
        CMD_SYNC:  wait_for_results();
        default:   apb_command(test_case.steps[i]);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------
  // The decoder's own reader takes expect.txt
  function automatic void load_case();
    string folder;
    if (!$value$plusargs("case=%s", folder)) begin
      test_case = new("unknown");
      fail("no +case=<folder> given");
      return;
    end
    test_case = new(folder);
    if (!test_case.read_plusargs() || !test_case.read_stim()) begin
      fail(test_case.error);
      return;
    end
    void'(test_case.get_number("seed", seed));
    void'(test_case.get_number("src_gap", src_gap));
    void'(test_case.get_number("sink_stall", sink_stall));
    void'(test_case.get_number("watchdog", watchdog));
    void'(test_case.get_number("drain", drain));
    if (test_case.error != "") fail(test_case.error);
    if (src_gap > 99 || sink_stall > 99) fail("src_gap and sink_stall must be below 100");
    if (watchdog == 0) fail("watchdog must be at least one cycle");

    case (test_case.decoder)
      DECODER_OSD: begin
        osd_on         = 1'b1;
        osd_case       = new(folder);
        osd_scoreboard = new();
        if (!osd_case.read_expect()) fail(osd_case.error);
        foreach (osd_case.results[i]) osd_scoreboard.expected.push_back(osd_case.results[i]);
        expected_results = osd_case.results.size();
      end
      DECODER_GRAND: begin
        grand_on         = 1'b1;
        grand_case       = new(folder);
        grand_scoreboard = new();
        if (!grand_case.read_expect()) fail(grand_case.error);
        foreach (grand_case.results[i]) grand_scoreboard.expected.push_back(grand_case.results[i]);
        expected_results = grand_case.results.size();
      end
      default: fail("no decoder named: give +decoder=hdo_top or +decoder=hdo_grand_top");
    endcase

    // A case that sends nothing or expects nothing would pass without a check
    if (test_case.stream.size() == 0 || expected_results == 0)
      fail("the case has no beat or no expected result");
  endfunction

  function automatic void finish_case();
    string name;
    ending = 1;
    name   = test_case == null ? "unknown" : test_case.name;
    $display("run: %0d results in %0d cycles from the first beat", results_done,
             last_result_cycle < 0 ? 0 : last_result_cycle - first_beat_cycle);
    if (failure_count == 0) begin
      $display("CASE %s PASS", name);
      $finish;
    end else begin
      if (failure_count > 1) $display("%0d errors in all", failure_count);
      $display("CASE %s FAIL: %s", name, first_failure);
      $fatal(1, "case failed");
    end
  endfunction

  // Reset drops before the first edge, so that asynchronous resets see a
  // falling edge rather than a flop sampling its start value
  initial begin
    rst_n = 1'b1;
    load_case();
    #(HalfPeriod / 2) rst_n = 1'b0;
    if (failure_count == 0) begin
      $display("case %s: %s, %0d commands, %0d beats, %0d results, seed %0d, src_gap %0d, %s %0d",
               test_case.name, osd_on ? "hdo_top" : "hdo_grand_top", test_case.steps.size(),
               test_case.stream.size(), expected_results, seed, src_gap, "sink_stall", sink_stall);
      repeat (ResetCycles) @(negedge clk);
      rst_n = 1'b1;

      run_commands();

      // Every result, then a watch for extra ones
      waiting = 1;
      while (!source_idle || results_done < expected_results) @(negedge clk);
      waiting = 0;
      repeat (drain) @(negedge clk);
      if (sof_queued != expected_results)
        fail($sformatf(
             "%0d start-of-frame beats for %0d expected results", sof_queued, expected_results));
      if (results_done != expected_results)
        fail($sformatf("%0d results for %0d expected", results_done, expected_results));
      finish_case();
    end
  end

endmodule
