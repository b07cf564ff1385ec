// =============================================================================
// hdo_stop.sv : stop rules, ECC event filter and job results
// =============================================================================

module hdo_stop
  import hdo_pkg::*;
#(
    parameter int NMAX   = hdo_pkg::NMAX,
    // Lane weights already count only the mask bits below the window
    /* verilator lint_off UNUSEDPARAM */
    parameter int WINDOW = hdo_pkg::WINDOW,
    /* verilator lint_on UNUSEDPARAM */
    parameter int LANES  = hdo_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Scored stream
    input logic                             metric_stop_valid,
    input group_t                           metric_stop_group,
    input lane_info_t [LANES-1:0]           metric_stop_lane,
    input logic       [LANES-1:0][NMAX-1:0] metric_stop_cw,
    input compare_t   [LANES-1:0]           metric_stop_compare,
    // The final index and valid bit are only checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input best_t                            metric_stop_final,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ NMAX-1:0]           metric_stop_final_cw,

    // Per-context banks
    input logic [CONTEXTS-1:0][NMAX-1:0]                   ingest_all_hd,
    input logic [CONTEXTS-1:0][NMAX-1:0][       MAG_W-1:0] ingest_all_mag,
    input logic [CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_rank_of,
    input logic [CONTEXTS-1:0][NMAX-1:0]                   reenc_stop_mrb,

    // Search end
    output logic stop_cand_halt,
    output logic stop_cand_halt_ctx,

    // Results and ECC events
    output logic                   stop_ctrl_result_valid,
    output result_t                stop_ctrl_result,
    output logic       [ NMAX-1:0] stop_ctrl_result_cw,
    output ecc_event_t [LANES-1:0] stop_ctrl_ecc
);

  localparam int POS_W = $clog2(NMAX);
  localparam int SCALE_W = MAG_W + D_W;
  localparam int ROOM_W = METRIC_W + 2;

  // ---------------------------------------------------------------------------
  // Stage 1: per-lane tail bounds
  // ---------------------------------------------------------------------------
  logic [  N_W-1:0]               code_n;
  logic [  D_W-1:0]               code_d;
  logic [  D_W-1:0]               n_minus_d;

  logic [LANES-1:0][     D_W-1:0] tail_count;
  logic [LANES-1:0][     N_W-1:0] threshold;
  logic [LANES-1:0][METRIC_W-1:0] margin;

  assign code_n    = metric_stop_group.token.desc.slot_param.n;
  assign code_d    = metric_stop_group.token.desc.slot_param.d;
  assign n_minus_d = code_n - code_d;

  // t = max(d - w, 0), and the tail is ranks n - t and up
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tail_count[lane] = '0;
      if (code_d > D_W'(metric_stop_lane[lane].weight)) begin
        tail_count[lane] = code_d - D_W'(metric_stop_lane[lane].weight);
      end
      threshold[lane] = code_n - tail_count[lane];

      margin[lane] = '0;
      if (metric_stop_compare[lane].has_runner) begin
        margin[lane] = metric_stop_compare[lane].runner - metric_stop_compare[lane].metric;
      end
    end
  end

  logic                                   valid_s1;
  group_t                                 group_s1;
  lane_info_t [  LANES-1:0]               lane_s1;
  logic       [  LANES-1:0][    NMAX-1:0] cw_s1;
  compare_t   [  LANES-1:0]               compare_s1;
  logic       [  LANES-1:0][     N_W-1:0] threshold_s1;
  logic       [  LANES-1:0][METRIC_W-1:0] margin_s1;
  logic       [SCALE_W-1:0]               gmd_scale_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= metric_stop_valid && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (metric_stop_valid) begin
      group_s1     <= metric_stop_group;
      lane_s1      <= metric_stop_lane;
      cw_s1        <= metric_stop_cw;
      compare_s1   <= metric_stop_compare;
      threshold_s1 <= threshold;
      margin_s1    <= margin;
      gmd_scale_s1 <= SCALE_W'(metric_stop_group.token.mag_max) * SCALE_W'(n_minus_d);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: context banks
  // ---------------------------------------------------------------------------
  // The banks are read here rather than in stage 2, which keeps the context
  // bit's fan-out out of the tail trees. A bank is stable for the whole job.
  logic                             beat_ctx;
  logic [      NMAX-1:0]            beat_hd;
  logic [      NMAX-1:0][MAG_W-1:0] beat_mag;
  logic [      NMAX-1:0][POS_W-1:0] beat_rank_of;
  logic [      NMAX-1:0]            beat_mrb;
  logic [MAG_BITS_W-1:0]            floor_shift;
  logic [     MAG_W-1:0]            floor_mask;
  logic [      NMAX-1:0]            in_code;
  logic [      NMAX-1:0][MAG_W-1:0] floor_mag;
  logic [      NMAX-1:0]            outside;

  assign beat_ctx     = metric_stop_group.token.ctx;
  assign beat_hd      = ingest_all_hd[beat_ctx];
  assign beat_mag     = ingest_all_mag[beat_ctx];
  assign beat_rank_of = rank_all_rank_of[beat_ctx];
  assign beat_mrb     = reenc_stop_mrb[beat_ctx];

  // Clear the magnitude bits below the ranking resolution
  assign floor_shift  = MAG_BITS_W'(MAG_W) - metric_stop_group.token.desc.mag_bits;
  assign floor_mask   = {MAG_W{1'b1}} << floor_shift;

  // Positions past n count neither in the tail sum nor in the position test
  always_comb begin
    for (int pos = 0; pos < NMAX; pos++) begin
      in_code[pos]   = N_W'(pos) < code_n;
      floor_mag[pos] = in_code[pos] ? (beat_mag[pos] & floor_mask) : '0;
      outside[pos]   = in_code[pos] && !beat_mrb[pos] && (beat_mag[pos] != '0);
    end
  end

  logic [NMAX-1:0]            hd_s1;
  logic [NMAX-1:0][MAG_W-1:0] floor_mag_s1;
  logic [NMAX-1:0][POS_W-1:0] rank_of_s1;
  logic [NMAX-1:0]            outside_s1;

  always_ff @(posedge clk) begin
    if (metric_stop_valid) begin
      hd_s1        <= beat_hd;
      floor_mag_s1 <= floor_mag;
      rank_of_s1   <= beat_rank_of;
      outside_s1   <= outside;
    end
  end

  // ---------------------------------------------------------------------------
  // Final best of each context
  // ---------------------------------------------------------------------------
  // Captured as the last beat enters, because the next job's last beat can
  // follow at once. A context holds one job until its result leaves.
  logic [CONTEXTS-1:0]               final_no_runner;
  logic [CONTEXTS-1:0][METRIC_W-1:0] final_metric;
  logic [CONTEXTS-1:0][METRIC_W-1:0] final_margin;
  logic [CONTEXTS-1:0][    NMAX-1:0] final_cw;

  always_ff @(posedge clk) begin
    if (metric_stop_valid && metric_stop_group.last) begin
      final_no_runner[metric_stop_group.token.ctx] <= !metric_stop_final.has_runner;
      final_metric[metric_stop_group.token.ctx]    <= metric_stop_final.metric;
      final_margin[metric_stop_group.token.ctx]    <= '0;
      if (metric_stop_final.has_runner) begin
        final_margin[metric_stop_group.token.ctx] <=
            metric_stop_final.runner - metric_stop_final.metric;
      end
      final_cw[metric_stop_group.token.ctx] <= metric_stop_final_cw;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: tail membership and BGWG position test
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][NMAX-1:0] differs;
  logic [LANES-1:0][NMAX-1:0] in_tail;
  logic [LANES-1:0][NMAX-1:0] tail_agree;
  logic [LANES-1:0]           violation;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      differs[lane] = cw_s1[lane] ^ hd_s1;
      for (int pos = 0; pos < NMAX; pos++) begin
        in_tail[lane][pos] = N_W'(rank_of_s1[pos]) >= threshold_s1[lane];
      end
      tail_agree[lane] = in_tail[lane] & ~differs[lane];
      violation[lane]  = |(differs[lane] & outside_s1 & ~in_tail[lane]);
    end
  end

  // Sum of floor values over the agreeing tail, three stages
  logic [LANES-1:0]               tail_valid_s4;
  logic [LANES-1:0][METRIC_W-1:0] tail_sum_s4;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tail
    hdo_metric_tree #(
        .INPUTS (NMAX),
        .VALUE_W(MAG_W),
        .SUM_W  (METRIC_W)
    ) u_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_s1 && lane_s1[lane].valid && compare_s1[lane].new_best),
        .in_select(tail_agree[lane]),
        .in_value (floor_mag_s1),
        .out_valid(tail_valid_s4[lane]),
        .out_sum  (tail_sum_s4[lane])
    );
  end

  logic                                   valid_s2;
  group_t                                 group_s2;
  lane_info_t  [ LANES-1:0]               lane_s2;
  logic        [ LANES-1:0][    NMAX-1:0] cw_s2;
  compare_t    [ LANES-1:0]               compare_s2;
  logic        [ LANES-1:0][METRIC_W-1:0] margin_s2;
  logic        [ LANES-1:0]               violation_s2;
  logic signed [ROOM_W-1:0]               gmd_room_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !ctrl_all_flush;
    end
  end

  // GMD room is M - A(n - d), which may be negative
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      group_s2     <= group_s1;
      lane_s2      <= lane_s1;
      cw_s2        <= cw_s1;
      compare_s2   <= compare_s1;
      margin_s2    <= margin_s1;
      violation_s2 <= violation;
      gmd_room_s2  <= $signed(ROOM_W'(group_s1.token.mag_sum)) - $signed(ROOM_W'(gmd_scale_s1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: GMD test
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] gmd_pass;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      gmd_pass[lane] = $signed({1'b0, compare_s2[lane].metric, 1'b0}) < gmd_room_s2;
    end
  end

  logic                                 valid_s3;
  group_t                               group_s3;
  lane_info_t [LANES-1:0]               lane_s3;
  logic       [LANES-1:0][    NMAX-1:0] cw_s3;
  compare_t   [LANES-1:0]               compare_s3;
  logic       [LANES-1:0][METRIC_W-1:0] margin_s3;
  logic       [LANES-1:0]               violation_s3;
  logic       [LANES-1:0]               gmd_pass_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      group_s3     <= group_s2;
      lane_s3      <= lane_s2;
      cw_s3        <= cw_s2;
      compare_s3   <= compare_s2;
      margin_s3    <= margin_s2;
      violation_s3 <= violation_s2;
      gmd_pass_s3  <= gmd_pass;
    end
  end

  logic                                 valid_s4;
  group_t                               group_s4;
  lane_info_t [LANES-1:0]               lane_s4;
  logic       [LANES-1:0][    NMAX-1:0] cw_s4;
  compare_t   [LANES-1:0]               compare_s4;
  logic       [LANES-1:0][METRIC_W-1:0] margin_s4;
  logic       [LANES-1:0]               violation_s4;
  logic       [LANES-1:0]               gmd_pass_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      group_s4     <= group_s3;
      lane_s4      <= lane_s3;
      cw_s4        <= cw_s3;
      compare_s4   <= compare_s3;
      margin_s4    <= margin_s3;
      violation_s4 <= violation_s3;
      gmd_pass_s4  <= gmd_pass_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: verdict
  // ---------------------------------------------------------------------------
  logic                       closed;
  logic                       job_open;
  logic                       job_ends;
  logic       [    LANES-1:0] certified;
  logic       [    LANES-1:0] uncorrectable;
  logic       [    LANES-1:0] ends_here;
  logic       [    LANES-1:0] ended_before;
  logic                       end_certified;
  logic       [ METRIC_W-1:0] end_metric;
  logic       [ METRIC_W-1:0] end_margin;
  logic                       end_no_runner;
  logic       [PAT_CNT_W-1:0] end_patterns;
  logic       [     NMAX-1:0] end_cw;
  stop_rule_e                 stop_rule;

  // Beats after the end of a job, through its last beat, are ignored
  assign job_open  = !closed && (group_s4.token.cause == CAUSE_NONE);
  assign stop_rule = group_s4.token.desc.job_word.stop_rule;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      uncorrectable[lane] = lane_s4[lane].valid && lane_s4[lane].ecc.double;
      certified[lane]     = 1'b0;
      if (lane_s4[lane].valid && compare_s4[lane].new_best && tail_valid_s4[lane]) begin
        case (stop_rule)
          STOP_BGWG:
          certified[lane] = !violation_s4[lane] && (compare_s4[lane].metric < tail_sum_s4[lane]);
          STOP_GMD: certified[lane] = gmd_pass_s4[lane];
          default: certified[lane] = 1'b0;
        endcase
      end
      ends_here[lane] = uncorrectable[lane] || certified[lane];
    end

    ended_before = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      ended_before[lane] = ended_before[lane-1] || ends_here[lane-1];
    end

    end_certified = 1'b0;
    end_metric    = '0;
    end_margin    = '0;
    end_no_runner = 1'b0;
    end_patterns  = '0;
    end_cw        = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ends_here[lane] && !ended_before[lane]) begin
        end_certified = !uncorrectable[lane];
        end_metric    = compare_s4[lane].metric;
        end_margin    = margin_s4[lane];
        end_no_runner = !compare_s4[lane].has_runner;
        end_patterns  = group_s4.index + PAT_CNT_W'(lane + 1);
        end_cw        = cw_s4[lane];
      end
    end

    job_ends = valid_s4 && job_open && (|ends_here);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed <= 1'b0;
    end else if (ctrl_all_flush) begin
      closed <= 1'b0;
    end else if (valid_s4) begin
      closed <= !group_s4.last && (closed || job_ends);
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic    result_fire;
  result_t result_next;
  logic [NMAX-1:0] result_cw_next;

  assign result_fire = !ctrl_all_flush && (job_ends || (valid_s4 && group_s4.last && !closed));

  always_comb begin
    result_next       = '0;
    result_next.token = group_s4.token;
    result_cw_next    = '0;
    if (group_s4.token.cause == CAUSE_NONE) begin
      if (job_ends && !end_certified) begin
        result_next.token.cause = CAUSE_PATTERN_MEM;
      end else if (job_ends) begin
        result_next.stop_fired = 1'b1;
        result_next.no_runner  = end_no_runner;
        result_next.patterns   = end_patterns;
        result_next.metric     = end_metric;
        result_next.margin     = end_margin;
        result_cw_next         = end_cw;
      end else begin
        result_next.no_runner = final_no_runner[group_s4.token.ctx];
        result_next.patterns  = PAT_CNT_W'(group_s4.token.desc.job_word.budget_m1) + 1'b1;
        result_next.metric    = final_metric[group_s4.token.ctx];
        result_next.margin    = final_margin[group_s4.token.ctx];
        result_cw_next        = final_cw[group_s4.token.ctx];
      end
    end
  end

  logic halt_q;
  logic halt_ctx_q;
  logic result_valid_q;
  result_t result_q;
  logic [NMAX-1:0] result_cw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q         <= 1'b0;
      halt_ctx_q     <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      halt_q         <= job_ends && !ctrl_all_flush;
      result_valid_q <= result_fire;
      if (job_ends) begin
        halt_ctx_q <= group_s4.token.ctx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_fire) begin
      result_q    <= result_next;
      result_cw_q <= result_cw_next;
    end
  end

  assign stop_cand_halt         = halt_q;
  assign stop_cand_halt_ctx     = halt_ctx_q;
  assign stop_ctrl_result_valid = result_valid_q;
  assign stop_ctrl_result       = result_q;
  assign stop_ctrl_result_cw    = result_cw_q;

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  // Events are committed up to and including the lane that ended the job and
  // never for a closed job, so the log follows the patterns actually examined.
  logic [LANES-1:0] ecc_commit;
  ecc_event_t [LANES-1:0] ecc_next;
  ecc_event_t [LANES-1:0] ecc_q;
  logic [LANES-1:0] ecc_valid_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ecc_commit[lane] = valid_s4 && job_open && !ended_before[lane] && lane_s4[lane].valid
                         && (lane_s4[lane].ecc.single || lane_s4[lane].ecc.double)
                         && !ctrl_all_flush;
      ecc_next[lane].valid = ecc_commit[lane];
      ecc_next[lane].uncorrectable = lane_s4[lane].ecc.double;
      ecc_next[lane].memory = MEM_PATTERN;
      ecc_next[lane].address       = ECC_ADDR_W'(group_s4.token.desc.slot_param.base)
                                     + ECC_ADDR_W'(group_s4.index) + ECC_ADDR_W'(lane);
      ecc_next[lane].syndrome = ECC_SYN_W'(lane_s4[lane].ecc.syndrome);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q <= '0;
    end else begin
      ecc_valid_q <= ecc_commit;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (ecc_commit[lane]) begin
        ecc_q[lane] <= ecc_next[lane];
      end
    end
  end

  always_comb begin
    stop_ctrl_ecc = ecc_q;
    for (int lane = 0; lane < LANES; lane++) begin
      stop_ctrl_ecc[lane].valid = ecc_valid_q[lane];
    end
  end


endmodule
