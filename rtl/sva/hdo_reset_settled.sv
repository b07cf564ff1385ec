// =============================================================================
// hdo_reset_settled.sv : checker-side flag, high from the second edge after
// rst_n rises
// =============================================================================
// A reset shorter than the specified two cycles reaches the flops reset from
// rst_n_ram only at the edge that releases rst_n, where they are still sampled
// from before it. Properties on those flops take this flag in their
// antecedent, so they start one cycle after such a reset.

module hdo_reset_settled (
    input  logic clk,
    input  logic rst_n,
    output logic settled
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

endmodule
