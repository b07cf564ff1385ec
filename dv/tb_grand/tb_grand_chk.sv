// =============================================================================
// tb_grand_chk.sv : port protocol checks bound to hdo_grand_top
// =============================================================================

module tb_grand_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axis_tvalid,
    input logic                     s_axis_tready,
    input logic [       BEAT_W-1:0] s_axis_tdata,
    input logic                     s_axis_tlast,
    input logic [GRAND_TUSER_W-1:0] s_axis_tuser,

    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic irq
);

  localparam logic [APB_ADDR_W-3:0] MemCmdWord = 10'h00d;
  localparam int MemCmdCycles = 48;

  // ---------------------------------------------------------------------------
  // Reset window
  // ---------------------------------------------------------------------------
  // The history flops are left without reset on purpose, because they must
  // show the reset itself.
  logic [1:0] reset_history;
  logic       in_reset;
  logic       started;

  always @(posedge clk) reset_history <= {reset_history[0], rst_n};

  // A flop behind the synchronizer whose random start value is already low
  // sees no falling edge and clears only at the first clock edge, so the
  // check starts after two edges.
  initial begin
    started = 1'b0;
    repeat (2) @(posedge clk);
    started = 1'b1;
  end

  assign in_reset = started && (!rst_n || !reset_history[0] || !reset_history[1]);

  property quiet_in_reset;
    @(posedge clk) in_reset |-> !s_axis_tready && !m_axis_tvalid && !pready;
  endproperty

  assert property (quiet_in_reset)
  else
    tb_top_pkg::fail($sformatf(
                     "port high in reset or synchronizer cycles: tready %b m_tvalid %b pready %b",
                     $sampled(
                         s_axis_tready
                     ),
                     $sampled(
                         m_axis_tvalid
                     ),
                     $sampled(
                         pready
                     )
                     ));

  // ---------------------------------------------------------------------------
  // Soft-value stream
  // ---------------------------------------------------------------------------
  // Once a beat after the first is accepted, the first beat was admitted and
  // ready must stay high through the frame's last beat.
  logic s_handshake;
  logic in_frame;
  logic admitted;

  assign s_handshake = s_axis_tvalid && s_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      admitted <= 1'b0;
    end else if (s_handshake) begin
      in_frame <= !s_axis_tlast && (s_axis_tuser[0] || in_frame);
      admitted <= !s_axis_tlast && !s_axis_tuser[0] && in_frame;
    end
  end

  property ready_within_frame;
    @(posedge clk) disable iff (!rst_n) admitted |-> s_axis_tready;
  endproperty

  assert property (ready_within_frame)
  else tb_top_pkg::fail("s_axis_tready low inside an admitted frame");

  property source_held;
    @(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
        {s_axis_tdata, s_axis_tlast, s_axis_tuser}
    );
  endproperty

  assert property (source_held)
  else tb_top_pkg::fail("s_axis beat changed or withdrawn while stalled");

  // ---------------------------------------------------------------------------
  // Result stream
  // ---------------------------------------------------------------------------
  logic                m_handshake;
  logic          [2:0] result_beat;
  // Only the outcome of the status beat is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  grand_status_t       status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_handshake = m_axis_tvalid && m_axis_tready;
  assign status      = grand_status_t'(m_axis_tdata);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_beat <= '0;
    else if (m_handshake) result_beat <= m_axis_tlast ? '0 : result_beat + 3'd1;
  end

  property result_held;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        {m_axis_tdata, m_axis_tlast}
    );
  endproperty

  assert property (result_held)
  else tb_top_pkg::fail("m_axis beat changed or withdrawn while stalled");

  // A status beat ends the result exactly when the outcome is an error
  property status_ends_error;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && result_beat == 0 |->
        m_axis_tlast == (status.outcome == GRAND_ERROR);
  endproperty

  assert property (status_ends_error)
  else tb_top_pkg::fail("status beat TLAST does not match its outcome");

  property result_length;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && result_beat == 3'(GRAND_RESULT_BEATS - 1)
        |-> m_axis_tlast;
  endproperty

  assert property (result_length)
  else tb_top_pkg::fail("result longer than five beats");

  // ---------------------------------------------------------------------------
  // Register interface
  // ---------------------------------------------------------------------------
  // The bound counts from the first cycle of the transfer, its setup phase
  logic mem_cmd_start;

  assign mem_cmd_start = psel && !penable && pwrite && paddr[APB_ADDR_W-1:2] == MemCmdWord;

  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  assert property (setup_then_access)
  else tb_top_pkg::fail("APB setup phase not followed by its access phase");

  property request_held;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        {pwrite, paddr, pwdata, pstrb}
    );
  endproperty

  assert property (request_held)
  else tb_top_pkg::fail("APB request changed before PREADY");

  property mem_cmd_bounded;
    @(posedge clk) disable iff (!rst_n) mem_cmd_start |-> ##[1:MemCmdCycles] pready;
  endproperty

  assert property (mem_cmd_bounded)
  else tb_top_pkg::fail("MEM_CMD access took more than 48 cycles");

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  property known_outputs;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {s_axis_tready, m_axis_tvalid, irq}
    ) && (!m_axis_tvalid || !$isunknown(
        {m_axis_tdata, m_axis_tlast}
    )) && (!(psel && penable) || !$isunknown(
        pready
    )) && (!(psel && penable && pready) || !$isunknown(
        {prdata, pslverr}
    ));
  endproperty

  assert property (known_outputs)
  else tb_top_pkg::fail("s_axis_tready, m_axis outputs, irq or APB response unknown");

endmodule

bind hdo_grand_top tb_grand_chk u_tb_grand_chk (.*);
