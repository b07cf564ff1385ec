// =============================================================================
// hdo_grand_ctrl_regs_chk.sv : APB4 protocol and register checks
// =============================================================================

module hdo_grand_ctrl_regs_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [APB_ADDR_W-1:0]       paddr,
    input logic [APB_DATA_W-1:0]       pwdata,
    input logic [APB_STRB_W-1:0]       pstrb,
    input logic [APB_DATA_W-1:0]       prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,
    input logic                        regs_mem_start,
    input logic                        regs_mem_write,
    input logic                        regs_mem_slot,
    input logic [           1:0]       slot_enable,
    input logic [           1:0]       seq_regs_slot_gather,
    input logic                        mem_regs_done,
    input logic [           5:0][31:0] count_value
);

  // A column access finishes within 48 cycles of its start, and the
  // transfer adds its setup, check and response cycles
  localparam int ACCESS_BOUND = 48;
  localparam int READY_BOUND = ACCESS_BOUND + 3;
  localparam int ECC_COUNTERS = 2;
  localparam logic [31:0] ECC_COUNT_MAX = 32'h0000_FFFF;

  logic setup;
  logic access;
  logic access_busy;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_busy <= 1'b0;
    end else if (regs_mem_start || mem_regs_done) begin
      access_busy <= regs_mem_start;
    end
  end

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
      !slot_enable[regs_mem_slot] && !seq_regs_slot_gather[regs_mem_slot]);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_start |-> ##[1:ACCESS_BOUND] mem_regs_done);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mem_regs_done |-> access_busy);

  a_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) mem_regs_done |=> pready && !pslverr);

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
    .slot_enable         ({slot_cfg[1].enable, slot_cfg[0].enable}),
    .seq_regs_slot_gather(seq_regs_slot_gather),
    .mem_regs_done       (mem_regs_done),
    .count_value         (count_value)
);
