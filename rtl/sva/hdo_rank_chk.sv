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
    input token_t rank_gje_token,

    input logic [(MAG_W+1)/2-1:0]                     prefix_step,
    input logic                                       prefix_done,
    input logic [ (1<<MAG_W)-1:0][$clog2(NMAX+1)-1:0] bin_count,
    input logic                                       place_valid,
    input int                                         place_group,
    input logic                                       write_valid,
    input int                                         write_group,
    input logic [            3:0]                     write_used,
    input logic [            3:0][  $clog2(NMAX)-1:0] write_rank
);

  localparam int POS_W = $clog2(NMAX);
  localparam int BINS = 1 << MAG_W;
  localparam int CNT_W = $clog2(NMAX + 1);
  localparam int PREFIX_STEPS = (MAG_W + 1) / 2;
  localparam int SORT_LANES = 4;

  typedef logic [NMAX-1:0][POS_W-1:0] bank_t;
  typedef logic [NMAX-1:0][MAG_W-1:0] mag_bank_t;
  typedef logic [BINS-1:0][CNT_W-1:0] bins_t;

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
  // Ranking lemmas
  // ---------------------------------------------------------------------------
  function automatic bins_t level_counts(input mag_bank_t mag, input int n,
                                         input logic [MAG_BITS_W-1:0] mag_bits);
    bins_t counts = '0;
    for (int position = 0; position < NMAX; position++) begin
      if (position < n) begin
        counts[coarse(mag[position], mag_bits)] = counts[coarse(mag[position], mag_bits)] + 1'b1;
      end
    end
    return counts;
  endfunction

  // Bin b sums values[b + offset + term * stride] over the terms inside the bins
  function automatic bins_t strided_sums(input bins_t values, input int offset, input int stride,
                                         input int terms);
    bins_t sums = '0;
    for (int bin = 0; bin < BINS; bin++) begin
      for (int term = 0; term < terms; term++) begin
        if (bin + offset + term * stride < BINS) begin
          sums[bin] = sums[bin] + values[bin+offset+term*stride];
        end
      end
    end
    return sums;
  endfunction

  // A prefix step applies two doubling levels, the last step of five only one
  function automatic int step_offset(input int step);
    return (step == 0) ? 1 : 0;
  endfunction

  function automatic int step_stride(input int step);
    return 1 << (2 * step);
  endfunction

  function automatic int step_terms(input int step);
    return (2 * step + 1 < MAG_W) ? 4 : 2;
  endfunction

  // Start of each level plus the positions of that level in earlier groups
  function automatic bins_t placed_bins(input bins_t level_start, input mag_bank_t mag, input int n,
                                        input logic [MAG_BITS_W-1:0] mag_bits, input int group);
    bins_t running = level_start;
    for (int position = 0; position < NMAX; position++) begin
      if (position < n && position < group * SORT_LANES) begin
        running[coarse(mag[position], mag_bits)] = running[coarse(mag[position], mag_bits)] + 1'b1;
      end
    end
    return running;
  endfunction

  // Bin of the level at issue plus earlier lanes of the same level
  function automatic logic lanes_ranked(input logic [SORT_LANES-1:0][POS_W-1:0] ranks,
                                        input logic [SORT_LANES-1:0] used, input int group,
                                        input bins_t bins_at_issue, input mag_bank_t mag,
                                        input int n, input logic [MAG_BITS_W-1:0] mag_bits);
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      int position;
      logic [MAG_W-1:0] level;
      logic [CNT_W-1:0] rank;
      position = group * SORT_LANES + lane;
      level = coarse(mag[position], mag_bits);
      if (used[lane] != (position < n)) return 1'b0;
      if (position < n) begin
        rank = bins_at_issue[level];
        for (int earlier = group * SORT_LANES; earlier < position; earlier++) begin
          if (coarse(mag[earlier], mag_bits) == level) rank = rank + 1'b1;
        end
        if (ranks[lane] != POS_W'(rank)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic same_ranks(input bank_t rank_of, input bank_t ranks, input int n);
    for (int position = 0; position < NMAX; position++) begin
      if (position < n && rank_of[position] != ranks[position]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reference rank: positions of a higher level plus earlier ones of the same
  function automatic bank_t reference_ranks(input mag_bank_t mag, input int n,
                                            input logic [MAG_BITS_W-1:0] mag_bits);
    bank_t ranks = '0;
    for (int position = 0; position < NMAX; position++) begin
      logic [MAG_W-1:0] level;
      level = coarse(mag[position], mag_bits);
      for (int other = 0; other < NMAX; other++) begin
        if (position < n && other < n) begin
          if (coarse(
                  mag[other], mag_bits
              ) > level || (other < position && coarse(
                  mag[other], mag_bits
              ) == level)) begin
            ranks[position] = ranks[position] + 1'b1;
          end
        end
      end
    end
    return ranks;
  endfunction

  function automatic logic reference_ordered(input mag_bank_t mag, input int n,
                                             input logic [MAG_BITS_W-1:0] mag_bits);
    bank_t ranks;
    ranks = reference_ranks(mag, n, mag_bits);
    for (int first = 0; first < NMAX; first++) begin
      if (first < n && int'(ranks[first]) >= n) return 1'b0;
      for (int second = first + 1; second < NMAX; second++) begin
        if (second < n) begin
          if (coarse(mag[first], mag_bits) >= coarse(mag[second], mag_bits)) begin
            if (ranks[first] >= ranks[second]) return 1'b0;
          end else if (ranks[first] <= ranks[second]) begin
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
  int busy_n;
  logic [MAG_BITS_W-1:0] busy_mag_bits;
  bins_t starts;
  bins_t issued_bins;
  bank_t recorded;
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
      busy          <= 1'b0;
      busy_ctx      <= 1'b0;
      busy_cycles   <= 0;
      busy_limit    <= 0;
      busy_n        <= 0;
      busy_mag_bits <= '0;
    end else if (ctrl_all_flush || out_ranked) begin
      busy        <= 1'b0;
      busy_cycles <= 0;
    end else if (ingest_rank_valid && rank_ingest_ready &&
                 ingest_rank_token.cause == CAUSE_NONE) begin
      busy          <= 1'b1;
      busy_ctx      <= ingest_rank_token.ctx;
      busy_cycles   <= 0;
      busy_limit    <= 2 * ((int'(ingest_rank_token.desc.slot_param.n) + 3) / 4) + 7;
      busy_n        <= int'(ingest_rank_token.desc.slot_param.n);
      busy_mag_bits <= ingest_rank_token.desc.mag_bits;
    end else if (busy) begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (prefix_done) starts <= bin_count;
    if (place_valid) issued_bins <= bin_count;
    if (write_valid) begin
      for (int lane = 0; lane < SORT_LANES; lane++) begin
        for (int position = 0; position < NMAX; position++) begin
          if (write_used[lane] && position == write_group * SORT_LANES + lane) begin
            recorded[position] <= write_rank[lane];
          end
        end
      end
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

  // ---------------------------------------------------------------------------
  // Ranking by parts
  // ---------------------------------------------------------------------------
  a_histogram :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_step[0] |-> bin_count == level_counts(
      ingest_all_mag[busy_ctx], busy_n, busy_mag_bits
  ));

  for (genvar step = 0; step < PREFIX_STEPS; step++) begin : g_prefix_step
    a_prefix_step :
    assert property (@(posedge clk) disable iff (!rst_n) prefix_step[step] |=> bin_count == strided_sums(
        $past(bin_count), step_offset(step), step_stride(step), step_terms(step)
    ));
  end

  a_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_done |-> bin_count == strided_sums(
      $past(bin_count, PREFIX_STEPS), 1, 1, BINS
  ));

  a_place_bins :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid |-> bin_count == placed_bins(
      starts, ingest_all_mag[busy_ctx], busy_n, busy_mag_bits, place_group
  ));

  a_place_rank :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> lanes_ranked(
      write_rank,
      write_used,
      write_group,
      issued_bins,
      ingest_all_mag[busy_ctx],
      busy_n,
      busy_mag_bits
  ));

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> same_ranks(
      rank_all_rank_of[rank_gje_token.ctx], recorded, out_n
  ));

  a_reference_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> same_ranks(
      rank_all_rank_of[rank_gje_token.ctx],
      reference_ranks(
          ingest_all_mag[rank_gje_token.ctx], out_n, rank_gje_token.desc.mag_bits
      ),
      out_n
  ));

  a_reference_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) out_ranked |-> reference_ordered(
      ingest_all_mag[rank_gje_token.ctx], out_n, rank_gje_token.desc.mag_bits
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
    .rank_gje_token   (rank_gje_token),
    .prefix_step      (step_select),
    .prefix_done      (bins_hold),
    .bin_count        (bin_count),
    .place_valid      (s1_valid && s1_place),
    .place_group      (int'(s1_group)),
    .write_valid      (s2_valid),
    .write_group      (int'(s2_group)),
    .write_used       (s2_used),
    .write_rank       (s2_rank)
);
