// =============================================================================
// tb_top_chk.sv : port protocol checks bound to hdo_top
// =============================================================================

module tb_top_chk
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               s_axis_tvalid,
    input logic               s_axis_tready,
    input logic               s_axis_tlast,
    // Only the start-of-frame bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TUSER_W-1:0] s_axis_tuser,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic m_axis_tvalid,

    input logic psel,
    input logic penable,
    input logic pready,

    input logic irq
);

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

  function automatic string reset_report();
    logic [5:0] state;
    state = $sampled({s_axis_tready, m_axis_tvalid, pready, rst_n, reset_history});
    return $sformatf("tready, m_tvalid, pready, rst_n, history = %b", state);
  endfunction

  assert property (quiet_in_reset)
  else tb_top_pkg::fail({"port high in reset or synchronizer cycles: ", reset_report()});

  // ---------------------------------------------------------------------------
  // Frame flow
  // ---------------------------------------------------------------------------
  // Once a beat after the first is accepted, the first beat was admitted and
  // ready must stay high through the frame's last beat.
  logic in_frame;
  logic admitted;
  logic s_handshake;
  logic s_sof;

  assign s_handshake = s_axis_tvalid && s_axis_tready;
  assign s_sof       = s_axis_tuser[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      admitted <= 1'b0;
    end else if (s_handshake) begin
      in_frame <= !s_axis_tlast && (s_sof || in_frame);
      admitted <= !s_axis_tlast && !s_sof && in_frame;
    end
  end

  property ready_within_frame;
    @(posedge clk) disable iff (!rst_n) admitted |-> s_axis_tready;
  endproperty

  assert property (ready_within_frame)
  else tb_top_pkg::fail("s_axis_tready low inside an admitted frame");

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  property known_outputs;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {s_axis_tready, m_axis_tvalid, irq}
    ) && (!(psel && penable) || !$isunknown(
        pready
    ));
  endproperty

  assert property (known_outputs)
  else tb_top_pkg::fail("s_axis_tready, m_axis_tvalid, irq or pready unknown");

endmodule

bind hdo_top tb_top_chk u_tb_top_chk (.*);
