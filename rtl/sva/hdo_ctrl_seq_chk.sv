// =============================================================================
// hdo_ctrl_seq_chk.sv : job table, admission, credit and abort assertions
// =============================================================================

module hdo_ctrl_seq_chk
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_all_flush,
    input logic abort_pending,
    input logic ctrl_ingest_admit_ok,
    input logic ingest_ctrl_admit,
    input logic ctrl_cand_credit,
    input logic cand_ctrl_job_start,
    input logic stop_ctrl_result_valid,
    input logic seq_result_abort_valid,
    input logic [1:0] result_seq_count_next,
    input logic [1:0] count,
    input logic [1:0] started,
    input logic [1:0] started_next
);

  localparam int DEPTH = CONTEXTS;
  localparam int FIFO_DEPTH = 2;

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'(DEPTH) && started <= count);

  a_admit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |-> ctrl_ingest_admit_ok);

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit |=> !ingest_ctrl_admit && !ctrl_ingest_admit_ok);

  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ingest_admit_ok |-> count < 2'(DEPTH) && started == count && !abort_pending);

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_ctrl_job_start |-> ctrl_cand_credit && started < count);

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cand_ctrl_job_start |=> !cand_ctrl_job_start);

  a_result_started :
  assert property (@(posedge clk) disable iff (!rst_n) stop_ctrl_result_valid |-> started != '0);

  a_one_commit_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stop_ctrl_result_valid && seq_result_abort_valid));

  // ---------------------------------------------------------------------------
  // Result credit
  // ---------------------------------------------------------------------------
  // Every started job must find a FIFO place when its result arrives
  a_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(result_seq_count_next) + 3'(started_next) <= 3'(FIFO_DEPTH));

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> !ctrl_all_flush);

  a_flush_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |-> abort_pending);

  a_no_admit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) abort_pending |-> !ingest_ctrl_admit);

  a_no_result_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending && !ctrl_all_flush |-> !stop_ctrl_result_valid && !cand_ctrl_job_start);

  c_abort_with_two :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && count == 2'd2);

  c_result_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && stop_ctrl_result_valid);

endmodule

bind hdo_ctrl_seq hdo_ctrl_seq_chk u_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .abort_pending         (abort_pending),
    .ctrl_ingest_admit_ok  (ctrl_ingest_admit_ok),
    .ingest_ctrl_admit     (ingest_ctrl_admit),
    .ctrl_cand_credit      (ctrl_cand_credit),
    .cand_ctrl_job_start   (cand_ctrl_job_start),
    .stop_ctrl_result_valid(stop_ctrl_result_valid),
    .seq_result_abort_valid(seq_result_abort_valid),
    .result_seq_count_next (result_seq_count_next),
    .count                 (count),
    .started               (started),
    .started_next          (started_next)
);
