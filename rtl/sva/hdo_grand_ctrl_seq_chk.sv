// =============================================================================
// hdo_grand_ctrl_seq_chk.sv : job table, admission, gather and abort checks
// =============================================================================

module hdo_grand_ctrl_seq_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_all_flush,
    input logic                    abort_pending,
    input logic                    ctrl_ingest_admit_ok,
    input logic                    ingest_ctrl_admit,
    input logic                    search_ctrl_start,
    input logic                    gather_ctrl_done,
    input logic                    gather_ctrl_done_slot,
    input logic [ GRAND_SLOTS-1:0] gather_pending,
    input logic                    result_all_commit,
    input logic                    seq_result_abort_valid,
    input logic [GRAND_JOBS_W-1:0] count,
    input logic [GRAND_JOBS_W-1:0] started
);

  localparam int DEPTH = GRAND_CONTEXTS;

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= GRAND_JOBS_W'(DEPTH) && started <= count);

  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) count - started <= 2'd1);

  a_admit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |-> ctrl_ingest_admit_ok);

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit |=> !ingest_ctrl_admit && !ctrl_ingest_admit_ok);

  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ingest_admit_ok |-> count < GRAND_JOBS_W'(DEPTH) && started == count && !abort_pending);

  a_start_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_start |-> started < count);

  a_commit_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_all_commit |-> count != '0);

  // ---------------------------------------------------------------------------
  // Gather status
  // ---------------------------------------------------------------------------
  // Only the job ahead of the search can be gathering
  a_gather_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) gather_pending != '0 |-> $onehot(
      gather_pending
  ) && started != count);

  a_gather_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_ctrl_done |-> gather_pending[gather_ctrl_done_slot]);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> !ctrl_all_flush);

  a_flush_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |-> abort_pending);

  a_no_admit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) abort_pending |-> !ingest_ctrl_admit);

  a_no_start_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending && !ctrl_all_flush |-> !search_ctrl_start);

  a_flush_clears_gather :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> gather_pending == '0);

  a_abort_result_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_result_abort_valid |-> abort_pending && !ctrl_all_flush && count != '0);

  c_abort_with_two :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && count == 2'd2);

  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && count == '0);

  c_gather_at_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && gather_pending != '0);

  c_commit_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && result_all_commit);

endmodule

bind hdo_grand_ctrl_seq hdo_grand_ctrl_seq_chk u_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .abort_pending         (abort_pending),
    .ctrl_ingest_admit_ok  (ctrl_ingest_admit_ok),
    .ingest_ctrl_admit     (ingest_ctrl_admit),
    .search_ctrl_start     (search_ctrl_start),
    .gather_ctrl_done      (gather_ctrl_done),
    .gather_ctrl_done_slot (gather_ctrl_done_slot),
    .gather_pending        (gather_pending),
    .result_all_commit     (result_all_commit),
    .seq_result_abort_valid(seq_result_abort_valid),
    .count                 (count),
    .started               (started)
);
