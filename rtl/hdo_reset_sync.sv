// =============================================================================
// hdo_reset_sync.sv : reset synchronizer for logic and RAM pins
// =============================================================================

module hdo_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,
    output logic rst_n_ram
);

  logic [1:0] ram_stages;
  logic       sync_stage;

  // Both edges synchronous, so a RAM pin never moves between clock edges
  always_ff @(posedge clk) begin
    ram_stages <= {ram_stages[0], rst_n};
  end

  // Asserted at once and released from the RAM chain's first stage, so both
  // resets leave at the same edge. Two separate chains could resolve a rising
  // rst_n at different edges.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage <= 1'b0;
    end else begin
      sync_stage <= ram_stages[0];
    end
  end

  assign rst_n_sync = sync_stage;
  assign rst_n_ram  = ram_stages[1];

endmodule
