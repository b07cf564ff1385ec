// =============================================================================
// hdo_metric_tree.sv : pipelined masked sum of small values
// =============================================================================

module hdo_metric_tree #(
    parameter int INPUTS  = 128,
    parameter int VALUE_W = 5,
    parameter int SUM_W   = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_valid,
    input logic [INPUTS-1:0]              in_select,
    input logic [INPUTS-1:0][VALUE_W-1:0] in_value,

    output logic             out_valid,
    output logic [SUM_W-1:0] out_sum
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Each stage adds groups of operands as a carry-save tree and ends in one
  // short carry-propagate add, so only the partial sums are registered. The
  // sum flops have no enable, because out_valid qualifies them and an enable
  // would put the valid bit's fan-out on every data flop.
  localparam int GROUP1 = 8;
  localparam int GROUP2 = 4;
  localparam int COUNT1 = (INPUTS + GROUP1 - 1) / GROUP1;
  localparam int COUNT2 = (COUNT1 + GROUP2 - 1) / GROUP2;
  localparam int GROUP3 = (COUNT2 < 2) ? 2 : COUNT2;

  localparam int WIDTH1 = (VALUE_W + 3 < SUM_W) ? VALUE_W + 3 : SUM_W;
  localparam int WIDTH2 = (WIDTH1 + 2 < SUM_W) ? WIDTH1 + 2 : SUM_W;

  // Operand queues: step j compresses entries 3j to 3j+2 into two new entries
  localparam int QUEUE1 = 3 * GROUP1 - 4;
  localparam int QUEUE2 = 3 * GROUP2 - 4;
  localparam int QUEUE3 = 3 * GROUP3 - 4;

  // ---------------------------------------------------------------------------
  // Stage valid bits
  // ---------------------------------------------------------------------------
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  assign out_valid = valid_s3;

  // ---------------------------------------------------------------------------
  // Stage 1: mask and groups of eight
  // ---------------------------------------------------------------------------
  logic [COUNT1-1:0][WIDTH1-1:0] partial_s1;

  for (genvar group = 0; group < COUNT1; group++) begin : g_stage1
    logic [QUEUE1-1:0][WIDTH1-1:0] queue;
    logic [WIDTH1-1:0]             sum;

    always_comb begin
      queue = '0;
      for (int i = 0; i < GROUP1; i++) begin
        if (group * GROUP1 + i < INPUTS) begin
          if (in_select[group*GROUP1+i]) begin
            queue[i] = WIDTH1'(in_value[group*GROUP1+i]);
          end
        end
      end

      for (int j = 0; j < GROUP1 - 2; j++) begin
        queue[GROUP1+2*j] = queue[3*j] ^ queue[3*j+1] ^ queue[3*j+2];
        queue[GROUP1+2*j+1] = {
          (queue[3*j][WIDTH1-2:0] & queue[3*j+1][WIDTH1-2:0])
              | (queue[3*j][WIDTH1-2:0] & queue[3*j+2][WIDTH1-2:0])
              | (queue[3*j+1][WIDTH1-2:0] & queue[3*j+2][WIDTH1-2:0]),
          1'b0
        };
      end

      sum = queue[QUEUE1-2] + queue[QUEUE1-1];
    end

    always_ff @(posedge clk) begin
      partial_s1[group] <= sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: groups of four
  // ---------------------------------------------------------------------------
  logic [COUNT2-1:0][WIDTH2-1:0] partial_s2;

  for (genvar group = 0; group < COUNT2; group++) begin : g_stage2
    logic [QUEUE2-1:0][WIDTH2-1:0] queue;
    logic [WIDTH2-1:0]             sum;

    always_comb begin
      queue = '0;
      for (int i = 0; i < GROUP2; i++) begin
        if (group * GROUP2 + i < COUNT1) begin
          queue[i] = WIDTH2'(partial_s1[group*GROUP2+i]);
        end
      end

      for (int j = 0; j < GROUP2 - 2; j++) begin
        queue[GROUP2+2*j] = queue[3*j] ^ queue[3*j+1] ^ queue[3*j+2];
        queue[GROUP2+2*j+1] = {
          (queue[3*j][WIDTH2-2:0] & queue[3*j+1][WIDTH2-2:0])
              | (queue[3*j][WIDTH2-2:0] & queue[3*j+2][WIDTH2-2:0])
              | (queue[3*j+1][WIDTH2-2:0] & queue[3*j+2][WIDTH2-2:0]),
          1'b0
        };
      end

      sum = queue[QUEUE2-2] + queue[QUEUE2-1];
    end

    always_ff @(posedge clk) begin
      partial_s2[group] <= sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: final sum
  // ---------------------------------------------------------------------------
  logic [QUEUE3-1:0][SUM_W-1:0] queue3;
  logic [ SUM_W-1:0]            sum3;
  logic [ SUM_W-1:0]            sum_s3;

  always_comb begin
    queue3 = '0;
    for (int i = 0; i < COUNT2; i++) begin
      queue3[i] = SUM_W'(partial_s2[i]);
    end

    for (int j = 0; j < GROUP3 - 2; j++) begin
      queue3[GROUP3+2*j] = queue3[3*j] ^ queue3[3*j+1] ^ queue3[3*j+2];
      queue3[GROUP3+2*j+1] = {
        (queue3[3*j][SUM_W-2:0] & queue3[3*j+1][SUM_W-2:0])
            | (queue3[3*j][SUM_W-2:0] & queue3[3*j+2][SUM_W-2:0])
            | (queue3[3*j+1][SUM_W-2:0] & queue3[3*j+2][SUM_W-2:0]),
        1'b0
      };
    end

    sum3 = queue3[QUEUE3-2] + queue3[QUEUE3-1];
  end

  always_ff @(posedge clk) begin
    sum_s3 <= sum3;
  end

  assign out_sum = sum_s3;

endmodule
