// =============================================================================
// hdo_grand_ctrl_result_chk.sv : rebuild, result FIFO and stream checks
// =============================================================================

module hdo_grand_ctrl_result_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int BANK = bank_ranks(GRAND_NMAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                                    ctrl_all_flush,
    input logic                                    seq_all_abort_pending,
    input logic                                    accept,
    input logic                                    ctrl_search_ready,
    input logic                                    record_found,
    input cause_e                                  record_cause,
    input logic   [   HEAD_LEVELS-1:0][PART_W-1:0] record_parts,
    input logic                                    valid_s1,
    input logic                                    valid_s2,
    input logic                                    valid_s3,
    input logic                                    seq_result_abort_valid,
    input logic                                    commit,
    input logic                                    pop,
    input logic   [RESULT_COUNT_W-1:0]             count,
    input logic   [               2:0]             occupancy,
    input logic   [ RESULT_BEAT_W-1:0]             beat_index,
    input logic   [ RESULT_BEAT_W-1:0]             head_last_beat,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic   [        BEAT_W-1:0]             m_axis_tdata,
    input logic                                    m_axis_tlast
);

  localparam int DEPTH = GRAND_RESULT_DEPTH;
  localparam int LAST_BEAT_MAX = GRAND_RESULT_BEATS - 1;

  // ---------------------------------------------------------------------------
  // Acceptance and rebuild
  // ---------------------------------------------------------------------------
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 3'(DEPTH));

  a_no_accept_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_search_ready |-> !seq_all_abort_pending);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_all_flush |=> !valid_s1 && !valid_s2 && !valid_s3);

  a_abort_rebuild_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_result_abort_valid |-> !valid_s1 && !valid_s2 && !valid_s3);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_s3 && seq_result_abort_valid));

  // The rebuild wires each head level to the ranks that a guess within
  // LIM_MAX can hold there, so a part outside that range would be lost
  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_part
    localparam int RANK_LIMIT = level_ranks(level, BANK);

    a_part_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && record_found && record_cause == CAUSE_NONE |->
        record_parts[level] == '0 ||
        (int'(record_parts[level]) >= HEAD_PART_MIN && int'(record_parts[level]) <= RANK_LIMIT));
  end

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> count < RESULT_COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // ---------------------------------------------------------------------------
  // Beat order
  // ---------------------------------------------------------------------------
  a_beat_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> beat_index == $past(
      beat_index
  ) + 3'd1);

  a_beat_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |=> beat_index == '0);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> head_last_beat <= 3'(LAST_BEAT_MAX) &&
      m_axis_tlast == (beat_index == head_last_beat));

  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> beat_index == '0);

  a_last_low_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> !m_axis_tlast);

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
  cover property (@(posedge clk) disable iff (!rst_n) count == RESULT_COUNT_W'(DEPTH));

  c_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_longest_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast && beat_index == 3'(LAST_BEAT_MAX));

  c_flush_in_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && (valid_s1 || valid_s2));

endmodule

bind hdo_grand_ctrl_result hdo_grand_ctrl_result_chk #(
    .BANK(BANK)
) u_result_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .seq_all_abort_pending (seq_all_abort_pending),
    .accept                (accept),
    .ctrl_search_ready     (ctrl_search_ready),
    .record_found          (search_ctrl_record.guess.found),
    .record_cause          (search_ctrl_record.token.cause),
    .record_parts          (search_ctrl_record.guess.parts),
    .valid_s1              (valid_s1),
    .valid_s2              (valid_s2),
    .valid_s3              (valid_s3),
    .seq_result_abort_valid(seq_result_abort_valid),
    .commit                (commit),
    .pop                   (pop),
    .count                 (count),
    .occupancy             (occupancy),
    .beat_index            (beat_index),
    .head_last_beat        (head.last_beat),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tlast          (m_axis_tlast)
);
