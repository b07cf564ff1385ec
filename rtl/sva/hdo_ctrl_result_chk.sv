// =============================================================================
// hdo_ctrl_result_chk.sv : result FIFO and stream assertions
// =============================================================================

module hdo_ctrl_result_chk
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              commit,
    input logic              pop,
    input logic [       1:0] count,
    input logic [       1:0] beat_index,
    input logic              stop_ctrl_result_valid,
    input logic              seq_result_abort_valid,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast
);

  localparam int DEPTH = 2;
  localparam logic [1:0] LAST_BEAT = 2'd3;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> count < 2'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'(DEPTH));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stop_ctrl_result_valid && seq_result_abort_valid));

  // ---------------------------------------------------------------------------
  // Beat order
  // ---------------------------------------------------------------------------
  a_beat_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> beat_index == $past(
      beat_index
  ) + 2'd1);

  a_beat_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |=> beat_index == '0);

  a_last_placement :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> beat_index == '0 || beat_index == LAST_BEAT);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_index == LAST_BEAT |-> m_axis_tlast);

  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> beat_index == '0);

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      m_axis_tdata
  ) && !$isunknown(
      m_axis_tlast
  ));

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == 2'(DEPTH));

  c_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind hdo_ctrl_result hdo_ctrl_result_chk u_result_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .commit                (commit),
    .pop                   (pop),
    .count                 (count),
    .beat_index            (beat_index),
    .stop_ctrl_result_valid(stop_ctrl_result_valid),
    .seq_result_abort_valid(seq_result_abort_valid),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tlast          (m_axis_tlast)
);
