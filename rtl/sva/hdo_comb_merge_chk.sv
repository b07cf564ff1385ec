// =============================================================================
// hdo_comb_merge_chk.sv : lane pipeline timing, format and value assertions
// =============================================================================

module hdo_comb_merge_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX),
    localparam int PROCESS_W = comb_process_w(PROCS),
    localparam int INDEX_W   = comb_index_w(BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic        ingest_all_token_valid_s0,
    input comb_token_t ingest_all_token_s0,
    input comb_table_t ctrl_merge_table,

    input logic [HALVES-1:0] store_merge_parity_ok_s2,

    input logic                 merge_store_write_s3,
    input logic                 merge_store_bank_s3,
    input logic [ADDRESS_W-1:0] merge_store_addr_s3,
    input logic [  CODES_W-1:0] merge_store_codes_s3,

    input logic           merge_egress_push_s3,
    input comb_out_beat_t merge_egress_beat_s3,

    input logic         [HALVES-1:0] merge_ctrl_parity_fail_s2,
    input comb_parity_t              merge_ctrl_parity_s2,
    input logic                      merge_ctrl_passed_s3,
    input logic                      merge_ctrl_commit_valid_s4,
    input comb_commit_t              merge_ctrl_commit_s4,

    // internal state
    input logic [SYMS_PER_BEAT-1:0][  SUM_W-1:0] lane_sum_s3,
    input logic [   THRESHOLDS-1:0][LEVEL_W-1:0] threshold_s3
);

  localparam logic [SOFT_W-1:0] SOFT_MIN = {1'b1, {(SOFT_W - 1) {1'b0}}};
  localparam int PAD_W = LANE_W - SOFT_W;
  localparam logic [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Accepted tokens by stage
  // ---------------------------------------------------------------------------
  logic        [HALVES-1:0] parity_ok_s3;
  logic                     accepted_s1;
  logic                     accepted_s2;
  logic                     accepted_s3;
  logic                     accepted_s4;
  comb_token_t              token_s1;
  comb_token_t              token_s2;
  comb_token_t              token_s3;
  // Only the commit fields are compared in s4
  /* verilator lint_off UNUSEDSIGNAL */
  comb_token_t              token_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     read_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_s1 <= 1'b0;
      accepted_s2 <= 1'b0;
      accepted_s3 <= 1'b0;
      accepted_s4 <= 1'b0;
    end else begin
      accepted_s1 <= ingest_all_token_valid_s0;
      accepted_s2 <= accepted_s1;
      accepted_s3 <= accepted_s2;
      accepted_s4 <= accepted_s3;
    end
  end

  always_ff @(posedge clk) begin
    token_s1     <= ingest_all_token_s0;
    token_s2     <= token_s1;
    token_s3     <= token_s2;
    token_s4     <= token_s3;
    parity_ok_s3 <= store_merge_parity_ok_s2;
  end

  assign read_s2 = accepted_s2 && token_s2.read;

  // Lanes whose stored value counts as zero: a token that does not read, or a
  // half that failed its parity check
  logic [SYMS_PER_BEAT-1:0] lane_plain_s3;

  always_comb begin
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      lane_plain_s3[lane] = !token_s3.read || !parity_ok_s3[lane/HALF_LANES];
    end
  end

  // ---------------------------------------------------------------------------
  // Incoming tokens
  // ---------------------------------------------------------------------------
  a_read_uses_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_all_token_valid_s0 && ingest_all_token_s0.read |->
      ingest_all_token_s0.beat && !ingest_all_token_s0.pass &&
      ingest_all_token_s0.copy == COPY_USED &&
      ingest_all_token_s0.job.op inside {OP_COMBINE, OP_FINAL});

  a_write_stores :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_all_token_valid_s0 && ingest_all_token_s0.write |->
      ingest_all_token_s0.beat && !ingest_all_token_s0.pass &&
      ingest_all_token_s0.job.op inside {OP_STORE, OP_COMBINE});

  // The table may change only while no packet beat is inside s1 to s3. A
  // packet admitted in the cycle of a table write already sees the new table.
  a_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_all_token_valid_s0 && ingest_all_token_s0.beat && !ingest_all_token_s0.pass |->
      ##2 $stable(
      ctrl_merge_table
  ) ##1 $stable(
      ctrl_merge_table
  ));

  // ---------------------------------------------------------------------------
  // Pipeline timing
  // ---------------------------------------------------------------------------
  a_push_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_egress_push_s3 == (accepted_s3 && token_s3.beat));

  a_push_framing :
  assert property (@(posedge clk) disable iff (!rst_n) merge_egress_push_s3 |->
      merge_egress_beat_s3.last == token_s3.last && merge_egress_beat_s3.down == token_s3.down);

  a_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctrl_passed_s3 == (merge_egress_push_s3 && token_s3.pass));

  a_write_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_store_write_s3 == (accepted_s3 && token_s3.write));

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) merge_store_write_s3 |->
      merge_store_bank_s3 == token_s3.index[0] &&
      merge_store_addr_s3 == {token_s3.job.proc[PROCESS_W-1:0], token_s3.index[INDEX_W-1:1]});

  // The codes of a write are taken under the table that is in force
  a_write_table :
  assert property (@(posedge clk) disable iff (!rst_n) merge_store_write_s3 |->
      threshold_s3 == ctrl_merge_table.threshold);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) merge_store_write_s3 |-> !$isunknown(
      {merge_store_bank_s3, merge_store_addr_s3, merge_store_codes_s3}
  ));

  a_parity_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctrl_parity_fail_s2 == ({HALVES{read_s2}} & ~store_merge_parity_ok_s2));

  a_parity_source :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_parity_fail_s2 != '0 |->
      merge_ctrl_parity_s2.proc == token_s2.job.proc && merge_ctrl_parity_s2.index == token_s2.index);

  a_commit_timing :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_commit_valid_s4 == (accepted_s4 && token_s4.end_packet));

  a_commit_fields :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_commit_valid_s4 |->
      merge_ctrl_commit_s4.job == token_s4.job && merge_ctrl_commit_s4.copy == token_s4.copy &&
      merge_ctrl_commit_s4.frame_error == token_s4.frame_error);

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  a_pass_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_egress_push_s3 && token_s3.pass |-> merge_egress_beat_s3.data == token_s3.data);

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) merge_egress_push_s3 |-> !$isunknown(
      merge_egress_beat_s3
  ));

  for (genvar lane = 0; lane < SYMS_PER_BEAT; lane++) begin : g_lane
    logic [SOFT_W-1:0] in_value;
    logic [SOFT_W-1:0] floor_value;
    logic [LANE_W-1:0] out_lane;
    logic [CODE_W-1:0] code;

    assign in_value    = token_s3.data[lane*LANE_W+:SOFT_W];
    assign floor_value = (in_value == SOFT_MIN) ? SOFT_MIN + 1'b1 : in_value;
    assign out_lane    = merge_egress_beat_s3.data[lane*LANE_W+:LANE_W];
    assign code        = merge_store_codes_s3[lane*CODE_W+:CODE_W];

    a_lane_format :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_egress_push_s3 && !token_s3.pass |->
        out_lane[LANE_W-1:SOFT_W] == '0 && out_lane[SOFT_W-1:0] != SOFT_MIN);

    a_sum_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted_s3 && token_s3.beat && !token_s3.pass |-> lane_sum_s3[lane] != SUM_MIN);

    // Without a stored value, SHIFT 0 gives back the floored input
    a_plain_identity :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_egress_push_s3 && !token_s3.pass && token_s3.job.shift == '0 && lane_plain_s3[lane]
        |-> out_lane == {{PAD_W{1'b0}}, floor_value});

    a_plain_code_sign :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_store_write_s3 && lane_plain_s3[lane] |-> code[CODE_W-1] == floor_value[SOFT_W-1]);

    c_clip_high :
    cover property (@(posedge clk) disable iff (!rst_n)
        merge_egress_push_s3 && !token_s3.pass && lane_sum_s3[lane] == SUM_W'(SUM_MAX));

    c_clip_low :
    cover property (@(posedge clk) disable iff (!rst_n)
        merge_egress_push_s3 && !token_s3.pass && lane_sum_s3[lane] == SUM_W'(-SUM_MAX));
  end

  c_parity_both :
  cover property (@(posedge clk) disable iff (!rst_n) merge_ctrl_parity_fail_s2 == '1);

endmodule

bind hdo_comb_merge hdo_comb_merge_chk #(
    .PROCS    (PROCS),
    .BEATS_MAX(BEATS_MAX)
) u_merge_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ingest_all_token_valid_s0 (ingest_all_token_valid_s0),
    .ingest_all_token_s0       (ingest_all_token_s0),
    .ctrl_merge_table          (ctrl_merge_table),
    .store_merge_parity_ok_s2  (store_merge_parity_ok_s2),
    .merge_store_write_s3      (merge_store_write_s3),
    .merge_store_bank_s3       (merge_store_bank_s3),
    .merge_store_addr_s3       (merge_store_addr_s3),
    .merge_store_codes_s3      (merge_store_codes_s3),
    .merge_egress_push_s3      (merge_egress_push_s3),
    .merge_egress_beat_s3      (merge_egress_beat_s3),
    .merge_ctrl_parity_fail_s2 (merge_ctrl_parity_fail_s2),
    .merge_ctrl_parity_s2      (merge_ctrl_parity_s2),
    .merge_ctrl_passed_s3      (merge_ctrl_passed_s3),
    .merge_ctrl_commit_valid_s4(merge_ctrl_commit_valid_s4),
    .merge_ctrl_commit_s4      (merge_ctrl_commit_s4),
    .lane_sum_s3               (lane_sum_s3),
    .threshold_s3              (threshold_s3)
);
