// =============================================================================
// hdo_grand_top.sv : ORBGRAND decoder top level
// =============================================================================

module hdo_grand_top
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter int RMAX = hdo_grand_pkg::GRAND_RMAX
) (
    input logic clk,
    input logic rst_n,

    // Soft-value stream
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [       BEAT_W-1:0] s_axis_tdata,
    input  logic                     s_axis_tlast,
    input  logic [GRAND_TUSER_W-1:0] s_axis_tuser,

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

  localparam int BANK = bank_ranks(NMAX);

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
  logic                                                           ctrl_all_flush;

  // admission and configuration
  logic                                                           ctrl_ingest_admit_ok;
  grand_slot_cfg_t  [   GRAND_SLOTS-1:0]                            ctrl_ingest_slot_cfg;
  logic             [      NPOS_W-1:0]                            ctrl_ingest_sat_limit;
  logic                                                           ingest_ctrl_admit;
  grand_token_t                                                   ingest_ctrl_admit_token;
  logic                                                           ingest_ctrl_discard;

  // symbol banks
  logic             [GRAND_CONTEXTS-1:0][        NMAX-1:0]            ingest_all_hd;
  logic             [GRAND_CONTEXTS-1:0][        NMAX-1:0][MAG_W-1:0] ingest_all_mag;

  // histogram beats and token to ranking
  logic                                                           ingest_rank_hist_valid;
  logic                                                           ingest_rank_hist_first;
  logic             [SYMS_PER_BEAT-1:0]                           ingest_rank_hist_used;
  logic             [SYMS_PER_BEAT-1:0][       MAG_W-1:0]         ingest_rank_hist_mag;
  logic                                                           ingest_rank_valid;
  logic                                                           rank_ingest_ready;
  grand_token_t                                                   ingest_rank_token;

  // column memory reads
  logic                                                           rank_ctrl_mem_claim;
  logic                                                           ctrl_rank_mem_ready;
  logic                                                           rank_ctrl_read_valid;
  logic             [  COL_ADDR_W-1:0]                            rank_ctrl_read_addr;
  logic             [   COL_ROW_W-1:0]                            ctrl_gather_read_data;

  // ranking to gather
  logic                                                           rank_gather_valid;
  logic                                                           gather_rank_ready;
  grand_token_t                                                   rank_gather_token;
  logic                                                           rank_gather_rows;
  logic                                                           rank_gather_place_valid;
  grand_place_t                                                   rank_gather_place;

  // column banks
  logic             [GRAND_CONTEXTS-1:0][        BANK-1:0][ RMAX-1:0] gather_all_column;
  logic             [GRAND_CONTEXTS-1:0][        RMAX-1:0]            gather_all_syndrome;
  logic             [GRAND_CONTEXTS-1:0][        BANK-1:0][POSITION_W-1:0] gather_all_perm;

  // gather events and token to search
  grand_ecc_event_t [COLS_PER_ROW-1:0]                            gather_ctrl_ecc;
  logic                                                           gather_ctrl_done;
  logic                                                           gather_ctrl_done_slot;
  logic                                                           gather_search_valid;
  logic                                                           search_gather_ready;
  grand_token_t                                                   gather_search_token;

  // search to results
  logic                                                           search_ctrl_start;
  logic                                                           search_ctrl_valid;
  logic                                                           ctrl_search_ready;
  grand_record_t                                                  search_ctrl_record;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  hdo_grand_ingest #(
      .NMAX(NMAX)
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
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .ingest_all_hd          (ingest_all_hd),
      .ingest_all_mag         (ingest_all_mag),
      .ingest_rank_hist_valid (ingest_rank_hist_valid),
      .ingest_rank_hist_first (ingest_rank_hist_first),
      .ingest_rank_hist_used  (ingest_rank_hist_used),
      .ingest_rank_hist_mag   (ingest_rank_hist_mag),
      .ingest_rank_valid      (ingest_rank_valid),
      .rank_ingest_ready      (rank_ingest_ready),
      .ingest_rank_token      (ingest_rank_token)
  );

  hdo_grand_rank #(
      .NMAX(NMAX)
  ) u_rank (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .rst_n_ram              (rst_n_ram),
      .ctrl_all_flush         (ctrl_all_flush),
      .ingest_rank_hist_valid (ingest_rank_hist_valid),
      .ingest_rank_hist_first (ingest_rank_hist_first),
      .ingest_rank_hist_used  (ingest_rank_hist_used),
      .ingest_rank_hist_mag   (ingest_rank_hist_mag),
      .ingest_rank_valid      (ingest_rank_valid),
      .rank_ingest_ready      (rank_ingest_ready),
      .ingest_rank_token      (ingest_rank_token),
      .ingest_all_mag         (ingest_all_mag),
      .rank_ctrl_mem_claim    (rank_ctrl_mem_claim),
      .ctrl_rank_mem_ready    (ctrl_rank_mem_ready),
      .rank_ctrl_read_valid   (rank_ctrl_read_valid),
      .rank_ctrl_read_addr    (rank_ctrl_read_addr),
      .rank_gather_valid      (rank_gather_valid),
      .gather_rank_ready      (gather_rank_ready),
      .rank_gather_token      (rank_gather_token),
      .rank_gather_rows       (rank_gather_rows),
      .rank_gather_place_valid(rank_gather_place_valid),
      .rank_gather_place      (rank_gather_place)
  );

  hdo_grand_gather #(
      .NMAX(NMAX),
      .RMAX(RMAX)
  ) u_gather (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .ctrl_all_flush         (ctrl_all_flush),
      .rank_gather_valid      (rank_gather_valid),
      .gather_rank_ready      (gather_rank_ready),
      .rank_gather_token      (rank_gather_token),
      .rank_gather_rows       (rank_gather_rows),
      .rank_gather_place_valid(rank_gather_place_valid),
      .rank_gather_place      (rank_gather_place),
      .ctrl_gather_read_data  (ctrl_gather_read_data),
      .gather_all_column      (gather_all_column),
      .gather_all_syndrome          (gather_all_syndrome),
      .gather_all_perm        (gather_all_perm),
      .ingest_all_hd          (ingest_all_hd),
      .gather_ctrl_ecc        (gather_ctrl_ecc),
      .gather_ctrl_done       (gather_ctrl_done),
      .gather_ctrl_done_slot  (gather_ctrl_done_slot),
      .gather_search_valid    (gather_search_valid),
      .search_gather_ready    (search_gather_ready),
      .gather_search_token    (gather_search_token)
  );

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  hdo_grand_search #(
      .NMAX(NMAX),
      .RMAX(RMAX)
  ) u_search (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ctrl_all_flush     (ctrl_all_flush),
      .gather_search_valid(gather_search_valid),
      .search_gather_ready(search_gather_ready),
      .gather_search_token(gather_search_token),
      .gather_all_column  (gather_all_column),
      .gather_all_syndrome      (gather_all_syndrome),
      .search_ctrl_start  (search_ctrl_start),
      .search_ctrl_valid  (search_ctrl_valid),
      .ctrl_search_ready  (ctrl_search_ready),
      .search_ctrl_record (search_ctrl_record)
  );

  // ---------------------------------------------------------------------------
  // Control, column memory and results
  // ---------------------------------------------------------------------------
  hdo_grand_ctrl #(
      .NMAX(NMAX)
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
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .ingest_all_hd          (ingest_all_hd),
      .rank_ctrl_mem_claim    (rank_ctrl_mem_claim),
      .ctrl_rank_mem_ready    (ctrl_rank_mem_ready),
      .rank_ctrl_read_valid   (rank_ctrl_read_valid),
      .rank_ctrl_read_addr    (rank_ctrl_read_addr),
      .ctrl_gather_read_data  (ctrl_gather_read_data),
      .gather_ctrl_ecc        (gather_ctrl_ecc),
      .gather_ctrl_done       (gather_ctrl_done),
      .gather_ctrl_done_slot  (gather_ctrl_done_slot),
      .gather_all_perm        (gather_all_perm),
      .search_ctrl_start      (search_ctrl_start),
      .search_ctrl_valid      (search_ctrl_valid),
      .ctrl_search_ready      (ctrl_search_ready),
      .search_ctrl_record     (search_ctrl_record)
  );

endmodule
