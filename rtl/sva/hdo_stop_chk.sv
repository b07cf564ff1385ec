// =============================================================================
// hdo_stop_chk.sv : assertions for the stop unit
// =============================================================================

module hdo_stop_chk
  import hdo_pkg::*;
#(
    parameter int NMAX  = hdo_pkg::NMAX,
    parameter int LANES = hdo_pkg::LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic                   metric_stop_valid,
    input group_t                 metric_stop_group,
    input lane_info_t [LANES-1:0] metric_stop_lane,
    input logic                   metric_stop_final_valid,
    input logic                   terms_valid,

    input logic [CONTEXTS-1:0][NMAX-1:0]            ingest_all_hd,
    input logic [CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    input logic                   stop_cand_halt,
    input logic                   stop_cand_halt_ctx,
    input logic                   stop_ctrl_result_valid,
    input result_t                stop_ctrl_result,
    input logic       [ NMAX-1:0] stop_ctrl_result_cw,
    input ecc_event_t [LANES-1:0] stop_ctrl_ecc
);

  // Cycles from a compare record at the input to its result at the outputs
  localparam int LATENCY = 3;
  localparam int COUNT_W = 16;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_INDEX_W = 2;

  // ---------------------------------------------------------------------------
  // Job bookkeeping
  // ---------------------------------------------------------------------------
  logic                     in_first;
  logic                     in_ctx;
  logic                     in_dead;
  logic                     in_killed;
  logic                     in_start;
  logic                     in_any_lane;
  logic                     in_seen_lanes;
  logic [    PAT_CNT_W-1:0] in_last_index;
  logic                     in_last;
  logic [      LATENCY-1:0] last_pipe;
  logic [      COUNT_W-1:0] jobs_started;
  logic [      COUNT_W-1:0] jobs_drained;
  logic [      COUNT_W-1:0] results;
  logic [      COUNT_W-1:0] open_jobs;
  logic [  QUEUE_DEPTH-1:0] order_ctx;
  logic [QUEUE_INDEX_W-1:0] order_head;
  logic [QUEUE_INDEX_W-1:0] order_tail;

  assign in_start  = metric_stop_valid && in_first && !ctrl_all_flush;
  assign in_last   = metric_stop_valid && metric_stop_group.last && !ctrl_all_flush;
  assign open_jobs = jobs_started - results;

  always_comb begin
    in_killed   = 1'b0;
    in_any_lane = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      in_killed = in_killed || (metric_stop_lane[lane].valid && metric_stop_lane[lane].ecc.double);
      in_any_lane = in_any_lane || metric_stop_lane[lane].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_first      <= 1'b1;
      in_ctx        <= 1'b0;
      in_dead       <= 1'b0;
      in_seen_lanes <= 1'b0;
      in_last_index <= '0;
      last_pipe     <= '0;
      jobs_started  <= '0;
      jobs_drained  <= '0;
      results       <= '0;
      order_ctx     <= '0;
      order_head    <= '0;
      order_tail    <= '0;
    end else if (ctrl_all_flush) begin
      in_first      <= 1'b1;
      in_dead       <= 1'b0;
      in_seen_lanes <= 1'b0;
      last_pipe     <= '0;
      jobs_started  <= '0;
      jobs_drained  <= '0;
      results       <= '0;
      order_head    <= '0;
      order_tail    <= '0;
    end else begin
      if (metric_stop_valid) begin
        in_first <= metric_stop_group.last;
        in_ctx   <= metric_stop_group.token.ctx;
        in_dead  <= !metric_stop_group.last && (in_dead || in_killed);
        if (metric_stop_group.last) begin
          in_seen_lanes <= 1'b0;
        end else if (in_any_lane) begin
          in_seen_lanes <= 1'b1;
          in_last_index <= metric_stop_group.index;
        end
      end
      last_pipe    <= {last_pipe[LATENCY-2:0], in_last};
      jobs_started <= jobs_started + COUNT_W'(in_start);
      jobs_drained <= jobs_drained + COUNT_W'(last_pipe[LATENCY-1]);
      results      <= results + COUNT_W'(stop_ctrl_result_valid);
      if (in_start) begin
        order_ctx[order_tail] <= metric_stop_group.token.ctx;
        order_tail            <= order_tail + 1'b1;
      end
      if (stop_ctrl_result_valid) begin
        order_head <= order_head + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  // Terms formed from the candidate beat meet the compare record of that beat
  assert property (@(posedge clk) disable iff (!rst_n) terms_valid == metric_stop_valid)
  else $error("stop: terms and compare records out of step");

  assert property (@(posedge clk) disable iff (!rst_n)
      metric_stop_valid && !in_first && !ctrl_all_flush
      |-> metric_stop_group.token.ctx == in_ctx)
  else $error("stop: beat of another context inside a job");

  assert property (@(posedge clk) disable iff (!rst_n)
      metric_stop_valid && !in_first && in_seen_lanes && in_any_lane && !ctrl_all_flush
      |-> metric_stop_group.index > in_last_index)
  else $error("stop: groups out of pattern order");

  // A context holds one job at a time, which keeps its final best in place
  assert property (@(posedge clk) disable iff (!rst_n)
      in_start && open_jobs != 0 |-> metric_stop_group.token.ctx != order_ctx[order_head])
  else $error("stop: job started on a busy context");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_start && open_jobs > 1 |-> metric_stop_group.token.ctx != order_ctx[order_head+1'b1])
  else $error("stop: job started on a busy context");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_last && metric_stop_group.token.cause == CAUSE_NONE && !in_dead
      && !in_killed
      |-> metric_stop_final_valid)
  else $error("stop: job ends without a best");

  // ---------------------------------------------------------------------------
  // One result per job, in order
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) stop_ctrl_result_valid |-> open_jobs != 0)
  else $error("stop: result without a job");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid |-> stop_ctrl_result.token.ctx == order_ctx[order_head])
  else $error("stop: result out of job order");

  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> open_jobs < COUNT_W'(CONTEXTS))
  else $error("stop: more jobs than contexts");

  // Every job whose last beat has drained has its result, and only the job
  // still in progress can have one early. The counts run free and wrap, so
  // they are compared by their difference.
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(results - jobs_drained) <= COUNT_W'(1))
  else $error("stop: result count does not match the jobs");

  // ---------------------------------------------------------------------------
  // Result fields
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.token.cause != CAUSE_NONE
      |-> !stop_ctrl_result.stop_fired && !stop_ctrl_result.no_runner
          && stop_ctrl_result.patterns == '0 && stop_ctrl_result.metric == '0
          && stop_ctrl_result.margin == '0 && stop_ctrl_result_cw == '0)
  else $error("stop: error result carries data");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.token.cause == CAUSE_NONE
      |-> stop_ctrl_result.patterns != '0
          && stop_ctrl_result.patterns
             <= PAT_CNT_W'(stop_ctrl_result.token.desc.job_word.budget_m1) + 1'b1)
  else $error("stop: patterns outside the budget");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && !stop_ctrl_result.stop_fired
      && stop_ctrl_result.token.cause == CAUSE_NONE
      |-> stop_ctrl_result.patterns
          == PAT_CNT_W'(stop_ctrl_result.token.desc.job_word.budget_m1) + 1'b1)
  else $error("stop: exhausted job short of its budget");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.stop_fired
      |-> stop_ctrl_result.token.desc.job_word.stop_rule inside {STOP_BGWG, STOP_GMD})
  else $error("stop: certified without a stop rule");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.no_runner |-> stop_ctrl_result.margin == '0)
  else $error("stop: margin without a runner-up");

  // The rebuilt codeword scores the metric of its result. The symbol banks of
  // the context hold until the result is committed, which is this cycle.
  logic                result_ctx;
  logic [METRIC_W-1:0] result_lambda;

  assign result_ctx = stop_ctrl_result.token.ctx;

  always_comb begin
    result_lambda = '0;
    for (int pos = 0; pos < NMAX; pos++) begin
      if (N_W'(pos) < stop_ctrl_result.token.desc.slot_param.n &&
          stop_ctrl_result_cw[pos] != ingest_all_hd[result_ctx][pos]) begin
        result_lambda = result_lambda + METRIC_W'(ingest_all_mag[result_ctx][pos]);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.token.cause == CAUSE_NONE
      |-> result_lambda == stop_ctrl_result.metric)
  else $error("stop: rebuilt codeword does not score the result metric");

  // ---------------------------------------------------------------------------
  // Halt
  // ---------------------------------------------------------------------------
  // A halt names the job whose early result leaves in the next cycle, unless a
  // flush drops it from the rebuild stage
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_cand_halt && !ctrl_all_flush
      |=> stop_ctrl_result_valid && stop_ctrl_result.token.ctx == $past(
      stop_cand_halt_ctx
  ) && (stop_ctrl_result.stop_fired || stop_ctrl_result.token.cause == CAUSE_PATTERN_MEM))
  else $error("stop: halt without an early end");

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.stop_fired |-> $past(
      stop_cand_halt
  ))
  else $error("stop: certified job not halted");

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] ecc_valid;
  logic [LANES-1:0] ecc_uncorrectable;
  logic [LANES-1:0] ecc_after;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ecc_valid[lane]         = stop_ctrl_ecc[lane].valid;
      ecc_uncorrectable[lane] = stop_ctrl_ecc[lane].uncorrectable;
    end
    ecc_after = '0;
    for (int lane = LANES - 2; lane >= 0; lane--) begin
      ecc_after[lane] = ecc_after[lane+1] || ecc_valid[lane+1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ecc
    assert property (@(posedge clk) disable iff (!rst_n)
        stop_ctrl_ecc[lane].valid |-> stop_ctrl_ecc[lane].memory == MEM_PATTERN)
    else $error("stop: ECC event on the wrong memory");

    // An uncorrectable pattern is the last event of its job, which ends there
    assert property (@(posedge clk) disable iff (!rst_n)
        stop_ctrl_ecc[lane].valid && stop_ctrl_ecc[lane].uncorrectable
        |-> !ecc_after[lane] && stop_ctrl_result_valid
            && stop_ctrl_result.token.cause == CAUSE_PATTERN_MEM)
    else $error("stop: events past an uncorrectable pattern");

    // Events of one group are consecutive pattern entries
    for (genvar later = lane + 1; later < LANES; later++) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
          stop_ctrl_ecc[lane].valid && stop_ctrl_ecc[later].valid
          |-> stop_ctrl_ecc[later].address
              == stop_ctrl_ecc[lane].address + ECC_ADDR_W'(later - lane))
      else $error("stop: ECC events of a group out of order");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stop_ctrl_result_valid && stop_ctrl_result.token.cause == CAUSE_PATTERN_MEM
      |-> |(ecc_valid & ecc_uncorrectable))
  else $error("stop: pattern-memory error without its event");

endmodule

bind hdo_stop hdo_stop_chk #(
    .NMAX (NMAX),
    .LANES(LANES)
) u_stop_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_flush         (ctrl_all_flush),
    .metric_stop_valid      (metric_stop_valid),
    .metric_stop_group      (metric_stop_group),
    .metric_stop_lane       (metric_stop_lane),
    .metric_stop_final_valid(metric_stop_final.valid),
    .terms_valid            (terms_valid_s5),
    .ingest_all_hd          (ingest_all_hd),
    .ingest_all_mag         (ingest_all_mag),
    .stop_cand_halt         (stop_cand_halt),
    .stop_cand_halt_ctx     (stop_cand_halt_ctx),
    .stop_ctrl_result_valid (stop_ctrl_result_valid),
    .stop_ctrl_result       (stop_ctrl_result),
    .stop_ctrl_result_cw    (stop_ctrl_result_cw),
    .stop_ctrl_ecc          (stop_ctrl_ecc)
);
