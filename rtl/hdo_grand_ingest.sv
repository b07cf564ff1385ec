// =============================================================================
// hdo_grand_ingest.sv : ORBGRAND soft-value input and symbol banks
// =============================================================================

module hdo_grand_ingest
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Soft-value stream
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [       BEAT_W-1:0] s_axis_tdata,
    input  logic                     s_axis_tlast,
    input  logic [GRAND_TUSER_W-1:0] s_axis_tuser,

    // Admission
    input  logic                         ctrl_ingest_admit_ok,
    input  grand_slot_cfg_t [       1:0] ctrl_ingest_slot_cfg,
    input  logic            [NPOS_W-1:0] ctrl_ingest_sat_limit,
    output logic                         ingest_ctrl_admit,
    output grand_token_t                 ingest_ctrl_admit_token,
    output logic                         ingest_ctrl_discard,

    // Symbol banks
    output logic [GRAND_CONTEXTS-1:0][NMAX-1:0]            ingest_all_hd,
    output logic [GRAND_CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag,

    // Histogram beats and token to ranking
    output logic                                        ingest_rank_hist_valid,
    output logic                                        ingest_rank_hist_first,
    output logic         [SYMS_PER_BEAT-1:0]            ingest_rank_hist_used,
    output logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] ingest_rank_hist_mag,
    output logic                                        ingest_rank_valid,
    input  logic                                        rank_ingest_ready,
    output grand_token_t                                ingest_rank_token
);

  localparam int BEATS_MAX = (NMAX + SYMS_PER_BEAT - 1) / SYMS_PER_BEAT;
  localparam int BEAT_IDX_W = (BEATS_MAX > 1) ? $clog2(BEATS_MAX) : 1;
  localparam int LANE_IDX_W = $clog2(SYMS_PER_BEAT);
  localparam int LANE_CNT_W = $clog2(SYMS_PER_BEAT + 1);

  // ---------------------------------------------------------------------------
  // Stream acceptance
  // ---------------------------------------------------------------------------
  logic                             tready_q;
  logic                             beat_accept;
  grand_tuser_t                     beat_user;

  logic                             frame_open;
  logic                             frame_open_next;
  logic            [BEAT_IDX_W-1:0] beat_index;
  logic            [BEAT_IDX_W-1:0] beat_index_next;
  logic            [BEAT_IDX_W-1:0] last_beat;
  grand_token_t                     frame_token;

  logic                             hold_valid;
  logic                             hold_valid_next;
  logic                             hold_load;
  logic            [    BEAT_W-1:0] hold_data;
  logic                             hold_last;
  grand_job_word_t                  hold_word;

  logic                             discard_beat;
  logic                             discard_q;

  logic                             s1_valid;
  logic                             s2_valid;
  logic                             out_valid;

  assign s_axis_tready = tready_q;
  assign beat_accept   = s_axis_tvalid && tready_q;
  assign beat_user     = grand_tuser_t'(s_axis_tuser);

  // ---------------------------------------------------------------------------
  // Admission and configuration check
  // ---------------------------------------------------------------------------
  logic                             admit;
  logic                             token_pending;
  logic                             ctx_q;
  grand_slot_cfg_t                  admit_cfg;
  logic                             config_error;
  logic                             geometry_ok;
  grand_token_t                     admit_token;
  logic            [BEAT_IDX_W-1:0] admit_last_beat;
  logic            [    NPOS_W-1:0] admit_n_minus_one;

  // A new job is held back while the previous token is still inside this
  // unit, so the single output register can never be overwritten.
  assign token_pending = frame_open || s1_valid || s2_valid || out_valid;
  assign admit = hold_valid && ctrl_ingest_admit_ok && !ctrl_all_flush && !token_pending;

  assign admit_cfg = ctrl_ingest_slot_cfg[hold_word.slot];

  assign geometry_ok = (int'(admit_cfg.param.n) >= GRAND_NMIN) &&
      (int'(admit_cfg.param.n) <= NMAX) &&
      (admit_cfg.param.r != '0) &&
      (int'(admit_cfg.param.r) <= GRAND_RMAX) &&
      (NPOS_W'(admit_cfg.param.r) < admit_cfg.param.n);

  assign config_error = !admit_cfg.enable || !geometry_ok;

  always_comb begin
    admit_token            = '0;
    admit_token.ctx        = ctx_q;
    admit_token.job_word   = hold_word;
    admit_token.slot_param = admit_cfg.param;
    admit_token.sat_limit  = ctrl_ingest_sat_limit;
    admit_token.cause      = config_error ? CAUSE_CONFIG : CAUSE_NONE;
  end

  assign admit_n_minus_one       = admit_cfg.param.n - 1'b1;
  assign admit_last_beat         = BEAT_IDX_W'(admit_n_minus_one >> LANE_IDX_W);

  assign ingest_ctrl_admit       = admit;
  assign ingest_ctrl_admit_token = admit_token;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic                          s1_load;
  logic                          s1_load_write;
  logic                          s1_load_first;
  logic                          s1_load_end;
  logic         [BEAT_IDX_W-1:0] s1_load_beat;
  logic         [    BEAT_W-1:0] s1_load_data;
  grand_token_t                  s1_load_token;

  // Outside a frame every beat without start of frame is discarded. That
  // also covers the tail of a failed frame through its TLAST.
  always_comb begin
    frame_open_next = frame_open;
    beat_index_next = beat_index;
    hold_load       = 1'b0;
    discard_beat    = 1'b0;
    s1_load         = 1'b0;
    s1_load_write   = 1'b0;
    s1_load_first   = 1'b0;
    s1_load_end     = 1'b0;
    s1_load_beat    = beat_index;
    s1_load_data    = s_axis_tdata;
    s1_load_token   = frame_token;

    // first beat leaves the holding register
    if (admit) begin
      s1_load       = 1'b1;
      s1_load_first = 1'b1;
      s1_load_beat  = '0;
      s1_load_data  = hold_data;
      s1_load_token = admit_token;
      if (config_error) begin
        s1_load_end = 1'b1;
      end else begin
        s1_load_write = 1'b1;
        if (hold_last || admit_last_beat == '0) begin
          s1_load_end = 1'b1;
          if (hold_last != (admit_last_beat == '0)) s1_load_token.cause = CAUSE_LENGTH;
        end else begin
          frame_open_next = 1'b1;
          beat_index_next = BEAT_IDX_W'(1);
        end
      end
    end

    // beats from the stream
    if (beat_accept) begin
      if (beat_user.sof) begin
        hold_load = 1'b1;
        if (frame_open) begin
          s1_load             = 1'b1;
          s1_load_end         = 1'b1;
          s1_load_token.cause = CAUSE_LENGTH;
          frame_open_next     = 1'b0;
        end
      end else if (frame_open) begin
        s1_load       = 1'b1;
        s1_load_write = 1'b1;
        if (s_axis_tlast || beat_index == last_beat) begin
          s1_load_end     = 1'b1;
          frame_open_next = 1'b0;
          if (!s_axis_tlast || beat_index != last_beat) s1_load_token.cause = CAUSE_LENGTH;
        end else begin
          beat_index_next = beat_index + 1'b1;
        end
      end else begin
        discard_beat = 1'b1;
      end
    end

    // Abort drops the job. The rest of a partly received frame is discarded
    // through its TLAST, and a first beat held for admission is kept.
    if (ctrl_all_flush) begin
      s1_load         = 1'b0;
      frame_open_next = 1'b0;
    end
  end

  assign hold_valid_next = hold_valid ? !admit : hold_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      beat_index <= '0;
      hold_valid <= 1'b0;
      tready_q   <= 1'b0;
      discard_q  <= 1'b0;
      ctx_q      <= 1'b0;
    end else begin
      frame_open <= frame_open_next;
      beat_index <= beat_index_next;
      hold_valid <= hold_valid_next;
      tready_q   <= !hold_valid_next;
      discard_q  <= discard_beat;
      if (admit) ctx_q <= !ctx_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_data <= s_axis_tdata;
      hold_last <= s_axis_tlast;
      hold_word <= beat_user.job_word;
    end
    if (admit) begin
      frame_token <= admit_token;
      last_beat   <= admit_last_beat;
    end
  end

  assign ingest_ctrl_discard = discard_q;

  // ---------------------------------------------------------------------------
  // Stage 1: sign and magnitude split, bank write
  // ---------------------------------------------------------------------------
  logic                                        s1_write;
  logic                                        s1_first;
  logic                                        s1_end;
  logic         [   BEAT_IDX_W-1:0]            s1_beat;
  logic         [       BEAT_W-1:0]            s1_data;
  grand_token_t                                s1_token;

  logic         [SYMS_PER_BEAT-1:0]            lane_hd;
  logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] lane_mag;
  logic         [SYMS_PER_BEAT-1:0]            lane_sat;
  logic         [SYMS_PER_BEAT-1:0]            lane_used;
  logic         [   LANE_CNT_W-1:0]            beat_sat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_write <= 1'b0;
      s1_first <= 1'b0;
      s1_end   <= 1'b0;
    end else begin
      s1_valid <= s1_load;
      if (s1_load) begin
        s1_write <= s1_load_write;
        s1_first <= s1_load_first;
        s1_end   <= s1_load_end;
      end
    end
  end

  // Lanes inside the frame are decoded a stage early to keep the compare off
  // the saturation count
  logic [SYMS_PER_BEAT-1:0] load_used;

  always_comb begin
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      load_used[lane] = (int'(s1_load_beat) * SYMS_PER_BEAT + lane) <
                        int'(s1_load_token.slot_param.n);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_beat   <= s1_load_beat;
      s1_data   <= s1_load_data;
      s1_token  <= s1_load_token;
      lane_used <= load_used;
    end
  end

  logic [SYMS_PER_BEAT-1:0][SOFT_W:0] lane_soft;
  logic [SYMS_PER_BEAT-1:0][SOFT_W:0] lane_abs;

  always_comb begin
    beat_sat_count = '0;
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_soft[lane] = {s1_data[lane*LANE_W+SOFT_W-1], s1_data[lane*LANE_W+:SOFT_W]};
      lane_abs[lane]  = lane_soft[lane][SOFT_W] ? -lane_soft[lane] : lane_soft[lane];
      lane_hd[lane]   = lane_soft[lane][SOFT_W];
      lane_sat[lane]  = (lane_abs[lane] >= (SOFT_W + 1)'(MAG_MAX));
      lane_mag[lane]  = lane_sat[lane] ? MAG_W'(MAG_MAX) : lane_abs[lane][MAG_W-1:0];
      if (lane_used[lane]) beat_sat_count = beat_sat_count + LANE_CNT_W'(lane_sat[lane]);
    end
  end

  // Symbol banks. A new job clears its whole context, so positions at and
  // above n, and positions a short frame never sent, read as zero.
  logic [GRAND_CONTEXTS-1:0] bank_clear;

  always_comb begin
    for (int ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin
      bank_clear[ctx] = admit && (ctx_q == ctx[0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin
      for (int pos = 0; pos < NMAX; pos++) begin
        if (s1_valid && s1_write && s1_token.ctx == ctx[0] &&
            int'(s1_beat) == pos / SYMS_PER_BEAT && lane_used[pos%SYMS_PER_BEAT]) begin
          ingest_all_hd[ctx][pos]  <= lane_hd[pos%SYMS_PER_BEAT];
          ingest_all_mag[ctx][pos] <= lane_mag[pos%SYMS_PER_BEAT];
        end else if (bank_clear[ctx]) begin
          ingest_all_hd[ctx][pos]  <= 1'b0;
          ingest_all_mag[ctx][pos] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: saturation count and histogram beat
  // ---------------------------------------------------------------------------
  logic                                        s2_first;
  logic                                        s2_end;
  logic                                        s2_hist;
  grand_token_t                                s2_token;
  logic         [   LANE_CNT_W-1:0]            s2_sat_count;
  logic         [SYMS_PER_BEAT-1:0]            s2_used;
  logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] s2_lane_mag;
  logic         [       NPOS_W-1:0]            sat_acc;
  logic         [       NPOS_W-1:0]            sat_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_hist  <= 1'b0;
      s2_first <= 1'b0;
      s2_end   <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !ctrl_all_flush;
      s2_hist  <= s1_valid && s1_write && !ctrl_all_flush;
      if (s1_valid) begin
        s2_first <= s1_first;
        s2_end   <= s1_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_token     <= s1_token;
      s2_sat_count <= s1_write ? beat_sat_count : '0;
      s2_used      <= s1_write ? lane_used : '0;
      s2_lane_mag  <= lane_mag;
    end
  end

  assign sat_total = (s2_first ? '0 : sat_acc) + NPOS_W'(s2_sat_count);

  always_ff @(posedge clk) begin
    if (s2_valid) sat_acc <= sat_total;
  end

  assign ingest_rank_hist_valid = s2_hist;
  assign ingest_rank_hist_first = s2_first;
  assign ingest_rank_hist_used  = s2_used;
  assign ingest_rank_hist_mag   = s2_lane_mag;

  // ---------------------------------------------------------------------------
  // Token output register
  // ---------------------------------------------------------------------------
  logic         out_load;
  grand_token_t out_token;

  assign out_load = s2_valid && s2_end && !ctrl_all_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ctrl_all_flush) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (rank_ingest_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_token           <= s2_token;
      out_token.sat_count <= sat_total;
    end
  end

  assign ingest_rank_valid = out_valid;
  assign ingest_rank_token = out_token;

endmodule
