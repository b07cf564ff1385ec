// =============================================================================
// hdo_secded_dec.sv : SECDED syndrome, correction and error flags
// =============================================================================

module hdo_secded_dec #(
    parameter  int DATA_W  = 128,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input logic clk,

    // Stored word, registered after the syndrome
    input logic              enable,
    input logic [CODE_W-1:0] code,

    // Corrected word, one cycle after enable
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable,
    output logic [ CHECK_W:0] syndrome
);

  localparam int LAST_POSITION = DATA_W + CHECK_W;

  // ---------------------------------------------------------------------------
  // Hamming positions
  // ---------------------------------------------------------------------------
  function automatic int unsigned data_position(input int index);
    int unsigned position;
    position = 3;
    for (int step = 0; step < index; step++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(input int check_index);
    logic [DATA_W-1:0] mask;
    int unsigned position;
    for (int index = 0; index < DATA_W; index++) begin
      position = data_position(index);
      mask[index] = ((position >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Syndrome stage
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] fresh_check;
  logic [CHECK_W-1:0] check_syndrome;
  logic parity_flag;

  assign stored_data  = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+:CHECK_W];

  for (genvar check_index = 0; check_index < CHECK_W; check_index++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(check_index);
    assign fresh_check[check_index] = ^(stored_data & MASK);
  end

  assign check_syndrome = stored_check ^ fresh_check;
  assign parity_flag    = ^code;

  logic [ DATA_W-1:0] data_s1;
  logic [CHECK_W-1:0] check_syndrome_s1;
  logic               parity_flag_s1;

  always_ff @(posedge clk) begin
    if (enable) begin
      data_s1           <= stored_data;
      check_syndrome_s1 <= check_syndrome;
      parity_flag_s1    <= parity_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction stage
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] flip;

  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    localparam logic [CHECK_W-1:0] POSITION = CHECK_W'(data_position(index));
    assign flip[index] = parity_flag_s1 && (check_syndrome_s1 == POSITION);
  end

  assign data = data_s1 ^ flip;
  assign corrected = parity_flag_s1 && (int'(check_syndrome_s1) <= LAST_POSITION);
  assign uncorrectable = parity_flag_s1 ? (int'(check_syndrome_s1) > LAST_POSITION)
                                   : (check_syndrome_s1 != '0);
  assign syndrome = {parity_flag_s1, check_syndrome_s1};

endmodule
