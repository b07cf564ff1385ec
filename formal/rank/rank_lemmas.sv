// =============================================================================
// rank_lemmas.sv : ranking proof by parts at sixteen symbols
// =============================================================================

module rank_lemmas
  import hdo_pkg::*;
#(
    parameter string LEMMA = "histogram"
) (
    input logic                                   clk,
    input logic                                   ingest_rank_valid,
    input token_t                                 ingest_rank_token,
    input logic   [CONTEXTS-1:0][15:0][MAG_W-1:0] ingest_all_mag
);

  localparam int NMAX = 16;
  localparam int POS_W = $clog2(NMAX);
  localparam int SORT_LANES = 4;
  localparam int GROUPS = NMAX / SORT_LANES;
  localparam int BINS = 1 << MAG_W;
  localparam int CNT_W = $clog2(NMAX + 1);

  typedef logic [BINS-1:0][CNT_W-1:0] bins_t;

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
      .ctrl_all_flush   (1'b0),
      .ingest_rank_valid(ingest_rank_valid),
      .rank_ingest_ready(rank_ingest_ready),
      .ingest_rank_token(ingest_rank_token),
      .ingest_all_mag   (ingest_all_mag),
      .rank_all_perm    (rank_all_perm),
      .rank_all_rank_of (rank_all_rank_of),
      .rank_gje_valid   (rank_gje_valid),
      .gje_rank_ready   (1'b1),
      .rank_gje_token   (rank_gje_token)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One job of free length, context and magnitude bits is offered in the
  // first cycle after reset. Every job starts from the same control state, so
  // this job stands for any later one.
  //
  // The free bin and position are flops that keep their power-up value,
  // because read_slang takes an anyconst attribute as a new value every cycle.
  logic                                       started = 1'b0;
  logic   [         4:0]                      step = '0;
  logic   [CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] mag_q;
  token_t                                     job;
  logic   [   MAG_W-1:0]                      free_bin;
  logic   [   POS_W-1:0]                      free_position;

  assign rst_n = started;

  always_ff @(posedge clk) begin
    started       <= 1'b1;
    mag_q         <= ingest_all_mag;
    free_bin      <= free_bin;
    free_position <= free_position;
    if (step == 5'd1) job <= ingest_rank_token;
    if (step != '1) step <= step + 1'b1;
  end

  always_comb begin
    if (started) assume (ingest_all_mag == mag_q);
    if (step == 5'd1) begin
      assume (ingest_rank_valid);
      assume (ingest_rank_token.cause == CAUSE_NONE);
      assume (ingest_rank_token.desc.slot_param.n >= 1);
      assume (int'(ingest_rank_token.desc.slot_param.n) <= NMAX);
      assume (ingest_rank_token.desc.mag_bits >= 3);
      assume (ingest_rank_token.desc.mag_bits <= 5);
    end else begin
      assume (!ingest_rank_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Job schedule
  // ---------------------------------------------------------------------------
  // Counting ends in step groups + 3 and the three prefix steps follow, one a
  // cycle. Placement issues group g in step groups + 7 + g and registers its
  // ranks one step later, and the token leaves in step 2 * groups + 8.
  int   n;
  int   groups;
  int   place_group;
  int   write_group;
  logic count_end;
  logic prefix_end;
  logic leave;

  assign n           = int'(job.desc.slot_param.n);
  assign groups      = (n + SORT_LANES - 1) / SORT_LANES;
  assign place_group = int'(step) - groups - 7;
  assign write_group = int'(step) - groups - 8;
  assign count_end   = int'(step) == groups + 3;
  assign prefix_end  = int'(step) == groups + 6;
  assign leave       = int'(step) == 2 * groups + 8;

  // Bin values at the end of each step
  bins_t histogram;
  bins_t window4;
  bins_t window16;
  bins_t starts;

  always_ff @(posedge clk) begin
    if (count_end) histogram <= dut.bin_count;
    if (int'(step) == groups + 4) window4 <= dut.bin_count;
    if (int'(step) == groups + 5) window16 <= dut.bin_count;
    if (prefix_end) starts <= dut.bin_count;
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic [ NMAX-1:0][MAG_W-1:0] level;
  int                          target_group;
  int                          target_lane;
  logic [MAG_W-1:0]            target_level;

  always_comb begin
    for (int position = 0; position < NMAX; position++) begin
      level[position] = ingest_all_mag[job.ctx][position] >> (3'd5 - job.desc.mag_bits);
    end
  end

  assign target_group = int'(free_position) / SORT_LANES;
  assign target_lane  = int'(free_position) % SORT_LANES;
  assign target_level = level[free_position];

  function automatic logic [CNT_W-1:0] level_count(input logic [MAG_W-1:0] bin);
    logic [CNT_W-1:0] count = '0;
    for (int position = 0; position < NMAX; position++) begin
      if (position < n && level[position] == bin) count = count + 1'b1;
    end
    return count;
  endfunction

  // values[first], values[first + stride], ... for the terms inside the bins
  function automatic logic [CNT_W-1:0] strided_sum(input bins_t values, input int first,
                                                   input int stride, input int terms);
    logic [CNT_W-1:0] sum = '0;
    for (int term = 0; term < terms; term++) begin
      if (first + term * stride < BINS) sum = sum + values[first+term*stride];
    end
    return sum;
  endfunction

  // Positions of the free bin's level in the groups before the given one
  function automatic logic [CNT_W-1:0] bin_before(input int group);
    logic [CNT_W-1:0] count = '0;
    for (int position = 0; position < NMAX; position++) begin
      if (position < group * SORT_LANES && position < n && level[position] == free_bin) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Earlier positions of the target level in the target group
  logic [CNT_W-1:0] in_group;

  always_comb begin
    in_group = '0;
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      if (lane < target_lane && level[target_group*SORT_LANES+lane] == target_level) begin
        in_group = in_group + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  if (LEMMA == "histogram") begin : g_histogram
    always_comb begin
      if (count_end) begin
        assert (dut.step_select[0]);
        assert (dut.bin_count[free_bin] == level_count(free_bin));
      end
    end

  end else if (LEMMA == "suffix") begin : g_suffix
    // Bin b sums bins b + 1 to b + 4, then b, b + 4, b + 8 and b + 12, then b
    // and b + 16, which together is every bin above b
    always_comb begin
      if (int'(step) == groups + 4) begin
        assert (dut.bin_count[free_bin] == strided_sum(histogram, int'(free_bin) + 1, 1, 4));
      end
      if (int'(step) == groups + 5) begin
        assert (dut.bin_count[free_bin] == strided_sum(window4, int'(free_bin), 4, 4));
      end
      if (prefix_end) begin
        assert (dut.bins_hold);
        assert (dut.bin_count[free_bin] == strided_sum(window16, int'(free_bin), 16, 2));
      end
    end

  end else if (LEMMA == "place") begin : g_place
    // A group's ranks start from the bins of its issue cycle
    logic [CNT_W-1:0] issued;

    always_ff @(posedge clk) begin
      if (place_group == target_group) issued <= dut.bin_count[target_level] + in_group;
    end

    always_comb begin
      if (place_group >= 0 && place_group < groups) begin
        assert (dut.s1_valid && dut.s1_place);
        assert (dut.bin_count[free_bin] == starts[free_bin] + bin_before(place_group));
      end
      if (int'(free_position) < n && write_group == target_group) begin
        assert (dut.s2_rank[target_lane] == POS_W'(issued));
      end
    end

  end else if (LEMMA == "bank") begin : g_bank
    logic [POS_W-1:0] written;

    always_ff @(posedge clk) begin
      if (write_group == target_group) written <= dut.s2_rank[target_lane];
    end

    always_comb begin
      if (write_group >= 0 && write_group < groups) assert (dut.s2_valid);
      if (leave) begin
        assert (rank_gje_valid);
        if (int'(free_position) < n) begin
          assert (rank_all_rank_of[job.ctx][free_position] == written);
        end
      end
    end

  end else if (LEMMA == "perm") begin : g_perm
    // Distinct ranks follow from the place, bank and order lemmas, which do
    // not assume this lemma
    always_comb begin
      if (leave) begin
        for (int first = 0; first < NMAX; first++) begin
          for (int second = first + 1; second < NMAX; second++) begin
            if (second < n) begin
              assume (rank_all_rank_of[job.ctx][first] != rank_all_rank_of[job.ctx][second]);
            end
          end
        end
        assert (rank_gje_valid);
        if (int'(free_position) < n) begin
          assert (rank_all_perm[job.ctx][rank_all_rank_of[job.ctx][free_position]] ==
                  free_position);
        end
      end
    end

  end else begin : g_unknown
    $error("rank_lemmas: no lemma named %s", LEMMA);
  end

endmodule
