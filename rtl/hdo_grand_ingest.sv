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
    input  logic                              ctrl_ingest_admit_ok,
    input  grand_slot_cfg_t [GRAND_SLOTS-1:0] ctrl_ingest_slot_cfg,
    input  logic            [     NPOS_W-1:0] ctrl_ingest_sat_limit,
    output logic                              ingest_ctrl_admit,
    output grand_token_t                      ingest_ctrl_admit_token,
    output logic                              ingest_ctrl_discard,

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

  localparam int BEATS_MAX = frame_beats(NMAX);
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

  logic                             valid_s1;
  logic                             valid_s2;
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
  assign token_pending = frame_open || valid_s1 || valid_s2 || out_valid;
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
  logic                          valid_s0;
  logic                          write_s0;
  logic                          first_s0;
  logic                          end_s0;
  logic         [BEAT_IDX_W-1:0] beat_s0;
  logic         [    BEAT_W-1:0] data_s0;
  grand_token_t                  token_s0;

  // Outside a frame every beat without start of frame is discarded. That
  // also covers the tail of a failed frame through its TLAST.
  always_comb begin
    frame_open_next = frame_open;
    beat_index_next = beat_index;
    hold_load       = 1'b0;
    discard_beat    = 1'b0;
    valid_s0        = 1'b0;
    write_s0        = 1'b0;
    first_s0        = 1'b0;
    end_s0          = 1'b0;
    beat_s0         = beat_index;
    data_s0         = s_axis_tdata;
    token_s0        = frame_token;

    // first beat leaves the holding register
    if (admit) begin
      valid_s0 = 1'b1;
      first_s0 = 1'b1;
      beat_s0  = '0;
      data_s0  = hold_data;
      token_s0 = admit_token;
      if (config_error) begin
        end_s0 = 1'b1;
      end else begin
        write_s0 = 1'b1;
        if (hold_last || admit_last_beat == '0) begin
          end_s0 = 1'b1;
          if (hold_last != (admit_last_beat == '0)) token_s0.cause = CAUSE_LENGTH;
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
          valid_s0        = 1'b1;
          end_s0          = 1'b1;
          token_s0.cause  = CAUSE_LENGTH;
          frame_open_next = 1'b0;
        end
      end else if (frame_open) begin
        valid_s0 = 1'b1;
        write_s0 = 1'b1;
        if (s_axis_tlast || beat_index == last_beat) begin
          end_s0          = 1'b1;
          frame_open_next = 1'b0;
          if (!s_axis_tlast || beat_index != last_beat) token_s0.cause = CAUSE_LENGTH;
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
      valid_s0        = 1'b0;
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
      hold_last  <= 1'b0;
      last_beat  <= '0;
    end else begin
      frame_open <= frame_open_next;
      beat_index <= beat_index_next;
      hold_valid <= hold_valid_next;
      tready_q   <= !hold_valid_next;
      discard_q  <= discard_beat;
      if (admit) ctx_q <= !ctx_q;
      if (hold_load) hold_last <= s_axis_tlast;
      if (admit) last_beat <= admit_last_beat;
    end
  end

  // The held beat and the frame's token are read only while hold_valid or
  // frame_open is set, and are loaded with it
  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_data <= s_axis_tdata;
      hold_word <= beat_user.job_word;
    end
    if (admit) frame_token <= admit_token;
  end

  assign ingest_ctrl_discard = discard_q;

  // ---------------------------------------------------------------------------
  // Stage 1: sign and magnitude split, bank write
  // ---------------------------------------------------------------------------
  logic                                        write_s1;
  logic                                        first_s1;
  logic                                        end_s1;
  logic         [   BEAT_IDX_W-1:0]            beat_s1;
  logic         [       BEAT_W-1:0]            data_s1;
  grand_token_t                                token_s1;

  logic         [SYMS_PER_BEAT-1:0]            lane_hd;
  logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] lane_mag;
  logic         [SYMS_PER_BEAT-1:0]            lane_sat;
  logic         [SYMS_PER_BEAT-1:0]            lane_used_s0;
  logic         [SYMS_PER_BEAT-1:0]            lane_used_s1;
  logic         [   LANE_CNT_W-1:0]            beat_sat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      write_s1     <= 1'b0;
      first_s1     <= 1'b0;
      end_s1       <= 1'b0;
      lane_used_s1 <= '0;
    end else begin
      valid_s1 <= valid_s0;
      if (valid_s0) begin
        write_s1     <= write_s0;
        first_s1     <= first_s0;
        end_s1       <= end_s0;
        lane_used_s1 <= lane_used_s0;
      end
    end
  end

  // Lanes inside the frame are decoded a stage early to keep the compare off
  // the saturation count
  always_comb begin
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_used_s0[lane] = (int'(beat_s0) * SYMS_PER_BEAT + lane) < int'(token_s0.slot_param.n);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      beat_s1  <= beat_s0;
      data_s1  <= data_s0;
      token_s1 <= token_s0;
    end
  end

  logic [SYMS_PER_BEAT-1:0][SOFT_W:0] lane_soft;
  logic [SYMS_PER_BEAT-1:0][SOFT_W:0] lane_abs;

  always_comb begin
    beat_sat_count = '0;
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_soft[lane] = {data_s1[lane*LANE_W+SOFT_W-1], data_s1[lane*LANE_W+:SOFT_W]};
      lane_abs[lane]  = lane_soft[lane][SOFT_W] ? -lane_soft[lane] : lane_soft[lane];
      lane_hd[lane]   = lane_soft[lane][SOFT_W];
      lane_sat[lane]  = (lane_abs[lane] >= (SOFT_W + 1)'(MAG_MAX));
      lane_mag[lane]  = lane_sat[lane] ? MAG_W'(MAG_MAX) : lane_abs[lane][MAG_W-1:0];
      if (lane_used_s1[lane]) beat_sat_count = beat_sat_count + LANE_CNT_W'(lane_sat[lane]);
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
        if (valid_s1 && write_s1 && token_s1.ctx == ctx[0] &&
            int'(beat_s1) == pos / SYMS_PER_BEAT && lane_used_s1[pos%SYMS_PER_BEAT]) begin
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
  logic                                        first_s2;
  logic                                        end_s2;
  logic                                        hist_s2;
  grand_token_t                                token_s2;
  logic         [   LANE_CNT_W-1:0]            sat_count_s2;
  logic         [SYMS_PER_BEAT-1:0]            lane_used_s2;
  logic         [SYMS_PER_BEAT-1:0][MAG_W-1:0] lane_mag_s2;
  logic         [       NPOS_W-1:0]            sat_acc;
  logic         [       NPOS_W-1:0]            sat_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      hist_s2      <= 1'b0;
      first_s2     <= 1'b0;
      end_s2       <= 1'b0;
      sat_count_s2 <= '0;
      lane_used_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1 && !ctrl_all_flush;
      hist_s2  <= valid_s1 && write_s1 && !ctrl_all_flush;
      if (valid_s1) begin
        first_s2     <= first_s1;
        end_s2       <= end_s1;
        sat_count_s2 <= write_s1 ? beat_sat_count : '0;
        lane_used_s2 <= write_s1 ? lane_used_s1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      token_s2    <= token_s1;
      lane_mag_s2 <= lane_mag;
    end
  end

  assign sat_total = (first_s2 ? '0 : sat_acc) + NPOS_W'(sat_count_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_acc <= '0;
    end else if (valid_s2) begin
      sat_acc <= sat_total;
    end
  end

  assign ingest_rank_hist_valid = hist_s2;
  assign ingest_rank_hist_first = first_s2;
  assign ingest_rank_hist_used  = lane_used_s2;
  assign ingest_rank_hist_mag   = lane_mag_s2;

  // ---------------------------------------------------------------------------
  // Token output register
  // ---------------------------------------------------------------------------
  logic         out_load;
  grand_token_t out_token;

  assign out_load = valid_s2 && end_s2 && !ctrl_all_flush;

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
      out_token           <= token_s2;
      out_token.sat_count <= sat_total;
    end
  end

  assign ingest_rank_valid = out_valid;
  assign ingest_rank_token = out_token;

endmodule
