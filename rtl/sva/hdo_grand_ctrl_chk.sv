// =============================================================================
// hdo_grand_ctrl_chk.sv : checks on what the other units promise
// =============================================================================

module hdo_grand_ctrl_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = GRAND_NMAX,
    parameter int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                                                         ctrl_all_flush,
    input logic                                                         ingest_ctrl_admit,
    input logic                                                         admit_ctx,
    input cause_e                                                       admit_cause,
    input logic                                                         search_ctrl_valid,
    input logic                                                         ctrl_search_ready,
    input grand_record_t                                                search_ctrl_record,
    input logic                                                         result_all_commit,
    input logic                                                         gather_ctrl_done,
    input logic                                                         search_ctrl_start,
    input logic          [GRAND_CONTEXTS-1:0][NMAX-1:0]                 ingest_all_hd,
    input logic          [GRAND_CONTEXTS-1:0][BANK-1:0][POSITION_W-1:0] gather_all_perm
);

  // ---------------------------------------------------------------------------
  // Admission tokens
  // ---------------------------------------------------------------------------
  logic admitted;
  logic last_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= 1'b0;
      last_ctx <= 1'b1;
    end else if (ingest_ctrl_admit) begin
      admitted <= 1'b1;
      last_ctx <= admit_ctx;
    end
  end

  a_ctx_toggles :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit |-> admit_ctx == !last_ctx);

  a_admit_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit |-> admit_cause == CAUSE_NONE || admit_cause == CAUSE_CONFIG);

  // ---------------------------------------------------------------------------
  // Search records
  // ---------------------------------------------------------------------------
  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush |=>
      search_ctrl_valid && $stable(
      search_ctrl_record
  ));

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_valid |-> !$isunknown(
      search_ctrl_record
  ));

  a_error_zero_guess :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && search_ctrl_record.token.cause != CAUSE_NONE |->
      search_ctrl_record.guess == '0);

  a_no_events_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_all_flush |=> !gather_ctrl_done && !search_ctrl_start && !search_ctrl_valid);

  // ---------------------------------------------------------------------------
  // Banks stay put through the rebuild
  // ---------------------------------------------------------------------------
  // The latest accepted record is followed until every rebuild has committed
  logic [     1:0]                 rebuild_count;
  logic                            rebuild_ctx;
  logic [NMAX-1:0]                 hd_snapshot;
  logic [BANK-1:0][POSITION_W-1:0] perm_snapshot;
  logic                            record_accept;

  assign record_accept = search_ctrl_valid && ctrl_search_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_count <= '0;
    end else if (ctrl_all_flush) begin
      rebuild_count <= '0;
    end else begin
      rebuild_count <= rebuild_count + 2'(record_accept) -
                       2'(result_all_commit && rebuild_count != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (record_accept) begin
      rebuild_ctx   <= search_ctrl_record.token.ctx;
      hd_snapshot   <= ingest_all_hd[search_ctrl_record.token.ctx];
      perm_snapshot <= gather_all_perm[search_ctrl_record.token.ctx];
    end
  end

  a_banks_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_count != '0 |->
      ingest_all_hd[rebuild_ctx] == hd_snapshot && gather_all_perm[rebuild_ctx] == perm_snapshot);

  c_admitted :
  cover property (@(posedge clk) disable iff (!rst_n) admitted && ingest_ctrl_admit);

endmodule

bind hdo_grand_ctrl hdo_grand_ctrl_chk #(
    .NMAX(NMAX),
    .BANK(BANK)
) u_ctrl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_flush    (ctrl_all_flush),
    .ingest_ctrl_admit (ingest_ctrl_admit),
    .admit_ctx         (ingest_ctrl_admit_token.ctx),
    .admit_cause       (ingest_ctrl_admit_token.cause),
    .search_ctrl_valid (search_ctrl_valid),
    .ctrl_search_ready (ctrl_search_ready),
    .search_ctrl_record(search_ctrl_record),
    .result_all_commit (result_all_commit),
    .gather_ctrl_done  (gather_ctrl_done),
    .search_ctrl_start (search_ctrl_start),
    .ingest_all_hd     (ingest_all_hd),
    .gather_all_perm   (gather_all_perm)
);
