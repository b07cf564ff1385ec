// =============================================================================
// hdo_ram_sp_chk.sv : RAM pins move only at rising clock edges
// =============================================================================

module hdo_ram_sp_chk #(
    parameter int WORDS  = 64,
    parameter int BITS   = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              ce,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [  BITS-1:0] wdata
);

  // Pins move only at rising edges
  hdo_ram_pin_chk #(
      .PINS_W(2 + ADDR_W + BITS)
  ) u_pins_chk (
      .clk   (clk),
      .enable(1'b1),
      .pins  ({ce, we, addr, wdata})
  );

  a_write_known :
  assert property (@(posedge clk) ce |-> !$isunknown(we) && !$isunknown(addr));

endmodule

bind hdo_ram_sp hdo_ram_sp_chk #(
    .WORDS (WORDS),
    .BITS  (BITS),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
