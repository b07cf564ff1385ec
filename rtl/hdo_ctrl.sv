// =============================================================================
// hdo_ctrl.sv : registers, memories, job sequencing and results
// =============================================================================

module hdo_ctrl
  import hdo_pkg::*;
#(
    parameter int NMAX     = hdo_pkg::NMAX,
    parameter int KMAX     = hdo_pkg::KMAX,
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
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
    output logic                       ctrl_ingest_admit_ok,
    output slot_cfg_t [           1:0] ctrl_ingest_slot_cfg,
    output logic      [MAG_BITS_W-1:0] ctrl_ingest_mag_bits,
    output logic      [     SAT_W-1:0] ctrl_ingest_sat_limit,
    input  logic                       ingest_ctrl_admit,
    input  token_t                     ingest_ctrl_admit_token,
    input  logic                       ingest_ctrl_discard,

    // Working-array load
    output logic                      ctrl_gje_load_start,
    output logic                      ctrl_gje_load_valid,
    output logic   [$clog2(KMAX)-1:0] ctrl_gje_load_row,
    output logic   [        NMAX-1:0] ctrl_gje_load_data,
    output logic                      ctrl_gje_load_done,
    output cause_e                    ctrl_gje_load_cause,

    // Reprocessing
    output logic                                      ctrl_cand_credit,
    input  logic                                      cand_ctrl_job_start,
    input  logic                                      cand_ctrl_pat_req,
    input  logic     [PAT_ADDR_W-1:0]                 cand_ctrl_pat_addr,
    output logic                                      ctrl_cand_pat_gnt,
    output logic                                      ctrl_cand_pat_valid,
    output logic     [     LANES-1:0][PAT_DATA_W-1:0] ctrl_cand_pat_data,
    output pat_ecc_t [     LANES-1:0]                 ctrl_cand_pat_ecc,

    // Results and pattern ECC events
    input logic                   stop_ctrl_result_valid,
    input result_t                stop_ctrl_result,
    input logic       [ NMAX-1:0] stop_ctrl_result_cw,
    input ecc_event_t [LANES-1:0] stop_ctrl_ecc
);

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------
  logic                        regs_seq_abort;
  logic       [           1:0] seq_regs_jobs;
  logic                        seq_regs_abort_pending;
  logic                        seq_regs_abort_done;
  logic                        seq_result_abort_valid;
  logic       [     TAG_W-1:0] seq_result_abort_tag;
  logic                        seq_result_abort_slot;
  logic                        result_all_commit;
  logic                        result_all_commit_error;
  logic       [           1:0] result_seq_count_next;
  logic                        result_seq_space;
  logic       [           1:0] mem_regs_slot_load;
  logic                        regs_mem_req;
  logic                        regs_mem_write;
  mem_sel_e                    regs_mem_select;
  logic       [ECC_ADDR_W-1:0] regs_mem_address;
  logic       [GEN_DATA_W-1:0] regs_mem_wdata;
  logic                        mem_regs_done;
  logic       [GEN_DATA_W-1:0] mem_regs_rdata;
  logic                        mem_regs_corrected;
  logic                        mem_regs_uncorrectable;
  ecc_event_t                  mem_regs_ecc;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  hdo_ctrl_regs #(
      .LANES   (LANES),
      .PATTERNS(PATTERNS)
  ) u_regs (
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
      .ctrl_ingest_mag_bits   (ctrl_ingest_mag_bits),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .regs_seq_abort         (regs_seq_abort),
      .seq_regs_jobs          (seq_regs_jobs),
      .seq_regs_abort_pending (seq_regs_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .mem_regs_slot_load     (mem_regs_slot_load),
      .regs_mem_req           (regs_mem_req),
      .regs_mem_write         (regs_mem_write),
      .regs_mem_select        (regs_mem_select),
      .regs_mem_address       (regs_mem_address),
      .regs_mem_wdata         (regs_mem_wdata),
      .mem_regs_done          (mem_regs_done),
      .mem_regs_rdata         (mem_regs_rdata),
      .mem_regs_corrected     (mem_regs_corrected),
      .mem_regs_uncorrectable (mem_regs_uncorrectable),
      .mem_regs_ecc           (mem_regs_ecc),
      .stop_ctrl_ecc          (stop_ctrl_ecc)
  );

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  hdo_ctrl_mem #(
      .NMAX    (NMAX),
      .KMAX    (KMAX),
      .LANES   (LANES),
      .PATTERNS(PATTERNS)
  ) u_mem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_n_ram              (rst_n_ram),
      .ctrl_all_flush         (ctrl_all_flush),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ctrl_gje_load_start    (ctrl_gje_load_start),
      .ctrl_gje_load_valid    (ctrl_gje_load_valid),
      .ctrl_gje_load_row      (ctrl_gje_load_row),
      .ctrl_gje_load_data     (ctrl_gje_load_data),
      .ctrl_gje_load_done     (ctrl_gje_load_done),
      .ctrl_gje_load_cause    (ctrl_gje_load_cause),
      .cand_ctrl_pat_req      (cand_ctrl_pat_req),
      .cand_ctrl_pat_addr     (cand_ctrl_pat_addr),
      .ctrl_cand_pat_gnt      (ctrl_cand_pat_gnt),
      .ctrl_cand_pat_valid    (ctrl_cand_pat_valid),
      .ctrl_cand_pat_data     (ctrl_cand_pat_data),
      .ctrl_cand_pat_ecc      (ctrl_cand_pat_ecc),
      .regs_mem_req           (regs_mem_req),
      .regs_mem_write         (regs_mem_write),
      .regs_mem_select        (regs_mem_select),
      .regs_mem_address       (regs_mem_address),
      .regs_mem_wdata         (regs_mem_wdata),
      .mem_regs_done          (mem_regs_done),
      .mem_regs_rdata         (mem_regs_rdata),
      .mem_regs_corrected     (mem_regs_corrected),
      .mem_regs_uncorrectable (mem_regs_uncorrectable),
      .mem_regs_slot_load     (mem_regs_slot_load),
      .mem_regs_ecc           (mem_regs_ecc)
  );

  // ---------------------------------------------------------------------------
  // Job sequencing
  // ---------------------------------------------------------------------------
  hdo_ctrl_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_abort         (regs_seq_abort),
      .ctrl_all_flush         (ctrl_all_flush),
      .seq_regs_abort_pending (seq_regs_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .seq_regs_jobs          (seq_regs_jobs),
      .ctrl_cand_credit       (ctrl_cand_credit),
      .cand_ctrl_job_start    (cand_ctrl_job_start),
      .stop_ctrl_result_valid (stop_ctrl_result_valid),
      .result_all_commit      (result_all_commit),
      .result_seq_count_next  (result_seq_count_next),
      .result_seq_space       (result_seq_space),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  hdo_ctrl_result #(
      .NMAX(NMAX),
      .KMAX(KMAX)
  ) u_result (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stop_ctrl_result_valid (stop_ctrl_result_valid),
      .stop_ctrl_result       (stop_ctrl_result),
      .stop_ctrl_result_cw    (stop_ctrl_result_cw),
      .seq_result_abort_valid (seq_result_abort_valid),
      .seq_result_abort_tag   (seq_result_abort_tag),
      .seq_result_abort_slot  (seq_result_abort_slot),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .result_seq_count_next  (result_seq_count_next),
      .result_seq_space       (result_seq_space),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tready          (m_axis_tready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tlast           (m_axis_tlast)
  );

endmodule
