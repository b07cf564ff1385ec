// =============================================================================
// hdo_grand_rank_chk.sv : ORBGRAND ranking handshake and placement assertions
// =============================================================================

module hdo_grand_rank_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,
    input logic ctrl_all_flush,

    input logic                                                   ingest_rank_hist_valid,
    input logic                                                   ingest_rank_valid,
    input logic                                                   rank_ingest_ready,
    input grand_token_t                                           ingest_rank_token,
    input logic         [GRAND_CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    input logic                  rank_ctrl_mem_claim,
    input logic                  ctrl_rank_mem_ready,
    input logic                  rank_ctrl_read_valid,
    input logic [COL_ADDR_W-1:0] rank_ctrl_read_addr,

    input logic         rank_gather_valid,
    input logic         gather_rank_ready,
    input grand_token_t rank_gather_token,
    input logic         rank_gather_rows,
    input logic         rank_gather_place_valid,
    input grand_place_t rank_gather_place,

    // internal state
    input logic [1:0] state,
    input logic       last_s1
);

  // Encoding of the idle state of the unit
  localparam logic [1:0] STATE_IDLE = 2'd0;

  typedef logic [NMAX-1:0] rank_set_t;
  typedef logic [NMAX-1:0][MAG_W-1:0] rank_mag_t;
  typedef logic [NMAX-1:0][POSITION_W-1:0] rank_position_t;

  // ---------------------------------------------------------------------------
  // Job tracking and shadow permutation
  // ---------------------------------------------------------------------------
  logic                                         accept;
  logic                                         gather_take;
  logic                                         job_rows;
  logic                                         job_ctx;
  logic                                         job_slot;
  int                                           job_n;
  logic                                         handed;
  rank_set_t                                    seen;
  rank_mag_t                                    seen_mag;
  rank_position_t                               seen_position;
  logic           [COLS_PER_ROW-1:0][MAG_W-1:0] place_mag;

  assign accept      = ingest_rank_valid && rank_ingest_ready;
  assign gather_take = rank_gather_valid && gather_rank_ready;

  always_comb begin
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      place_mag[lane] = '0;
      for (int position = 0; position < NMAX; position++) begin
        if (position == int'(rank_gather_place.row) * COLS_PER_ROW + lane) begin
          place_mag[lane] = ingest_all_mag[job_ctx][position];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rows <= 1'b0;
      handed   <= 1'b0;
    end else if (ctrl_all_flush) begin
      job_rows <= 1'b0;
      handed   <= 1'b0;
    end else if (accept) begin
      job_rows <= (ingest_rank_token.cause != CAUSE_CONFIG);
      handed   <= 1'b0;
    end else if (gather_take) begin
      handed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_ctx  <= ingest_rank_token.ctx;
      job_slot <= ingest_rank_token.job_word.slot;
      job_n    <= int'(ingest_rank_token.slot_param.n);
    end
  end

  // Each rank of a job is written once, with the magnitude and position
  // that took it
  always_ff @(posedge clk) begin
    if (rank_gather_place_valid) begin
      for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
        if (rank_gather_place.used[lane] && int'(rank_gather_place.rank[lane]) < NMAX) begin
          seen[rank_gather_place.rank[lane]] <= 1'b1;
          seen_mag[rank_gather_place.rank[lane]] <= place_mag[lane];
          seen_position[rank_gather_place.rank[lane]] <=
              POSITION_W'(int'(rank_gather_place.row) * COLS_PER_ROW + lane);
        end
      end
      if (rank_gather_place.first) begin
        for (int rank = 0; rank < NMAX; rank++) begin
          logic taken;
          taken = 1'b0;
          for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
            if (rank_gather_place.used[lane] && int'(rank_gather_place.rank[lane]) == rank) begin
              taken = 1'b1;
            end
          end
          if (!taken) seen[rank] <= 1'b0;
        end
      end
    end
  end

  // Ranks of the row are below n, distinct, and not taken by an earlier row
  function automatic logic row_fresh(input logic first, input logic [COLS_PER_ROW-1:0] used,
                                     input logic [COLS_PER_ROW-1:0][RANK_W-1:0] rank,
                                     input rank_set_t taken, input int n);
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      if (used[lane]) begin
        if (int'(rank[lane]) >= n) return 1'b0;
        if (!first && taken[rank[lane]]) return 1'b0;
        for (int other = 0; other < lane; other++) begin
          if (used[other] && rank[other] == rank[lane]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Every rank below n taken, magnitudes ascending, equal ones by position
  function automatic logic ranks_ordered(input rank_set_t taken, input rank_mag_t mag,
                                         input rank_position_t position, input int n);
    for (int rank = 0; rank < NMAX; rank++) begin
      if (rank < n && !taken[rank]) return 1'b0;
      if (rank + 1 < n) begin
        if (mag[rank] > mag[rank+1]) return 1'b0;
        if (mag[rank] == mag[rank+1] && position[rank] >= position[rank+1]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tokens
  // ---------------------------------------------------------------------------
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rank_ingest_ready));

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ingest_ready |-> state == STATE_IDLE && !rank_gather_valid);

  a_gather_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_gather_valid && !gather_rank_ready && !ctrl_all_flush |=>
      rank_gather_valid && $stable(
      rank_gather_token
  ) && $stable(
      rank_gather_rows
  ));

  a_gather_known :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gather_valid |-> !$isunknown(
      {rank_gather_token, rank_gather_rows}
  ));

  a_token_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !ctrl_all_flush |=>
      rank_gather_valid && rank_gather_token == $past(
      ingest_rank_token
  ) && rank_gather_rows == ($past(
      ingest_rank_token.cause
  ) != CAUSE_CONFIG));

  a_token_once :
  assert property (@(posedge clk) disable iff (!rst_n) gather_take |=> !rank_gather_valid);

  a_no_flush_output :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=>
      !rank_gather_valid && !rank_ctrl_read_valid && !rank_gather_place_valid &&
      !rank_ctrl_mem_claim);

  // The next job is admitted only once this one is searched, so its
  // histogram never meets the sums or the placement of this one
  a_hist_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_hist_valid && !ctrl_all_flush |-> state == STATE_IDLE);

  // ---------------------------------------------------------------------------
  // Memory claim and row reads
  // ---------------------------------------------------------------------------
  // The claim and the row read request take the RAM reset
  logic settled;

  hdo_reset_settled u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  // Claim and row reads reach the RAM pin flops through logic alone
  hdo_ram_pin_chk #(
      .PINS_W(2 + COL_ADDR_W)
  ) u_read_pins_chk (
      .clk   (clk),
      .enable(rst_n_ram),
      .pins  ({rank_ctrl_mem_claim, rank_ctrl_read_valid, rank_ctrl_read_addr})
  );

  a_claim_from_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && ingest_rank_token.cause != CAUSE_CONFIG && !ctrl_all_flush |=>
      rank_ctrl_mem_claim);

  a_claim_until_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && rank_ctrl_mem_claim && !(rank_ctrl_read_valid && last_s1) && !ctrl_all_flush
      |=> rank_ctrl_mem_claim);

  a_claim_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid && last_s1 |=> !rank_ctrl_mem_claim);

  a_claim_has_rows :
  assert property (@(posedge clk) disable iff (!rst_n) settled && rank_ctrl_mem_claim |-> job_rows);

  a_read_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid |-> rank_ctrl_mem_claim && job_rows);

  a_first_read_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ctrl_read_valid && !$past(
      rank_ctrl_read_valid
  ) |-> $past(
      rank_ctrl_mem_claim && ctrl_rank_mem_ready
  ) && rank_ctrl_read_addr == {job_slot, GRAND_ROW_W'(0)});

  a_read_after_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid |-> handed || gather_take);

  a_reads_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid && !last_s1 && !ctrl_all_flush |=>
      rank_ctrl_read_valid && rank_ctrl_read_addr == $past(
      rank_ctrl_read_addr
  ) + 1'b1);

  a_last_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ctrl_read_valid |->
      last_s1 == (int'(rank_ctrl_read_addr[GRAND_ROW_W-1:0]) == (job_n - 1) / COLS_PER_ROW));

  // ---------------------------------------------------------------------------
  // Placement rows
  // ---------------------------------------------------------------------------
  a_place_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid && !ctrl_all_flush ##1 !ctrl_all_flush |=>
      rank_gather_place_valid && rank_gather_place.row == $past(
      rank_ctrl_read_addr[GRAND_ROW_W-1:0], GRAND_MEM_LATENCY
  ));

  a_place_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gather_place_valid |-> $past(
      rank_ctrl_read_valid, GRAND_MEM_LATENCY
  ));

  a_place_known :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gather_place_valid |-> !$isunknown(
      rank_gather_place
  ));

  a_place_framing :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gather_place_valid |->
      rank_gather_place.first == (rank_gather_place.row == '0) &&
      rank_gather_place.last == (int'(rank_gather_place.row) == (job_n - 1) / COLS_PER_ROW));

  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_lane
    a_place_used :
    assert property (@(posedge clk) disable iff (!rst_n) rank_gather_place_valid |->
        rank_gather_place.used[lane] ==
        (int'(rank_gather_place.row) * COLS_PER_ROW + lane < job_n));
  end

  a_ranks_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gather_place_valid |-> row_fresh(
      rank_gather_place.first, rank_gather_place.used, rank_gather_place.rank, seen, job_n
  ));

  a_ranks_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_gather_place_valid && rank_gather_place.last |=> ranks_ordered(
      seen, seen_mag, seen_position, job_n
  ));

endmodule

bind hdo_grand_rank hdo_grand_rank_chk #(
    .NMAX(NMAX)
) u_grand_rank_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rst_n_ram              (rst_n_ram),
    .ctrl_all_flush         (ctrl_all_flush),
    .ingest_rank_hist_valid (ingest_rank_hist_valid),
    .ingest_rank_valid      (ingest_rank_valid),
    .rank_ingest_ready      (rank_ingest_ready),
    .ingest_rank_token      (ingest_rank_token),
    .ingest_all_mag         (ingest_all_mag),
    .rank_ctrl_mem_claim    (rank_ctrl_mem_claim),
    .ctrl_rank_mem_ready    (ctrl_rank_mem_ready),
    .rank_ctrl_read_valid   (rank_ctrl_read_valid),
    .rank_ctrl_read_addr    (rank_ctrl_read_addr),
    .rank_gather_valid      (rank_gather_valid),
    .gather_rank_ready      (gather_rank_ready),
    .rank_gather_token      (rank_gather_token),
    .rank_gather_rows       (rank_gather_rows),
    .rank_gather_place_valid(rank_gather_place_valid),
    .rank_gather_place      (rank_gather_place),
    .state                  (state),
    .last_s1                (last_s1)
);
