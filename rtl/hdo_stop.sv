// =============================================================================
// hdo_stop.sv : stop rules, ECC event filter and job results
// =============================================================================

module hdo_stop
  import hdo_pkg::*;
#(
    parameter int NMAX   = hdo_pkg::NMAX,
    parameter int WINDOW = hdo_pkg::WINDOW,
    parameter int LANES  = hdo_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Candidate stream, of which stage 1 reads the token, valid lanes and codewords
    input logic                             cand_all_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input group_t                           cand_all_group,
    input lane_info_t [LANES-1:0]           cand_all_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [LANES-1:0][NMAX-1:0] cand_all_cw,
    input logic       [LANES-1:0][ N_W-1:0] cand_stop_threshold,

    // Compare records, of which the weights and the final index are not read
    input logic                   metric_stop_valid,
    input group_t                 metric_stop_group,
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_info_t [LANES-1:0] metric_stop_lane,
    input best_t                  metric_stop_final,
    /* verilator lint_on UNUSEDSIGNAL */
    input compare_t   [LANES-1:0] metric_stop_compare,

    // Per-context banks
    input logic [CONTEXTS-1:0][  NMAX-1:0]                   ingest_all_hd,
    input logic [CONTEXTS-1:0][  NMAX-1:0][       MAG_W-1:0] ingest_all_mag,
    input logic [CONTEXTS-1:0][  NMAX-1:0][$clog2(NMAX)-1:0] rank_all_rank_of,
    input logic [CONTEXTS-1:0][  NMAX-1:0]                   reenc_stop_mrb,
    input logic [CONTEXTS-1:0][WINDOW-1:0][        NMAX-1:0] reenc_stop_window,
    input logic [CONTEXTS-1:0][  NMAX-1:0]                   reenc_stop_base,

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
  localparam int TREE_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Stage 1: job constants
  // ---------------------------------------------------------------------------
  logic [D_W-1:0] n_minus_d;

  assign n_minus_d = cand_all_group.token.desc.slot_param.n - cand_all_group.token.desc.slot_param.d;

  logic                valid_s1;
  logic [   LANES-1:0] lane_valid_s1;
  logic [     D_W-1:0] n_minus_d_s1;
  logic [   MAG_W-1:0] mag_max_s1;
  logic [METRIC_W-1:0] mag_sum_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= cand_all_valid && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_all_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_valid_s1[lane] <= cand_all_lane[lane].valid;
      end
      n_minus_d_s1 <= n_minus_d;
      mag_max_s1   <= cand_all_group.token.mag_max;
      mag_sum_s1   <= cand_all_group.token.mag_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: context banks and position terms
  // ---------------------------------------------------------------------------
  // Terms are formed for every valid lane, because whether a lane is a new
  // best is only known when its compare record arrives. Only the agreeing tail
  // and partial position tests are registered, which is far fewer flops than
  // the ranks and differences they come from.
  localparam int PART_W = 8;
  localparam int PARTS = (NMAX + PART_W - 1) / PART_W;

  logic                                    beat_ctx;
  logic [      NMAX-1:0]                   beat_hd;
  logic [      NMAX-1:0][       MAG_W-1:0] beat_mag;
  logic [      NMAX-1:0][       POS_W-1:0] beat_rank_of;
  logic [      NMAX-1:0]                   beat_mrb;
  logic [MAG_BITS_W-1:0]                   floor_shift;
  logic [     MAG_W-1:0]                   floor_mask;
  logic [      NMAX-1:0]                   in_code;
  logic [      NMAX-1:0][       MAG_W-1:0] floor_mag;
  logic [      NMAX-1:0]                   outside;
  logic [     LANES-1:0][        NMAX-1:0] differs;
  logic [     LANES-1:0][        NMAX-1:0] in_tail;
  logic [     LANES-1:0][        NMAX-1:0] tail_agree;
  logic [     LANES-1:0][PARTS*PART_W-1:0] exposed;
  logic [     LANES-1:0][       PARTS-1:0] exposed_part;

  assign beat_ctx     = cand_all_group.token.ctx;
  assign beat_hd      = ingest_all_hd[beat_ctx];
  assign beat_mag     = ingest_all_mag[beat_ctx];
  assign beat_rank_of = rank_all_rank_of[beat_ctx];
  assign beat_mrb     = reenc_stop_mrb[beat_ctx];

  // Clear the magnitude bits below the ranking resolution
  assign floor_shift  = MAG_BITS_W'(MAG_W) - cand_all_group.token.desc.mag_bits;
  assign floor_mask   = {MAG_W{1'b1}} << floor_shift;

  // Positions past n count neither in the tail sum nor in the position test
  always_comb begin
    for (int pos = 0; pos < NMAX; pos++) begin
      in_code[pos]   = N_W'(pos) < cand_all_group.token.desc.slot_param.n;
      floor_mag[pos] = in_code[pos] ? (beat_mag[pos] & floor_mask) : '0;
      outside[pos]   = in_code[pos] && !beat_mrb[pos] && (beat_mag[pos] != '0);
    end
  end

  // A position is exposed when it differs from hd outside the MRB and the tail
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      differs[lane] = cand_all_cw[lane] ^ beat_hd;
      for (int pos = 0; pos < NMAX; pos++) begin
        in_tail[lane][pos] = N_W'(beat_rank_of[pos]) >= cand_stop_threshold[lane];
      end
      tail_agree[lane] = in_tail[lane] & ~differs[lane];
      exposed[lane] = '0;
      exposed[lane][NMAX-1:0] = differs[lane] & outside & ~in_tail[lane];
      for (int part = 0; part < PARTS; part++) begin
        exposed_part[lane][part] = |exposed[lane][part*PART_W+:PART_W];
      end
    end
  end

  logic [LANES-1:0][ NMAX-1:0] tail_agree_s1;
  logic [LANES-1:0][PARTS-1:0] exposed_part_s1;
  logic [ NMAX-1:0][MAG_W-1:0] floor_mag_s1;

  always_ff @(posedge clk) begin
    if (cand_all_valid) begin
      tail_agree_s1   <= tail_agree;
      exposed_part_s1 <= exposed_part;
      floor_mag_s1    <= floor_mag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: tail sums, position test and GMD room
  // ---------------------------------------------------------------------------
  logic        [  LANES-1:0] violation;
  logic        [SCALE_W-1:0] gmd_scale;
  logic signed [ ROOM_W-1:0] gmd_room;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      violation[lane] = |exposed_part_s1[lane];
    end
  end

  // GMD room is M - A(n - d), which may be negative
  assign gmd_scale = SCALE_W'(mag_max_s1) * SCALE_W'(n_minus_d_s1);
  assign gmd_room  = $signed(ROOM_W'(mag_sum_s1)) - $signed(ROOM_W'(gmd_scale));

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
        .in_valid (valid_s1 && lane_valid_s1[lane]),
        .in_select(tail_agree_s1[lane]),
        .in_value (floor_mag_s1),
        .out_valid(tail_valid_s4[lane]),
        .out_sum  (tail_sum_s4[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Term delay
  // ---------------------------------------------------------------------------
  // The position test and the GMD room ride beside the trees, and the whole
  // term record then waits one cycle for the lane's compare record.
  typedef struct packed {
    logic [LANES-1:0]  violation;
    logic [ROOM_W-1:0] gmd_room;
  } side_t;

  typedef struct packed {
    logic [LANES-1:0]               tail_valid;
    logic [LANES-1:0][METRIC_W-1:0] tail_sum;
    side_t                          side;
  } terms_t;

  logic   valid_s4;
  side_t  side_s4;
  logic   terms_valid_s5;
  terms_t terms_s5;

  hdo_delay #(
      .WIDTH ($bits(side_t)),
      .STAGES(TREE_LATENCY)
  ) u_side_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl_all_flush),
      .in_valid (valid_s1),
      .in_data  ({violation, gmd_room}),
      .out_valid(valid_s4),
      .out_data (side_s4)
  );

  hdo_delay #(
      .WIDTH ($bits(terms_t)),
      .STAGES(1)
  ) u_terms_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl_all_flush),
      .in_valid (valid_s4),
      .in_data  ({tail_valid_s4, tail_sum_s4, side_s4}),
      .out_valid(terms_valid_s5),
      .out_data (terms_s5)
  );

  // ---------------------------------------------------------------------------
  // Stage 6: BGWG and GMD tests
  // ---------------------------------------------------------------------------
  stop_rule_e                           stop_rule;
  logic       [LANES-1:0]               certified;
  logic       [LANES-1:0]               uncorrectable;
  logic       [LANES-1:0][METRIC_W-1:0] margin;

  assign stop_rule = metric_stop_group.token.desc.job_word.stop_rule;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      uncorrectable[lane] = metric_stop_lane[lane].valid && metric_stop_lane[lane].ecc.double;
      certified[lane]     = 1'b0;
      if (terms_valid_s5 && metric_stop_lane[lane].valid && metric_stop_compare[lane].new_best &&
          terms_s5.tail_valid[lane]) begin
        case (stop_rule)
          STOP_BGWG:
          certified[lane] = !terms_s5.side.violation[lane] &&
              (metric_stop_compare[lane].metric < terms_s5.tail_sum[lane]);
          STOP_GMD:
          certified[lane] = $signed({1'b0, metric_stop_compare[lane].metric, 1'b0}) <
              $signed(terms_s5.side.gmd_room);
          default: certified[lane] = 1'b0;
        endcase
      end

      margin[lane] = '0;
      if (metric_stop_compare[lane].has_runner) begin
        margin[lane] = metric_stop_compare[lane].runner - metric_stop_compare[lane].metric;
      end
    end
  end

  logic                                 valid_s6;
  group_t                               group_s6;
  lane_info_t [LANES-1:0]               lane_s6;
  compare_t   [LANES-1:0]               compare_s6;
  logic       [LANES-1:0][METRIC_W-1:0] margin_s6;
  logic       [LANES-1:0]               certified_s6;
  logic       [LANES-1:0]               uncorrectable_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= metric_stop_valid && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (metric_stop_valid) begin
      group_s6         <= metric_stop_group;
      lane_s6          <= metric_stop_lane;
      compare_s6       <= metric_stop_compare;
      margin_s6        <= margin;
      certified_s6     <= certified;
      uncorrectable_s6 <= uncorrectable;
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
  logic [CONTEXTS-1:0][  WINDOW-1:0] final_mask;

  always_ff @(posedge clk) begin
    if (metric_stop_valid && metric_stop_group.last) begin
      final_no_runner[metric_stop_group.token.ctx] <= !metric_stop_final.has_runner;
      final_metric[metric_stop_group.token.ctx]    <= metric_stop_final.metric;
      final_margin[metric_stop_group.token.ctx]    <= '0;
      if (metric_stop_final.has_runner) begin
        final_margin[metric_stop_group.token.ctx] <=
            metric_stop_final.runner - metric_stop_final.metric;
      end
      final_mask[metric_stop_group.token.ctx] <= metric_stop_final.mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: verdict
  // ---------------------------------------------------------------------------
  logic                 closed;
  logic                 job_open;
  logic                 job_ends;
  logic [    LANES-1:0] ends_here;
  logic [    LANES-1:0] ended_before;
  logic                 end_certified;
  logic [ METRIC_W-1:0] end_metric;
  logic [ METRIC_W-1:0] end_margin;
  logic                 end_no_runner;
  logic [PAT_CNT_W-1:0] end_patterns;
  logic [   WINDOW-1:0] end_mask;

  // Beats after the end of a job, through its last beat, are ignored
  assign job_open = !closed && (group_s6.token.cause == CAUSE_NONE);

  always_comb begin
    ends_here = uncorrectable_s6 | certified_s6;

    ended_before = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      ended_before[lane] = ended_before[lane-1] || ends_here[lane-1];
    end

    end_certified = 1'b0;
    end_metric    = '0;
    end_margin    = '0;
    end_no_runner = 1'b0;
    end_patterns  = '0;
    end_mask      = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ends_here[lane] && !ended_before[lane]) begin
        end_certified = !uncorrectable_s6[lane];
        end_metric    = compare_s6[lane].metric;
        end_margin    = margin_s6[lane];
        end_no_runner = !compare_s6[lane].has_runner;
        end_patterns  = group_s6.index + PAT_CNT_W'(lane + 1);
        end_mask      = lane_s6[lane].mask;
      end
    end

    job_ends = valid_s6 && job_open && (|ends_here);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed <= 1'b0;
    end else if (ctrl_all_flush) begin
      closed <= 1'b0;
    end else if (valid_s6) begin
      closed <= !group_s6.last && (closed || job_ends);
    end
  end

  // ---------------------------------------------------------------------------
  // Result fields
  // ---------------------------------------------------------------------------
  logic                 result_fire;
  result_t              result_next;
  logic                 decoded_next;
  logic    [WINDOW-1:0] mask_next;
  logic    [WINDOW-1:0] window_bits;

  assign result_fire = !ctrl_all_flush && (job_ends || (valid_s6 && group_s6.last && !closed));

  // Only mask bits below W = min(WINDOW, k) name window rows
  always_comb begin
    for (int row = 0; row < WINDOW; row++) begin
      window_bits[row] = group_s6.token.desc.slot_param.k > K_W'(unsigned'(row));
    end
  end

  always_comb begin
    result_next       = '0;
    result_next.token = group_s6.token;
    mask_next         = '0;
    if (group_s6.token.cause == CAUSE_NONE) begin
      if (job_ends && !end_certified) begin
        result_next.token.cause = CAUSE_PATTERN_MEM;
      end else if (job_ends) begin
        result_next.stop_fired = 1'b1;
        result_next.no_runner  = end_no_runner;
        result_next.patterns   = end_patterns;
        result_next.metric     = end_metric;
        result_next.margin     = end_margin;
        mask_next              = end_mask & window_bits;
      end else begin
        result_next.no_runner = final_no_runner[group_s6.token.ctx];
        result_next.patterns  = PAT_CNT_W'(group_s6.token.desc.job_word.budget_m1) + 1'b1;
        result_next.metric    = final_metric[group_s6.token.ctx];
        result_next.margin    = final_margin[group_s6.token.ctx];
        mask_next             = final_mask[group_s6.token.ctx] & window_bits;
      end
    end
    decoded_next = result_next.token.cause == CAUSE_NONE;
  end

  logic                 halt_q;
  logic                 halt_ctx_q;
  logic                 rebuild_valid_s7;
  result_t              result_s7;
  logic                 decoded_s7;
  logic    [WINDOW-1:0] mask_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q           <= 1'b0;
      halt_ctx_q       <= 1'b0;
      rebuild_valid_s7 <= 1'b0;
    end else begin
      halt_q           <= job_ends && !ctrl_all_flush;
      rebuild_valid_s7 <= result_fire;
      if (job_ends) begin
        halt_ctx_q <= group_s6.token.ctx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_fire) begin
      result_s7  <= result_next;
      decoded_s7 <= decoded_next;
      mask_s7    <= mask_next;
    end
  end

  assign stop_cand_halt     = halt_q;
  assign stop_cand_halt_ctx = halt_ctx_q;

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  // Events are committed up to and including the lane that ended the job and
  // never for a closed job, so the log follows the patterns actually examined.
  logic       [LANES-1:0] ecc_commit;
  ecc_event_t [LANES-1:0] ecc_next;
  logic       [LANES-1:0] ecc_valid_s7;
  ecc_event_t [LANES-1:0] ecc_s7;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ecc_commit[lane] = valid_s6 && job_open && !ended_before[lane] && lane_s6[lane].valid
                         && (lane_s6[lane].ecc.single || lane_s6[lane].ecc.double)
                         && !ctrl_all_flush;
      ecc_next[lane].valid = ecc_commit[lane];
      ecc_next[lane].uncorrectable = lane_s6[lane].ecc.double;
      ecc_next[lane].memory = MEM_PATTERN;
      ecc_next[lane].address       = ECC_ADDR_W'(group_s6.token.desc.slot_param.base)
                                     + ECC_ADDR_W'(group_s6.index) + ECC_ADDR_W'(lane);
      ecc_next[lane].syndrome = ECC_SYN_W'(lane_s6[lane].ecc.syndrome);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_s7 <= '0;
    end else begin
      ecc_valid_s7 <= ecc_commit;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (ecc_commit[lane]) begin
        ecc_s7[lane] <= ecc_next[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: codeword rebuild
  // ---------------------------------------------------------------------------
  // The banks of the result's context hold until the result is committed. ECC
  // events pass this stage beside the result, so a flush here drops both.
  logic [NMAX-1:0] rebuilt_cw;

  hdo_cand_codeword #(
      .NMAX  (NMAX),
      .WINDOW(WINDOW)
  ) u_rebuild (
      .in_base     (reenc_stop_base[result_s7.token.ctx]),
      .in_rows     (reenc_stop_window[result_s7.token.ctx]),
      .in_mask     (mask_s7),
      .out_codeword(rebuilt_cw)
  );

  logic                   result_valid_q;
  result_t                result_q;
  logic       [ NMAX-1:0] result_cw_q;
  logic       [LANES-1:0] ecc_valid_q;
  ecc_event_t [LANES-1:0] ecc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      ecc_valid_q    <= '0;
    end else begin
      result_valid_q <= rebuild_valid_s7 && !ctrl_all_flush;
      ecc_valid_q    <= ecc_valid_s7 & {LANES{!ctrl_all_flush}};
    end
  end

  // Only a decoded result carries a codeword
  always_ff @(posedge clk) begin
    if (rebuild_valid_s7) begin
      result_q    <= result_s7;
      result_cw_q <= decoded_s7 ? rebuilt_cw : '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (ecc_valid_s7[lane]) begin
        ecc_q[lane] <= ecc_s7[lane];
      end
    end
  end

  assign stop_ctrl_result_valid = result_valid_q;
  assign stop_ctrl_result       = result_q;
  assign stop_ctrl_result_cw    = result_cw_q;

  always_comb begin
    stop_ctrl_ecc = ecc_q;
    for (int lane = 0; lane < LANES; lane++) begin
      stop_ctrl_ecc[lane].valid = ecc_valid_q[lane];
    end
  end

endmodule
