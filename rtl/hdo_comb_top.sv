// =============================================================================
// hdo_comb_top.sv : soft-combining buffer top level
// =============================================================================

module hdo_comb_top
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Soft values in
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [      BEAT_W-1:0] s_axis_tdata,
    input  logic                    s_axis_tlast,
    input  logic [COMB_TUSER_W-1:0] s_axis_tuser,

    // Soft values out, in the decoders' input format
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,
    output logic [DOWN_W-1:0] m_axis_tuser,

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
  // admission, the acceptance of a token into the pipeline
  logic                           ingest_all_token_valid_s0;
  comb_token_t                    ingest_all_token_s0;

  // bank read request
  logic                           ingest_store_read_s0;
  logic                           ingest_store_bank_s0;
  logic           [ADDRESS_W-1:0] ingest_store_addr_s0;

  // entry file and interlock
  comb_entry_t    [    PROCS-1:0] ctrl_ingest_entry;
  logic           [    PROCS-1:0] ctrl_ingest_busy;

  // output credits
  logic                           egress_ingest_pop;

  // banks
  logic           [  CODES_W-1:0] store_merge_codes_s2;
  logic           [   HALVES-1:0] store_merge_parity_ok_s2;
  logic                           merge_store_write_s3;
  logic                           merge_store_bank_s3;
  logic           [ADDRESS_W-1:0] merge_store_addr_s3;
  logic           [  CODES_W-1:0] merge_store_codes_s3;

  // quantizer table
  comb_table_t                    ctrl_merge_table;

  // events and commits
  logic           [   HALVES-1:0] merge_ctrl_parity_fail_s2;
  comb_parity_t                   merge_ctrl_parity_s2;
  logic                           merge_ctrl_passed_s3;
  logic                           merge_ctrl_commit_valid_s4;
  comb_commit_t                   merge_ctrl_commit_s4;

  // output FIFO
  logic                           merge_egress_push_s3;
  comb_out_beat_t                 merge_egress_beat_s3;

  // ---------------------------------------------------------------------------
  // Input and admission
  // ---------------------------------------------------------------------------
  hdo_comb_ingest #(
      .PROCS    (PROCS),
      .BEATS_MAX(BEATS_MAX)
  ) u_ingest (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .rst_n_ram                (rst_n_ram),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tlast             (s_axis_tlast),
      .s_axis_tuser             (s_axis_tuser),
      .ctrl_ingest_entry        (ctrl_ingest_entry),
      .ctrl_ingest_busy         (ctrl_ingest_busy),
      .egress_ingest_pop        (egress_ingest_pop),
      .ingest_all_token_valid_s0(ingest_all_token_valid_s0),
      .ingest_all_token_s0      (ingest_all_token_s0),
      .ingest_store_read_s0     (ingest_store_read_s0),
      .ingest_store_bank_s0     (ingest_store_bank_s0),
      .ingest_store_addr_s0     (ingest_store_addr_s0)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  hdo_comb_store #(
      .PROCS    (PROCS),
      .BEATS_MAX(BEATS_MAX)
  ) u_store (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .rst_n_ram               (rst_n_ram),
      .ingest_store_read_s0    (ingest_store_read_s0),
      .ingest_store_bank_s0    (ingest_store_bank_s0),
      .ingest_store_addr_s0    (ingest_store_addr_s0),
      .store_merge_codes_s2    (store_merge_codes_s2),
      .store_merge_parity_ok_s2(store_merge_parity_ok_s2),
      .merge_store_write_s3    (merge_store_write_s3),
      .merge_store_bank_s3     (merge_store_bank_s3),
      .merge_store_addr_s3     (merge_store_addr_s3),
      .merge_store_codes_s3    (merge_store_codes_s3)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  hdo_comb_merge #(
      .PROCS    (PROCS),
      .BEATS_MAX(BEATS_MAX)
  ) u_merge (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .rst_n_ram                 (rst_n_ram),
      .ingest_all_token_valid_s0 (ingest_all_token_valid_s0),
      .ingest_all_token_s0       (ingest_all_token_s0),
      .ctrl_merge_table          (ctrl_merge_table),
      .store_merge_codes_s2      (store_merge_codes_s2),
      .store_merge_parity_ok_s2  (store_merge_parity_ok_s2),
      .merge_store_write_s3      (merge_store_write_s3),
      .merge_store_bank_s3       (merge_store_bank_s3),
      .merge_store_addr_s3       (merge_store_addr_s3),
      .merge_store_codes_s3      (merge_store_codes_s3),
      .merge_egress_push_s3      (merge_egress_push_s3),
      .merge_egress_beat_s3      (merge_egress_beat_s3),
      .merge_ctrl_parity_fail_s2 (merge_ctrl_parity_fail_s2),
      .merge_ctrl_parity_s2      (merge_ctrl_parity_s2),
      .merge_ctrl_passed_s3      (merge_ctrl_passed_s3),
      .merge_ctrl_commit_valid_s4(merge_ctrl_commit_valid_s4),
      .merge_ctrl_commit_s4      (merge_ctrl_commit_s4)
  );

  // ---------------------------------------------------------------------------
  // Registers, entries and commits
  // ---------------------------------------------------------------------------
  hdo_comb_ctrl #(
      .PROCS(PROCS)
  ) u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .rst_n_ram                 (rst_n_ram),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .ingest_all_token_valid_s0 (ingest_all_token_valid_s0),
      .ingest_all_token_s0       (ingest_all_token_s0),
      .ctrl_ingest_entry         (ctrl_ingest_entry),
      .ctrl_ingest_busy          (ctrl_ingest_busy),
      .ctrl_merge_table          (ctrl_merge_table),
      .merge_ctrl_parity_fail_s2 (merge_ctrl_parity_fail_s2),
      .merge_ctrl_parity_s2      (merge_ctrl_parity_s2),
      .merge_ctrl_passed_s3      (merge_ctrl_passed_s3),
      .merge_ctrl_commit_valid_s4(merge_ctrl_commit_valid_s4),
      .merge_ctrl_commit_s4      (merge_ctrl_commit_s4)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  hdo_comb_egress u_egress (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .merge_egress_push_s3(merge_egress_push_s3),
      .merge_egress_beat_s3(merge_egress_beat_s3),
      .egress_ingest_pop   (egress_ingest_pop),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tuser        (m_axis_tuser)
  );

endmodule
