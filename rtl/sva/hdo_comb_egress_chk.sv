// =============================================================================
// hdo_comb_egress_chk.sv : output FIFO and stream checks
// =============================================================================

module hdo_comb_egress_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 push,
    input logic                                 pop,
    input logic [$clog2(COMB_FIFO_DEPTH+1)-1:0] count,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic [                   BEAT_W-1:0] m_axis_tdata,
    input logic                                 m_axis_tlast,
    input logic [                   DOWN_W-1:0] m_axis_tuser
);

  localparam int COUNT_W = $clog2(COMB_FIFO_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(COMB_FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < FULL);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  a_valid_low_in_reset :
  assert property (@(negedge clk) !rst_n |-> !m_axis_tvalid);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (count != '0));

  a_pop_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (m_axis_tvalid && m_axis_tready));

  a_control_known :
  assert property (@(posedge clk) !$isunknown(m_axis_tvalid) && !$isunknown(m_axis_tlast));

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      m_axis_tdata
  ) && !$isunknown(
      m_axis_tuser
  ));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == FULL);

  c_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind hdo_comb_egress hdo_comb_egress_chk u_egress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (merge_egress_push_s3),
    .pop          (egress_ingest_pop),
    .count        (count),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
