// =============================================================================
// tb_grand_gate_reset.sv : ORBGRAND control outputs known through reset
// =============================================================================

module tb_grand_gate_reset;

  import hdo_pkg::*;
  import hdo_grand_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int HalfPeriod = 2;
  localparam int ResetCycles = 8;
  localparam int SyncCycles = 2;
  localparam int CheckCycles = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  // Nothing is initialized, so every flop and memory word of the netlist
  // starts at X and only the reset can make the outputs known.
  logic                     clk = 1'b0;
  logic                     rst_n;

  logic                     s_axis_tvalid = 1'b0;
  logic                     s_axis_tready;
  logic [       BEAT_W-1:0] s_axis_tdata = '0;
  logic                     s_axis_tlast = 1'b0;
  logic [GRAND_TUSER_W-1:0] s_axis_tuser = '0;

  logic                     m_axis_tvalid;
  logic                     m_axis_tready = 1'b1;
  // Data outputs are left unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       BEAT_W-1:0] m_axis_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     m_axis_tlast;

  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic [   APB_ADDR_W-1:0] paddr = '0;
  logic [   APB_DATA_W-1:0] pwdata = '0;
  logic [   APB_STRB_W-1:0] pstrb = '0;
  logic [              2:0] pprot = '0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   APB_DATA_W-1:0] prdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     pready;
  logic                     pslverr;
  logic                     irq;

  initial forever #(HalfPeriod) clk = ~clk;

  hdo_grand_top dut (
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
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

endmodule
