// =============================================================================
// hdo_ctrl_regs_chk.sv : APB4 protocol and register-side assertions
// =============================================================================

module hdo_ctrl_regs_chk
  import hdo_pkg::*;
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
    input logic                        regs_mem_req,
    input logic                        mem_regs_done,
    input logic [          15:0]       ecc_corrected_count,
    input logic [          15:0]       ecc_uncorrectable_count,
    input logic [           3:0][31:0] job_count
);

  // Port wait, decode and completion of the longest memory command
  localparam int READY_BOUND = 32;

  logic setup;
  logic access;

  assign setup  = psel && !penable;
  assign access = psel && penable;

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
  // Memory commands
  // ---------------------------------------------------------------------------
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mem_req |-> access && !pready);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_req |-> ##[1:READY_BOUND] mem_regs_done);

  a_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) mem_regs_done |=> pready);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  a_corrected_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_corrected_count == '1 |=> ecc_corrected_count == '1 || ecc_corrected_count < 16'd6);

  a_uncorrectable_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_uncorrectable_count == '1 |=>
      ecc_uncorrectable_count == '1 || ecc_uncorrectable_count < 16'd6);

  // A job or beat counter holds, steps by one through the wrap, or clears to
  // the event of its clearing cycle. The previous value is kept in a flop
  // because $past in this loop gave wrong values in Verilator 5.052.
  for (genvar counter = 0; counter < 4; counter++) begin : g_job_count
    logic [31:0] count;
    logic [31:0] count_previous;

    assign count = job_count[counter];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_previous <= '0;
      end else begin
        count_previous <= count;
      end
    end

    a_job_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        count - count_previous <= 32'd1 || count <= 32'd1);
  end

  c_memory_command :
  cover property (@(posedge clk) disable iff (!rst_n) regs_mem_req);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

bind hdo_ctrl_regs hdo_ctrl_regs_chk u_regs_chk (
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
    .regs_mem_req           (regs_mem_req),
    .mem_regs_done          (mem_regs_done),
    .ecc_corrected_count    (ecc_corrected_count),
    .ecc_uncorrectable_count(ecc_uncorrectable_count),
    .job_count              (job_count)
);
