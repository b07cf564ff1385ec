// =============================================================================
// hdo_grand_rank.sv : ascending counting sort and placement rows
// =============================================================================

module hdo_grand_rank
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,
    input logic ctrl_all_flush,

    // Histogram beats and token from ingest
    input  logic                                        ingest_rank_hist_valid,
    input  logic                                        ingest_rank_hist_first,
    input  logic         [SYMS_PER_BEAT-1:0]            ingest_rank_hist_used,
    input  logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] ingest_rank_hist_mag,
    input  logic                                        ingest_rank_valid,
    output logic                                        rank_ingest_ready,
    input  grand_token_t                                ingest_rank_token,

    // Symbol banks
    input logic [GRAND_CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    // Column memory reads
    output logic                  rank_ctrl_mem_claim,
    input  logic                  ctrl_rank_mem_ready,
    output logic                  rank_ctrl_read_valid,
    output logic [COL_ADDR_W-1:0] rank_ctrl_read_addr,

    // Token and placement rows to gather
    output logic         rank_gather_valid,
    input  logic         gather_rank_ready,
    output grand_token_t rank_gather_token,
    output logic         rank_gather_rows,
    output logic         rank_gather_place_valid,
    output grand_place_t rank_gather_place
);

  localparam int ROWS = frame_rows(NMAX);
  localparam int ROW_LANES = COLS_PER_ROW;
  localparam int BINS = 1 << MAG_W;
  localparam int CNT_W = NPOS_W;
  localparam int PREFIX_STEPS = 3;

  // Placement rows leave this many stages after their row reads
  localparam int PLACE_STAGES = 2;

  if (PLACE_STAGES != GRAND_MEM_LATENCY) begin : g_latency_check
    $error("placement stages do not match the column memory latency");
  end

  typedef enum logic [1:0] {
    RANK_IDLE  = 2'd0,
    RANK_SORT  = 2'd1,
    RANK_PLACE = 2'd2,
    RANK_DRAIN = 2'd3
  } rank_state_e;

  typedef logic [BINS-1:0][CNT_W-1:0] bins_t;
  typedef logic [ROW_LANES-1:0][MAG_W-1:0] lane_mag_t;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  rank_state_e                                     state;
  logic                                            accept;
  logic                                            start_sort;
  logic                                            job_ctx;
  logic                                            job_slot;
  logic         [      NPOS_W-1:0]                 job_n;
  logic         [ GRAND_ROW_W-1:0]                 job_last_row;
  logic         [ GRAND_ROW_W-1:0]                 row;
  logic                                            prefix_wait;
  logic         [PREFIX_STEPS-1:0]                 step_select;
  logic                                            bins_load;
  logic                                            place_allowed;
  logic                                            start_place;
  logic                                            issue;
  logic                                            issue_last;
  logic                                            hist_take;
  logic                                            match_take;

  logic                                            out_valid;
  grand_token_t                                    out_token;
  logic                                            out_rows;
  logic                                            claim_q;

  logic                                            valid_s1;
  logic                                            first_s1;
  logic                                            last_s1;
  logic         [ GRAND_ROW_W-1:0]                 row_s1;
  logic         [   ROW_LANES-1:0]                 used_s1;
  lane_mag_t                                       mag_s1;

  logic                                            valid_s2;
  logic                                            first_s2;
  logic                                            last_s2;
  logic         [ GRAND_ROW_W-1:0]                 row_s2;
  logic         [   ROW_LANES-1:0]                 used_s2;
  lane_mag_t                                       level_s2;
  logic         [   ROW_LANES-1:0][COL_LANE_W-1:0] earlier_s2;

  assign rank_ingest_ready = (state == RANK_IDLE) && !out_valid;
  assign accept = ingest_rank_valid && rank_ingest_ready;
  assign start_sort = accept && (ingest_rank_token.cause != CAUSE_CONFIG);
  assign hist_take = ingest_rank_hist_valid && !ctrl_all_flush;

  // Rows start once the bins hold their final starts by the third pipeline
  // stage, the memory port is ours and gather has the token.
  assign start_place = (state == RANK_SORT) && place_allowed && claim_q &&
      ctrl_rank_mem_ready && (!out_valid || gather_rank_ready);
  assign issue = start_place || (state == RANK_PLACE);
  assign issue_last = issue && (row == job_last_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RANK_IDLE;
    end else if (ctrl_all_flush) begin
      state <= RANK_IDLE;
    end else begin
      unique case (state)
        RANK_IDLE: begin
          if (start_sort) state <= RANK_SORT;
        end
        RANK_SORT: begin
          if (issue_last) state <= RANK_DRAIN;
          else if (start_place) state <= RANK_PLACE;
        end
        RANK_PLACE: begin
          if (issue_last) state <= RANK_DRAIN;
        end
        RANK_DRAIN: begin
          if (valid_s2 && last_s2) state <= RANK_IDLE;
        end
        default: state <= RANK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ctx      <= 1'b0;
      job_slot     <= 1'b0;
      job_n        <= '0;
      job_last_row <= '0;
    end else begin
      if (accept) begin
        job_ctx      <= ingest_rank_token.ctx;
        job_slot     <= ingest_rank_token.job_word.slot;
        job_n        <= ingest_rank_token.slot_param.n;
        job_last_row <= GRAND_ROW_W'((ingest_rank_token.slot_param.n - 1'b1) >> COL_LANE_W);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row <= '0;
    end else if (accept) begin
      row <= '0;
    end else if (issue) begin
      row <= row + 1'b1;
    end
  end

  // Step 0 waits for a cycle with no histogram beat behind it, so the last
  // increment has reached the bins before the sums read them.
  logic step_wait;
  logic step_start;

  assign step_wait  = start_sort || prefix_wait;
  assign step_start = step_wait && !ingest_rank_hist_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_wait   <= 1'b0;
      step_select   <= '0;
      bins_load     <= 1'b0;
      place_allowed <= 1'b0;
    end else if (ctrl_all_flush) begin
      prefix_wait   <= 1'b0;
      step_select   <= '0;
      bins_load     <= 1'b0;
      place_allowed <= 1'b0;
    end else begin
      prefix_wait <= step_wait && ingest_rank_hist_valid;
      step_select <= {step_select[PREFIX_STEPS-2:0], step_start};
      bins_load   <= match_take || step_start || (|step_select[PREFIX_STEPS-2:0]);
      if (step_select[0]) begin
        place_allowed <= 1'b1;
      end else if (start_place) begin
        place_allowed <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory claim and token to gather
  // ---------------------------------------------------------------------------
  // Reset with the memory pins that the claim steers, from rst_n_ram
  always_ff @(posedge clk) begin
    if (!rst_n_ram || ctrl_all_flush) begin
      claim_q <= 1'b0;
    end else if (start_sort) begin
      claim_q <= 1'b1;
    end else if (valid_s1 && last_s1) begin
      claim_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ctrl_all_flush) begin
      out_valid <= 1'b0;
    end else if (accept) begin
      out_valid <= 1'b1;
    end else if (gather_rank_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rows <= 1'b0;
    end else if (accept) begin
      out_rows <= start_sort;
    end
  end

  // The token is read only while out_valid is set, and is loaded with it
  always_ff @(posedge clk) begin
    if (accept) begin
      out_token <= ingest_rank_token;
    end
  end

  assign rank_ctrl_mem_claim = claim_q;
  assign rank_gather_valid   = out_valid;
  assign rank_gather_token   = out_token;
  assign rank_gather_rows    = out_rows;

  // ---------------------------------------------------------------------------
  // Placement stage 1: row read
  // ---------------------------------------------------------------------------
  logic [     ROWS-1:0][ROW_LANES-1:0][MAG_W-1:0] job_rows;
  logic [ROW_LANES-1:0]                           issue_used;
  logic                                           read_valid_s1;
  logic                                           read_slot_s1;

  always_comb begin
    job_rows = '0;
    for (int position = 0; position < NMAX; position++) begin
      job_rows[position/ROW_LANES][position%ROW_LANES] = ingest_all_mag[job_ctx][position];
    end
  end

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      issue_used[lane] = (int'(row) * ROW_LANES + lane) < int'(job_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      used_s1  <= '0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= issue && !ctrl_all_flush;
      used_s1  <= (issue && !ctrl_all_flush) ? issue_used : '0;
      if (issue) begin
        first_s1 <= (row == '0);
        last_s1  <= issue_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      row_s1       <= row;
      mag_s1       <= job_rows[row];
      read_slot_s1 <= job_slot;
    end
  end

  // Row reads leave on flops of their own, reset synchronously from rst_n_ram
  // like the memory pins. Outside reset read_valid_s1 equals valid_s1.
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= issue && !ctrl_all_flush;
    end
  end

  assign rank_ctrl_read_valid = read_valid_s1;
  assign rank_ctrl_read_addr  = {read_slot_s1, row_s1};

  // ---------------------------------------------------------------------------
  // Bin increments
  // ---------------------------------------------------------------------------
  // Histogram beats and placement rows never meet, and each side's lane
  // enables are zero while it has nothing, so their matches simply merge.
  // Each bin counts the lanes that hit it, so the eight increments of a beat
  // never chain through one another.
  logic [ROW_LANES-1:0]                  hist_used;
  logic [     BINS-1:0][COL_COUNT_W-1:0] bin_inc;
  logic [     BINS-1:0][COL_COUNT_W-1:0] inc_q;
  logic                                  inc_valid_q;
  logic                                  inc_clear_q;

  assign match_take = valid_s1 || hist_take;
  assign hist_used  = hist_take ? ingest_rank_hist_used : '0;

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      bin_inc[bin] = '0;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        if ((used_s1[lane] && int'(mag_s1[lane]) == bin) ||
            (hist_used[lane] && int'(ingest_rank_hist_mag[lane]) == bin)) begin
          bin_inc[bin] = bin_inc[bin] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      inc_clear_q <= 1'b0;
    end else begin
      inc_valid_q <= match_take && !ctrl_all_flush;
      inc_clear_q <= !valid_s1 && hist_take && ingest_rank_hist_first;
    end
  end

  always_ff @(posedge clk) begin
    inc_q <= bin_inc;
  end

  // ---------------------------------------------------------------------------
  // Placement stage 2: equal levels among earlier lanes
  // ---------------------------------------------------------------------------
  logic [ROW_LANES-1:0][COL_LANE_W-1:0] lane_earlier;

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      lane_earlier[lane] = '0;
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (used_s1[earlier] && mag_s1[earlier] == mag_s1[lane]) begin
          lane_earlier[lane] = lane_earlier[lane] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      used_s2  <= '0;
    end else begin
      valid_s2 <= valid_s1 && !ctrl_all_flush;
      if (valid_s1) begin
        first_s2 <= first_s1;
        last_s2  <= last_s1;
        used_s2  <= used_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      row_s2     <= row_s1;
      level_s2   <= mag_s1;
      earlier_s2 <= lane_earlier;
    end
  end

  // ---------------------------------------------------------------------------
  // Level starts
  // ---------------------------------------------------------------------------
  // The bins take the inclusive suffix sums of the histogram in five doubling
  // levels, two per step, and the last step turns them into level starts as
  // n minus the count at or above the level. Positions a short frame never
  // sent sit at level 0 and were never counted, and this form places them
  // without a count of their own.
  bins_t bin_count;
  bins_t bin_next;
  bins_t [PREFIX_STEPS-1:0] step_result;

  function automatic bins_t suffix_level(input bins_t values, input int level);
    bins_t result;
    result = values;
    for (int bin = 0; bin + (1 << level) < BINS; bin++) begin
      result[bin] = values[bin] + values[bin+(1<<level)];
    end
    return result;
  endfunction

  always_comb begin
    step_result[0] = suffix_level(suffix_level(bin_count, 0), 1);
    step_result[1] = suffix_level(suffix_level(bin_count, 2), 3);
    step_result[2] = suffix_level(bin_count, 4);
    for (int bin = 0; bin < BINS; bin++) begin
      step_result[2][bin] = (bin == 0) ? '0 : job_n - step_result[2][bin];
    end
  end

  // Bin selects come straight from flops, so no decoded state sits in front
  // of the bin multiplexers
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      bin_next[bin] = {CNT_W{inc_valid_q}} &
          ((inc_clear_q ? '0 : bin_count[bin]) + CNT_W'(inc_q[bin]));
      for (int step = 0; step < PREFIX_STEPS; step++) begin
        bin_next[bin] = bin_next[bin] | ({CNT_W{step_select[step]}} & step_result[step][bin]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bins_load) bin_count <= bin_next;
  end

  // ---------------------------------------------------------------------------
  // Placement stage 3: ranks of the row
  // ---------------------------------------------------------------------------
  // Stable rank: start of the level plus earlier lanes of the same level
  logic [ROW_LANES-1:0][RANK_W-1:0] lane_rank;

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      lane_rank[lane] = '0;
      if (used_s2[lane]) begin
        lane_rank[lane] = RANK_W'(bin_count[level_s2[lane]]) + RANK_W'(earlier_s2[lane]);
      end
    end
  end

  logic                               valid_s3;
  logic                               first_s3;
  logic                               last_s3;
  logic [GRAND_ROW_W-1:0]             row_s3;
  logic [  ROW_LANES-1:0]             used_s3;
  logic [  ROW_LANES-1:0][RANK_W-1:0] rank_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
      used_s3  <= '0;
    end else begin
      valid_s3 <= valid_s2 && !ctrl_all_flush;
      if (valid_s2) begin
        first_s3 <= first_s2;
        last_s3  <= last_s2;
        used_s3  <= used_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      row_s3  <= row_s2;
      rank_s3 <= lane_rank;
    end
  end

  assign rank_gather_place_valid = valid_s3;

  always_comb begin
    rank_gather_place.first = first_s3;
    rank_gather_place.last  = last_s3;
    rank_gather_place.row   = row_s3;
    rank_gather_place.used  = used_s3;
    rank_gather_place.rank  = rank_s3;
  end

endmodule
