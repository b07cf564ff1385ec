// =============================================================================
// hdo_secded_enc.sv : SECDED check and parity generator
// =============================================================================

module hdo_secded_enc #(
    parameter  int DATA_W  = 128,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // ---------------------------------------------------------------------------
  // Check-bit masks
  // ---------------------------------------------------------------------------

  // Data bit i sits at the (i+1)-th position from 3 up that is not a power of two
  function automatic logic [DATA_W-1:0] check_mask(input int check_index);
    logic [DATA_W-1:0] mask;
    int unsigned position;
    mask = '0;
    position = 3;
    for (int index = 0; index < DATA_W; index++) begin
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      mask[index] = ((position >> check_index) & 1) != 0;
      position++;
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] parity_mask();
    logic [DATA_W-1:0] mask;
    int unsigned position;
    position = 3;
    for (int index = 0; index < DATA_W; index++) begin
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      mask[index] = ($countones(position) % 2) == 0;
      position++;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Encode
  // ---------------------------------------------------------------------------
  logic [CHECK_W-1:0] check;

  for (genvar bit_index = 0; bit_index < CHECK_W; bit_index++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(bit_index);
    assign check[bit_index] = ^(data & MASK);
  end

  // The overall parity is taken straight from the data bits, each of which
  // counts once plus once for every check bit it feeds, so it does not wait
  // for the check bits.
  localparam logic [DATA_W-1:0] PARITY_MASK = parity_mask();

  assign code = {^(data & PARITY_MASK), check, data};

endmodule

