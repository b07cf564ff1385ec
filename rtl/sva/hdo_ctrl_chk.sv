// =============================================================================
// hdo_ctrl_chk.sv : job order across admission and results
// =============================================================================

module hdo_ctrl_chk
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctrl_all_flush,
    input logic             ingest_ctrl_admit,
    input logic [TAG_W-1:0] admit_tag,
    input logic             admit_slot,
    input logic             admit_ctx,
    input logic             stop_ctrl_result_valid,
    input logic [TAG_W-1:0] result_tag,
    input logic             result_slot,
    input logic             result_ctx,
    input logic             result_all_commit,
    input logic             seq_result_abort_valid,
    input logic [TAG_W-1:0] seq_result_abort_tag,
    input logic             seq_result_abort_slot,
    input logic             ctrl_gje_load_start,
    input logic             ctrl_gje_load_done
);

  localparam int DEPTH = CONTEXTS;

  // ---------------------------------------------------------------------------
  // Shadow job list
  // ---------------------------------------------------------------------------
  // Tag, slot and context of every job in flight, oldest first
  logic [DEPTH-1:0][TAG_W-1:0] shadow_tag;
  logic [DEPTH-1:0]            shadow_slot;
  logic [DEPTH-1:0]            shadow_ctx;
  int                          shadow_count;
  int                          push_index;

  assign push_index = shadow_count - int'(result_all_commit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tag   <= '0;
      shadow_slot  <= '0;
      shadow_ctx   <= '0;
      shadow_count <= 0;
    end else begin
      if (result_all_commit) begin
        shadow_tag[0]  <= shadow_tag[1];
        shadow_slot[0] <= shadow_slot[1];
        shadow_ctx[0]  <= shadow_ctx[1];
      end
      if (ingest_ctrl_admit && push_index >= 0 && push_index < DEPTH) begin
        shadow_tag[push_index]  <= admit_tag;
        shadow_slot[push_index] <= admit_slot;
        shadow_ctx[push_index]  <= admit_ctx;
      end
      shadow_count <= shadow_count + int'(ingest_ctrl_admit) - int'(result_all_commit);
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly one result per job, in order
  // ---------------------------------------------------------------------------
  a_commit_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_all_commit |-> shadow_count > 0);

  a_jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count <= DEPTH);

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid |->
      result_tag == shadow_tag[0] &&
      result_slot == shadow_slot[0] &&
      result_ctx == shadow_ctx[0]);

  a_abort_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_result_abort_valid |->
      seq_result_abort_tag == shadow_tag[0] && seq_result_abort_slot == shadow_slot[0]);

  a_contexts_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit && shadow_count == 1 && !result_all_commit |->
      admit_ctx != shadow_ctx[0]);

  a_load_not_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_all_flush |=> !ctrl_gje_load_start && !ctrl_gje_load_done);

  c_two_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_count == DEPTH);

endmodule

bind hdo_ctrl hdo_ctrl_chk u_ctrl_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_flush        (ctrl_all_flush),
    .ingest_ctrl_admit     (ingest_ctrl_admit),
    .admit_tag             (ingest_ctrl_admit_token.desc.job_word.tag),
    .admit_slot            (ingest_ctrl_admit_token.desc.job_word.slot),
    .admit_ctx             (ingest_ctrl_admit_token.ctx),
    .stop_ctrl_result_valid(stop_ctrl_result_valid),
    .result_tag            (stop_ctrl_result.token.desc.job_word.tag),
    .result_slot           (stop_ctrl_result.token.desc.job_word.slot),
    .result_ctx            (stop_ctrl_result.token.ctx),
    .result_all_commit     (result_all_commit),
    .seq_result_abort_valid(seq_result_abort_valid),
    .seq_result_abort_tag  (seq_result_abort_tag),
    .seq_result_abort_slot (seq_result_abort_slot),
    .ctrl_gje_load_start   (ctrl_gje_load_start),
    .ctrl_gje_load_done    (ctrl_gje_load_done)
);
