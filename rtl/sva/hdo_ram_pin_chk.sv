// =============================================================================
// hdo_ram_pin_chk.sv : RAM pin signals move only at rising clock edges
// =============================================================================

module hdo_ram_pin_chk #(
    parameter int PINS_W = 1
) (
    input logic              clk,
    input logic              enable,
    input logic [PINS_W-1:0] pins
);

  // ---------------------------------------------------------------------------
  // Edge time
  // ---------------------------------------------------------------------------
  realtime edge_time;

  initial edge_time = 0.0;

  // Blocking on purpose, so the time is set before any flop updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    edge_time = $realtime;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Changes
  // ---------------------------------------------------------------------------
  always @(pins) begin
    if (($realtime != 0.0) && (enable === 1'b1)) begin
      a_pins_on_edge :
      assert ($realtime == edge_time)
      else
        $error("%m: RAM pin signal changed at %0t, away from the clock edge at %0t", $realtime,
               edge_time);
    end
  end

endmodule
