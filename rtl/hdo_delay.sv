// =============================================================================
// hdo_delay.sv : valid-qualified delay line
// =============================================================================

module hdo_delay #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic [STAGES-1:0]            valid_q;
  logic [STAGES-1:0][WIDTH-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid && !flush;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1] && !flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_q[0] <= in_data;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        data_q[stage] <= data_q[stage-1];
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_data  = data_q[STAGES-1];

endmodule
