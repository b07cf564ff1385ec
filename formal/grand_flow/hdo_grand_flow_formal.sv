// =============================================================================
// hdo_grand_flow_formal.sv : ORBGRAND job flow proof harness
// =============================================================================

module hdo_grand_flow_formal
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = 16
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         regs_seq_abort,
    input logic                                                         ingest_ctrl_admit,
    input grand_token_t                                                 admit_token_free,
    input logic                                                         gather_ctrl_done,
    input logic                                                         gather_ctrl_done_slot,
    input logic                                                         search_ctrl_start,
    input logic                                                         search_ctrl_valid,
    input grand_record_t                                                record_free,
    input logic          [GRAND_CONTEXTS-1:0][NMAX-1:0]                 ingest_all_hd,
    input logic          [GRAND_CONTEXTS-1:0][NMAX-1:0][POSITION_W-1:0] gather_all_perm,
    input logic                                                         m_axis_tready
);

  // Completion bounds with m_axis_tready held high. A record accepted at
  // cycle A ends by A + 12 with the sink ready after A. A record first offered
  // at V is accepted by V + 5 unless an abort drops it, and ends by V + 14,
  // aborted or not, with the sink ready from V on. An abort requested at W is
  // done by W + 11 with the sink ready after W.
  localparam int RESULT_BOUND = 12;
  localparam int ACCEPT_BOUND = 5;
  localparam int OFFER_BOUND = 14;
  localparam int ABORT_BOUND = 11;

  localparam int SEQ_W = 4;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int AGE_W = 5;
  localparam int FIFO_DEPTH = GRAND_RESULT_DEPTH;
  localparam int OUTSTANDING_MAX = 4;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                             ctrl_all_flush;
  logic                             seq_all_abort_pending;
  logic                             seq_regs_abort_done;
  logic                             ctrl_ingest_admit_ok;
  grand_token_t                     ingest_ctrl_admit_token;
  logic          [GRAND_JOBS_W-1:0] seq_regs_jobs;
  logic          [ GRAND_SLOTS-1:0] seq_regs_slot_gather;
  logic                             result_all_commit;
  logic                             result_all_commit_error;
  logic                             result_seq_space;
  logic                             seq_result_abort_valid;
  logic          [       TAG_W-1:0] seq_result_abort_tag;
  logic                             seq_result_abort_slot;
  logic                             ctrl_search_ready;
  grand_record_t                    search_ctrl_record;
  logic                             m_axis_tvalid;
  logic          [      BEAT_W-1:0] m_axis_tdata;
  logic                             m_axis_tlast;

  hdo_grand_ctrl_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_abort         (regs_seq_abort),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_all_abort_pending  (seq_all_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .seq_regs_jobs          (seq_regs_jobs),
      .seq_regs_slot_gather   (seq_regs_slot_gather),
      .gather_ctrl_done       (gather_ctrl_done),
      .gather_ctrl_done_slot  (gather_ctrl_done_slot),
      .search_ctrl_start      (search_ctrl_start),
      .result_all_commit      (result_all_commit),
      .result_seq_space       (result_seq_space),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot)
  );

  hdo_grand_ctrl_result #(
      .NMAX(NMAX),
      .BANK(NMAX)
  ) u_result (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_all_abort_pending  (seq_all_abort_pending),
      .search_ctrl_valid      (search_ctrl_valid),
      .ctrl_search_ready      (ctrl_search_ready),
      .search_ctrl_record     (search_ctrl_record),
      .ingest_all_hd          (ingest_all_hd),
      .gather_all_perm        (gather_all_perm),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .result_seq_space       (result_seq_space),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tready          (m_axis_tready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tlast           (m_axis_tlast)
  );

  // ---------------------------------------------------------------------------
  // Job numbers
  // ---------------------------------------------------------------------------
  // Every job is tagged with its admission number, so the result stream must
  // carry the tags 0, 1, 2 and so on, modulo 2^SEQ_W. The back end forgets
  // every job on a flush, so its counters skip to the admission count there.
  logic [SEQ_W-1:0] admit_number;
  logic [SEQ_W-1:0] start_number;
  logic [SEQ_W-1:0] deliver_number;
  logic [SEQ_W-1:0] commit_number;
  logic [SEQ_W-1:0] emit_number;
  logic [      2:0] beat_number;
  logic             record_accept;
  logic             beat_accept;
  logic             result_done;

  assign record_accept = search_ctrl_valid && ctrl_search_ready;
  assign beat_accept   = m_axis_tvalid && m_axis_tready;
  assign result_done   = beat_accept && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_number   <= '0;
      start_number   <= '0;
      deliver_number <= '0;
      commit_number  <= '0;
      emit_number    <= '0;
      beat_number    <= '0;
    end else begin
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

  logic [SEQ_W-1:0] in_flight;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] waiting;
  logic [SEQ_W-1:0] running;
  logic [SEQ_W-1:0] rebuilding;

  assign in_flight  = admit_number - commit_number;
  assign queued     = commit_number - emit_number;
  assign waiting    = admit_number - start_number;
  assign running    = start_number - deliver_number;
  assign rebuilding = deliver_number - commit_number;

  // ---------------------------------------------------------------------------
  // Tokens and records
  // ---------------------------------------------------------------------------
  // Only the tag and the record's tag and slot are fixed here. Every other
  // field is free in every cycle, within the assumptions below. The record's
  // n goes up to 256 while the banks hold NMAX positions, so results of every
  // length occur.
  logic [SLOTS-1:0] slot_of;

  always_comb begin
    ingest_ctrl_admit_token                = admit_token_free;
    ingest_ctrl_admit_token.job_word.tag   = TAG_W'(admit_number);
    search_ctrl_record                     = record_free;
    search_ctrl_record.token.job_word.tag  = TAG_W'(deliver_number);
    search_ctrl_record.token.job_word.slot = slot_of[deliver_number[SLOT_W-1:0]];
  end

  // ---------------------------------------------------------------------------
  // Shadow jobs
  // ---------------------------------------------------------------------------
  // A job expects an aborted result when it is still in flight after the
  // flush cycle, whose own commit counts as a normal result
  logic   [SLOTS-1:0]      delivered_of;
  logic   [SLOTS-1:0]      abort_of;
  cause_e                  cause_of     [SLOTS];
  logic   [SLOTS-1:0][2:0] last_of;
  logic   [      2:0]      record_last;
  logic   [SEQ_W-1:0]      flush_from;
  logic   [SEQ_W-1:0]      flush_count;

  assign record_last = (search_ctrl_record.token.cause != CAUSE_NONE) ? 3'd0 :
      3'((search_ctrl_record.token.slot_param.n - 1'b1) >> CW_BEAT_SHIFT) + 3'd1;
  assign flush_from = commit_number + SEQ_W'(result_all_commit);
  assign flush_count = admit_number - flush_from;

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      slot_of[admit_number[SLOT_W-1:0]]      <= ingest_ctrl_admit_token.job_word.slot;
      delivered_of[admit_number[SLOT_W-1:0]] <= 1'b0;
      abort_of[admit_number[SLOT_W-1:0]]     <= 1'b0;
    end
    if (record_accept) begin
      delivered_of[deliver_number[SLOT_W-1:0]] <= 1'b1;
      cause_of[deliver_number[SLOT_W-1:0]]     <= search_ctrl_record.token.cause;
      last_of[deliver_number[SLOT_W-1:0]]      <= record_last;
    end
    if (ctrl_all_flush) begin
      for (int k = 0; k < GRAND_CONTEXTS; k++) begin
        if (SEQ_W'(k) < flush_count) begin
          abort_of[SLOT_W'(flush_from+SEQ_W'(k))] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset is applied in the first cycle only. Ingest admits only when allowed,
  // with no cause or a configuration cause. The search starts only a job that
  // is waiting and returns one record per started job, in order, holds it
  // until it is taken and forgets its jobs on a flush. A record carries a
  // cause that ingest or gather can give, and a valid n when it has none.
  // Abort requests, which stand for CONTROL writes, gather events, hard
  // decisions, permutations and m_axis_tready are free.
  logic started = 1'b0;
  logic settled = 1'b0;
  logic offer_held;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush;
    end
  end

  always_comb begin
    assume (started == rst_n);
    if (ingest_ctrl_admit) begin
      assume (ctrl_ingest_admit_ok);
      assume (admit_token_free.cause == CAUSE_NONE || admit_token_free.cause == CAUSE_CONFIG);
    end
    if (search_ctrl_start) begin
      assume (waiting != '0 && (!seq_all_abort_pending || ctrl_all_flush));
    end
    if (search_ctrl_valid) begin
      assume (running != '0 && (!seq_all_abort_pending || ctrl_all_flush));
      assume (int'(record_free.token.cause) <= int'(CAUSE_CODE_MEM));
      assume (record_free.token.cause != CAUSE_ABORTED);
      if (record_free.token.cause == CAUSE_NONE) begin
        assume (record_free.token.slot_param.n >= NPOS_W'(GRAND_NMIN));
        assume (record_free.token.slot_param.n <= NPOS_W'(GRAND_NMAX));
      end
    end
    if (offer_held) begin
      assume (search_ctrl_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Status beat
  // ---------------------------------------------------------------------------
  grand_status_t              status;
  logic          [SLOT_W-1:0] head;
  logic          [       2:0] head_last;

  assign status    = m_axis_tdata;
  assign head      = emit_number[SLOT_W-1:0];
  assign head_last = abort_of[head] ? 3'd0 : last_of[head];

  // ---------------------------------------------------------------------------
  // Watched job and abort timers
  // ---------------------------------------------------------------------------
  // The watched job is any one admission number, fixed for the whole trace.
  // Each timer counts cycles from its event, and its held flag stays set
  // while m_axis_tready stays high as the bounds above require.
  logic [SEQ_W-1:0] watch;
  logic             offer_active;
  logic             offer_waiting;
  logic             offer_held_ready;
  logic [AGE_W-1:0] offer_age;
  logic             accept_active;
  logic             accept_held;
  logic [AGE_W-1:0] accept_age;
  logic             watch_offer;
  logic             watch_accept;
  logic             watch_done;
  logic             abort_accept;
  logic             abort_held;
  logic [AGE_W-1:0] abort_age;

  assign watch_offer  = search_ctrl_valid && !offer_held && deliver_number == watch;
  assign watch_accept = record_accept && deliver_number == watch;
  assign watch_done   = result_done && emit_number == watch;
  assign abort_accept = regs_seq_abort && !seq_all_abort_pending;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_active     <= 1'b0;
      offer_waiting    <= 1'b0;
      offer_held_ready <= 1'b0;
      offer_age        <= '0;
    end else if (watch_offer) begin
      offer_active     <= 1'b1;
      offer_waiting    <= !record_accept && !ctrl_all_flush;
      offer_held_ready <= m_axis_tready;
      offer_age        <= '0;
    end else if (offer_active) begin
      offer_active     <= !watch_done;
      offer_waiting    <= offer_waiting && !watch_accept && !ctrl_all_flush;
      offer_held_ready <= offer_held_ready && m_axis_tready;
      offer_age        <= offer_age + AGE_W'(offer_age != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_active <= 1'b0;
      accept_held   <= 1'b0;
      accept_age    <= '0;
    end else if (watch_accept) begin
      accept_active <= 1'b1;
      accept_held   <= 1'b1;
      accept_age    <= '0;
    end else if (accept_active) begin
      accept_active <= !watch_done;
      accept_held   <= accept_held && m_axis_tready;
      accept_age    <= accept_age + AGE_W'(accept_age != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held <= 1'b0;
      abort_age  <= '0;
    end else if (abort_accept) begin
      abort_held <= 1'b1;
      abort_age  <= AGE_W'(1);
    end else if (seq_all_abort_pending) begin
      abort_held <= abort_held && m_axis_tready;
      abort_age  <= abort_age + AGE_W'(abort_age != '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_in_flight :
      assert (in_flight <= SEQ_W'(GRAND_CONTEXTS) && seq_regs_jobs == in_flight[GRAND_JOBS_W-1:0]);
      p_queued : assert (queued <= SEQ_W'(FIFO_DEPTH));
      p_outstanding : assert (in_flight + queued <= SEQ_W'(OUTSTANDING_MAX));
      p_commit_job : assert (!result_all_commit || in_flight != '0);
      p_room : assert (!result_all_commit || queued < SEQ_W'(FIFO_DEPTH));
      p_no_phantom : assert (!m_axis_tvalid || queued != '0);
    end
    if (rst_n && m_axis_tvalid && beat_number == '0) begin
      p_order_tag : assert (status.tag == TAG_W'(emit_number));
      p_order_slot : assert (status.slot == slot_of[head]);
      if (abort_of[head]) begin
        p_aborted_cause : assert (status.cause == CAUSE_ABORTED && status.outcome == GRAND_ERROR);
      end else begin
        p_delivered : assert (delivered_of[head]);
        p_delivered_cause : assert (status.cause == cause_of[head]);
      end
    end
    if (rst_n && m_axis_tvalid) begin
      p_result_length : assert (m_axis_tlast == (beat_number == head_last));
    end
    if (rst_n && accept_active && accept_held) begin
      p_result_bound : assert (accept_age < AGE_W'(RESULT_BOUND));
    end
    if (rst_n && offer_active && offer_held_ready) begin
      p_offer_bound : assert (offer_age < AGE_W'(OFFER_BOUND));
      if (offer_waiting && !seq_all_abort_pending) begin
        p_accept_bound : assert (offer_age < AGE_W'(ACCEPT_BOUND));
      end
    end
    if (rst_n && seq_all_abort_pending && abort_held) begin
      p_abort_bound : assert (abort_age <= AGE_W'(ABORT_BOUND));
    end
    if (rst_n && seq_regs_abort_done) begin
      p_abort_done_empty : assert (in_flight == SEQ_W'(result_all_commit));
    end
    if (rst_n && seq_all_abort_pending) begin
      p_no_admit_pending : assert (!ctrl_ingest_admit_ok && !ctrl_search_ready);
    end
    if (rst_n && settled && !seq_all_abort_pending) begin
      p_admit_rule :
      assert (ctrl_ingest_admit_ok == (in_flight < SEQ_W'(GRAND_CONTEXTS) && waiting == '0));
      p_ready_rule : assert (ctrl_search_ready == (queued + rebuilding < SEQ_W'(FIFO_DEPTH)));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_two_in_flight : cover (in_flight == 2 && queued == 2);
      c_result_late : cover (watch_done && accept_held && accept_age == AGE_W'(RESULT_BOUND - 1));
      c_accept_late :
      cover (watch_accept && offer_held_ready && offer_age == AGE_W'(ACCEPT_BOUND - 1));
      c_offer_late : cover (watch_done && offer_held_ready && offer_age == AGE_W'(OFFER_BOUND - 1));
      c_abort_late : cover (seq_regs_abort_done && abort_held && abort_age == AGE_W'(ABORT_BOUND));
      c_abort_rebuild : cover (ctrl_all_flush && rebuilding == 2);
      c_flush_commit : cover (ctrl_all_flush && result_all_commit && in_flight == 2);
    end
  end

endmodule
