// =============================================================================
// hdo_cand.sv : pattern fetch and candidate codeword lanes
// =============================================================================

module hdo_cand #(
    parameter int NMAX     = hdo_pkg::NMAX,
    parameter int WINDOW   = hdo_pkg::WINDOW,
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,
    input logic ctrl_all_flush,

    // Token from re-encoding
    input  logic                                                          reenc_cand_valid,
    output logic                                                          cand_reenc_ready,
    input  hdo_pkg::token_t                                               reenc_cand_token,
    input  logic            [hdo_pkg::CONTEXTS-1:0][WINDOW-1:0][NMAX-1:0] reenc_cand_window,
    input  logic            [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_cand_base,

    // Job start and pattern reads
    input logic ctrl_cand_credit,
    output logic cand_ctrl_job_start,
    output logic cand_ctrl_pat_req,
    output logic [hdo_pkg::PAT_ADDR_W-1:0] cand_ctrl_pat_addr,
    input logic ctrl_cand_pat_gnt,
    input logic ctrl_cand_pat_valid,
    input logic [LANES-1:0][hdo_pkg::PAT_DATA_W-1:0] ctrl_cand_pat_data,
    input hdo_pkg::pat_ecc_t [LANES-1:0] ctrl_cand_pat_ecc,

    // Stop feedback
    input logic stop_cand_halt,
    input logic stop_cand_halt_ctx,

    // Candidate stream to metric and stop
    output logic                                      cand_all_valid,
    output hdo_pkg::group_t                           cand_all_group,
    output hdo_pkg::lane_info_t [LANES-1:0]           cand_all_lane,
    output logic                [LANES-1:0][NMAX-1:0] cand_all_cw,

    // First tail rank of each lane, to stop
    output logic [LANES-1:0][hdo_pkg::N_W-1:0] cand_stop_threshold
);

  import hdo_pkg::CONTEXTS;
  import hdo_pkg::K_W;
  import hdo_pkg::N_W;
  import hdo_pkg::D_W;
  import hdo_pkg::WCOUNT_W;
  import hdo_pkg::PAT_CNT_W;
  import hdo_pkg::PAT_ADDR_W;
  import hdo_pkg::PAT_RD_LATENCY;
  import hdo_pkg::CAUSE_NONE;
  import hdo_pkg::token_t;
  import hdo_pkg::pat_ecc_t;

  localparam int LANE_BITS = $clog2(LANES);
  localparam int GROUP_W = $clog2(PATTERNS) - LANE_BITS;
  localparam int LATENCY = PAT_RD_LATENCY;

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------
  token_t [CONTEXTS-1:0]             token_bank;
  logic   [CONTEXTS-1:0][WINDOW-1:0] window_mask;
  logic                              issue_q;
  logic                              started_q;
  logic                              accept;
  logic                              plain;

  // Credit is a flop in the controller and can only drop in the cycle after a
  // start, so no start is taken in that cycle.
  assign cand_reenc_ready    = ctrl_cand_credit && !issue_q && !started_q && !ctrl_all_flush;
  assign accept              = reenc_cand_valid && cand_reenc_ready;
  assign plain               = reenc_cand_token.cause == CAUSE_NONE;
  assign cand_ctrl_job_start = accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      token_bank[reenc_cand_token.ctx] <= reenc_cand_token;
      for (int bit_index = 0; bit_index < WINDOW; bit_index++) begin
        window_mask[reenc_cand_token.ctx][bit_index] <=
            reenc_cand_token.desc.slot_param.k > K_W'(unsigned'(bit_index));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pattern issue
  // ---------------------------------------------------------------------------
  logic                  issue_ctx_q;
  logic [   GROUP_W-1:0] group_q;
  logic [   GROUP_W-1:0] final_group_q;
  logic [ LANE_BITS-1:0] tail_q;
  logic [PAT_ADDR_W-1:0] address_q;
  logic                  grant;
  logic                  final_grant;
  logic                  halt_hit;
  logic                  self_halt;
  logic                  finish;
  logic [     LANES-1:0] issue_lanes;

  assign cand_ctrl_pat_req = issue_q;
  assign cand_ctrl_pat_addr = address_q;

  assign grant = issue_q && ctrl_cand_pat_gnt;
  assign final_grant = grant && (group_q == final_group_q);
  assign halt_hit = issue_q && ((stop_cand_halt && (stop_cand_halt_ctx == issue_ctx_q)) || self_halt);
  assign finish = final_grant || halt_hit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue_lanes[lane] = (group_q != final_group_q) || (LANE_BITS'(unsigned'(lane)) <= tail_q);
    end
  end

  // The request reaches the pattern RAM pins, so it takes the RAM reset like
  // the pin flops. The address is a data register with no reset.
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      issue_q <= 1'b0;
    end else if (ctrl_all_flush) begin
      issue_q <= 1'b0;
    end else if (accept) begin
      issue_q <= plain;
    end else if (finish) begin
      issue_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ctx_q <= 1'b0;
    end else if (accept && !ctrl_all_flush) begin
      issue_ctx_q <= reenc_cand_token.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      group_q       <= '0;
      final_group_q <= GROUP_W'(reenc_cand_token.desc.job_word.budget_m1 >> LANE_BITS);
      tail_q        <= LANE_BITS'(reenc_cand_token.desc.job_word.budget_m1);
      address_q     <= PAT_ADDR_W'(reenc_cand_token.desc.slot_param.base >> LANE_BITS);
    end else if (grant) begin
      group_q   <= group_q + 1'b1;
      address_q <= address_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  // A tag enters the delay line for every granted read and for every empty
  // closing beat, so tags leave in step with the returning data.
  typedef struct packed {
    logic               last;
    logic               ctx;
    logic [GROUP_W-1:0] group;
    logic [LANES-1:0]   lanes;
  } read_tag_t;

  logic      [LATENCY-1:0] tag_valid_q;
  read_tag_t [LATENCY-1:0] tag_q;
  logic                    tag_push;
  read_tag_t               tag_in;

  assign tag_push = grant || halt_hit || (accept && !plain);

  always_comb begin
    tag_in.last  = finish || (accept && !plain);
    tag_in.ctx   = issue_q ? issue_ctx_q : reenc_cand_token.ctx;
    tag_in.group = issue_q ? group_q : '0;
    tag_in.lanes = grant ? issue_lanes : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else if (ctrl_all_flush) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[LATENCY-2:0], tag_push};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= tag_in;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: pattern capture
  // ---------------------------------------------------------------------------
  read_tag_t                           tag_out;
  logic                                valid_s1;
  logic                                last_s1;
  logic                                ctx_s1;
  logic      [GROUP_W-1:0]             group_s1;
  logic      [  LANES-1:0]             lanes_s1;
  logic      [  LANES-1:0][WINDOW-1:0] mask_s1;
  pat_ecc_t  [  LANES-1:0]             ecc_s1;
  logic                                double_s1;
  logic                                double_seen;

  assign tag_out = tag_q[LATENCY-1];

  always_comb begin
    double_seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      double_seen = double_seen || (tag_out.lanes[lane] && ctrl_cand_pat_valid &&
                                     ctrl_cand_pat_ecc[lane].double);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      double_s1 <= 1'b0;
    end else if (ctrl_all_flush) begin
      valid_s1  <= 1'b0;
      double_s1 <= 1'b0;
    end else begin
      valid_s1  <= tag_valid_q[LATENCY-1];
      double_s1 <= tag_valid_q[LATENCY-1] && double_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_q[LATENCY-1]) begin
      last_s1  <= tag_out.last;
      ctx_s1   <= tag_out.ctx;
      group_s1 <= tag_out.group;
      lanes_s1 <= tag_out.lanes & {LANES{ctrl_cand_pat_valid}};
      for (int lane = 0; lane < LANES; lane++) begin
        if (tag_out.lanes[lane] && ctrl_cand_pat_valid) begin
          mask_s1[lane] <= ctrl_cand_pat_data[lane][WINDOW-1:0] & window_mask[tag_out.ctx];
          ecc_s1[lane]  <= ctrl_cand_pat_ecc[lane];
        end else begin
          mask_s1[lane] <= '0;
          ecc_s1[lane]  <= '0;
        end
      end
    end
  end

  // An uncorrectable pattern ends the search, so issue stops once one shows up
  assign self_halt = double_s1 && (ctx_s1 == issue_ctx_q);

  // ---------------------------------------------------------------------------
  // Stage 2: candidate lanes
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][    NMAX-1:0] codeword;
  logic [LANES-1:0][WCOUNT_W-1:0] weight;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hdo_cand_codeword #(
        .NMAX  (NMAX),
        .WINDOW(WINDOW)
    ) u_codeword (
        .in_base     (reenc_cand_base[ctx_s1]),
        .in_rows     (reenc_cand_window[ctx_s1]),
        .in_mask     (mask_s1[lane]),
        .out_codeword(codeword[lane])
    );
  end

  // Balanced tree, so the count stays log-depth
  function automatic logic [WCOUNT_W-1:0] popcount(input logic [WINDOW-1:0] mask);
    logic [WINDOW-1:0][WCOUNT_W-1:0] sums;
    for (int row = 0; row < WINDOW; row++) begin
      sums[row] = WCOUNT_W'(mask[row]);
    end
    for (int span = 1; span < WINDOW; span = span * 2) begin
      for (int row = 0; row + span < WINDOW; row = row + 2 * span) begin
        sums[row] = sums[row] + sums[row+span];
      end
    end
    return sums[0];
  endfunction

  // The tail T of the stop rules is ranks n - t and up, with t = max(d - w, 0)
  token_t                      beat_token;
  logic   [  D_W-1:0]          n_minus_d;
  logic   [LANES-1:0][N_W-1:0] threshold;

  assign beat_token = token_bank[ctx_s1];
  assign n_minus_d  = beat_token.desc.slot_param.n - beat_token.desc.slot_param.d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      weight[lane]    = popcount(mask_s1[lane]);
      threshold[lane] = beat_token.desc.slot_param.n;
      if (beat_token.desc.slot_param.d > D_W'(weight[lane])) begin
        threshold[lane] = n_minus_d + N_W'(weight[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_all_valid <= 1'b0;
      cand_all_group <= '0;
      cand_all_lane  <= '0;
    end else if (ctrl_all_flush) begin
      cand_all_valid <= 1'b0;
    end else begin
      cand_all_valid <= valid_s1;
      if (valid_s1) begin
        cand_all_group.token <= beat_token;
        cand_all_group.last  <= last_s1;
        cand_all_group.index <= PAT_CNT_W'({group_s1, LANE_BITS'(0)});
        for (int lane = 0; lane < LANES; lane++) begin
          cand_all_lane[lane].valid  <= lanes_s1[lane];
          cand_all_lane[lane].mask   <= mask_s1[lane];
          cand_all_lane[lane].weight <= weight[lane];
          cand_all_lane[lane].ecc    <= ecc_s1[lane];
        end
      end
    end
  end

  // Lanes without a pattern carry a zero codeword, to keep bank contents of an
  // unused context out of the metric and tail trees.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cand_all_cw[lane]         <= lanes_s1[lane] ? codeword[lane] : '0;
        cand_stop_threshold[lane] <= threshold[lane];
      end
    end
  end

endmodule
