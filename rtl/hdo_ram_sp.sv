// =============================================================================
// hdo_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module hdo_ram_sp #(
    parameter int WORDS  = 64,
    parameter int BITS   = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [  BITS-1:0] wdata,
    output logic [  BITS-1:0] rdata
);

`ifdef HDO_ASAP7_MACROS

  // ---------------------------------------------------------------------------
  // PDK macros
  // ---------------------------------------------------------------------------
  localparam int SLOT_MACRO_WORDS = 64;
  localparam int SLOT_MACRO_BITS = 256;
  localparam int PATTERN_MACRO_WORDS = 256;
  localparam int PATTERN_MACRO_BITS = 128;
  localparam int BANK_MACRO_WORDS = 256;
  localparam int BANK_MACRO_BITS = 34;

  if (WORDS == SLOT_MACRO_WORDS && BITS <= SLOT_MACRO_BITS) begin : g_slot_macro
    logic [SLOT_MACRO_BITS-1:0] macro_wdata;
    logic [SLOT_MACRO_BITS-1:0] macro_rdata;

    assign macro_wdata = SLOT_MACRO_BITS'(wdata);
    assign rdata       = macro_rdata[BITS-1:0];

    fakeram7_64x256 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (macro_wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (WORDS == BANK_MACRO_WORDS && BITS == BANK_MACRO_BITS) begin : g_bank_macro
    // Exact fit, ahead of the wider pattern macro of the same depth
    fakeram7_256x34 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (WORDS == PATTERN_MACRO_WORDS && BITS <= PATTERN_MACRO_BITS) begin : g_pattern_macro
    logic [PATTERN_MACRO_BITS-1:0] macro_wdata;
    logic [PATTERN_MACRO_BITS-1:0] macro_rdata;

    assign macro_wdata = PATTERN_MACRO_BITS'(wdata);
    assign rdata       = macro_rdata[BITS-1:0];

    fakeram_256x128 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (macro_wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (WORDS == SLOT_MACRO_WORDS && BITS > SLOT_MACRO_BITS &&
               BITS <= 2 * SLOT_MACRO_BITS) begin : g_slot_macro_pair
    logic [2*SLOT_MACRO_BITS-1:0] macro_wdata;
    logic [2*SLOT_MACRO_BITS-1:0] macro_rdata;

    assign macro_wdata = (2 * SLOT_MACRO_BITS)'(wdata);
    assign rdata       = macro_rdata[BITS-1:0];

    // Low bits
    fakeram7_64x256 u_macro_low (
        .rd_out (macro_rdata[SLOT_MACRO_BITS-1:0]),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (macro_wdata[SLOT_MACRO_BITS-1:0]),
        .clk    (clk),
        .ce_in  (ce)
    );

    // High bits, zero-padded
    fakeram7_64x256 u_macro_high (
        .rd_out (macro_rdata[2*SLOT_MACRO_BITS-1:SLOT_MACRO_BITS]),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (macro_wdata[2*SLOT_MACRO_BITS-1:SLOT_MACRO_BITS]),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else begin : g_no_macro
    $error("hdo_ram_sp: no macro for %0d x %0d", WORDS, BITS);
  end

`else

  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  hdo_ram_sp_model #(
      .WORDS (WORDS),
      .BITS  (BITS),
      .ADDR_W(ADDR_W)
  ) u_model (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`endif

endmodule
