// =============================================================================
// hdo_reset_sync.sv : reset synchronizer for logic and RAM pins
// =============================================================================

module hdo_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,
    output logic rst_n_ram
);

  logic [1:0] sync_stages;
  logic [1:0] ram_stages;

  // Asynchronous assertion, synchronous release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stages <= 2'b00;
    end else begin
      sync_stages <= {sync_stages[0], 1'b1};
    end
  end

  // Both edges synchronous, so a RAM pin never moves between clock edges
  always_ff @(posedge clk) begin
    ram_stages <= {ram_stages[0], rst_n};
  end

  assign rst_n_sync = sync_stages[1];
  assign rst_n_ram  = ram_stages[1];

endmodule
