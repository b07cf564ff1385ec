// =============================================================================
// hdo_ram_sp_model.sv : behavioural single-port RAM
// =============================================================================

module hdo_ram_sp_model #(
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

  logic [BITS-1:0] mem[WORDS];

  // Testbenches flip bits in mem to inject errors, and a variable under
  // always_ff may have no other writer, so this process is a plain always.
  always @(posedge clk) begin
    if (ce && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ce && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
