// =============================================================================
// hdo_rank_chk.sv : ranking handshake and permutation assertions
// =============================================================================

module hdo_rank_chk
  import hdo_pkg::*;
#(
    parameter int NMAX = hdo_pkg::NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic   ingest_rank_valid,
    input logic   rank_ingest_ready,
    input token_t ingest_rank_token,

    input logic [CONTEXTS-1:0][NMAX-1:0][       MAG_W-1:0] ingest_all_mag,
    input logic [CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_perm,
    input logic [CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_rank_of,

    input logic   rank_gje_valid,
    input logic   gje_rank_ready,
    input token_t rank_gje_token
);

  localparam int POS_W = $clog2(NMAX);

  typedef logic [NMAX-1:0][POS_W-1:0] bank_t;
  typedef logic [NMAX-1:0][MAG_W-1:0] mag_bank_t;

  function automatic logic [MAG_W-1:0] coarse(input logic [MAG_W-1:0] magnitude,
                                              input logic [MAG_BITS_W-1:0] mag_bits);
    unique case (mag_bits)
      3'd3:    return magnitude >> 2;
      3'd4:    return magnitude >> 1;
      default: return magnitude;
    endcase
  endfunction

  // perm maps 0..n-1 onto 0..n-1 and rank_of is its inverse
  function automatic logic is_permutation(input bank_t perm, input bank_t rank_of, input int n);
    for (int rank = 0; rank < NMAX; rank++) begin
      if (rank < n) begin
        if (int'(perm[rank]) >= n) return 1'b0;
        if (int'(rank_of[perm[rank]]) != rank) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic is_non_increasing(input bank_t perm, input mag_bank_t mag, input int n,
                                             input logic [MAG_BITS_W-1:0] mag_bits);
    for (int rank = 0; rank + 1 < NMAX; rank++) begin
      if (rank + 1 < n) begin
        if (coarse(mag[perm[rank]], mag_bits) < coarse(mag[perm[rank+1]], mag_bits)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic ties_ascending(input bank_t perm, input mag_bank_t mag, input int n,
                                          input logic [MAG_BITS_W-1:0] mag_bits);
    for (int rank = 0; rank + 1 < NMAX; rank++) begin
      if (rank + 1 < n) begin
        if (coarse(
                mag[perm[rank]], mag_bits
            ) == coarse(
                mag[perm[rank+1]], mag_bits
            ) && perm[rank] >= perm[rank+1]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // rank_of stays below n, perm undoes it, and every pair of positions is
  // ranked by coarse magnitude with ties in position order
  function automatic logic is_inverse(input bank_t perm, input bank_t rank_of, input int n);
    for (int position = 0; position < NMAX; position++) begin
      if (position < n) begin
        if (int'(rank_of[position]) >= n) return 1'b0;
        if (int'(perm[rank_of[position]]) != position) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic pairs_ordered(input bank_t rank_of, input mag_bank_t mag, input int n,
                                         input logic [MAG_BITS_W-1:0] mag_bits);
    for (int first = 0; first < NMAX; first++) begin
      for (int second = first + 1; second < NMAX; second++) begin
        if (second < n) begin
          if (coarse(mag[first], mag_bits) >= coarse(mag[second], mag_bits)) begin
            if (rank_of[first] >= rank_of[second]) return 1'b0;
          end else if (rank_of[first] <= rank_of[second]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Job tracking
  // ---------------------------------------------------------------------------
  logic busy;
  logic busy_ctx;
  int busy_cycles;
  int busy_limit;
  logic out_ranked;
  int out_n;
  bank_t other_perm;
  bank_t other_rank_of;

  assign out_ranked = rank_gje_valid && rank_gje_token.cause == CAUSE_NONE;
  assign out_n = int'(rank_gje_token.desc.slot_param.n);
  assign other_perm = rank_all_perm[!busy_ctx];
  assign other_rank_of = rank_all_rank_of[!busy_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      busy_ctx    <= 1'b0;
      busy_cycles <= 0;
      busy_limit  <= 0;
    end else if (ctrl_all_flush || out_ranked) begin
      busy        <= 1'b0;
      busy_cycles <= 0;
    end else if (ingest_rank_valid && rank_ingest_ready &&
                 ingest_rank_token.cause == CAUSE_NONE) begin
      busy        <= 1'b1;
      busy_ctx    <= ingest_rank_token.ctx;
      busy_cycles <= 0;
      busy_limit  <= 2 * ((int'(ingest_rank_token.desc.slot_param.n) + 3) / 4) + 7;
    end else if (busy) begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_gje_valid && !gje_rank_ready && !ctrl_all_flush |=>
      rank_gje_valid && $stable(
      rank_gje_token
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) rank_gje_valid |-> !$isunknown(
      rank_gje_token
  ));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rank_ingest_ready));

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (busy || rank_gje_valid) |-> !rank_ingest_ready);

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid && rank_ingest_ready && ingest_rank_token.cause != CAUSE_NONE &&
      !ctrl_all_flush |=> rank_gje_valid && rank_gje_token == $past(
      ingest_rank_token
  ));

  a_no_flush_output :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> !rank_gje_valid);

  // ---------------------------------------------------------------------------
  // Ranking
  // ---------------------------------------------------------------------------
  a_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> is_permutation(
      rank_all_perm[rank_gje_token.ctx], rank_all_rank_of[rank_gje_token.ctx], out_n
  ));

  a_non_increasing :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> is_non_increasing(
      rank_all_perm[rank_gje_token.ctx],
      ingest_all_mag[rank_gje_token.ctx],
      out_n,
      rank_gje_token.desc.mag_bits
  ));

  a_ties_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> ties_ascending(
      rank_all_perm[rank_gje_token.ctx],
      ingest_all_mag[rank_gje_token.ctx],
      out_n,
      rank_gje_token.desc.mag_bits
  ));

  a_other_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && $past(
      busy
  ) |-> $stable(
      other_perm
  ) && $stable(
      other_rank_of
  ));

  // A job of n symbols takes 2 * ceil(n / 4) + 7 cycles from accept to valid
  a_rank_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> busy_cycles < busy_limit);

  a_job_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid && ingest_rank_token.cause == CAUSE_NONE |->
      ingest_rank_token.desc.slot_param.n != '0 &&
      int'(ingest_rank_token.desc.slot_param.n) <= NMAX &&
      ingest_rank_token.desc.mag_bits >= 3 && ingest_rank_token.desc.mag_bits <= 5);

  a_rank_of_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> is_inverse(
      rank_all_perm[rank_gje_token.ctx], rank_all_rank_of[rank_gje_token.ctx], out_n
  ));

  a_pairs_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> pairs_ordered(
      rank_all_rank_of[rank_gje_token.ctx],
      ingest_all_mag[rank_gje_token.ctx],
      out_n,
      rank_gje_token.desc.mag_bits
  ));

endmodule

bind hdo_rank hdo_rank_chk #(
    .NMAX(NMAX)
) u_rank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_flush   (ctrl_all_flush),
    .ingest_rank_valid(ingest_rank_valid),
    .rank_ingest_ready(rank_ingest_ready),
    .ingest_rank_token(ingest_rank_token),
    .ingest_all_mag   (ingest_all_mag),
    .rank_all_perm    (rank_all_perm),
    .rank_all_rank_of (rank_all_rank_of),
    .rank_gje_valid   (rank_gje_valid),
    .gje_rank_ready   (gje_rank_ready),
    .rank_gje_token   (rank_gje_token)
);
