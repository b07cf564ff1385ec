// =============================================================================
// hdo_cand_codeword.sv : base codeword XOR selected window rows
// =============================================================================

module hdo_cand_codeword #(
    parameter int NMAX   = hdo_pkg::NMAX,
    parameter int WINDOW = hdo_pkg::WINDOW
) (
    input  logic [  NMAX-1:0]           in_base,
    input  logic [WINDOW-1:0][NMAX-1:0] in_rows,
    input  logic [WINDOW-1:0]           in_mask,
    output logic [  NMAX-1:0]           out_codeword
);

  // Balanced tree, so the 24-row XOR stays log-depth
  function automatic logic [NMAX-1:0] select_xor(input logic [WINDOW-1:0][NMAX-1:0] rows,
                                                 input logic [WINDOW-1:0] mask);
    logic [WINDOW-1:0][NMAX-1:0] terms;
    for (int row = 0; row < WINDOW; row++) begin
      terms[row] = rows[row] & {NMAX{mask[row]}};
    end
    for (int span = 1; span < WINDOW; span = span * 2) begin
      for (int row = 0; row + span < WINDOW; row = row + 2 * span) begin
        terms[row] = terms[row] ^ terms[row+span];
      end
    end
    return terms[0];
  endfunction

  assign out_codeword = in_base ^ select_xor(in_rows, in_mask);

endmodule
