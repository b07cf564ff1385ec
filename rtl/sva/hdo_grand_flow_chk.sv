// =============================================================================
// hdo_grand_flow_chk.sv : job flow, result order and completion bounds
// =============================================================================

module hdo_grand_flow_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      ctrl_all_flush,
    input logic                      regs_seq_abort,
    input logic                      seq_all_abort_pending,
    input logic                      seq_regs_abort_done,
    input logic   [GRAND_JOBS_W-1:0] seq_regs_jobs,
    input logic                      ctrl_ingest_admit_ok,
    input logic                      ingest_ctrl_admit,
    input logic   [       TAG_W-1:0] admit_tag,
    input logic                      admit_slot,
    input logic                      search_ctrl_start,
    input logic                      search_ctrl_valid,
    input logic                      ctrl_search_ready,
    input logic   [       TAG_W-1:0] record_tag,
    input logic                      record_slot,
    input cause_e                    record_cause,
    input logic   [      NPOS_W-1:0] record_n,
    input logic                      seq_result_abort_valid,
    input logic                      result_all_commit,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic   [      BEAT_W-1:0] m_axis_tdata,
    input logic                      m_axis_tlast
);

  // Bounds with m_axis_tready held high. A record accepted at cycle A has at
  // most one result ahead of it, which was accepted at A - 1 at the latest,
  // so its five beats leave in A + 3 to A + 7 and the last beat of the new
  // result leaves by A + 12. A record waits at most for the five beats of the
  // FIFO head. An abort waits for two queued results of five beats, each
  // followed by the commit of one aborted result, and is done 11 cycles after
  // the CONTROL write. A record first offered at cycle V with the sink
  // ready from V on ends by V + 14, whether it is aborted or not.
  localparam int RESULT_BOUND = 12;
  localparam int ACCEPT_BOUND = 5;
  localparam int OFFER_BOUND = 14;
  localparam int ABORT_BOUND = 11;

  localparam int SEQ_W = 8;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int FIFO_DEPTH = GRAND_RESULT_DEPTH;

  // ---------------------------------------------------------------------------
  // Job numbers
  // ---------------------------------------------------------------------------
  // Jobs are numbered in admission order. The back end forgets every job on
  // a flush, so its counters skip to the admission count there.
  logic   [SEQ_W-1:0] admit_number;
  logic   [SEQ_W-1:0] start_number;
  logic   [SEQ_W-1:0] deliver_number;
  logic   [SEQ_W-1:0] commit_number;
  logic   [SEQ_W-1:0] emit_number;
  logic   [      2:0] beat_number;
  logic               settled;
  logic               record_accept;
  logic               beat_accept;
  logic               result_done;
  longint             cycle;
  longint             stall_cycles;

  assign record_accept = search_ctrl_valid && ctrl_search_ready;
  assign beat_accept   = m_axis_tvalid && m_axis_tready;
  assign result_done   = beat_accept && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_number   <= '0;
      start_number   <= '0;
      deliver_number <= '0;
      commit_number  <= '0;
      emit_number    <= '0;
      beat_number    <= '0;
      settled        <= 1'b0;
      cycle          <= 0;
      stall_cycles   <= 0;
    end else begin
      settled <= 1'b1;
      cycle   <= cycle + 1;
      if (!m_axis_tready) begin
        stall_cycles <= stall_cycles + 1;
      end
      if (ingest_ctrl_admit) begin
        admit_number <= admit_number + 1'b1;
      end
      if (ctrl_all_flush) begin
        start_number   <= admit_number;
        deliver_number <= admit_number;
      end else begin
        if (search_ctrl_start) begin
          start_number <= start_number + 1'b1;
        end
        if (record_accept) begin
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
  logic   [SLOTS-1:0][ TAG_W-1:0] tag_of;
  logic   [SLOTS-1:0]             slot_of;
  logic   [SLOTS-1:0]             delivered_of;
  logic   [SLOTS-1:0]             aborted_of;
  logic   [SLOTS-1:0]             flushed_of;
  logic   [SLOTS-1:0]             offered_of;
  logic   [SLOTS-1:0][NPOS_W-1:0] n_of;
  cause_e                         cause_of     [SLOTS];
  longint                         accept_cycle [SLOTS];
  longint                         accept_stalls[SLOTS];
  longint                         offer_cycle  [SLOTS];
  longint                         offer_stalls [SLOTS];
  logic                           offer_held;
  logic                           first_offer;
  logic   [SEQ_W-1:0]             flush_from;
  logic   [SEQ_W-1:0]             flush_count;

  // A record that was offered and not taken is still offered in the next
  // cycle, unless a flush drops it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush;
    end
  end

  // Jobs still in flight after the flush cycle, whose own commit counts as a
  // normal result, expect an aborted result
  assign first_offer = search_ctrl_valid && !offer_held;
  assign flush_from  = commit_number + SEQ_W'(result_all_commit);
  assign flush_count = admit_number - flush_from;

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      tag_of[admit_number[SLOT_W-1:0]]       <= admit_tag;
      slot_of[admit_number[SLOT_W-1:0]]      <= admit_slot;
      delivered_of[admit_number[SLOT_W-1:0]] <= 1'b0;
      flushed_of[admit_number[SLOT_W-1:0]]   <= 1'b0;
      offered_of[admit_number[SLOT_W-1:0]]   <= 1'b0;
    end
    if (first_offer) begin
      offered_of[deliver_number[SLOT_W-1:0]]   <= 1'b1;
      offer_cycle[deliver_number[SLOT_W-1:0]]  <= cycle;
      offer_stalls[deliver_number[SLOT_W-1:0]] <= stall_cycles;
    end
    if (ctrl_all_flush) begin
      for (int k = 0; k < GRAND_CONTEXTS; k++) begin
        if (SEQ_W'(k) < flush_count) begin
          flushed_of[SLOT_W'(flush_from+SEQ_W'(k))] <= 1'b1;
        end
      end
    end
    if (record_accept) begin
      delivered_of[deliver_number[SLOT_W-1:0]]  <= 1'b1;
      cause_of[deliver_number[SLOT_W-1:0]]      <= record_cause;
      n_of[deliver_number[SLOT_W-1:0]]          <= record_n;
      accept_cycle[deliver_number[SLOT_W-1:0]]  <= cycle;
      accept_stalls[deliver_number[SLOT_W-1:0]] <= stall_cycles;
    end
    if (result_all_commit) begin
      aborted_of[commit_number[SLOT_W-1:0]] <= seq_result_abort_valid;
    end
  end

  logic          [ SEQ_W-1:0] in_flight;
  logic          [ SEQ_W-1:0] queued;
  logic          [ SEQ_W-1:0] waiting;
  logic          [ SEQ_W-1:0] running;
  logic          [ SEQ_W-1:0] rebuilding;
  logic          [SLOT_W-1:0] head;
  logic          [SLOT_W-1:0] next_delivery;
  logic          [       2:0] head_last_beat;
  logic          [NPOS_W-1:0] head_n_minus_one;
  // Only the tag, slot and cause of the status word are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  grand_status_t              status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_flight = admit_number - commit_number;
  assign queued = commit_number - emit_number;
  assign waiting = admit_number - start_number;
  assign running = start_number - deliver_number;
  assign rebuilding = deliver_number - commit_number;
  assign head = emit_number[SLOT_W-1:0];
  assign next_delivery = deliver_number[SLOT_W-1:0];
  assign head_n_minus_one = n_of[head] - 1'b1;
  assign head_last_beat   = (aborted_of[head] || cause_of[head] != CAUSE_NONE) ? 3'd0 :
                            3'(head_n_minus_one >> CW_BEAT_SHIFT) + 3'd1;
  assign status = m_axis_tdata;

  // ---------------------------------------------------------------------------
  // Search side
  // ---------------------------------------------------------------------------
  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_start |-> waiting != '0 && (!seq_all_abort_pending || ctrl_all_flush));

  a_delivery_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_accept |-> running != '0 && !seq_all_abort_pending);

  a_offer_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid |->
      running != '0 && (!seq_all_abort_pending || ctrl_all_flush) &&
      record_tag == tag_of[next_delivery] && record_slot == slot_of[next_delivery] &&
      record_cause != CAUSE_ABORTED && int'(record_cause) <= int'(CAUSE_CODE_MEM) &&
      (record_cause != CAUSE_NONE ||
       (record_n >= NPOS_W'(GRAND_NMIN) && record_n <= NPOS_W'(GRAND_NMAX))));

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_accept |->
      record_tag == tag_of[next_delivery] && record_slot == slot_of[next_delivery] &&
      record_cause != CAUSE_ABORTED && int'(record_cause) <= int'(CAUSE_CODE_MEM));

  // ---------------------------------------------------------------------------
  // Jobs in flight and result FIFO
  // ---------------------------------------------------------------------------
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= SEQ_W'(GRAND_CONTEXTS) && seq_regs_jobs == in_flight[GRAND_JOBS_W-1:0]);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued <= SEQ_W'(FIFO_DEPTH) &&
      (seq_all_abort_pending || queued + rebuilding <= SEQ_W'(FIFO_DEPTH)));

  a_commit_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_all_commit |-> in_flight != '0);

  a_commit_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_all_commit && !seq_result_abort_valid |-> rebuilding != '0);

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
      m_axis_tvalid && beat_number == '0 && !aborted_of[head] |->
      delivered_of[head] && status.cause == cause_of[head]);

  a_aborted_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_number == '0 && aborted_of[head] |->
      status.cause == CAUSE_ABORTED && status.outcome == GRAND_ERROR);

  a_flushed_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_number == '0 |->
      aborted_of[head] == flushed_of[head] && (flushed_of[head] || delivered_of[head]));

  a_result_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat_number == head_last_beat));

  // ---------------------------------------------------------------------------
  // Completion bounds
  // ---------------------------------------------------------------------------
  a_result_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_done && !aborted_of[head] && accept_stalls[head] == stall_cycles |->
      cycle - accept_cycle[head] <= longint'(RESULT_BOUND));

  a_accepted_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_done && delivered_of[head] && accept_stalls[head] == stall_cycles |->
      cycle - accept_cycle[head] <= longint'(RESULT_BOUND));

  a_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_done && offered_of[head] && offer_stalls[head] == stall_cycles |->
      cycle - offer_cycle[head] <= longint'(OFFER_BOUND));

  logic [3:0] accept_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait <= '0;
    end else if (search_ctrl_valid && !ctrl_search_ready && m_axis_tready &&
                 !seq_all_abort_pending) begin
      accept_wait <= accept_wait + (accept_wait != '1);
    end else begin
      accept_wait <= '0;
    end
  end

  a_accept_bound :
  assert property (@(posedge clk) disable iff (!rst_n) accept_wait <= 4'(ACCEPT_BOUND));

  // Pending is required in every cycle of the window, so a later abort that
  // is pending at its end is not charged to this one
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_abort && !seq_all_abort_pending ##1
      (m_axis_tready && seq_all_abort_pending) [* ABORT_BOUND] |=> !seq_all_abort_pending);

  a_abort_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_abort_done |=> in_flight == '0);

  // ---------------------------------------------------------------------------
  // Admission rule
  // ---------------------------------------------------------------------------
  a_no_admit_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_abort_pending |-> !ctrl_ingest_admit_ok && !ctrl_search_ready);

  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !seq_all_abort_pending |->
      ctrl_ingest_admit_ok == (in_flight < SEQ_W'(GRAND_CONTEXTS) && waiting == '0));

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_all_abort_pending |->
      ctrl_search_ready == (queued + rebuilding < SEQ_W'(FIFO_DEPTH)));

  c_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) in_flight == 2 && queued == 1);

  c_abort_done_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_regs_abort_done && queued == 2);

endmodule

bind hdo_grand_ctrl hdo_grand_flow_chk u_flow_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .regs_seq_abort        (regs_seq_abort),
    .seq_all_abort_pending (seq_all_abort_pending),
    .seq_regs_abort_done   (seq_regs_abort_done),
    .seq_regs_jobs         (seq_regs_jobs),
    .ctrl_ingest_admit_ok  (ctrl_ingest_admit_ok),
    .ingest_ctrl_admit     (ingest_ctrl_admit),
    .admit_tag             (ingest_ctrl_admit_token.job_word.tag),
    .admit_slot            (ingest_ctrl_admit_token.job_word.slot),
    .search_ctrl_start     (search_ctrl_start),
    .search_ctrl_valid     (search_ctrl_valid),
    .ctrl_search_ready     (ctrl_search_ready),
    .record_tag            (search_ctrl_record.token.job_word.tag),
    .record_slot           (search_ctrl_record.token.job_word.slot),
    .record_cause          (search_ctrl_record.token.cause),
    .record_n              (search_ctrl_record.token.slot_param.n),
    .seq_result_abort_valid(seq_result_abort_valid),
    .result_all_commit     (result_all_commit),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tlast          (m_axis_tlast)
);
