// =============================================================================
// hdo_grand_ctrl_seq.sv : admission, job table and abort
// =============================================================================

module hdo_grand_ctrl_seq
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Abort
    input  logic regs_seq_abort,
    output logic ctrl_all_flush,
    output logic seq_all_abort_pending,
    output logic seq_regs_abort_done,

    // Admission
    output logic                            ctrl_ingest_admit_ok,
    input  logic                            ingest_ctrl_admit,
    // Only the tag, slot and cause are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  grand_token_t                    ingest_ctrl_admit_token,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [GRAND_JOBS_W-1:0] seq_regs_jobs,
    output logic         [ GRAND_SLOTS-1:0] seq_regs_slot_gather,

    // Front end and search progress
    input logic gather_ctrl_done,
    input logic gather_ctrl_done_slot,
    input logic search_ctrl_start,

    // Results
    input  logic             result_all_commit,
    input  logic             result_seq_space,
    output logic             seq_result_abort_valid,
    output logic [TAG_W-1:0] seq_result_abort_tag,
    output logic             seq_result_abort_slot
);

  localparam int DEPTH = GRAND_CONTEXTS;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             slot;
  } job_t;

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------
  job_t                    jobs          [DEPTH];
  logic                    write_pointer;
  logic                    read_pointer;
  logic [GRAND_JOBS_W-1:0] count;
  logic [GRAND_JOBS_W-1:0] started;
  logic [GRAND_JOBS_W-1:0] count_next;
  logic [GRAND_JOBS_W-1:0] started_next;
  logic                    push;
  logic                    pop;
  logic                    pop_started;
  job_t                    incoming;

  assign push          = ingest_ctrl_admit;
  assign pop           = result_all_commit;

  assign incoming.tag  = ingest_ctrl_admit_token.job_word.tag;
  assign incoming.slot = ingest_ctrl_admit_token.job_word.slot;

  // Jobs reach the search in admission order, so a pop takes a started job
  // whenever there is one
  assign count_next    = count + GRAND_JOBS_W'(push) - GRAND_JOBS_W'(pop);
  assign pop_started   = pop && (started != '0);
  assign started_next  = started + GRAND_JOBS_W'(search_ctrl_start) - GRAND_JOBS_W'(pop_started);

  always_ff @(posedge clk) begin
    if (push) begin
      jobs[write_pointer] <= incoming;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= 1'b0;
    end else if (push) begin
      write_pointer <= !write_pointer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= 1'b0;
    end else if (pop) begin
      read_pointer <= !read_pointer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   <= '0;
      started <= '0;
    end else if (push || pop || search_ctrl_start) begin
      count   <= count_next;
      started <= started_next;
    end
  end

  assign seq_regs_jobs = count;

  // ---------------------------------------------------------------------------
  // Gather status per slot
  // ---------------------------------------------------------------------------
  // A configuration error skips gather, so only a clean admission sets it
  logic [GRAND_SLOTS-1:0] gather_pending;
  logic [GRAND_SLOTS-1:0] gather_set;
  logic [GRAND_SLOTS-1:0] gather_clear;

  for (genvar slot = 0; slot < GRAND_SLOTS; slot++) begin : g_gather
    assign gather_set[slot] = push && (ingest_ctrl_admit_token.cause == CAUSE_NONE) &&
                              (ingest_ctrl_admit_token.job_word.slot == 1'(slot));
    assign gather_clear[slot] = ctrl_all_flush ||
                                (gather_ctrl_done && (gather_ctrl_done_slot == 1'(slot)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_pending <= '0;
    end else if ((gather_set | gather_clear) != '0) begin
      gather_pending <= (gather_pending & ~gather_clear) | gather_set;
    end
  end

  assign seq_regs_slot_gather = gather_pending;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic abort_pending;
  logic abort_accept;
  logic abort_finish;
  logic abort_pending_next;

  assign abort_accept       = regs_seq_abort && !abort_pending;
  assign abort_finish       = abort_pending && (count_next == '0);
  assign abort_pending_next = abort_accept || (abort_pending && !abort_finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
    end else if (abort_accept || abort_finish) begin
      abort_pending <= abort_pending_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_all_flush <= 1'b0;
    end else if (abort_accept || ctrl_all_flush) begin
      ctrl_all_flush <= abort_accept;
    end
  end

  assign seq_all_abort_pending = abort_pending;
  assign seq_regs_abort_done = abort_finish;

  // Aborted results wait out the flush cycle, in which the rebuild can still
  // commit a result that is then sent unchanged
  assign seq_result_abort_valid = abort_pending && !ctrl_all_flush && (count != '0) &&
                                  result_seq_space;
  assign seq_result_abort_tag = jobs[read_pointer].tag;
  assign seq_result_abort_slot = jobs[read_pointer].slot;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic admit_ok_next;

  assign admit_ok_next = (count_next < GRAND_JOBS_W'(DEPTH)) && (started_next == count_next) &&
                         !abort_pending_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ingest_admit_ok <= 1'b0;
    end else begin
      ctrl_ingest_admit_ok <= admit_ok_next;
    end
  end

endmodule
