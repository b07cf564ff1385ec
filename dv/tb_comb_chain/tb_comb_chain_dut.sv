// =============================================================================
// tb_comb_chain_dut.sv : combining buffer chained to either decoder
// =============================================================================

// The three designs sit in one module, so a random start state can cover all
// of them while the testbench keeps four states. The decoders' own checkers
// compare whole RAM rows and working arrays, which hold never written bits
// and would fail on X.
module tb_comb_chain_dut
  import hdo_pkg::*;
  import hdo_comb_pkg::COMB_TUSER_W;
  import hdo_comb_pkg::DOWN_W;
  import hdo_grand_pkg::GRAND_TUSER_W;
(
    input logic clk,
    input logic rst_n,
    input logic osd_on,
    input logic grand_on,

    // Soft values into the buffer
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [      BEAT_W-1:0] s_axis_tdata,
    input  logic                    s_axis_tlast,
    input  logic [COMB_TUSER_W-1:0] s_axis_tuser,

    // Results of the decoder that is on
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // Buffer registers
    input  logic                  comb_psel,
    input  logic                  comb_penable,
    input  logic                  comb_pwrite,
    input  logic [APB_ADDR_W-1:0] comb_paddr,
    input  logic [APB_DATA_W-1:0] comb_pwdata,
    input  logic [APB_STRB_W-1:0] comb_pstrb,
    input  logic [           2:0] comb_pprot,
    output logic [APB_DATA_W-1:0] comb_prdata,
    output logic                  comb_pready,
    output logic                  comb_pslverr,

    // Registers of the decoder that is on
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic link_beat
);

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  logic              link_tvalid;
  logic              link_tready;
  logic [BEAT_W-1:0] link_tdata;
  logic              link_tlast;
  logic [DOWN_W-1:0] link_tuser;

  // Interrupts are left to the blocks' own cases
  /* verilator lint_off UNUSEDSIGNAL */
  logic              comb_irq;
  logic              osd_irq;
  logic              grand_irq;
  /* verilator lint_on UNUSEDSIGNAL */

  assign link_beat = link_tvalid && link_tready;

  hdo_comb_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(link_tvalid),
      .m_axis_tready(link_tready),
      .m_axis_tdata (link_tdata),
      .m_axis_tlast (link_tlast),
      .m_axis_tuser (link_tuser),
      .psel         (comb_psel),
      .penable      (comb_penable),
      .pwrite       (comb_pwrite),
      .paddr        (comb_paddr),
      .pwdata       (comb_pwdata),
      .pstrb        (comb_pstrb),
      .pprot        (comb_pprot),
      .prdata       (comb_prdata),
      .pready       (comb_pready),
      .pslverr      (comb_pslverr),
      .irq          (comb_irq)
  );

  // ---------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------
  logic                  osd_s_tready;
  logic                  osd_m_tvalid;
  logic [    BEAT_W-1:0] osd_m_tdata;
  logic                  osd_m_tlast;
  logic [APB_DATA_W-1:0] osd_prdata;
  logic                  osd_pready;
  logic                  osd_pslverr;

  hdo_top u_osd (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(link_tvalid && osd_on),
      .s_axis_tready(osd_s_tready),
      .s_axis_tdata (link_tdata),
      .s_axis_tlast (link_tlast),
      .s_axis_tuser (link_tuser),
      .m_axis_tvalid(osd_m_tvalid),
      .m_axis_tready(m_axis_tready && osd_on),
      .m_axis_tdata (osd_m_tdata),
      .m_axis_tlast (osd_m_tlast),
      .psel         (psel && osd_on),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (osd_prdata),
      .pready       (osd_pready),
      .pslverr      (osd_pslverr),
      .irq          (osd_irq)
  );

  logic                  grand_s_tready;
  logic                  grand_m_tvalid;
  logic [    BEAT_W-1:0] grand_m_tdata;
  logic                  grand_m_tlast;
  logic [APB_DATA_W-1:0] grand_prdata;
  logic                  grand_pready;
  logic                  grand_pslverr;

  // hdo_grand_top takes the low bits of the buffer's output tuser
  hdo_grand_top u_grand (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(link_tvalid && grand_on),
      .s_axis_tready(grand_s_tready),
      .s_axis_tdata (link_tdata),
      .s_axis_tlast (link_tlast),
      .s_axis_tuser (link_tuser[GRAND_TUSER_W-1:0]),
      .m_axis_tvalid(grand_m_tvalid),
      .m_axis_tready(m_axis_tready && grand_on),
      .m_axis_tdata (grand_m_tdata),
      .m_axis_tlast (grand_m_tlast),
      .psel         (psel && grand_on),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (grand_prdata),
      .pready       (grand_pready),
      .pslverr      (grand_pslverr),
      .irq          (grand_irq)
  );

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  always_comb begin
    link_tready   = 1'b0;
    m_axis_tvalid = 1'b0;
    m_axis_tdata  = '0;
    m_axis_tlast  = 1'b0;
    prdata        = '0;
    pready        = 1'b0;
    pslverr       = 1'b0;
    if (osd_on) begin
      link_tready   = osd_s_tready;
      m_axis_tvalid = osd_m_tvalid;
      m_axis_tdata  = osd_m_tdata;
      m_axis_tlast  = osd_m_tlast;
      prdata        = osd_prdata;
      pready        = osd_pready;
      pslverr       = osd_pslverr;
    end else if (grand_on) begin
      link_tready   = grand_s_tready;
      m_axis_tvalid = grand_m_tvalid;
      m_axis_tdata  = grand_m_tdata;
      m_axis_tlast  = grand_m_tlast;
      prdata        = grand_prdata;
      pready        = grand_pready;
      pslverr       = grand_pslverr;
    end
  end

endmodule
