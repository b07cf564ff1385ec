// =============================================================================
// hdo_flow_formal.sv : job flow proof harness for sequencer and results
// =============================================================================

module hdo_flow_formal
  import hdo_pkg::*;
#(
    parameter int N = 16,
    parameter int K = 8
) (
    input logic   clk,
    input logic   rst_n,
    input logic   regs_seq_abort,
    input logic   ingest_ctrl_admit,
    input logic   admit_slot,
    input logic   cand_ctrl_job_start,
    input logic   stop_ctrl_result_valid,
    input cause_e result_cause,
    input logic   m_axis_tready
);

  // Cycles from a delivered result to its last beat, and from an abort
  // request to its completion, with m_axis_tready held high. Credit leaves at
  // most one older result in the FIFO when a result is delivered, so its last
  // beat is at most the eighth. An abort takes the flush cycle and then waits
  // for at most the four beats of the result at the head of a full FIFO.
  localparam int RESULT_BOUND = 8;
  localparam int ABORT_BOUND = 5;

  localparam int SEQ_W = TAG_W;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int AGE_W = 4;
  localparam int FIFO_DEPTH = 2;
  localparam int OUTSTANDING_MAX = 3;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                 ctrl_all_flush;
  logic                 seq_regs_abort_pending;
  logic                 seq_regs_abort_done;
  logic                 ctrl_ingest_admit_ok;
  token_t               ingest_ctrl_admit_token;
  logic    [       1:0] seq_regs_jobs;
  logic                 ctrl_cand_credit;
  logic                 result_all_commit;
  logic                 result_all_commit_error;
  logic    [       1:0] result_seq_count_next;
  logic                 result_seq_space;
  logic                 seq_result_abort_valid;
  logic    [ TAG_W-1:0] seq_result_abort_tag;
  logic                 seq_result_abort_slot;
  result_t              stop_ctrl_result;
  logic                 m_axis_tvalid;
  logic    [BEAT_W-1:0] m_axis_tdata;
  logic                 m_axis_tlast;

  hdo_ctrl_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_abort         (regs_seq_abort),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_regs_abort_pending (seq_regs_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .seq_regs_jobs          (seq_regs_jobs),
      .ctrl_cand_credit       (ctrl_cand_credit),
      .cand_ctrl_job_start    (cand_ctrl_job_start),
      .stop_ctrl_result_valid (stop_ctrl_result_valid),
      .result_all_commit      (result_all_commit),
      .result_seq_count_next  (result_seq_count_next),
      .result_seq_space       (result_seq_space),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot)
  );

  hdo_ctrl_result #(
      .NMAX(N),
      .KMAX(K)
  ) u_result (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stop_ctrl_result_valid (stop_ctrl_result_valid),
      .stop_ctrl_result       (stop_ctrl_result),
      .stop_ctrl_result_cw    ('0),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .result_seq_count_next  (result_seq_count_next),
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
  // carry the tags 0, 1, 2 and so on, modulo the tag width.
  logic   [SEQ_W-1:0] admit_number;
  logic   [SEQ_W-1:0] start_number;
  logic   [SEQ_W-1:0] deliver_number;
  logic   [SEQ_W-1:0] commit_number;
  logic   [SEQ_W-1:0] emit_number;
  logic   [      1:0] beat_number;
  logic               beat_accept;
  logic               result_done;

  logic   [SLOTS-1:0] slot_of;
  logic   [SLOTS-1:0] delivered_of;
  cause_e             cause_of       [SLOTS];

  assign beat_accept = m_axis_tvalid && m_axis_tready;
  assign result_done = beat_accept && m_axis_tlast;

  always_comb begin
    ingest_ctrl_admit_token                    = '0;
    ingest_ctrl_admit_token.desc.job_word.tag  = admit_number;
    ingest_ctrl_admit_token.desc.job_word.slot = admit_slot;
    stop_ctrl_result                           = '0;
    stop_ctrl_result.token.desc.job_word.tag   = deliver_number;
    stop_ctrl_result.token.desc.job_word.slot  = slot_of[deliver_number[SLOT_W-1:0]];
    stop_ctrl_result.token.cause               = result_cause;
  end

  // The back end forgets every job on a flush, including any that an abort
  // result has not yet reached, so its counters skip to the admission count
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

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      slot_of[admit_number[SLOT_W-1:0]]      <= admit_slot;
      delivered_of[admit_number[SLOT_W-1:0]] <= 1'b0;
    end
    if (stop_ctrl_result_valid) begin
      delivered_of[deliver_number[SLOT_W-1:0]] <= 1'b1;
      cause_of[deliver_number[SLOT_W-1:0]]     <= result_cause;
    end
  end

  logic [SEQ_W-1:0] in_flight;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] waiting;
  logic [SEQ_W-1:0] running;

  assign in_flight = admit_number - commit_number;
  assign queued    = commit_number - emit_number;
  assign waiting   = admit_number - start_number;
  assign running   = start_number - deliver_number;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset is applied in the first cycle only. Ingest admits only when allowed,
  // candidate generation starts only an admitted job under credit, and the
  // back end returns one result per started job, in order, until the flush.
  logic started = 1'b0;
  logic settled = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  always_comb begin
    assume (started == rst_n);
    if (ingest_ctrl_admit) begin
      assume (ctrl_ingest_admit_ok);
    end
    if (cand_ctrl_job_start) begin
      assume (ctrl_cand_credit && waiting != '0 && !ctrl_all_flush);
    end
    if (stop_ctrl_result_valid) begin
      assume (running != '0);
      assume (!seq_regs_abort_pending || ctrl_all_flush);
    end
    assume (result_cause != CAUSE_ABORTED && result_cause != CAUSE_RESERVED);
  end

  // ---------------------------------------------------------------------------
  // Status beat
  // ---------------------------------------------------------------------------
  status_t              status;
  logic    [SLOT_W-1:0] head;
  logic                 head_decoded;

  assign status       = m_axis_tdata;
  assign head         = emit_number[SLOT_W-1:0];
  assign head_decoded = delivered_of[head] && cause_of[head] == CAUSE_NONE;

  // ---------------------------------------------------------------------------
  // Watched job and abort timers
  // ---------------------------------------------------------------------------
  // The watched job is any one admission number, fixed for the whole trace
  logic [SEQ_W-1:0] watch;
  logic             watch_active;
  logic             watch_held;
  logic [AGE_W-1:0] watch_age;
  logic             abort_accept;
  logic             abort_held;
  logic [AGE_W-1:0] abort_age;

  assign abort_accept = regs_seq_abort && !seq_regs_abort_pending;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_active <= 1'b0;
      watch_held   <= 1'b0;
      watch_age    <= '0;
    end else if (stop_ctrl_result_valid && deliver_number == watch) begin
      watch_active <= 1'b1;
      watch_held   <= 1'b1;
      watch_age    <= '0;
    end else if (watch_active) begin
      watch_active <= !(result_done && emit_number == watch);
      watch_held   <= watch_held && m_axis_tready;
      watch_age    <= watch_age + AGE_W'(watch_age != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held <= 1'b0;
      abort_age  <= '0;
    end else if (abort_accept) begin
      abort_held <= 1'b1;
      abort_age  <= '0;
    end else if (seq_regs_abort_pending) begin
      abort_held <= abort_held && m_axis_tready;
      abort_age  <= abort_age + AGE_W'(abort_age != '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_in_flight : assert (in_flight <= SEQ_W'(CONTEXTS) && seq_regs_jobs == in_flight[1:0]);
      p_queued : assert (queued <= SEQ_W'(FIFO_DEPTH));
      p_outstanding : assert (in_flight + queued <= SEQ_W'(OUTSTANDING_MAX));
      p_commit_job : assert (!result_all_commit || in_flight != '0);
      p_result_kept : assert (!stop_ctrl_result_valid || result_all_commit);
      p_room : assert (!result_all_commit || queued < SEQ_W'(FIFO_DEPTH));
      p_no_phantom : assert (!m_axis_tvalid || queued != '0);
    end
    if (rst_n && m_axis_tvalid && beat_number == '0) begin
      p_order_tag : assert (status.tag == emit_number);
      p_order_slot : assert (status.slot == slot_of[head]);
      if (delivered_of[head]) begin
        p_delivered_cause : assert (status.cause == cause_of[head]);
      end else begin
        p_aborted_cause : assert (status.cause == CAUSE_ABORTED);
      end
    end
    if (rst_n && m_axis_tvalid) begin
      p_result_length :
      assert (m_axis_tlast == (head_decoded ? beat_number == 2'd3 : beat_number == '0));
    end
    if (rst_n && watch_active && watch_held) begin
      p_result_bound : assert (watch_age < AGE_W'(RESULT_BOUND));
    end
    if (rst_n && seq_regs_abort_pending && abort_held) begin
      p_abort_bound : assert (abort_age < AGE_W'(ABORT_BOUND));
    end
    if (rst_n && settled && !seq_regs_abort_pending) begin
      p_admit_rule :
      assert (ctrl_ingest_admit_ok == (in_flight < SEQ_W'(CONTEXTS) && waiting == '0));
      p_credit_rule : assert (ctrl_cand_credit == (queued + running < SEQ_W'(FIFO_DEPTH)));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_two_in_flight : cover (in_flight == 2 && queued == 1);
      c_full_waiting : cover (in_flight == 1 && queued == 2);
      c_result_late : cover (watch_active && watch_held && watch_age == AGE_W'(RESULT_BOUND - 1));
      c_abort_late :
      cover (abort_held && seq_regs_abort_done && abort_age == AGE_W'(ABORT_BOUND - 1));
      c_abort_two : cover (ctrl_all_flush && in_flight == 2);
      c_flush_result : cover (ctrl_all_flush && stop_ctrl_result_valid && in_flight == 2);
    end
  end

endmodule
