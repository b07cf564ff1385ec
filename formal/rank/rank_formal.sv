// =============================================================================
// rank_formal.sv : ranking proof harness at sixteen symbols
// =============================================================================

module rank_formal
  import hdo_pkg::*;
#(
    parameter int JOB_N = 16
) (
    input logic                                   clk,
    input logic                                   ctrl_all_flush,
    input logic                                   ingest_rank_valid,
    input token_t                                 ingest_rank_token,
    input logic   [CONTEXTS-1:0][15:0][MAG_W-1:0] ingest_all_mag,
    input logic                                   gje_rank_ready
);

  localparam int NMAX = 16;
  localparam int POS_W = $clog2(NMAX);

  logic                                       rst_n;
  logic                                       rank_ingest_ready;
  logic   [CONTEXTS-1:0][NMAX-1:0][POS_W-1:0] rank_all_perm;
  logic   [CONTEXTS-1:0][NMAX-1:0][POS_W-1:0] rank_all_rank_of;
  logic                                       rank_gje_valid;
  token_t                                     rank_gje_token;

  hdo_rank #(
      .NMAX(NMAX)
  ) dut (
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

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One job is offered in the first cycle after reset. Every job starts from
  // the same control state (idle, group and prefix step cleared, histogram
  // cleared on accept), so this job stands for any later one. Bank and
  // pipeline flops without reset start from arbitrary values.
  localparam int LATENCY = 2 * ((JOB_N + 3) / 4) + 7;

  logic                                     started = 1'b0;
  int                                       step = 0;
  logic [CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] mag_q;

  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    mag_q   <= ingest_all_mag;
    if (step < LATENCY + 2) step <= step + 1;
  end

  always_comb begin
    if (started) assume (ingest_all_mag == mag_q);
    assume (!ctrl_all_flush);
    assume (gje_rank_ready);
    if (step == 1) begin
      assume (ingest_rank_valid);
      assume (ingest_rank_token.cause == CAUSE_NONE);
      assume (int'(ingest_rank_token.desc.slot_param.n) == JOB_N);
      assume (ingest_rank_token.desc.mag_bits >= 3);
      assume (ingest_rank_token.desc.mag_bits <= 5);
    end else begin
      assume (!ingest_rank_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  function automatic logic [MAG_W-1:0] coarse(input logic [MAG_W-1:0] magnitude,
                                              input logic [MAG_BITS_W-1:0] mag_bits);
    return magnitude >> (3'd5 - mag_bits);
  endfunction

  logic                             check;
  logic [      NMAX-1:0][POS_W-1:0] perm;
  logic [      NMAX-1:0][POS_W-1:0] rank_of;
  logic [      NMAX-1:0][MAG_W-1:0] mag;
  logic [MAG_BITS_W-1:0]            mag_bits;

  assign check    = rst_n && rank_gje_valid && rank_gje_token.cause == CAUSE_NONE;
  assign perm     = rank_all_perm[rank_gje_token.ctx];
  assign rank_of  = rank_all_rank_of[rank_gje_token.ctx];
  assign mag      = ingest_all_mag[rank_gje_token.ctx];
  assign mag_bits = rank_gje_token.desc.mag_bits;

  // rank_of maps 0..n-1 into 0..n-1 and is one to one by the pair order, so
  // it is a bijection, and perm is its inverse. The pair order also makes the
  // coarse magnitude non-increasing along the ranks, with ties in position
  // order. The pair form avoids a pigeonhole argument in the solver.
  always_ff @(posedge clk) begin
    if (check) begin
      for (int p = 0; p < JOB_N; p++) begin
        assert (int'(rank_of[p]) < JOB_N);
        assert (perm[rank_of[p]] == POS_W'(p));
        for (int q = p + 1; q < JOB_N; q++) begin
          if (coarse(mag[p], mag_bits) >= coarse(mag[q], mag_bits)) begin
            assert (rank_of[p] < rank_of[q]);
          end else begin
            assert (rank_of[p] > rank_of[q]);
          end
        end
      end
    end
  end

  // the job completes within its bound
  always_ff @(posedge clk) begin
    if (step == LATENCY + 1) assert (check);
  end

endmodule
