// =============================================================================
// hdo_grand_gather_chk.sv : gather handshake, bank and event assertions
// =============================================================================

module hdo_grand_gather_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter int RMAX = hdo_grand_pkg::GRAND_RMAX,
    parameter int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic         rank_gather_valid,
    input logic         gather_rank_ready,
    input logic         rank_gather_rows,
    input logic         rank_gather_place_valid,
    // Only some fields of the token and the placement are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input grand_token_t rank_gather_token,
    input grand_place_t rank_gather_place,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][      RMAX-1:0] gather_all_column,
    input logic [GRAND_CONTEXTS-1:0][RMAX-1:0]                 gather_all_syndrome,
    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][POSITION_W-1:0] gather_all_perm,

    input grand_ecc_event_t [COLS_PER_ROW-1:0] gather_ctrl_ecc,
    input logic                                gather_ctrl_done,
    input logic                                gather_ctrl_done_slot,

    input logic         gather_search_valid,
    input logic         search_gather_ready,
    input grand_token_t gather_search_token,

    input logic                    row_valid_s2,
    input logic [ GRAND_ROW_W-1:0] row_s2,
    input logic [COLS_PER_ROW-1:0] used_s2,
    input logic [        BANK-1:0] bank_write
);


  logic token_taken;
  logic offer_taken;

  assign token_taken = rank_gather_valid && gather_rank_ready && !ctrl_all_flush;
  assign offer_taken = gather_search_valid && search_gather_ready;

  // ---------------------------------------------------------------------------
  // Job tracking
  // ---------------------------------------------------------------------------
  logic                   job_open;
  logic                   job_rows;
  logic                   job_slot;
  logic                   job_ctx;
  cause_e                 job_cause;
  logic   [   NPOS_W-1:0] job_n;
  logic                   rows_pending;
  logic                   uncorrectable_seen;
  logic   [GRAND_ROW_W:0] next_row;
  logic   [GRAND_ROW_W:0] row_count;
  logic                   any_uncorrectable;

  always_comb begin
    any_uncorrectable = 1'b0;
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      any_uncorrectable |= gather_ctrl_ecc[lane].valid && gather_ctrl_ecc[lane].uncorrectable;
    end
  end

  assign row_count = (GRAND_ROW_W + 1)'((int'(job_n) + COLS_PER_ROW - 1) / COLS_PER_ROW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      rows_pending <= 1'b0;
    end else if (ctrl_all_flush) begin
      job_open     <= 1'b0;
      rows_pending <= 1'b0;
    end else begin
      if (token_taken) begin
        job_open     <= 1'b1;
        rows_pending <= rank_gather_rows;
      end else begin
        if (offer_taken) job_open <= 1'b0;
        if (gather_ctrl_done) rows_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_taken) begin
      job_rows  <= rank_gather_rows;
      job_slot  <= rank_gather_token.job_word.slot;
      job_ctx   <= rank_gather_token.ctx;
      job_cause <= rank_gather_token.cause;
      job_n     <= rank_gather_token.slot_param.n;
    end
  end

  always_ff @(posedge clk) begin
    if (token_taken) begin
      uncorrectable_seen <= 1'b0;
    end else if (any_uncorrectable) begin
      uncorrectable_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (token_taken) begin
      next_row <= '0;
    end else if (rank_gather_place_valid) begin
      next_row <= next_row + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Token handshakes
  // ---------------------------------------------------------------------------
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> !job_open);

  a_offer_once :
  assert property (@(posedge clk) disable iff (!rst_n) offer_taken |-> job_open);

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_search_valid && !search_gather_ready && !ctrl_all_flush |=>
      gather_search_valid && $stable(
      gather_search_token
  ));

  a_token_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_taken |-> gather_search_token.ctx == job_ctx &&
      gather_search_token.job_word.slot == job_slot);

  a_cause_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_taken |-> gather_search_token.cause ==
      ((job_rows && uncorrectable_seen && job_cause == CAUSE_NONE) ? CAUSE_CODE_MEM : job_cause));

  // ---------------------------------------------------------------------------
  // End of gather
  // ---------------------------------------------------------------------------
  a_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_ctrl_done |-> rows_pending && job_open && gather_ctrl_done_slot == job_slot);

  a_done_before_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_taken |-> !rows_pending || gather_ctrl_done);

  a_done_with_offer :
  assert property (@(posedge clk) disable iff (!rst_n) gather_ctrl_done |-> gather_search_valid);

  // ---------------------------------------------------------------------------
  // Placement rows
  // ---------------------------------------------------------------------------
  a_rows_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_gather_place_valid |-> rows_pending && !token_taken);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_gather_place_valid |-> rank_gather_place.row == next_row[GRAND_ROW_W-1:0] &&
      rank_gather_place.first == (next_row == '0) &&
      rank_gather_place.last == (next_row + 1'b1 == row_count));

  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_lane
    a_used_below_n :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_gather_place_valid |-> rank_gather_place.used[lane] ==
        (COLS_PER_ROW * int'(rank_gather_place.row) + lane < int'(job_n)));

    // A bank write lands only for a position below n and a rank below n
    a_write_below_n :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_valid_s2 && used_s2[lane] |->
        int'({row_s2, COL_LANE_W'(lane)}) < int'(job_n));

    a_event_below_n :
    assert property (@(posedge clk) disable iff (!rst_n)
        gather_ctrl_ecc[lane].valid |-> rows_pending &&
        int'(gather_ctrl_ecc[lane].column) < int'(job_n) &&
        gather_ctrl_ecc[lane].slot == job_slot &&
        gather_ctrl_ecc[lane].syndrome != '0);
  end

  for (genvar entry = 0; entry < BANK; entry++) begin : g_entry
    a_perm_below_n :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_valid_s2 && bank_write[entry] |=> int'(gather_all_perm[job_ctx][entry]) < int'(job_n));
  end

  // The bank clear of a new job must find stage 3 empty
  a_clear_before_rows :
  assert property (@(posedge clk) disable iff (!rst_n) token_taken |=> !row_valid_s2);

  // ---------------------------------------------------------------------------
  // Published banks
  // ---------------------------------------------------------------------------
  // From its hand-over to search, a context stays unchanged until the next
  // job with rows of that context is taken.
  logic [GRAND_CONTEXTS-1:0] published;

  for (genvar ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin : g_context
    logic retake;

    assign retake = token_taken && rank_gather_rows && (rank_gather_token.ctx == 1'(ctx));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        published[ctx] <= 1'b0;
      end else if (retake) begin
        published[ctx] <= 1'b0;
      end else if (offer_taken && job_rows && (job_ctx == 1'(ctx))) begin
        published[ctx] <= 1'b1;
      end
    end

    a_published_stable :
    assert property (@(posedge clk) disable iff (!rst_n) published[ctx] && !retake |=> $stable(
        gather_all_syndrome[ctx]
    ) && $stable(
        gather_all_column[ctx]
    ) && $stable(
        gather_all_perm[ctx]
    ));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_config_token :
  cover property (@(posedge clk) disable iff (!rst_n) token_taken && !rank_gather_rows);

  c_memory_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      offer_taken && job_rows && gather_search_token.cause == CAUSE_CODE_MEM);

  c_offer_stall :
  cover property (@(posedge clk) disable iff (!rst_n) gather_search_valid && !search_gather_ready);

  c_flush_in_rows :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && rows_pending);

  logic any_corrected;

  always_comb begin
    any_corrected = 1'b0;
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      any_corrected |= gather_ctrl_ecc[lane].valid && !gather_ctrl_ecc[lane].uncorrectable;
    end
  end

  c_ecc_single :
  cover property (@(posedge clk) disable iff (!rst_n) any_corrected);

  c_ecc_double :
  cover property (@(posedge clk) disable iff (!rst_n) any_uncorrectable);

  // An abort that cuts a gather after some of its events
  logic job_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_events <= 1'b0;
    end else if (token_taken) begin
      job_events <= 1'b0;
    end else if (any_corrected || any_uncorrectable) begin
      job_events <= 1'b1;
    end
  end

  c_flush_after_events :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush && rows_pending && job_events);

endmodule

bind hdo_grand_gather hdo_grand_gather_chk #(
    .NMAX(NMAX),
    .RMAX(RMAX),
    .BANK(BANK)
) u_gather_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_flush         (ctrl_all_flush),
    .rank_gather_valid      (rank_gather_valid),
    .gather_rank_ready      (gather_rank_ready),
    .rank_gather_token      (rank_gather_token),
    .rank_gather_rows       (rank_gather_rows),
    .rank_gather_place_valid(rank_gather_place_valid),
    .rank_gather_place      (rank_gather_place),
    .gather_all_column      (gather_all_column),
    .gather_all_syndrome    (gather_all_syndrome),
    .gather_all_perm        (gather_all_perm),
    .gather_ctrl_ecc        (gather_ctrl_ecc),
    .gather_ctrl_done       (gather_ctrl_done),
    .gather_ctrl_done_slot  (gather_ctrl_done_slot),
    .gather_search_valid    (gather_search_valid),
    .search_gather_ready    (search_gather_ready),
    .gather_search_token    (gather_search_token),
    .row_valid_s2           (row_valid_s2),
    .row_s2                 (row_s2),
    .used_s2                (used_s2),
    .bank_write             (bank_write)
);
