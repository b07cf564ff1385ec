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

  // ---------------------------------------------------------------------------
  // Edge time
  // ---------------------------------------------------------------------------
  realtime edge_time;

  initial edge_time = 0.0;

  // Blocking on purpose, so the time is set before any pin flop updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    edge_time = $realtime;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Pin changes
  // ---------------------------------------------------------------------------
  always @(ce or we or addr or wdata) begin
    if ($realtime != 0.0) begin
      a_pins_on_edge :
      assert ($realtime == edge_time)
      else $error("RAM pin changed at %0t, away from the clock edge at %0t", $realtime, edge_time);
    end
  end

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
