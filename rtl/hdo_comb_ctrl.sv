// =============================================================================
// hdo_comb_ctrl.sv : combining buffer registers and entry file
// =============================================================================

module hdo_comb_ctrl
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS   = COMB_PROCS,
    localparam int VALID_W = comb_entries_w(PROCS)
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

    // Admission
    input logic        ingest_all_token_valid_s0,
    input comb_token_t ingest_all_token_s0,

    // Entry file and interlock
    output comb_entry_t [PROCS-1:0] ctrl_ingest_entry,
    output logic        [PROCS-1:0] ctrl_ingest_busy,

    // Quantizer table
    output comb_table_t ctrl_merge_table,

    // Events and commits
    input logic         [HALVES-1:0] merge_ctrl_parity_fail_s2,
    input comb_parity_t              merge_ctrl_parity_s2,
    input logic                      merge_ctrl_passed_s3,
    input logic                      merge_ctrl_commit_valid_s4,
    input comb_commit_t              merge_ctrl_commit_s4
);

  // ---------------------------------------------------------------------------
  // Inter-unit nets
  // ---------------------------------------------------------------------------
  logic [INFLIGHT_W-1:0] entry_regs_in_flight;
  logic [   VALID_W-1:0] entry_regs_valid_count;
  logic                  entry_regs_idle;
  logic [     PROCS-1:0] regs_entry_release;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  hdo_comb_ctrl_regs #(
      .PROCS(PROCS)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .ctrl_merge_table          (ctrl_merge_table),
      .entry_regs_entry          (ctrl_ingest_entry),
      .entry_regs_in_flight      (entry_regs_in_flight),
      .entry_regs_valid_count    (entry_regs_valid_count),
      .entry_regs_idle           (entry_regs_idle),
      .regs_entry_release        (regs_entry_release),
      .merge_ctrl_parity_fail_s2 (merge_ctrl_parity_fail_s2),
      .merge_ctrl_parity_s2      (merge_ctrl_parity_s2),
      .merge_ctrl_passed_s3      (merge_ctrl_passed_s3),
      .merge_ctrl_commit_valid_s4(merge_ctrl_commit_valid_s4),
      .merge_ctrl_commit_s4      (merge_ctrl_commit_s4)
  );

  // ---------------------------------------------------------------------------
  // Entries and commit queue
  // ---------------------------------------------------------------------------
  hdo_comb_ctrl_entry #(
      .PROCS(PROCS)
  ) u_entry (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rst_n_ram                 (rst_n_ram),
      .ingest_all_token_valid_s0 (ingest_all_token_valid_s0),
      .ingest_all_token_s0       (ingest_all_token_s0),
      .merge_ctrl_commit_valid_s4(merge_ctrl_commit_valid_s4),
      .merge_ctrl_commit_s4      (merge_ctrl_commit_s4),
      .regs_entry_release        (regs_entry_release),
      .ctrl_ingest_entry         (ctrl_ingest_entry),
      .ctrl_ingest_busy          (ctrl_ingest_busy),
      .entry_regs_in_flight      (entry_regs_in_flight),
      .entry_regs_valid_count    (entry_regs_valid_count),
      .entry_regs_idle           (entry_regs_idle)
  );

endmodule
