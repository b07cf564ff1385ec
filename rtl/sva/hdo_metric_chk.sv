// =============================================================================
// hdo_metric_chk.sv : assertions for the metric unit
// =============================================================================

module hdo_metric_chk
  import hdo_pkg::*;
#(
    parameter int LANES = hdo_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic                   cand_all_valid,
    input group_t                 cand_all_group,
    input lane_info_t [LANES-1:0] cand_all_lane,

    input logic                   metric_stop_valid,
    input group_t                 metric_stop_group,
    input lane_info_t [LANES-1:0] metric_stop_lane,
    input compare_t   [LANES-1:0] metric_stop_compare,
    input best_t                  metric_stop_final
);

  localparam int LATENCY = 5;

  // ---------------------------------------------------------------------------
  // Input stream shape
  // ---------------------------------------------------------------------------
  logic                 in_job;
  logic                 in_ctx;
  logic                 in_seen_lanes;
  logic [PAT_CNT_W-1:0] in_last_index;
  logic                 in_any_lane;

  always_comb begin
    in_any_lane = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      in_any_lane = in_any_lane || cand_all_lane[lane].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job        <= 1'b0;
      in_ctx        <= 1'b0;
      in_seen_lanes <= 1'b0;
      in_last_index <= '0;
    end else if (ctrl_all_flush) begin
      in_job        <= 1'b0;
      in_seen_lanes <= 1'b0;
    end else if (cand_all_valid) begin
      in_job <= !cand_all_group.last;
      in_ctx <= cand_all_group.token.ctx;
      if (cand_all_group.last) begin
        in_seen_lanes <= 1'b0;
      end else if (in_any_lane) begin
        in_seen_lanes <= 1'b1;
        in_last_index <= cand_all_group.index;
      end
    end
  end

  // Beats of one job are contiguous
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_all_valid && in_job && !ctrl_all_flush |-> cand_all_group.token.ctx == in_ctx)
  else $error("metric: beat of another context inside a job");

  // Groups of a job arrive in pattern order
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_all_valid && in_job && in_seen_lanes && in_any_lane && !ctrl_all_flush
      |-> cand_all_group.index > in_last_index)
  else $error("metric: groups out of pattern order");

  // ---------------------------------------------------------------------------
  // Latency and alignment
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_all_valid && !ctrl_all_flush) ##1 (!ctrl_all_flush) [* LATENCY - 1]
      |=> metric_stop_valid)
  else $error("metric: beat lost");

  assert property (@(posedge clk) disable iff (!rst_n) metric_stop_valid |-> $past(
      cand_all_valid, LATENCY
  ))
  else $error("metric: beat from nowhere");

  assert property (@(posedge clk) disable iff (!rst_n)
      metric_stop_valid |-> metric_stop_group == $past(
      cand_all_group, LATENCY
  ) && metric_stop_lane == $past(
      cand_all_lane, LATENCY
  ))
  else $error("metric: group or lanes misaligned");

  // ---------------------------------------------------------------------------
  // Compare results
  // ---------------------------------------------------------------------------
  logic             out_first;
  logic             out_dead;
  logic [LANES-1:0] out_killed;
  logic [LANES-1:0] out_new_best;
  logic [LANES-1:0] out_last_new_best;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_new_best[lane] = metric_stop_compare[lane].new_best;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      out_last_new_best[lane] = out_new_best[lane] && ((out_new_best >> lane) == 1);
      out_killed[lane] = metric_stop_lane[lane].valid && metric_stop_lane[lane].ecc.double;
      if (lane > 0) begin
        out_killed[lane] = out_killed[lane] || out_killed[lane-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_first <= 1'b1;
      out_dead  <= 1'b0;
    end else if (ctrl_all_flush) begin
      out_first <= 1'b1;
      out_dead  <= 1'b0;
    end else if (metric_stop_valid) begin
      out_first <= metric_stop_group.last;
      out_dead  <= !metric_stop_group.last && (out_dead || out_killed[LANES-1]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Only valid, scored lanes can be a new best
    assert property (@(posedge clk) disable iff (!rst_n)
        metric_stop_valid && metric_stop_compare[lane].new_best
        |-> metric_stop_lane[lane].valid && !out_killed[lane] && !out_dead)
    else $error("metric: new best on an unscored lane");

    // The earlier best is the runner-up of a new best, so it is strictly higher
    assert property (@(posedge clk) disable iff (!rst_n)
        metric_stop_valid && metric_stop_compare[lane].new_best
        && metric_stop_compare[lane].has_runner
        |-> metric_stop_compare[lane].runner > metric_stop_compare[lane].metric)
    else $error("metric: runner-up not above a new best");

    // The first scored lane of a job is a new best
    if (lane == 0) begin : g_first
      assert property (@(posedge clk) disable iff (!rst_n)
          metric_stop_valid && out_first && metric_stop_lane[0].valid
          && !metric_stop_lane[0].ecc.double
          |-> metric_stop_compare[0].new_best && !metric_stop_compare[0].has_runner)
      else $error("metric: first pattern of a job not the best");
    end

    // New bests within a group fall strictly
    for (genvar later = lane + 1; later < LANES; later++) begin : g_later
      assert property (@(posedge clk) disable iff (!rst_n)
          metric_stop_valid && metric_stop_compare[lane].new_best
          && metric_stop_compare[later].new_best
          |-> metric_stop_compare[later].metric < metric_stop_compare[lane].metric)
      else $error("metric: new bests out of order");
    end
  end

  // ---------------------------------------------------------------------------
  // Final best
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_stop_valid && metric_stop_group.last && metric_stop_final.valid
      && metric_stop_final.has_runner
      |-> metric_stop_final.runner >= metric_stop_final.metric)
  else $error("metric: final runner-up below the best");

  assert property (@(posedge clk) disable iff (!rst_n)
      metric_stop_valid && metric_stop_group.last && !metric_stop_final.valid
      |-> !metric_stop_final.has_runner)
  else $error("metric: runner-up without a best");

  // The state shown with a beat already includes it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_best_mask
    assert property (@(posedge clk) disable iff (!rst_n)
        metric_stop_valid && out_last_new_best[lane]
        |-> metric_stop_final.valid
            && metric_stop_final.metric == metric_stop_compare[lane].metric
            && metric_stop_final.index == metric_stop_group.index + PAT_CNT_W'(lane)
            && metric_stop_final.mask == metric_stop_lane[lane].mask)
    else $error("metric: best not kept");
  end

endmodule

bind hdo_metric hdo_metric_chk #(
    .LANES(LANES)
) u_metric_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_flush     (ctrl_all_flush),
    .cand_all_valid     (cand_all_valid),
    .cand_all_group     (cand_all_group),
    .cand_all_lane      (cand_all_lane),
    .metric_stop_valid  (metric_stop_valid),
    .metric_stop_group  (metric_stop_group),
    .metric_stop_lane   (metric_stop_lane),
    .metric_stop_compare(metric_stop_compare),
    .metric_stop_final  (metric_stop_final)
);
