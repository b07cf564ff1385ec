// =============================================================================
// hdo_metric.sv : candidate discrepancy, best and runner-up tracking
// =============================================================================

module hdo_metric
  import hdo_pkg::*;
#(
    parameter int NMAX  = hdo_pkg::NMAX,
    parameter int LANES = hdo_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Candidate stream
    input logic                             cand_all_valid,
    input group_t                           cand_all_group,
    input lane_info_t [LANES-1:0]           cand_all_lane,
    input logic       [LANES-1:0][NMAX-1:0] cand_all_cw,

    // Symbol banks
    input logic [CONTEXTS-1:0][NMAX-1:0]            ingest_all_hd,
    input logic [CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    // Compare records
    output logic                   metric_stop_valid,
    output group_t                 metric_stop_group,
    output lane_info_t [LANES-1:0] metric_stop_lane,
    output compare_t   [LANES-1:0] metric_stop_compare,
    output best_t                  metric_stop_final
);

  // A metric travels as a key with an absent flag on top, so an unscored lane
  // or an empty best compares above every real metric.
  localparam int KEY_W = METRIC_W + 1;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;
  localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: discrepancy trees
  // ---------------------------------------------------------------------------
  localparam int TREE_LATENCY = 3;

  typedef struct packed {
    group_t                 group;
    lane_info_t [LANES-1:0] lane;
  } beat_t;

  logic                                 valid_s3;
  beat_t                                beat_s3;
  group_t                               group_s3;
  lane_info_t [LANES-1:0]               lane_s3;

  logic       [LANES-1:0]               tree_valid_s3;
  logic       [LANES-1:0][METRIC_W-1:0] lambda_s3;

  logic                                 beat_ctx;
  logic       [ NMAX-1:0]               beat_hd;
  logic       [ NMAX-1:0][   MAG_W-1:0] beat_mag;

  assign beat_ctx = cand_all_group.token.ctx;
  assign beat_hd  = ingest_all_hd[beat_ctx];
  assign beat_mag = ingest_all_mag[beat_ctx];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tree
    hdo_metric_tree #(
        .INPUTS (NMAX),
        .VALUE_W(MAG_W),
        .SUM_W  (METRIC_W)
    ) u_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cand_all_valid && cand_all_lane[lane].valid),
        .in_select(cand_all_cw[lane] ^ beat_hd),
        .in_value (beat_mag),
        .out_valid(tree_valid_s3[lane]),
        .out_sum  (lambda_s3[lane])
    );
  end

  hdo_delay #(
      .WIDTH ($bits(beat_t)),
      .STAGES(TREE_LATENCY)
  ) u_beat_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl_all_flush),
      .in_valid (cand_all_valid),
      .in_data  ({cand_all_group, cand_all_lane}),
      .out_valid(valid_s3),
      .out_data (beat_s3)
  );

  assign group_s3 = beat_s3.group;
  assign lane_s3  = beat_s3.lane;

  // ---------------------------------------------------------------------------
  // Stage 4: order within the group
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]            killed;
  logic [LANES-1:0][KEY_W-1:0] key;
  logic [LANES-1:0][LANES-1:0] precedes;
  logic [LANES-1:0][KEY_W-1:0] prefix_min;
  logic [LANES-1:0][KEY_W-1:0] prefix_second;
  logic [LANES-1:0]            below_earlier;

  // An uncorrectable lane stops scoring for itself and every later lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      killed[lane] = lane_s3[lane].valid && lane_s3[lane].ecc.double;
      if (lane > 0) begin
        killed[lane] = killed[lane] || killed[lane-1];
      end
      key[lane] = KEY_NONE;
      if (tree_valid_s3[lane] && !killed[lane]) begin
        key[lane] = {1'b0, lambda_s3[lane]};
      end
    end
  end

  // Lane a precedes lane b when it is lower, or equal and earlier
  always_comb begin
    precedes = '0;
    for (int a = 0; a < LANES; a++) begin
      for (int b = 0; b < LANES; b++) begin
        if (a < b) begin
          precedes[a][b] = key[a] <= key[b];
        end else if (a > b) begin
          precedes[a][b] = key[a] < key[b];
        end
      end
    end
  end

  always_comb begin
    for (int last = 0; last < LANES; last++) begin
      prefix_min[last]    = KEY_NONE;
      prefix_second[last] = KEY_NONE;
      for (int lane = 0; lane <= last; lane++) begin
        int ahead;
        ahead = 0;
        for (int other = 0; other <= last; other++) begin
          if (precedes[other][lane]) begin
            ahead = ahead + 1;
          end
        end
        if (ahead == 0) begin
          prefix_min[last] = key[lane];
        end
        if (ahead == 1) begin
          prefix_second[last] = key[lane];
        end
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      below_earlier[lane] = 1'b1;
      for (int other = 0; other < lane; other++) begin
        if (!(key[lane] < key[other])) begin
          below_earlier[lane] = 1'b0;
        end
      end
    end
  end

  logic                              valid_s4;
  group_t                            group_s4;
  lane_info_t [LANES-1:0]            lane_s4;
  logic       [LANES-1:0][KEY_W-1:0] key_s4;
  logic       [LANES-1:0][KEY_W-1:0] prefix_min_s4;
  logic       [LANES-1:0][KEY_W-1:0] prefix_second_s4;
  logic       [LANES-1:0]            below_earlier_s4;
  logic                              double_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      group_s4         <= group_s3;
      lane_s4          <= lane_s3;
      key_s4           <= key;
      prefix_min_s4    <= prefix_min;
      prefix_second_s4 <= prefix_second;
      below_earlier_s4 <= below_earlier;
      double_s4        <= killed[LANES-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: running best and runner-up
  // ---------------------------------------------------------------------------
  logic                             fresh;
  logic                             dead;
  logic [     KEY_W-1:0]            best_key;
  logic [     KEY_W-1:0]            runner_key;
  logic [ PAT_CNT_W-1:0]            best_index;
  logic [    WINDOW-1:0]            best_mask;

  logic                             dead_before;
  logic [     KEY_W-1:0]            best_before;
  logic [     KEY_W-1:0]            runner_before;

  logic [     LANES-1:0]            below_best;
  logic [     LANES-1:0]            prefix_below;
  logic [     LANES-1:0]            new_best;
  logic [     LANES-1:0][KEY_W-1:0] runner_after;
  logic                             any_new_best;
  logic [LANE_IDX_W-1:0]            last_new_best;

  // The first beat of a job starts from an empty state
  assign dead_before   = fresh ? 1'b0 : dead;
  assign best_before   = fresh ? KEY_NONE : best_key;
  assign runner_before = fresh ? KEY_NONE : runner_key;

  always_comb begin
    any_new_best  = 1'b0;
    last_new_best = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      below_best[lane]   = key_s4[lane] < best_before;
      prefix_below[lane] = below_best[lane];
      if (lane > 0) begin
        prefix_below[lane] = prefix_below[lane] || prefix_below[lane-1];
      end
      new_best[lane] = !dead_before && below_best[lane] && below_earlier_s4[lane];

      // Second smallest of the earlier best, runner-up and lanes so far
      if (dead_before) begin
        runner_after[lane] = runner_before;
      end else if (prefix_below[lane]) begin
        runner_after[lane] = (best_before < prefix_second_s4[lane]) ?
            best_before : prefix_second_s4[lane];
      end else begin
        runner_after[lane] = (runner_before < prefix_min_s4[lane]) ?
            runner_before : prefix_min_s4[lane];
      end

      if (new_best[lane]) begin
        any_new_best  = 1'b1;
        last_new_best = LANE_IDX_W'(lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh      <= 1'b1;
      dead       <= 1'b0;
      best_key   <= KEY_NONE;
      runner_key <= KEY_NONE;
    end else if (ctrl_all_flush) begin
      fresh <= 1'b1;
    end else if (valid_s4) begin
      fresh <= group_s4.last;
      dead  <= dead_before || double_s4;
      if (!dead_before && prefix_below[LANES-1]) begin
        best_key <= prefix_min_s4[LANES-1];
      end else begin
        best_key <= best_before;
      end
      runner_key <= runner_after[LANES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4 && any_new_best) begin
      best_index <= group_s4.index + PAT_CNT_W'(last_new_best);
      best_mask  <= lane_s4[last_new_best].mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic                   valid_s5;
  group_t                 group_s5;
  lane_info_t [LANES-1:0] lane_s5;
  compare_t   [LANES-1:0] compare_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      group_s5 <= group_s4;
      lane_s5  <= lane_s4;
      for (int lane = 0; lane < LANES; lane++) begin
        compare_s5[lane].new_best <= new_best[lane];
        compare_s5[lane].metric <= key_s4[lane][METRIC_W-1:0];
        compare_s5[lane].has_runner <= !runner_after[lane][KEY_W-1];
        compare_s5[lane].runner     <= runner_after[lane][KEY_W-1] ? '0 :
            runner_after[lane][METRIC_W-1:0];
      end
    end
  end

  assign metric_stop_valid            = valid_s5;
  assign metric_stop_group            = group_s5;
  assign metric_stop_lane             = lane_s5;
  assign metric_stop_compare          = compare_s5;

  // The running state holds the job's final values while its last beat is out
  assign metric_stop_final.valid      = !best_key[KEY_W-1];
  assign metric_stop_final.has_runner = !runner_key[KEY_W-1];
  assign metric_stop_final.index      = best_index;
  assign metric_stop_final.mask       = best_mask;
  assign metric_stop_final.metric     = best_key[KEY_W-1] ? '0 : best_key[METRIC_W-1:0];
  assign metric_stop_final.runner     = runner_key[KEY_W-1] ? '0 : runner_key[METRIC_W-1:0];

endmodule
