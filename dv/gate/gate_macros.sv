// =============================================================================
// gate_macros.sv : RAM macro pin models for netlist simulation
// =============================================================================

// The macros behave as the wrapper's own model, which the RTL tests run on

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  hdo_ram_sp_model #(
      .WORDS(64),
      .BITS (256)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule

module fakeram_256x128 (
    output logic [127:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [127:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  hdo_ram_sp_model #(
      .WORDS(256),
      .BITS (128)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule

module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  hdo_ram_sp_model #(
      .WORDS(256),
      .BITS (34)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
