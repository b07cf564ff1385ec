// =============================================================================
// hdo_grand_ingest_chk.sv : ORBGRAND input stream and histogram assertions
// =============================================================================

module hdo_grand_ingest_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic s_axis_tready,

    input logic         ctrl_ingest_admit_ok,
    input logic         ingest_ctrl_admit,
    input grand_token_t ingest_ctrl_admit_token,

    input logic [GRAND_CONTEXTS-1:0][NMAX-1:0]            ingest_all_hd,
    input logic [GRAND_CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    input logic                                        ingest_rank_hist_valid,
    input logic                                        ingest_rank_hist_first,
    input logic         [SYMS_PER_BEAT-1:0]            ingest_rank_hist_used,
    input logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] ingest_rank_hist_mag,
    input logic                                        ingest_rank_valid,
    input logic                                        rank_ingest_ready,
    input grand_token_t                                ingest_rank_token,

    // internal state
    input logic hold_valid,
    input logic frame_open,
    input logic out_load
);

  localparam int BEATS_MAX = frame_beats(NMAX);

  // ---------------------------------------------------------------------------
  // Job tracking
  // ---------------------------------------------------------------------------
  logic jobs_open;
  logic open_ctx;
  logic open_config_error;
  int   open_n;
  int   hist_beats;
  logic token_out;
  logic admitted_before;
  logic settled;

  assign token_out = ingest_rank_valid && rank_ingest_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_before <= 1'b0;
      settled         <= 1'b0;
    end else begin
      settled <= 1'b1;
      if (ingest_ctrl_admit) admitted_before <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_open  <= 1'b0;
      open_ctx   <= 1'b0;
      hist_beats <= 0;
    end else if (ctrl_all_flush) begin
      jobs_open <= 1'b0;
    end else if (ingest_ctrl_admit) begin
      jobs_open  <= 1'b1;
      open_ctx   <= ingest_ctrl_admit_token.ctx;
      hist_beats <= 0;
    end else begin
      if (token_out) jobs_open <= 1'b0;
      if (ingest_rank_hist_valid) hist_beats <= hist_beats + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      open_config_error <= (ingest_ctrl_admit_token.cause == CAUSE_CONFIG);
      open_n            <= int'(ingest_ctrl_admit_token.slot_param.n);
    end
  end

  // A bank may change only in its own admission cycle or while its job is open
  logic [GRAND_CONTEXTS-1:0] bank_owned;

  always_comb begin
    for (int ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin
      bank_owned[ctx] = (jobs_open && open_ctx == ctx[0]) ||
          (ingest_ctrl_admit && ingest_ctrl_admit_token.ctx == ctx[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream side
  // ---------------------------------------------------------------------------
  a_tready_in_reset :
  assert property (@(negedge clk) !rst_n |-> !s_axis_tready);

  a_tready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready));

  a_hold_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !s_axis_tready);

  a_frame_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) frame_open |-> s_axis_tready);

  a_free_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !hold_valid |-> s_axis_tready);

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  a_admit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit |-> ctrl_ingest_admit_ok && !ctrl_all_flush && hold_valid);

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |=> !ingest_ctrl_admit);

  a_admit_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_ctrl_admit && admitted_before |-> ingest_ctrl_admit_token.ctx != open_ctx);

  a_admit_known :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |-> !$isunknown(
      ingest_ctrl_admit_token
  ));

  a_admit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |->
      ingest_ctrl_admit_token.cause inside {CAUSE_NONE, CAUSE_CONFIG});

  a_one_job_inside :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit |-> !jobs_open);

  // ---------------------------------------------------------------------------
  // Histogram beats
  // ---------------------------------------------------------------------------
  a_hist_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_hist_valid |-> jobs_open && !open_config_error && hist_beats < BEATS_MAX);

  a_hist_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_hist_valid |-> ingest_rank_hist_first == (hist_beats == 0));

  a_hist_known :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_rank_hist_valid |-> !$isunknown(
      {ingest_rank_hist_first, ingest_rank_hist_used}
  ));

  for (genvar lane = 0; lane < SYMS_PER_BEAT; lane++) begin : g_lane
    a_hist_used :
    assert property (@(posedge clk) disable iff (!rst_n) ingest_rank_hist_valid |->
        ingest_rank_hist_used[lane] == (hist_beats * SYMS_PER_BEAT + lane < open_n));

    // The beat's symbols reached the bank a cycle earlier
    a_hist_matches_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_rank_hist_valid && ingest_rank_hist_used[lane] |->
        ingest_rank_hist_mag[lane] ==
        ingest_all_mag[open_ctx][(hist_beats*SYMS_PER_BEAT+lane)%NMAX]);
  end

  // Every histogram beat precedes the token, so ranking has counted the whole
  // frame when it takes the job
  a_hist_before_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid |-> !ingest_rank_hist_valid &&
      (open_config_error || hist_beats != 0));

  // ---------------------------------------------------------------------------
  // Token to ranking
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid && !rank_ingest_ready && !ctrl_all_flush |=>
      ingest_rank_valid && $stable(
      ingest_rank_token
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_rank_valid |-> !$isunknown(
      ingest_rank_token
  ));

  a_out_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_load |-> !ingest_rank_valid || rank_ingest_ready);

  a_token_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid |-> jobs_open && ingest_rank_token.ctx == open_ctx);

  a_token_once :
  assert property (@(posedge clk) disable iff (!rst_n) token_out |=> !ingest_rank_valid);

  a_sat_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_rank_valid |-> int'(ingest_rank_token.sat_count) <= open_n);

  a_no_flush_output :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=>
      !ingest_rank_valid && !ingest_rank_hist_valid);

  // ---------------------------------------------------------------------------
  // Symbol banks
  // ---------------------------------------------------------------------------
  for (genvar ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin : g_bank
    a_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        bank_owned[ctx]
    ) && !bank_owned[ctx] |-> $stable(
        ingest_all_hd[ctx]
    ) && $stable(
        ingest_all_mag[ctx]
    ));
  end

endmodule

bind hdo_grand_ingest hdo_grand_ingest_chk #(
    .NMAX(NMAX)
) u_grand_ingest_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_flush         (ctrl_all_flush),
    .s_axis_tready          (s_axis_tready),
    .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
    .ingest_ctrl_admit      (ingest_ctrl_admit),
    .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
    .ingest_all_hd          (ingest_all_hd),
    .ingest_all_mag         (ingest_all_mag),
    .ingest_rank_hist_valid (ingest_rank_hist_valid),
    .ingest_rank_hist_first (ingest_rank_hist_first),
    .ingest_rank_hist_used  (ingest_rank_hist_used),
    .ingest_rank_hist_mag   (ingest_rank_hist_mag),
    .ingest_rank_valid      (ingest_rank_valid),
    .rank_ingest_ready      (rank_ingest_ready),
    .ingest_rank_token      (ingest_rank_token),
    .hold_valid             (hold_valid),
    .frame_open             (frame_open),
    .out_load               (out_load)
);
