// =============================================================================
// hdo_rank.sv : stable counting sort of symbol reliabilities
// =============================================================================

module hdo_rank
  import hdo_pkg::*;
#(
    parameter int NMAX = hdo_pkg::NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Token from ingest
    input  logic   ingest_rank_valid,
    output logic   rank_ingest_ready,
    input  token_t ingest_rank_token,

    // Symbol and permutation banks
    input  logic [CONTEXTS-1:0][NMAX-1:0][       MAG_W-1:0] ingest_all_mag,
    output logic [CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_perm,
    output logic [CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_rank_of,

    // Token to reduction
    output logic   rank_gje_valid,
    input  logic   gje_rank_ready,
    output token_t rank_gje_token
);

  localparam int POS_W = $clog2(NMAX);
  localparam int SORT_LANES = 4;
  localparam int LANE_IDX_W = $clog2(SORT_LANES);
  localparam int GROUPS = (NMAX + SORT_LANES - 1) / SORT_LANES;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int BINS = 1 << MAG_W;
  localparam int CNT_W = $clog2(NMAX + 1);
  localparam int INC_W = $clog2(SORT_LANES + 1);
  localparam int PREFIX_STEPS = (MAG_W + 1) / 2;
  localparam int SHIFT_W = $clog2(MAG_W);

  typedef enum logic [2:0] {
    RANK_IDLE   = 3'd0,
    RANK_COUNT  = 3'd1,
    RANK_PREFIX = 3'd2,
    RANK_PLACE  = 3'd3,
    RANK_DRAIN  = 3'd4
  } rank_state_e;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  rank_state_e                               state;
  logic                                      accept;
  logic                                      start_sort;
  token_t                                    job_token;
  logic        [     GROUP_W-1:0]            group;
  logic        [     GROUP_W-1:0]            last_group;
  logic        [     SHIFT_W-1:0]            shift;
  logic        [PREFIX_STEPS-1:0]            step_select;
  logic                                      bins_hold;
  logic                                      issue;
  logic                                      issue_last;

  logic                                      s1_valid;
  logic                                      s1_place;
  logic                                      s1_last;
  logic        [     GROUP_W-1:0]            s1_group;
  logic        [  SORT_LANES-1:0]            s1_used;
  logic        [  SORT_LANES-1:0][MAG_W-1:0] s1_level;

  logic                                      s2_valid;
  logic                                      s2_last;
  logic        [     GROUP_W-1:0]            s2_group;
  logic        [  SORT_LANES-1:0]            s2_used;
  logic        [  SORT_LANES-1:0][POS_W-1:0] s2_rank;

  logic                                      out_valid;
  token_t                                    out_token;
  logic                                      done;

  assign rank_ingest_ready = (state == RANK_IDLE) && !out_valid;
  assign accept = ingest_rank_valid && rank_ingest_ready;
  assign start_sort = accept && (ingest_rank_token.cause == CAUSE_NONE);
  assign issue = (state == RANK_COUNT) || (state == RANK_PLACE);
  assign issue_last = issue && (group == last_group);
  assign done = s2_valid && s2_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RANK_IDLE;
      group <= '0;
    end else if (ctrl_all_flush) begin
      state <= RANK_IDLE;
    end else begin
      unique case (state)
        RANK_IDLE: begin
          group <= '0;
          if (start_sort) state <= RANK_COUNT;
        end
        RANK_COUNT: begin
          group <= group + 1'b1;
          if (issue_last) state <= RANK_PREFIX;
        end
        RANK_PREFIX: begin
          group <= '0;
          if (step_select[PREFIX_STEPS-1]) state <= RANK_PLACE;
        end
        RANK_PLACE: begin
          group <= group + 1'b1;
          if (issue_last) state <= RANK_DRAIN;
        end
        RANK_DRAIN: begin
          if (done) state <= RANK_IDLE;
        end
        default: state <= RANK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_token  <= ingest_rank_token;
      last_group <= GROUP_W'((ingest_rank_token.desc.slot_param.n - 1'b1) >> LANE_IDX_W);
      unique case (ingest_rank_token.desc.mag_bits)
        3'd3:    shift <= 2;
        3'd4:    shift <= 1;
        default: shift <= 0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: read four magnitudes, coarse level
  // ---------------------------------------------------------------------------
  logic [    GROUPS-1:0][SORT_LANES-1:0][MAG_W-1:0] job_mag;
  logic [SORT_LANES-1:0]                            issue_used;
  logic [SORT_LANES-1:0][     MAG_W-1:0]            issue_level;

  always_comb begin
    job_mag = '0;
    for (int position = 0; position < NMAX; position++) begin
      job_mag[position/SORT_LANES][position%SORT_LANES] = ingest_all_mag[job_token.ctx][position];
    end
  end

  always_comb begin
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      issue_used[lane]  = (int'(group) * SORT_LANES + lane) < int'(job_token.desc.slot_param.n);
      issue_level[lane] = job_mag[group][lane] >> shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_place <= (state == RANK_PLACE);
      s1_last  <= issue_last;
      s1_group <= group;
      s1_used  <= issue_used;
      s1_level <= issue_level;
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram, prefix sum and placement
  // ---------------------------------------------------------------------------
  // Each bin adds the number of lanes that hit it, so the four increments of
  // a group never chain through one another.
  logic [      BINS-1:0][CNT_W-1:0] bin_count;
  logic [      BINS-1:0][CNT_W-1:0] bin_next;
  logic [      BINS-1:0][INC_W-1:0] bin_inc;
  logic [SORT_LANES-1:0][POS_W-1:0] lane_rank;

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      bin_inc[bin] = '0;
      for (int lane = 0; lane < SORT_LANES; lane++) begin
        if (s1_used[lane] && int'(s1_level[lane]) == bin) bin_inc[bin] = bin_inc[bin] + 1'b1;
      end
    end
  end

  // Stable rank: start of the level plus earlier lanes of the same level
  always_comb begin
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      lane_rank[lane] = POS_W'(bin_count[s1_level[lane]]);
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (s1_used[earlier] && s1_level[earlier] == s1_level[lane]) begin
          lane_rank[lane] = lane_rank[lane] + 1'b1;
        end
      end
    end
  end

  // Exclusive suffix sum in five doubling levels, two per cycle. Level 0
  // also shifts by one bin, so bin b ends with the count of levels above b.
  // Each step reads only the registered counts, so a cycle holds at most two
  // adders.
  typedef logic [BINS-1:0][CNT_W-1:0] bins_t;

  function automatic bins_t prefix_level(input bins_t values, input int level);
    bins_t result;
    result = values;
    for (int bin = 0; bin < BINS; bin++) begin
      if (level == 0) begin
        result[bin] = '0;
        if (bin + 1 < BINS) result[bin] = values[bin+1];
        if (bin + 2 < BINS) result[bin] = result[bin] + values[bin+2];
      end else if (bin + (1 << level) < BINS) begin
        result[bin] = values[bin] + values[bin+(1<<level)];
      end
    end
    return result;
  endfunction

  bins_t [PREFIX_STEPS-1:0] step_result;

  always_comb begin
    for (int step = 0; step < PREFIX_STEPS; step++) begin
      step_result[step] = prefix_level(bin_count, 2 * step);
      if (2 * step + 1 < MAG_W) begin
        step_result[step] = prefix_level(step_result[step], 2 * step + 1);
      end
    end
  end

  // Bin selects come straight from one-hot flops, so no decoded step or state
  // sits in front of the 256 bin multiplexers. With no select set the bins
  // load zero, which clears them between jobs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_select <= '0;
      bins_hold   <= 1'b0;
    end else if (ctrl_all_flush) begin
      step_select <= '0;
      bins_hold   <= 1'b0;
    end else begin
      step_select <= {step_select[PREFIX_STEPS-2:0], s1_valid && s1_last && !s1_place};
      bins_hold   <= step_select[PREFIX_STEPS-1];
    end
  end

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      bin_next[bin] = {CNT_W{s1_valid}} & (bin_count[bin] + CNT_W'(bin_inc[bin]));
      for (int step = 0; step < PREFIX_STEPS; step++) begin
        bin_next[bin] = bin_next[bin] | ({CNT_W{step_select[step]}} & step_result[step][bin]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bins_hold) bin_count <= bin_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && s1_place && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid && s1_place) begin
      s2_last  <= s1_last;
      s2_group <= s1_group;
      s2_used  <= s1_used;
      s2_rank  <= lane_rank;
    end
  end

  // ---------------------------------------------------------------------------
  // Permutation banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int lane = 0; lane < SORT_LANES; lane++) begin
        for (int entry = 0; entry < NMAX; entry++) begin
          if (s2_used[lane] && int'(s2_rank[lane]) == entry) begin
            rank_all_perm[job_token.ctx][entry] <= POS_W'(int'(s2_group) * SORT_LANES + lane);
          end
        end
      end
      for (int position = 0; position < NMAX; position++) begin
        if (int'(s2_group) == position / SORT_LANES && s2_used[position%SORT_LANES]) begin
          rank_all_rank_of[job_token.ctx][position] <= s2_rank[position%SORT_LANES];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Token output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ctrl_all_flush) begin
      out_valid <= 1'b0;
    end else if ((accept && !start_sort) || done) begin
      out_valid <= 1'b1;
    end else if (gje_rank_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !start_sort) begin
      out_token <= ingest_rank_token;
    end else if (done) begin
      out_token <= job_token;
    end
  end

  assign rank_gje_valid = out_valid;
  assign rank_gje_token = out_token;

endmodule
