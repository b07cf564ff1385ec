// =============================================================================
// hdo_flow_chk.sv : job flow, result order and completion bounds
// =============================================================================

module hdo_flow_chk
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                ctrl_all_flush,
    input logic                regs_seq_abort,
    input logic                seq_regs_abort_pending,
    input logic                seq_regs_abort_done,
    input logic   [       1:0] seq_regs_jobs,
    input logic                ctrl_ingest_admit_ok,
    input logic                ingest_ctrl_admit,
    input logic   [ TAG_W-1:0] admit_tag,
    input logic                admit_slot,
    input logic                ctrl_cand_credit,
    input logic                cand_ctrl_job_start,
    input logic                stop_ctrl_result_valid,
    input logic   [ TAG_W-1:0] result_tag,
    input logic                result_slot,
    input cause_e              result_cause,
    input logic                result_all_commit,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic   [BEAT_W-1:0] m_axis_tdata,
    input logic                m_axis_tlast
);

  // Cycles from a delivered result to its last beat, and from an abort
  // request to its completion, with m_axis_tready held high. Credit leaves at
  // most one older result in the FIFO when a result is delivered, so its last
  // beat is at most the eighth. An abort takes the flush cycle and then waits
  // for at most the four beats of the result at the head of a full FIFO.
  localparam int RESULT_BOUND = 8;
  localparam int ABORT_BOUND = 5;

  localparam int SEQ_W = 8;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int FIFO_DEPTH = 2;
  localparam int OUTSTANDING_MAX = 3;

  // ---------------------------------------------------------------------------
  // Job numbers
  // ---------------------------------------------------------------------------
  // Jobs are numbered in admission order. The back end forgets every job on
  // a flush, so its counters skip to the admission count there.
  logic [SEQ_W-1:0] admit_number;
  logic [SEQ_W-1:0] start_number;
  logic [SEQ_W-1:0] deliver_number;
  logic [SEQ_W-1:0] commit_number;
  logic [SEQ_W-1:0] emit_number;
  logic [      1:0] beat_number;
  logic             settled;
  logic             beat_accept;
  logic             result_done;

  assign beat_accept = m_axis_tvalid && m_axis_tready;
  assign result_done = beat_accept && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_number   <= '0;
      start_number   <= '0;
      deliver_number <= '0;
      commit_number  <= '0;
      emit_number    <= '0;
      beat_number    <= '0;
      settled        <= 1'b0;
    end else begin
      settled <= 1'b1;
      if (ingest_ctrl_admit) begin
        admit_number <= admit_number + 1'b1;
      end
      if (ctrl_all_flush) begin
        start_number   <= admit_number;
        deliver_number <= admit_number;
      end else begin
        if (cand_ctrl_job_start) begin
          start_number <= start_number + 1'b1;
        end
        if (stop_ctrl_result_valid) begin
          deliver_number <= deliver_number + 1'b1;
        end
      end
      if (result_all_commit) begin
        commit_number <= commit_number + 1'b1;
      end
      if (result_done) begin
        emit_number <= emit_number + 1'b1;
        beat_number <= '0;
      end else if (beat_accept) begin
        beat_number <= beat_number + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow jobs
  // ---------------------------------------------------------------------------
  logic   [SLOTS-1:0][TAG_W-1:0] tag_of;
  logic   [SLOTS-1:0]            slot_of;
  logic   [SLOTS-1:0]            delivered_of;
  cause_e                        cause_of     [SLOTS];

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      tag_of[admit_number[SLOT_W-1:0]]       <= admit_tag;
      slot_of[admit_number[SLOT_W-1:0]]      <= admit_slot;
      delivered_of[admit_number[SLOT_W-1:0]] <= 1'b0;
    end
    if (stop_ctrl_result_valid) begin
      delivered_of[deliver_number[SLOT_W-1:0]] <= 1'b1;
      cause_of[deliver_number[SLOT_W-1:0]]     <= result_cause;
    end
  end

  logic    [ SEQ_W-1:0] in_flight;
  logic    [ SEQ_W-1:0] queued;
  logic    [ SEQ_W-1:0] waiting;
  logic    [ SEQ_W-1:0] running;
  logic    [SLOT_W-1:0] head;
  logic    [SLOT_W-1:0] next_delivery;
  logic                 head_decoded;
  // Only the tag, slot and cause of the status word are checked
  /* verilator lint_off UNUSEDSIGNAL */
  status_t              status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_flight     = admit_number - commit_number;
  assign queued        = commit_number - emit_number;
  assign waiting       = admit_number - start_number;
  assign running       = start_number - deliver_number;
  assign head          = emit_number[SLOT_W-1:0];
  assign next_delivery = deliver_number[SLOT_W-1:0];
  assign head_decoded  = delivered_of[head] && cause_of[head] == CAUSE_NONE;
  assign status        = m_axis_tdata;

  // ---------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------
  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_ctrl_job_start |-> ctrl_cand_credit && waiting != '0 && !ctrl_all_flush);

  a_delivery_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid |-> running != '0 && (!seq_regs_abort_pending || ctrl_all_flush));

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid |->
      result_tag == tag_of[next_delivery] && result_slot == slot_of[next_delivery] &&
      result_cause != CAUSE_ABORTED && result_cause != CAUSE_RESERVED);

  // ---------------------------------------------------------------------------
  // Jobs in flight and result FIFO
  // ---------------------------------------------------------------------------
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= SEQ_W'(CONTEXTS) && seq_regs_jobs == in_flight[1:0]);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued <= SEQ_W'(FIFO_DEPTH) && in_flight + queued <= SEQ_W'(OUTSTANDING_MAX));

  a_commit_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_all_commit |-> in_flight != '0);

  a_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid |-> result_all_commit);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_all_commit |-> queued < SEQ_W'(FIFO_DEPTH));

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> queued != '0);

  // ---------------------------------------------------------------------------
  // Exactly once, in admission order
  // ---------------------------------------------------------------------------
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_number == '0 |->
      status.tag == tag_of[head] && status.slot == slot_of[head]);

  a_delivered_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_number == '0 && delivered_of[head] |->
      status.cause == cause_of[head]);

  a_aborted_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_number == '0 && !delivered_of[head] |->
      status.cause == CAUSE_ABORTED);

  a_result_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |->
      m_axis_tlast == (head_decoded ? beat_number == 2'd3 : beat_number == '0));

  // ---------------------------------------------------------------------------
  // Completion bounds
  // ---------------------------------------------------------------------------
  // The job number is taken from the delivery cycle with $past, because a
  // local variable ahead of a repetition gave a wrong verdict in Verilator
  a_result_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid ##1 m_axis_tready [* RESULT_BOUND] |=>
      SEQ_W'(emit_number - $past(
      deliver_number, RESULT_BOUND + 1
  ) - 1'b1) < SEQ_W'(OUTSTANDING_MAX));

  // Every cycle of the repetition must still be pending, so the pending
  // cycles of a later abort are never charged to one that completed early.
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_abort && !seq_regs_abort_pending ##1
      (m_axis_tready && seq_regs_abort_pending) [* ABORT_BOUND] |=>
      !seq_regs_abort_pending);

  // ---------------------------------------------------------------------------
  // Admission and credit rules
  // ---------------------------------------------------------------------------
  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !seq_regs_abort_pending |->
      ctrl_ingest_admit_ok == (in_flight < SEQ_W'(CONTEXTS) && waiting == '0));

  a_credit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !seq_regs_abort_pending |->
      ctrl_cand_credit == (queued + running < SEQ_W'(FIFO_DEPTH)));

  c_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) in_flight == 2 && queued == 1);

  c_abort_done :
  cover property (@(posedge clk) disable iff (!rst_n) seq_regs_abort_done && queued == 2);

endmodule

bind hdo_ctrl hdo_flow_chk u_flow_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .regs_seq_abort        (regs_seq_abort),
    .seq_regs_abort_pending(seq_regs_abort_pending),
    .seq_regs_abort_done   (seq_regs_abort_done),
    .seq_regs_jobs         (seq_regs_jobs),
    .ctrl_ingest_admit_ok  (ctrl_ingest_admit_ok),
    .ingest_ctrl_admit     (ingest_ctrl_admit),
    .admit_tag             (ingest_ctrl_admit_token.desc.job_word.tag),
    .admit_slot            (ingest_ctrl_admit_token.desc.job_word.slot),
    .ctrl_cand_credit      (ctrl_cand_credit),
    .cand_ctrl_job_start   (cand_ctrl_job_start),
    .stop_ctrl_result_valid(stop_ctrl_result_valid),
    .result_tag            (stop_ctrl_result.token.desc.job_word.tag),
    .result_slot           (stop_ctrl_result.token.desc.job_word.slot),
    .result_cause          (stop_ctrl_result.token.cause),
    .result_all_commit     (result_all_commit),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tlast          (m_axis_tlast)
);
