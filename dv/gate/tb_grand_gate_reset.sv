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

  `include "gate_reset.svh"

endmodule
