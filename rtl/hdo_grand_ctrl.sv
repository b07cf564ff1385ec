// =============================================================================
// hdo_grand_ctrl.sv : registers, column memory, job sequencing and results
// =============================================================================

module hdo_grand_ctrl
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    // Register interface
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Result stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    output logic ctrl_all_flush,

    // Admission and configuration
    output logic                                           ctrl_ingest_admit_ok,
    output grand_slot_cfg_t [   GRAND_SLOTS-1:0]           ctrl_ingest_slot_cfg,
    output logic            [        NPOS_W-1:0]           ctrl_ingest_sat_limit,
    input  logic                                           ingest_ctrl_admit,
    input  grand_token_t                                   ingest_ctrl_admit_token,
    input  logic                                           ingest_ctrl_discard,
    input  logic            [GRAND_CONTEXTS-1:0][NMAX-1:0] ingest_all_hd,

    // Column memory reads
    input  logic                  rank_ctrl_mem_claim,
    output logic                  ctrl_rank_mem_ready,
    input  logic                  rank_ctrl_read_valid,
    input  logic [COL_ADDR_W-1:0] rank_ctrl_read_addr,
    output logic [ COL_ROW_W-1:0] ctrl_gather_read_data,

    // Gather events and ranking
    input grand_ecc_event_t [  COLS_PER_ROW-1:0]                           gather_ctrl_ecc,
    input logic                                                            gather_ctrl_done,
    input logic                                                            gather_ctrl_done_slot,
    input logic             [GRAND_CONTEXTS-1:0][BANK-1:0][POSITION_W-1:0] gather_all_perm,

    // Search
    input  logic          search_ctrl_start,
    input  logic          search_ctrl_valid,
    output logic          ctrl_search_ready,
    input  grand_record_t search_ctrl_record
);

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------
  logic                    regs_seq_abort;
  logic [GRAND_JOBS_W-1:0] seq_regs_jobs;
  logic                    seq_all_abort_pending;
  logic                    seq_regs_abort_done;
  logic [ GRAND_SLOTS-1:0] seq_regs_slot_gather;
  logic                    seq_result_abort_valid;
  logic [       TAG_W-1:0] seq_result_abort_tag;
  logic                    seq_result_abort_slot;
  logic                    result_all_commit;
  logic                    result_all_commit_error;
  logic                    result_seq_space;
  logic                    regs_mem_start;
  logic                    regs_mem_write;
  logic                    regs_mem_slot;
  logic [  POSITION_W-1:0] regs_mem_column;
  logic [  COL_DATA_W-1:0] regs_mem_wdata;
  logic                    mem_regs_done;
  logic [  COL_DATA_W-1:0] mem_regs_rdata;
  logic                    mem_regs_corrected;
  logic                    mem_regs_uncorrectable;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  hdo_grand_ctrl_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .ctrl_ingest_slot_cfg   (ctrl_ingest_slot_cfg),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .regs_seq_abort         (regs_seq_abort),
      .seq_regs_jobs          (seq_regs_jobs),
      .seq_all_abort_pending  (seq_all_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .seq_regs_slot_gather   (seq_regs_slot_gather),
      .regs_mem_start         (regs_mem_start),
      .regs_mem_write         (regs_mem_write),
      .regs_mem_slot          (regs_mem_slot),
      .regs_mem_column        (regs_mem_column),
      .regs_mem_wdata         (regs_mem_wdata),
      .mem_regs_done          (mem_regs_done),
      .mem_regs_rdata         (mem_regs_rdata),
      .mem_regs_corrected     (mem_regs_corrected),
      .mem_regs_uncorrectable (mem_regs_uncorrectable),
      .gather_ctrl_ecc        (gather_ctrl_ecc)
  );

  // ---------------------------------------------------------------------------
  // Column memory
  // ---------------------------------------------------------------------------
  hdo_grand_ctrl_mem #(
      .NMAX(NMAX)
  ) u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_n_ram             (rst_n_ram),
      .regs_mem_start        (regs_mem_start),
      .regs_mem_write        (regs_mem_write),
      .regs_mem_slot         (regs_mem_slot),
      .regs_mem_column       (regs_mem_column),
      .regs_mem_wdata        (regs_mem_wdata),
      .mem_regs_done         (mem_regs_done),
      .mem_regs_rdata        (mem_regs_rdata),
      .mem_regs_corrected    (mem_regs_corrected),
      .mem_regs_uncorrectable(mem_regs_uncorrectable),
      .rank_ctrl_mem_claim   (rank_ctrl_mem_claim),
      .ctrl_rank_mem_ready   (ctrl_rank_mem_ready),
      .rank_ctrl_read_valid  (rank_ctrl_read_valid),
      .rank_ctrl_read_addr   (rank_ctrl_read_addr),
      .ctrl_gather_read_data (ctrl_gather_read_data)
  );

  // ---------------------------------------------------------------------------
  // Job sequencing
  // ---------------------------------------------------------------------------
  hdo_grand_ctrl_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_abort         (regs_seq_abort),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_all_abort_pending  (seq_all_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .seq_regs_jobs          (seq_regs_jobs),
      .seq_regs_slot_gather   (seq_regs_slot_gather),
      .gather_ctrl_done       (gather_ctrl_done),
      .gather_ctrl_done_slot  (gather_ctrl_done_slot),
      .search_ctrl_start      (search_ctrl_start),
      .result_all_commit      (result_all_commit),
      .result_seq_space       (result_seq_space),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  hdo_grand_ctrl_result #(
      .NMAX(NMAX),
      .BANK(BANK)
  ) u_result (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_all_abort_pending  (seq_all_abort_pending),
      .search_ctrl_valid      (search_ctrl_valid),
      .ctrl_search_ready      (ctrl_search_ready),
      .search_ctrl_record     (search_ctrl_record),
      .ingest_all_hd          (ingest_all_hd),
      .gather_all_perm        (gather_all_perm),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .result_seq_space       (result_seq_space),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tready          (m_axis_tready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tlast           (m_axis_tlast)
  );

endmodule
