// =============================================================================
// hdo_comb_merge.sv : combining buffer lanes, scaling and compression
// =============================================================================

module hdo_comb_merge
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    // Accepted tokens
    input logic        ingest_all_token_valid_s0,
    input comb_token_t ingest_all_token_s0,

    // Quantizer table
    input comb_table_t ctrl_merge_table,

    // Read data
    input logic [CODES_W-1:0] store_merge_codes_s2,
    input logic [ HALVES-1:0] store_merge_parity_ok_s2,

    // Write requests
    output logic                 merge_store_write_s3,
    output logic                 merge_store_bank_s3,
    output logic [ADDRESS_W-1:0] merge_store_addr_s3,
    output logic [  CODES_W-1:0] merge_store_codes_s3,

    // Output beats
    output logic           merge_egress_push_s3,
    output comb_out_beat_t merge_egress_beat_s3,

    // Events and commits
    output logic         [HALVES-1:0] merge_ctrl_parity_fail_s2,
    output comb_parity_t              merge_ctrl_parity_s2,
    output logic                      merge_ctrl_passed_s3,
    output logic                      merge_ctrl_commit_valid_s4,
    output comb_commit_t              merge_ctrl_commit_s4
);

  localparam int PROCESS_W = comb_process_w(PROCS);
  localparam int INDEX_W = comb_index_w(BEATS_MAX);
  localparam int TOTAL_W = SUM_W + 1;
  localparam int ROUND_W = SUM_W;
  localparam int Y_MAG_W = SOFT_W - 1;
  localparam int LANE_PAD_W = LANE_W - SOFT_W;
  localparam logic [SOFT_W-1:0] SOFT_MIN = {1'b1, {(SOFT_W - 1) {1'b0}}};
  localparam logic signed [TOTAL_W-1:0] TOTAL_MAX = TOTAL_W'(SUM_MAX);
  localparam logic signed [TOTAL_W-1:0] TOTAL_MIN = TOTAL_W'(-SUM_MAX);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  logic                                         valid_s1;
  logic                                         valid_s2;
  logic                                         valid_s3;
  logic                                         write_s3;
  logic                                         commit_load_s3;
  comb_token_t                                  token_s1;
  comb_token_t                                  token_s2;
  // The first and read flags are not needed past s2
  /* verilator lint_off UNUSEDSIGNAL */
  comb_token_t                                  token_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SYMS_PER_BEAT-1:0][  SUM_W-1:0] lane_sum_s2;
  logic        [SYMS_PER_BEAT-1:0][  SUM_W-1:0] lane_sum_s3;
  logic        [   THRESHOLDS-1:0][LEVEL_W-1:0] threshold_s3;

  assign commit_load_s3 = valid_s3 && token_s3.end_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1                   <= 1'b0;
      valid_s2                   <= 1'b0;
      valid_s3                   <= 1'b0;
      merge_ctrl_commit_valid_s4 <= 1'b0;
    end else begin
      valid_s1                   <= ingest_all_token_valid_s0;
      valid_s2                   <= valid_s1;
      valid_s3                   <= valid_s2;
      merge_ctrl_commit_valid_s4 <= commit_load_s3;
    end
  end

  // The write request of s3 is reset from rst_n_ram, so an asynchronous
  // reset never moves it between clock edges
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      write_s3 <= 1'b0;
    end else begin
      write_s3 <= valid_s2 && token_s2.write;
    end
  end

  // Data registers load only with their stage's valid bit and are never read
  // without it, so they go without reset. The thresholds are copied with the
  // token, because the table itself is cleared at once by reset and the codes
  // go to the RAM pin flops. A table write is refused while a packet is in
  // flight, so the copy equals the table whenever a token writes.
  always_ff @(posedge clk) begin
    if (ingest_all_token_valid_s0) begin
      token_s1 <= ingest_all_token_s0;
    end
    if (valid_s1) begin
      token_s2 <= token_s1;
    end
    if (valid_s2) begin
      token_s3     <= token_s2;
      lane_sum_s3  <= lane_sum_s2;
      threshold_s3 <= ctrl_merge_table.threshold;
    end
    if (commit_load_s3) begin
      merge_ctrl_commit_s4.job         <= token_s3.job;
      merge_ctrl_commit_s4.copy        <= token_s3.copy;
      merge_ctrl_commit_s4.frame_error <= token_s3.frame_error;
    end
  end

  // ---------------------------------------------------------------------------
  // s2: decompress and combine
  // ---------------------------------------------------------------------------
  logic [SYMS_PER_BEAT-1:0][ SOFT_W-1:0] lane_soft_s2;
  logic [SYMS_PER_BEAT-1:0][ CODE_W-1:0] lane_code_s2;
  logic [SYMS_PER_BEAT-1:0]              lane_copy_s2;
  logic [SYMS_PER_BEAT-1:0][LEVEL_W-1:0] lane_level_s2;
  logic [SYMS_PER_BEAT-1:0][TOTAL_W-1:0] lane_soft_wide_s2;
  logic [SYMS_PER_BEAT-1:0][TOTAL_W-1:0] lane_total_s2;

  // A failed half decompresses to zero, and so does every lane of a token
  // that does not read
  always_comb begin
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_soft_s2[lane] = token_s2.data[lane*LANE_W+:SOFT_W];
      if (lane_soft_s2[lane] == SOFT_MIN) begin
        lane_soft_s2[lane] = SOFT_MIN + 1'b1;
      end

      lane_code_s2[lane] = store_merge_codes_s2[lane*CODE_W+:CODE_W];
      lane_copy_s2[lane] = token_s2.read && store_merge_parity_ok_s2[lane/HALF_LANES];
      if (lane_copy_s2[lane]) begin
        lane_level_s2[lane] = ctrl_merge_table.level[lane_code_s2[lane][Q_W-1:0]];
      end else begin
        lane_level_s2[lane] = '0;
      end

      lane_soft_wide_s2[lane] = {
        {(TOTAL_W - SOFT_W) {lane_soft_s2[lane][SOFT_W-1]}}, lane_soft_s2[lane]
      };
      if (lane_code_s2[lane][Q_W]) begin
        lane_total_s2[lane] = lane_soft_wide_s2[lane] - TOTAL_W'(lane_level_s2[lane]);
      end else begin
        lane_total_s2[lane] = lane_soft_wide_s2[lane] + TOTAL_W'(lane_level_s2[lane]);
      end

      // Clip to the stored range
      if ($signed(lane_total_s2[lane]) > TOTAL_MAX) begin
        lane_sum_s2[lane] = SUM_W'(SUM_MAX);
      end else if ($signed(lane_total_s2[lane]) < TOTAL_MIN) begin
        lane_sum_s2[lane] = SUM_W'(-SUM_MAX);
      end else begin
        lane_sum_s2[lane] = lane_total_s2[lane][SUM_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s2: parity events
  // ---------------------------------------------------------------------------
  logic read_s2;

  assign read_s2 = valid_s2 && token_s2.read;
  assign merge_ctrl_parity_fail_s2 = {HALVES{read_s2}} & ~store_merge_parity_ok_s2;
  assign merge_ctrl_parity_s2.proc = token_s2.job.proc;
  assign merge_ctrl_parity_s2.index = token_s2.index;

  // ---------------------------------------------------------------------------
  // s3: output scaling and compression
  // ---------------------------------------------------------------------------
  logic [SYMS_PER_BEAT-1:0]              lane_negative_s3;
  logic [SYMS_PER_BEAT-1:0][LEVEL_W-1:0] lane_mag_s3;
  logic [SYMS_PER_BEAT-1:0][ROUND_W-1:0] lane_round_s3;
  logic [SYMS_PER_BEAT-1:0][Y_MAG_W-1:0] lane_y_mag_s3;
  logic [SYMS_PER_BEAT-1:0][ SOFT_W-1:0] lane_y_s3;
  logic [SYMS_PER_BEAT-1:0][    Q_W-1:0] lane_q_s3;
  logic [      ROUND_W-1:0]              round_half_s3;
  logic [       BEAT_W-1:0]              scaled_data_s3;

  // Half of the last bit shifted out, so the shift rounds to nearest
  always_comb begin
    unique case (token_s3.job.shift)
      2'd0: round_half_s3 = ROUND_W'(0);
      2'd1: round_half_s3 = ROUND_W'(1);
      2'd2: round_half_s3 = ROUND_W'(2);
      default: round_half_s3 = ROUND_W'(4);
    endcase
  end

  always_comb begin
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_negative_s3[lane] = lane_sum_s3[lane][SUM_W-1];
      lane_mag_s3[lane] = lane_negative_s3[lane] ? LEVEL_W'(-lane_sum_s3[lane]) :
          LEVEL_W'(lane_sum_s3[lane]);

      // Output value, saturated at Y_MAX
      lane_round_s3[lane] = (ROUND_W'(lane_mag_s3[lane]) + round_half_s3) >> token_s3.job.shift;
      if (lane_round_s3[lane] > ROUND_W'(Y_MAX)) begin
        lane_y_mag_s3[lane] = Y_MAG_W'(Y_MAX);
      end else begin
        lane_y_mag_s3[lane] = lane_round_s3[lane][Y_MAG_W-1:0];
      end
      lane_y_s3[lane] = lane_negative_s3[lane] ? -{1'b0, lane_y_mag_s3[lane]} :
          {1'b0, lane_y_mag_s3[lane]};
      scaled_data_s3[lane*LANE_W+:LANE_W] = {{LANE_PAD_W{1'b0}}, lane_y_s3[lane]};

      // Level: thresholds at or below the magnitude, in any order
      lane_q_s3[lane] = '0;
      for (int level = 0; level < THRESHOLDS; level++) begin
        if (threshold_s3[level] <= lane_mag_s3[lane]) begin
          lane_q_s3[lane] = lane_q_s3[lane] + 1'b1;
        end
      end
      merge_store_codes_s3[lane*CODE_W+:CODE_W] = {lane_negative_s3[lane], lane_q_s3[lane]};
    end
  end

  // ---------------------------------------------------------------------------
  // s3: requests
  // ---------------------------------------------------------------------------
  assign merge_store_write_s3 = write_s3;
  assign merge_store_bank_s3 = token_s3.index[0];
  assign merge_store_addr_s3 = {token_s3.job.proc[PROCESS_W-1:0], token_s3.index[INDEX_W-1:1]};

  assign merge_egress_push_s3 = valid_s3 && token_s3.beat;
  assign merge_egress_beat_s3.data = token_s3.pass ? token_s3.data : scaled_data_s3;
  assign merge_egress_beat_s3.last = token_s3.last;
  assign merge_egress_beat_s3.down = token_s3.down;

  assign merge_ctrl_passed_s3 = merge_egress_push_s3 && token_s3.pass;

endmodule
