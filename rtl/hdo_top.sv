// =============================================================================
// hdo_top.sv : ordered-statistics soft-decision decoder top level
// =============================================================================

module hdo_top
  import hdo_pkg::*;
#(
    parameter int NMAX     = hdo_pkg::NMAX,
    parameter int KMAX     = hdo_pkg::KMAX,
    parameter int WINDOW   = hdo_pkg::WINDOW,
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
) (
    input logic clk,
    input logic rst_n,

    // Soft-value stream
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [ BEAT_W-1:0] s_axis_tdata,
    input  logic               s_axis_tlast,
    input  logic [TUSER_W-1:0] s_axis_tuser,

    // Result stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // Register interface
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  localparam int POS_W = $clog2(NMAX);
  localparam int ROW_W = $clog2(KMAX);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n_sync;
  logic rst_n_ram;

  hdo_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .rst_n_ram (rst_n_ram)
  );

  // ---------------------------------------------------------------------------
  // Inter-unit nets
  // ---------------------------------------------------------------------------
  logic                                                   ctrl_all_flush;

  // admission and configuration
  logic                                                   ctrl_ingest_admit_ok;
  slot_cfg_t  [           1:0]                            ctrl_ingest_slot_cfg;
  logic       [MAG_BITS_W-1:0]                            ctrl_ingest_mag_bits;
  logic       [     SAT_W-1:0]                            ctrl_ingest_sat_limit;
  logic                                                   ingest_ctrl_admit;
  token_t                                                 ingest_ctrl_admit_token;
  logic                                                   ingest_ctrl_discard;

  // symbol banks
  logic       [  CONTEXTS-1:0][      NMAX-1:0]            ingest_all_hd;
  logic       [  CONTEXTS-1:0][      NMAX-1:0][MAG_W-1:0] ingest_all_mag;

  // ingest to rank
  logic                                                   ingest_rank_valid;
  logic                                                   rank_ingest_ready;
  token_t                                                 ingest_rank_token;

  // permutation banks
  logic       [  CONTEXTS-1:0][      NMAX-1:0][POS_W-1:0] rank_all_perm;
  logic       [  CONTEXTS-1:0][      NMAX-1:0][POS_W-1:0] rank_all_rank_of;

  // rank to reduction
  logic                                                   rank_gje_valid;
  logic                                                   gje_rank_ready;
  token_t                                                 rank_gje_token;

  // working-array load
  logic                                                   ctrl_gje_load_start;
  logic                                                   ctrl_gje_load_valid;
  logic       [     ROW_W-1:0]                            ctrl_gje_load_row;
  logic       [      NMAX-1:0]                            ctrl_gje_load_data;
  logic                                                   ctrl_gje_load_done;
  cause_e                                                 ctrl_gje_load_cause;

  // reduction to re-encoding
  logic                                                   gje_reenc_valid;
  logic                                                   reenc_gje_ready;
  token_t                                                 gje_reenc_token;
  logic       [      KMAX-1:0][      NMAX-1:0]            gje_reenc_array;
  logic       [      KMAX-1:0][     ROW_W-1:0]            gje_reenc_pivot_row;
  logic       [      KMAX-1:0][     POS_W-1:0]            gje_reenc_pivot_col;

  // window banks
  logic       [  CONTEXTS-1:0][    WINDOW-1:0][ NMAX-1:0] reenc_cand_window;
  logic       [  CONTEXTS-1:0][      NMAX-1:0]            reenc_cand_base;
  logic       [  CONTEXTS-1:0][      NMAX-1:0]            reenc_stop_mrb;

  // re-encoding to candidates
  logic                                                   reenc_cand_valid;
  logic                                                   cand_reenc_ready;
  token_t                                                 reenc_cand_token;

  // pattern reads and result credit
  logic                                                   cand_ctrl_pat_req;
  logic       [PAT_ADDR_W-1:0]                            cand_ctrl_pat_addr;
  logic                                                   ctrl_cand_pat_gnt;
  logic                                                   ctrl_cand_pat_valid;
  logic       [     LANES-1:0][PAT_DATA_W-1:0]            ctrl_cand_pat_data;
  pat_ecc_t   [     LANES-1:0]                            ctrl_cand_pat_ecc;
  logic                                                   ctrl_cand_credit;
  logic                                                   cand_ctrl_job_start;

  // candidates to metric and stop
  logic                                                   cand_all_valid;
  group_t                                                 cand_all_group;
  lane_info_t [     LANES-1:0]                            cand_all_lane;
  logic       [     LANES-1:0][      NMAX-1:0]            cand_all_cw;
  logic       [     LANES-1:0][       N_W-1:0]            cand_stop_threshold;

  // metric to stop
  logic                                                   metric_stop_valid;
  group_t                                                 metric_stop_group;
  lane_info_t [     LANES-1:0]                            metric_stop_lane;
  compare_t   [     LANES-1:0]                            metric_stop_compare;
  best_t                                                  metric_stop_final;

  // stop feedback and results
  logic                                                   stop_cand_halt;
  logic                                                   stop_cand_halt_ctx;
  logic                                                   stop_ctrl_result_valid;
  result_t                                                stop_ctrl_result;
  logic       [      NMAX-1:0]                            stop_ctrl_result_cw;
  ecc_event_t [     LANES-1:0]                            stop_ctrl_ecc;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  hdo_ingest #(
      .NMAX    (NMAX),
      .KMAX    (KMAX),
      .PATTERNS(PATTERNS)
  ) u_ingest (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .ctrl_all_flush         (ctrl_all_flush),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tlast           (s_axis_tlast),
      .s_axis_tuser           (s_axis_tuser),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ctrl_ingest_slot_cfg   (ctrl_ingest_slot_cfg),
      .ctrl_ingest_mag_bits   (ctrl_ingest_mag_bits),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .ingest_all_hd          (ingest_all_hd),
      .ingest_all_mag         (ingest_all_mag),
      .ingest_rank_valid      (ingest_rank_valid),
      .rank_ingest_ready      (rank_ingest_ready),
      .ingest_rank_token      (ingest_rank_token)
  );

  hdo_rank #(
      .NMAX(NMAX)
  ) u_rank (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ctrl_all_flush   (ctrl_all_flush),
      .ingest_rank_valid(ingest_rank_valid),
      .rank_ingest_ready(rank_ingest_ready),
      .ingest_rank_token(ingest_rank_token),
      .ingest_all_mag   (ingest_all_mag),
      .rank_all_perm    (rank_all_perm),
      .rank_all_rank_of (rank_all_rank_of),
      .rank_gje_valid   (rank_gje_valid),
      .gje_rank_ready   (gje_rank_ready),
      .rank_gje_token   (rank_gje_token)
  );

  hdo_gje #(
      .NMAX(NMAX),
      .KMAX(KMAX)
  ) u_gje (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ctrl_all_flush     (ctrl_all_flush),
      .ctrl_gje_load_start(ctrl_gje_load_start),
      .ctrl_gje_load_valid(ctrl_gje_load_valid),
      .ctrl_gje_load_row  (ctrl_gje_load_row),
      .ctrl_gje_load_data (ctrl_gje_load_data),
      .ctrl_gje_load_done (ctrl_gje_load_done),
      .ctrl_gje_load_cause(ctrl_gje_load_cause),
      .rank_gje_valid     (rank_gje_valid),
      .gje_rank_ready     (gje_rank_ready),
      .rank_gje_token     (rank_gje_token),
      .rank_all_perm      (rank_all_perm),
      .gje_reenc_valid    (gje_reenc_valid),
      .reenc_gje_ready    (reenc_gje_ready),
      .gje_reenc_token    (gje_reenc_token),
      .gje_reenc_array    (gje_reenc_array),
      .gje_reenc_pivot_row(gje_reenc_pivot_row),
      .gje_reenc_pivot_col(gje_reenc_pivot_col)
  );

  hdo_reenc #(
      .NMAX  (NMAX),
      .KMAX  (KMAX),
      .WINDOW(WINDOW)
  ) u_reenc (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ctrl_all_flush     (ctrl_all_flush),
      .gje_reenc_valid    (gje_reenc_valid),
      .reenc_gje_ready    (reenc_gje_ready),
      .gje_reenc_token    (gje_reenc_token),
      .gje_reenc_array    (gje_reenc_array),
      .gje_reenc_pivot_row(gje_reenc_pivot_row),
      .gje_reenc_pivot_col(gje_reenc_pivot_col),
      .ingest_all_hd      (ingest_all_hd),
      .reenc_cand_window  (reenc_cand_window),
      .reenc_cand_base    (reenc_cand_base),
      .reenc_stop_mrb     (reenc_stop_mrb),
      .reenc_cand_valid   (reenc_cand_valid),
      .cand_reenc_ready   (cand_reenc_ready),
      .reenc_cand_token   (reenc_cand_token)
  );

  // ---------------------------------------------------------------------------
  // Reprocessing
  // ---------------------------------------------------------------------------
  hdo_cand #(
      .NMAX    (NMAX),
      .WINDOW  (WINDOW),
      .LANES   (LANES),
      .PATTERNS(PATTERNS)
  ) u_cand (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .rst_n_ram          (rst_n_ram),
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

  hdo_metric #(
      .NMAX (NMAX),
      .LANES(LANES)
  ) u_metric (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ctrl_all_flush     (ctrl_all_flush),
      .cand_all_valid     (cand_all_valid),
      .cand_all_group     (cand_all_group),
      .cand_all_lane      (cand_all_lane),
      .cand_all_cw        (cand_all_cw),
      .ingest_all_hd      (ingest_all_hd),
      .ingest_all_mag     (ingest_all_mag),
      .metric_stop_valid  (metric_stop_valid),
      .metric_stop_group  (metric_stop_group),
      .metric_stop_lane   (metric_stop_lane),
      .metric_stop_compare(metric_stop_compare),
      .metric_stop_final  (metric_stop_final)
  );

  hdo_stop #(
      .NMAX  (NMAX),
      .WINDOW(WINDOW),
      .LANES (LANES)
  ) u_stop (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .ctrl_all_flush        (ctrl_all_flush),
      .cand_all_valid        (cand_all_valid),
      .cand_all_group        (cand_all_group),
      .cand_all_lane         (cand_all_lane),
      .cand_all_cw           (cand_all_cw),
      .cand_stop_threshold   (cand_stop_threshold),
      .metric_stop_valid     (metric_stop_valid),
      .metric_stop_group     (metric_stop_group),
      .metric_stop_lane      (metric_stop_lane),
      .metric_stop_final     (metric_stop_final),
      .metric_stop_compare   (metric_stop_compare),
      .ingest_all_hd         (ingest_all_hd),
      .ingest_all_mag        (ingest_all_mag),
      .rank_all_rank_of      (rank_all_rank_of),
      .reenc_stop_mrb        (reenc_stop_mrb),
      .reenc_stop_window     (reenc_cand_window),
      .reenc_stop_base       (reenc_cand_base),
      .stop_cand_halt        (stop_cand_halt),
      .stop_cand_halt_ctx    (stop_cand_halt_ctx),
      .stop_ctrl_result_valid(stop_ctrl_result_valid),
      .stop_ctrl_result      (stop_ctrl_result),
      .stop_ctrl_result_cw   (stop_ctrl_result_cw),
      .stop_ctrl_ecc         (stop_ctrl_ecc)
  );

  // ---------------------------------------------------------------------------
  // Control, memories and results
  // ---------------------------------------------------------------------------
  hdo_ctrl #(
      .NMAX    (NMAX),
      .KMAX    (KMAX),
      .LANES   (LANES),
      .PATTERNS(PATTERNS)
  ) u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .rst_n_ram              (rst_n_ram),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tready          (m_axis_tready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tlast           (m_axis_tlast),
      .ctrl_all_flush         (ctrl_all_flush),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ctrl_ingest_slot_cfg   (ctrl_ingest_slot_cfg),
      .ctrl_ingest_mag_bits   (ctrl_ingest_mag_bits),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .ctrl_gje_load_start    (ctrl_gje_load_start),
      .ctrl_gje_load_valid    (ctrl_gje_load_valid),
      .ctrl_gje_load_row      (ctrl_gje_load_row),
      .ctrl_gje_load_data     (ctrl_gje_load_data),
      .ctrl_gje_load_done     (ctrl_gje_load_done),
      .ctrl_gje_load_cause    (ctrl_gje_load_cause),
      .ctrl_cand_credit       (ctrl_cand_credit),
      .cand_ctrl_job_start    (cand_ctrl_job_start),
      .cand_ctrl_pat_req      (cand_ctrl_pat_req),
      .cand_ctrl_pat_addr     (cand_ctrl_pat_addr),
      .ctrl_cand_pat_gnt      (ctrl_cand_pat_gnt),
      .ctrl_cand_pat_valid    (ctrl_cand_pat_valid),
      .ctrl_cand_pat_data     (ctrl_cand_pat_data),
      .ctrl_cand_pat_ecc      (ctrl_cand_pat_ecc),
      .stop_ctrl_result_valid (stop_ctrl_result_valid),
      .stop_ctrl_result       (stop_ctrl_result),
      .stop_ctrl_result_cw    (stop_ctrl_result_cw),
      .stop_ctrl_ecc          (stop_ctrl_ecc)
  );

endmodule
