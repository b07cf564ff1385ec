// =============================================================================
// hdo_grand_ctrl_regs_chk.sv : APB4 protocol and register checks
// =============================================================================

module hdo_grand_ctrl_regs_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic            [ APB_ADDR_W-1:0]       paddr,
    input logic            [ APB_DATA_W-1:0]       pwdata,
    input logic            [ APB_STRB_W-1:0]       pstrb,
    input logic            [ APB_DATA_W-1:0]       prdata,
    input logic                                    pready,
    input logic                                    pslverr,
    input logic                                    irq,
    input logic                                    regs_mem_start,
    input logic                                    regs_mem_write,
    input logic                                    regs_mem_slot,
    input grand_slot_cfg_t [GRAND_SLOTS-1:0]       slot_cfg,
    input logic            [GRAND_SLOTS-1:0]       seq_regs_slot_gather,
    input logic                                    mem_regs_done,
    input logic            [            5:0][31:0] count_value,

    input grand_ecc_event_t [COLS_PER_ROW-1:0] ecc_event,
    input logic                                log_valid,
    input logic                                log_uncorrectable,
    input logic                                log_slot,
    input logic             [  POSITION_W-1:0] log_column,
    input logic             [   COL_SYN_W-1:0] log_syndrome
);

  // A column access finishes within 48 cycles of its start, and the
  // transfer adds its setup, check and response cycles
  localparam int ACCESS_BOUND = 48;
  localparam int READY_BOUND = ACCESS_BOUND + 3;
  localparam int ECC_COUNTERS = 2;
  localparam logic [31:0] ECC_COUNT_MAX = 32'h0000_FFFF;
  localparam logic [APB_ADDR_W-1:0] ECC_LOG_ADDR = 12'h050;

  logic setup;
  logic access;
  logic access_busy;
  logic settled;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_busy <= 1'b0;
    end else if (regs_mem_start || mem_regs_done) begin
      access_busy <= regs_mem_start;
    end
  end

  // The column access state, whose done pulse this side sees, takes the RAM
  // reset
  hdo_reset_settled u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  // ---------------------------------------------------------------------------
  // Requester side
  // ---------------------------------------------------------------------------
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // ---------------------------------------------------------------------------
  // Completer side
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) setup |-> ##[1:READY_BOUND] pready);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(
      prdata
  ) && !$isunknown(
      pslverr
  ));

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

  // ---------------------------------------------------------------------------
  // Column access
  // ---------------------------------------------------------------------------
  a_start_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_start |-> access && !pready && !access_busy);

  a_write_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_start && regs_mem_write |->
      !slot_cfg[regs_mem_slot].enable && !seq_regs_slot_gather[regs_mem_slot]);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_start |-> ##[1:ACCESS_BOUND] mem_regs_done);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) settled && mem_regs_done |-> access_busy);

  a_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && mem_regs_done |=> pready && !pslverr);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // The previous value is kept in a flop because $past inside a generate loop
  // gave wrong values in Verilator 5.052
  for (genvar counter = 0; counter < 6; counter++) begin : g_count
    logic [31:0] count;
    logic [31:0] count_previous;

    assign count = count_value[counter];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_previous <= '0;
      end else begin
        count_previous <= count;
      end
    end

    if (counter < ECC_COUNTERS) begin : g_ecc
      a_ecc_width :
      assert property (@(posedge clk) disable iff (!rst_n) count <= ECC_COUNT_MAX);

      // Up to eight events a cycle, saturating, or a clear to the events of
      // the clearing cycle
      a_ecc_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          (count >= count_previous && count - count_previous <= 32'd8) ||
          count <= 32'd8);

      a_ecc_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          count_previous == ECC_COUNT_MAX |-> count == ECC_COUNT_MAX || count <= 32'd8);
    end else begin : g_job
      a_job_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          count - count_previous <= 32'd1 || count <= 32'd1);
    end
  end

  // ---------------------------------------------------------------------------
  // ECC log
  // ---------------------------------------------------------------------------
  localparam int LOG_ENTRY_W = 2 + POSITION_W + COL_SYN_W;

  grand_ecc_event_t                   corrected_top;
  grand_ecc_event_t                   uncorrectable_top;
  logic                               log_clear;
  logic             [LOG_ENTRY_W-1:0] log_entry;
  logic                               corrected_seen_previous;
  logic             [LOG_ENTRY_W-1:0] corrected_entry_previous;
  logic                               uncorrectable_seen_previous;
  logic             [LOG_ENTRY_W-1:0] uncorrectable_entry_previous;
  logic                               log_clear_previous;
  logic                               log_valid_previous;
  logic             [LOG_ENTRY_W-1:0] log_entry_previous;
  logic                               log_open_previous;

  // The clear is decoded from the bus, not taken from the register file
  assign log_clear = access && pready && !pslverr && pwrite &&
                     ({paddr[APB_ADDR_W-1:2], 2'b00} == ECC_LOG_ADDR) && pstrb[3] && pwdata[31];
  assign log_entry = {log_uncorrectable, log_slot, log_column, log_syndrome};

  // Highest position of each kind among the events of the cycle
  always_comb begin
    corrected_top     = '0;
    uncorrectable_top = '0;
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      if (ecc_event[lane].valid) begin
        if (ecc_event[lane].uncorrectable) begin
          if (!uncorrectable_top.valid || ecc_event[lane].column > uncorrectable_top.column) begin
            uncorrectable_top = ecc_event[lane];
          end
        end else begin
          if (!corrected_top.valid || ecc_event[lane].column > corrected_top.column) begin
            corrected_top = ecc_event[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_seen_previous      <= 1'b0;
      corrected_entry_previous     <= '0;
      uncorrectable_seen_previous  <= 1'b0;
      uncorrectable_entry_previous <= '0;
      log_clear_previous           <= 1'b0;
      log_valid_previous           <= 1'b0;
      log_entry_previous           <= '0;
      log_open_previous            <= 1'b0;
    end else begin
      // An event below its valid bit has the layout of a log entry
      corrected_seen_previous      <= corrected_top.valid;
      corrected_entry_previous     <= LOG_ENTRY_W'(corrected_top);
      uncorrectable_seen_previous  <= uncorrectable_top.valid;
      uncorrectable_entry_previous <= LOG_ENTRY_W'(uncorrectable_top);
      log_clear_previous           <= log_clear;
      log_valid_previous           <= log_valid;
      log_entry_previous           <= log_entry;
      log_open_previous            <= !log_valid || !log_uncorrectable || log_clear;
    end
  end

  // Each rule looks back one cycle, at the events and clear that the log
  // took in at the last edge
  a_log_keeps_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid_previous && log_entry_previous[LOG_ENTRY_W-1] && !log_clear_previous &&
      !uncorrectable_seen_previous |-> log_valid && log_entry == log_entry_previous);

  a_log_takes_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncorrectable_seen_previous |-> log_valid && log_entry == uncorrectable_entry_previous);

  a_log_takes_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrected_seen_previous && !uncorrectable_seen_previous && log_open_previous |->
      log_valid && log_entry == corrected_entry_previous);

  a_log_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_clear_previous && !corrected_seen_previous && !uncorrectable_seen_previous |->
      !log_valid);

  a_log_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !log_clear_previous && !corrected_seen_previous && !uncorrectable_seen_previous |->
      log_valid == log_valid_previous && log_entry == log_entry_previous);

  c_log_corrected_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_valid && log_uncorrectable && !log_clear && corrected_top.valid &&
      !uncorrectable_top.valid);

  c_log_both_kinds :
  cover property (@(posedge clk) disable iff (!rst_n)
      corrected_top.valid && uncorrectable_top.valid);

  c_log_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_clear && (corrected_top.valid || uncorrectable_top.valid));

  c_log_clear_over_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_clear && log_valid && log_uncorrectable && corrected_top.valid &&
      !uncorrectable_top.valid);

  c_column_write :
  cover property (@(posedge clk) disable iff (!rst_n) regs_mem_start && regs_mem_write);

  c_column_read :
  cover property (@(posedge clk) disable iff (!rst_n) regs_mem_start && !regs_mem_write);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

bind hdo_grand_ctrl_regs hdo_grand_ctrl_regs_chk u_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq),
    .regs_mem_start      (regs_mem_start),
    .regs_mem_write      (regs_mem_write),
    .regs_mem_slot       (regs_mem_slot),
    .slot_cfg            (slot_cfg),
    .seq_regs_slot_gather(seq_regs_slot_gather),
    .mem_regs_done       (mem_regs_done),
    .count_value         (count_value),
    .ecc_event           (gather_ctrl_ecc),
    .log_valid           (ecc_log.valid),
    .log_uncorrectable   (ecc_log.uncorrectable),
    .log_slot            (ecc_log.slot),
    .log_column          (ecc_log.column),
    .log_syndrome        (ecc_log.syndrome)
);
