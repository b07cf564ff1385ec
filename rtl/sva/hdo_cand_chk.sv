// =============================================================================
// hdo_cand_chk.sv : candidate job, pattern read and beat checks
// =============================================================================

module hdo_cand_chk #(
    parameter int NMAX     = hdo_pkg::NMAX,
    parameter int WINDOW   = hdo_pkg::WINDOW,
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic                                                          reenc_cand_valid,
    input logic                                                          cand_reenc_ready,
    input hdo_pkg::token_t                                               reenc_cand_token,
    input logic            [hdo_pkg::CONTEXTS-1:0][WINDOW-1:0][NMAX-1:0] reenc_cand_window,
    input logic            [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_cand_base,

    input logic                                                                 ctrl_cand_credit,
    input logic                                                                 cand_ctrl_job_start,
    input logic                                                                 cand_ctrl_pat_req,
    input logic              [hdo_pkg::PAT_ADDR_W-1:0]                          cand_ctrl_pat_addr,
    input logic                                                                 ctrl_cand_pat_gnt,
    input logic                                                                 ctrl_cand_pat_valid,
    input logic              [              LANES-1:0][hdo_pkg::PAT_DATA_W-1:0] ctrl_cand_pat_data,
    input hdo_pkg::pat_ecc_t [              LANES-1:0]                          ctrl_cand_pat_ecc,

    input logic stop_cand_halt,
    input logic stop_cand_halt_ctx,

    input logic                                              cand_all_valid,
    input hdo_pkg::group_t                                   cand_all_group,
    input hdo_pkg::lane_info_t [LANES-1:0]                   cand_all_lane,
    input logic                [LANES-1:0][        NMAX-1:0] cand_all_cw,
    input logic                [LANES-1:0][hdo_pkg::N_W-1:0] cand_stop_threshold
);

  import hdo_pkg::CONTEXTS;
  import hdo_pkg::PAT_W;
  import hdo_pkg::PAT_CNT_W;
  import hdo_pkg::PAT_ADDR_W;
  import hdo_pkg::PAT_RD_LATENCY;
  import hdo_pkg::CAUSE_NONE;
  import hdo_pkg::token_t;

  localparam int LANE_BITS = $clog2(LANES);
  localparam int LATENCY = PAT_RD_LATENCY;

  // Grant to beat: read latency, capture stage and lane stage
  localparam int BEAT_DELAY = LATENCY + 2;

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, so a flush pulse from a flop does not
  // disable an attempt that sampled it. Properties that span a flush name it.
  logic quiet;
  logic in_reset;
  assign quiet    = rst_n && !ctrl_all_flush;

  // Reset goes through a net, or lint takes rst_n for a synchronous reset
  assign in_reset = !rst_n;

  default disable iff (in_reset);

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  logic                                   accept;
  logic                                   grant;
  logic                                   beat_ctx;
  logic                                   double_beat;
  logic   [  CONTEXTS-1:0]                open_q;
  logic   [  CONTEXTS-1:0]                halted_q;
  token_t [  CONTEXTS-1:0]                token_q;
  logic   [  CONTEXTS-1:0][PAT_CNT_W-1:0] expected_q;
  logic                                   issue_ctx_q;
  logic   [PAT_ADDR_W-1:0]                first_word_q;
  logic   [PAT_ADDR_W-1:0]                final_word_q;

  assign accept   = reenc_cand_valid && cand_reenc_ready;
  assign grant    = cand_ctrl_pat_req && ctrl_cand_pat_gnt;
  assign beat_ctx = cand_all_group.token.ctx;

  always_comb begin
    double_beat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      double_beat = double_beat || (cand_all_lane[lane].valid && cand_all_lane[lane].ecc.double);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      halted_q <= '0;
    end else if (ctrl_all_flush) begin
      open_q <= '0;
    end else begin
      if (cand_all_valid && cand_all_group.last) begin
        open_q[beat_ctx] <= 1'b0;
      end
      if (cand_all_valid && double_beat) begin
        halted_q[beat_ctx] <= 1'b1;
      end
      if (stop_cand_halt) begin
        halted_q[stop_cand_halt_ctx] <= 1'b1;
      end
      if (accept) begin
        open_q[reenc_cand_token.ctx]   <= 1'b1;
        halted_q[reenc_cand_token.ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_all_valid) begin
      expected_q[beat_ctx] <= cand_all_group.index + PAT_CNT_W'(LANES);
    end
    if (accept) begin
      token_q[reenc_cand_token.ctx]    <= reenc_cand_token;
      expected_q[reenc_cand_token.ctx] <= '0;
    end
    if (accept && reenc_cand_token.cause == CAUSE_NONE) begin
      issue_ctx_q <= reenc_cand_token.ctx;
      first_word_q <= PAT_ADDR_W'(reenc_cand_token.desc.slot_param.base >> LANE_BITS);
      final_word_q <= PAT_ADDR_W'((reenc_cand_token.desc.slot_param.base >> LANE_BITS) +
                                  (reenc_cand_token.desc.job_word.budget_m1 >> LANE_BITS));
    end
  end

  // ---------------------------------------------------------------------------
  // Expected lanes of a complete group
  // ---------------------------------------------------------------------------
  token_t                 beat_token;
  logic   [    LANES-1:0] beat_lanes;
  logic   [    LANES-1:0] full_lanes;
  logic   [PAT_CNT_W-1:0] budget_m1;

  assign beat_token = token_q[beat_ctx];
  assign budget_m1  = PAT_CNT_W'(beat_token.desc.job_word.budget_m1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_lanes[lane] = cand_all_lane[lane].valid;
      full_lanes[lane] = cand_all_group.index + PAT_CNT_W'(lane) <= budget_m1;
    end
  end

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------
  logic   waiting_d1;
  token_t token_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_d1 <= 1'b0;
    end else begin
      waiting_d1 <= quiet && reenc_cand_valid && !cand_reenc_ready;
    end
  end

  always_ff @(posedge clk) begin
    token_d1 <= reenc_cand_token;
  end

  input_stable :
  assert property (waiting_d1 |-> !quiet || (reenc_cand_valid && reenc_cand_token == token_d1));

  start_is_accept :
  assert property (cand_ctrl_job_start == accept);

  start_credit :
  assert property (accept |-> ctrl_cand_credit);

  start_spacing :
  assert property (accept |=> !accept);

  start_after_issue :
  assert property (accept |-> !cand_ctrl_pat_req);

  start_context_free :
  assert property (accept |-> !open_q[reenc_cand_token.ctx]);

  start_base_aligned :
  assert property (accept |-> reenc_cand_token.desc.slot_param.base[LANE_BITS-1:0] == '0);

  start_in_table :
  assert property (accept && reenc_cand_token.cause == CAUSE_NONE |->
                   int'(reenc_cand_token.desc.slot_param.base) +
                   int'(reenc_cand_token.desc.job_word.budget_m1) < PATTERNS);

  // ---------------------------------------------------------------------------
  // Pattern reads
  // ---------------------------------------------------------------------------
  issue_begins :
  assert property (accept && reenc_cand_token.cause == CAUSE_NONE |=> cand_ctrl_pat_req);

  issue_in_range :
  assert property (cand_ctrl_pat_req |->
                   cand_ctrl_pat_addr >= first_word_q && cand_ctrl_pat_addr <= final_word_q);

  read_returns :
  assert property (grant && quiet ##1 quiet [* (LATENCY - 1)] |=> ctrl_cand_pat_valid);

  read_requested :
  assert property (ctrl_cand_pat_valid |-> $past(grant, LATENCY));

  read_to_beat :
  assert property (grant && quiet ##1 quiet [* (BEAT_DELAY - 1)] |=> cand_all_valid);

  final_read_last :
  assert property (grant && quiet && (cand_ctrl_pat_addr == final_word_q) ##1
                   quiet [* (BEAT_DELAY - 1)] |=> cand_all_valid && cand_all_group.last);

  halt_stops_issue :
  assert property (quiet && stop_cand_halt && cand_ctrl_pat_req && (stop_cand_halt_ctx == issue_ctx_q) |=>
                   !cand_ctrl_pat_req);

  // A halt for another context, such as one that arrives after its job's last
  // beat, leaves the job being issued alone. Only the job's own uncorrectable
  // pattern, whose beat follows a cycle later, can stop it then.
  halt_other_ignored :
  assert property (quiet && stop_cand_halt && cand_ctrl_pat_req &&
                   (stop_cand_halt_ctx != issue_ctx_q) &&
                   !(grant && (cand_ctrl_pat_addr == final_word_q)) |=>
                   cand_ctrl_pat_req ||
                   (cand_all_valid && double_beat && (beat_ctx == issue_ctx_q)));

  for (genvar context_id = 0; context_id < CONTEXTS; context_id++) begin : g_halt
    localparam logic CONTEXT_BIT = 1'(context_id);

    halt_ends :
    assert property (quiet && stop_cand_halt && cand_ctrl_pat_req &&
                     (stop_cand_halt_ctx == CONTEXT_BIT) &&
                     (issue_ctx_q == CONTEXT_BIT) |->
                     ##[1:BEAT_DELAY] ((cand_all_valid && cand_all_group.last &&
                                        (beat_ctx == CONTEXT_BIT)) || !quiet));
  end

  error_job_beat :
  assert property (accept && reenc_cand_token.cause != CAUSE_NONE ##1 quiet [* (BEAT_DELAY - 1)] |=>
                   cand_all_valid && cand_all_group.last);

  // ---------------------------------------------------------------------------
  // Candidate beats
  // ---------------------------------------------------------------------------
  beat_of_open_job :
  assert property (cand_all_valid |-> open_q[beat_ctx]);

  // A job sends exactly one last beat. The beat closes the job, and
  // final_read_last, halt_ends and error_job_beat require it to come.
  last_once :
  assert property (cand_all_valid && cand_all_group.last |-> open_q[beat_ctx]);

  beat_token_match :
  assert property (cand_all_valid |-> cand_all_group.token == beat_token);

  beat_in_order :
  assert property (cand_all_valid |-> cand_all_group.index >= expected_q[beat_ctx]);

  beat_group_aligned :
  assert property (cand_all_valid |-> cand_all_group.index[LANE_BITS-1:0] == '0);

  lane_in_budget :
  assert property (cand_all_valid |-> (beat_lanes & ~full_lanes) == '0);

  error_job_empty :
  assert property (cand_all_valid && beat_token.cause != CAUSE_NONE |->
                   cand_all_group.last && beat_lanes == '0);

  // A job that was neither halted nor hit an uncorrectable pattern sends every
  // group once, with last on the final one.
  complete_group :
  assert property (cand_all_valid && beat_token.cause == CAUSE_NONE && !halted_q[beat_ctx] |->
                   cand_all_group.index == expected_q[beat_ctx] && beat_lanes == full_lanes &&
                   cand_all_group.last == ((cand_all_group.index >> LANE_BITS) ==
                                              (budget_m1 >> LANE_BITS)));

  // ---------------------------------------------------------------------------
  // Reference lanes
  // ---------------------------------------------------------------------------
  // Returned patterns reach the stream two cycles later, after the capture and
  // lane stages.
  logic              [LANES-1:0][hdo_pkg::PAT_DATA_W-1:0] data_d1;
  logic              [LANES-1:0][hdo_pkg::PAT_DATA_W-1:0] data_d2;
  hdo_pkg::pat_ecc_t [LANES-1:0]                          ecc_d1;
  hdo_pkg::pat_ecc_t [LANES-1:0]                          ecc_d2;
  logic              [LANES-1:0][               NMAX-1:0] expect_cw;
  logic              [LANES-1:0][  hdo_pkg::WCOUNT_W-1:0] expect_weight;
  logic              [LANES-1:0][             WINDOW-1:0] expect_mask;
  logic              [LANES-1:0][                   31:0] expect_tail;
  logic              [LANES-1:0][                   31:0] expect_threshold;
  logic              [LANES-1:0]                          lane_ok;

  always_ff @(posedge clk) begin
    data_d1 <= ctrl_cand_pat_data;
    data_d2 <= data_d1;
    ecc_d1  <= ctrl_cand_pat_ecc;
    ecc_d2  <= ecc_d1;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      expect_cw[lane]     = reenc_cand_base[beat_ctx];
      expect_weight[lane] = '0;
      expect_mask[lane]   = '0;
      for (int row = 0; row < WINDOW; row++) begin
        if (data_d2[lane][row] && row < int'(beat_token.desc.slot_param.k)) begin
          expect_cw[lane]        = expect_cw[lane] ^ reenc_cand_window[beat_ctx][row];
          expect_weight[lane]    = expect_weight[lane] + 1'b1;
          expect_mask[lane][row] = 1'b1;
        end
      end
      expect_tail[lane] = 0;
      if (int'(beat_token.desc.slot_param.d) > int'(expect_weight[lane])) begin
        expect_tail[lane] = int'(beat_token.desc.slot_param.d) - int'(expect_weight[lane]);
      end
      expect_threshold[lane] = int'(beat_token.desc.slot_param.n) - int'(expect_tail[lane]);
      lane_ok[lane] = !cand_all_lane[lane].valid ||
                      (cand_all_cw[lane] == expect_cw[lane] &&
                       cand_all_lane[lane].mask == expect_mask[lane] &&
                       cand_stop_threshold[lane] == hdo_pkg::N_W'(expect_threshold[lane]) &&
                       cand_all_lane[lane].weight == expect_weight[lane] &&
                       cand_all_lane[lane].ecc == ecc_d2[lane]);
    end
  end

  lane_candidate :
  assert property (cand_all_valid |-> &lane_ok);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover_refused :
  cover property (cand_ctrl_pat_req && !ctrl_cand_pat_gnt);
  cover_halt :
  cover property (stop_cand_halt && cand_ctrl_pat_req && (stop_cand_halt_ctx == issue_ctx_q));
  cover_double :
  cover property (cand_all_valid && double_beat);
  cover_error_job :
  cover property (accept && reenc_cand_token.cause != CAUSE_NONE);
  cover_single_pattern :
  cover property (accept && reenc_cand_token.desc.job_word.budget_m1 == '0);
  cover_close_jobs :
  cover property (cand_ctrl_pat_req ##1 accept);
  cover_overlap :
  cover property (cand_all_valid && cand_ctrl_pat_req && (beat_ctx != issue_ctx_q));

endmodule

bind hdo_cand hdo_cand_chk #(
    .NMAX    (NMAX),
    .WINDOW  (WINDOW),
    .LANES   (LANES),
    .PATTERNS(PATTERNS)
) u_cand_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_flush     (ctrl_all_flush),
    .reenc_cand_valid   (reenc_cand_valid),
    .cand_reenc_ready   (cand_reenc_ready),
    .reenc_cand_token   (reenc_cand_token),
    .reenc_cand_window  (reenc_cand_window),
    .reenc_cand_base    (reenc_cand_base),
    .ctrl_cand_credit   (ctrl_cand_credit),
    .cand_ctrl_job_start(cand_ctrl_job_start),
    .cand_ctrl_pat_req  (cand_ctrl_pat_req),
    .cand_ctrl_pat_addr (cand_ctrl_pat_addr),
    .ctrl_cand_pat_gnt  (ctrl_cand_pat_gnt),
    .ctrl_cand_pat_valid(ctrl_cand_pat_valid),
    .ctrl_cand_pat_data (ctrl_cand_pat_data),
    .ctrl_cand_pat_ecc  (ctrl_cand_pat_ecc),
    .stop_cand_halt     (stop_cand_halt),
    .stop_cand_halt_ctx (stop_cand_halt_ctx),
    .cand_all_valid     (cand_all_valid),
    .cand_all_group     (cand_all_group),
    .cand_all_lane      (cand_all_lane),
    .cand_all_cw        (cand_all_cw),
    .cand_stop_threshold(cand_stop_threshold)
);
