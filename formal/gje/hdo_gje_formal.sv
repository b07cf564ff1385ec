// =============================================================================
// hdo_gje_formal.sv : reduction proof harness with shadow transform
// =============================================================================

module hdo_gje_formal
  import hdo_pkg::*;
#(
    parameter int N = 16,
    parameter int K = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic                   ctrl_gje_load_start,
    input logic                   ctrl_gje_load_valid,
    input logic   [$clog2(K)-1:0] ctrl_gje_load_row,
    input logic   [        N-1:0] ctrl_gje_load_data,
    input logic                   ctrl_gje_load_done,
    input cause_e                 ctrl_gje_load_cause,

    input logic                                        rank_gje_valid,
    input token_t                                      rank_gje_token,
    input logic   [CONTEXTS-1:0][N-1:0][$clog2(N)-1:0] rank_all_perm,
    input logic                                        reenc_gje_ready
);

  localparam int POS_W = $clog2(N);
  localparam int ROW_W = $clog2(K);
  localparam int CNT_W = $clog2(K + 1);

  logic                      gje_rank_ready;
  logic                      gje_reenc_valid;
  token_t                    gje_reenc_token;
  logic   [K-1:0][    N-1:0] gje_reenc_array;
  logic   [K-1:0][ROW_W-1:0] gje_reenc_pivot_row;
  logic   [K-1:0][POS_W-1:0] gje_reenc_pivot_col;

  hdo_gje #(
      .NMAX(N),
      .KMAX(K)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_flush     (ctrl_all_flush),
      .ctrl_gje_load_start(ctrl_gje_load_start),
      .ctrl_gje_load_valid(ctrl_gje_load_valid),
      .ctrl_gje_load_row  (ctrl_gje_load_row),
      .ctrl_gje_load_data (ctrl_gje_load_data),
      .ctrl_gje_load_done (ctrl_gje_load_done),
      .ctrl_gje_load_cause(ctrl_gje_load_cause),
      .rank_gje_valid     (rank_gje_valid),
      .gje_rank_ready     (gje_rank_ready),
      .rank_gje_token     (rank_gje_token),
      .rank_all_perm      (rank_all_perm),
      .gje_reenc_valid    (gje_reenc_valid),
      .reenc_gje_ready    (reenc_gje_ready),
      .gje_reenc_token    (gje_reenc_token),
      .gje_reenc_array    (gje_reenc_array),
      .gje_reenc_pivot_row(gje_reenc_pivot_row),
      .gje_reenc_pivot_col(gje_reenc_pivot_col)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic load_open;
  logic job_loaded;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_all_flush) begin
      load_open  <= 1'b0;
      job_loaded <= 1'b0;
    end else if (ctrl_gje_load_start) begin
      load_open <= 1'b1;
    end else if (ctrl_gje_load_done) begin
      load_open  <= 1'b0;
      job_loaded <= load_open;
    end
  end

  // The array has one owner, so loads arrive only while the unit is idle.
  // Only a job with a configuration error skips the load start.
  always_comb begin
    assume (started == rst_n);
    if (ctrl_gje_load_start || ctrl_gje_load_valid) begin
      assume (dut.idle && !dut.load_ready);
    end
    if (ctrl_gje_load_valid) begin
      assume (load_open && !ctrl_gje_load_start);
    end
    if (rank_gje_valid && !job_loaded) begin
      assume (rank_gje_token.cause == CAUSE_CONFIG);
    end
    if (ctrl_gje_load_done) begin
      assume (!dut.load_ready && !ctrl_gje_load_start);
    end
    if (rank_gje_valid) begin
      assume (rank_gje_token.desc.slot_param.k >= 1);
      assume (rank_gje_token.desc.slot_param.k <= K);
      assume (rank_gje_token.desc.slot_param.n >= N_W'(rank_gje_token.desc.slot_param.k));
      assume (rank_gje_token.desc.slot_param.n <= N);
    end
  end

  // ---------------------------------------------------------------------------
  // Column counts
  // ---------------------------------------------------------------------------
  logic           reduced;
  logic [POS_W:0] processed_count;
  logic [POS_W:0] deferred_count;
  logic           retire_q;
  logic           deferred_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduced         <= 1'b0;
      processed_count <= '0;
      deferred_count  <= '0;
      retire_q        <= 1'b0;
      deferred_q      <= 1'b0;
    end else begin
      retire_q   <= dut.u_pivot.retire && !ctrl_all_flush && !dut.job_start;
      deferred_q <= dut.u_pivot.retire && !dut.u_pivot.found && !ctrl_all_flush && !dut.job_start;
      if (ctrl_gje_load_start || ctrl_all_flush) begin
        reduced <= 1'b0;
      end
      if (dut.job_start) begin
        reduced         <= 1'b1;
        processed_count <= '0;
        deferred_count  <= '0;
      end else begin
        processed_count <= processed_count + (POS_W + 1)'(retire_q);
        deferred_count  <= deferred_count + (POS_W + 1)'(deferred_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow transform
  // ---------------------------------------------------------------------------
  logic [K-1:0][N-1:0] loaded;
  logic [K-1:0][K-1:0] transform;
  logic                shadow_live;
  logic [K-1:0]        pivot_transform;

  always_comb begin
    pivot_transform = '0;
    for (int row = 0; row < K; row++) begin
      if (dut.pivot_onehot_s5[row]) begin
        pivot_transform = pivot_transform | transform[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= 1'b0;
    end else if (ctrl_gje_load_start) begin
      shadow_live <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < K; row++) begin
      if (ctrl_gje_load_start) begin
        loaded[row]    <= '0;
        transform[row] <= K'(1) << row;
      end else if (ctrl_gje_load_valid && ctrl_gje_load_row == ROW_W'(row)) begin
        loaded[row] <= ctrl_gje_load_data;
      end else if (dut.pivot_valid_s5 && dut.pivot_colc_s5[row] && !dut.pivot_onehot_s5[row]) begin
        transform[row] <= transform[row] ^ pivot_transform;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic row_space_ok;
  logic units_ok;
  logic [N-1:0] product;

  always_comb begin
    row_space_ok = 1'b1;
    for (int row = 0; row < K; row++) begin
      product = '0;
      for (int term = 0; term < K; term++) begin
        if (transform[row][term]) begin
          product = product ^ loaded[term];
        end
      end
      if (product != gje_reenc_array[row]) begin
        row_space_ok = 1'b0;
      end
    end
  end

  always_comb begin
    units_ok = 1'b1;
    for (int entry = 0; entry < K; entry++) begin
      if (CNT_W'(entry) < dut.pivot_total) begin
        for (int row = 0; row < K; row++) begin
          if (gje_reenc_array[row][gje_reenc_pivot_col[entry]]
              != (gje_reenc_pivot_row[entry] == ROW_W'(row))) begin
            units_ok = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive helpers
  // ---------------------------------------------------------------------------
  // Columns in flight equal the array column once the pivots ahead of them
  // have landed, which is what makes the properties above inductive.
  function automatic logic [K-1:0] column_of(input logic [POS_W-1:0] column);
    logic [K-1:0] bits;
    for (int row = 0; row < K; row++) begin
      bits[row] = gje_reenc_array[row][column];
    end
    return bits;
  endfunction

  function automatic logic [K-1:0] fix(input logic [K-1:0] column, input logic valid,
                                       input logic [K-1:0] onehot, input logic [K-1:0] colc);
    return valid && (column & onehot) != '0 ? column ^ (colc & ~onehot) : column;
  endfunction

  logic [K-1:0] listed_rows;
  logic [K-1:0] pending_row;

  always_comb begin
    listed_rows = '0;
    for (int entry = 0; entry < K; entry++) begin
      if (CNT_W'(entry) < dut.pivot_total) begin
        listed_rows = listed_rows | (K'(1) << gje_reenc_pivot_row[entry]);
      end
    end
    pending_row = dut.pivot_valid_s5 ? dut.pivot_onehot_s5 : '0;
  end

  logic run;
  logic in_flight;

  assign run = !dut.idle && !dut.gje_reenc_valid;
  assign in_flight = dut.u_pivot.valid_s1 || dut.u_pivot.valid_s2 || dut.u_pivot.valid_s3
      || dut.u_pivot.valid_s4;

  logic identity;

  always_comb begin
    identity = 1'b1;
    for (int row = 0; row < K; row++) begin
      if (transform[row] != K'(1) << row) begin
        identity = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && load_open) begin
      h_load_open : assert (shadow_live && identity && dut.idle && !dut.load_ready && !reduced);
    end
    if (rst_n) begin
      h_run_reduced : assert (!run || reduced);
      h_quiet : assert (run || dut.complete || !(in_flight || dut.issuing));
      h_last1 : assert (!(dut.u_pivot.valid_s1 && dut.u_pivot.last_s1) || !dut.issuing);
      h_last2 :
      assert (!(dut.u_pivot.valid_s2 && dut.u_pivot.last_s2)
              || !(dut.issuing || dut.u_pivot.valid_s1));
      h_last3 :
      assert (!(dut.u_pivot.valid_s3 && dut.u_pivot.last_s3)
              || !(dut.issuing || dut.u_pivot.valid_s1 || dut.u_pivot.valid_s2));
      h_last4 :
      assert (!(dut.u_pivot.valid_s4 && dut.u_pivot.last_s4)
              || !(dut.issuing || dut.u_pivot.valid_s1 || dut.u_pivot.valid_s2
                   || dut.u_pivot.valid_s3));
      h_last5 : assert (!dut.retire_last_s5 || !(dut.issuing || in_flight));
      h_late_row : assert (dut.u_pivot.late_onehot_s5 == pending_row);
    end
    if (rst_n && dut.pivot_valid_s5) begin
      h_pending_live : assert (reduced && !dut.idle);
      h_pending_onehot :
      assert ((dut.pivot_onehot_s5 & (dut.pivot_onehot_s5 - 1'b1)) == '0
              && (dut.pivot_onehot_s5 & dut.pivot_colc_s5) != '0);
      h_pending_column : assert (column_of(dut.pivot_col_s5) == dut.pivot_colc_s5);
      h_pending_new : assert ((dut.pivot_onehot_s5 & listed_rows) == '0);
      h_pending_room : assert (dut.pivot_total < CNT_W'(K));
    end
    // The loop state is reloaded in every idle cycle, so it follows the
    // pivot list only while a job runs
    if (rst_n && run) begin
      h_mask : assert (dut.u_pivot.pivot_mask == (listed_rows | pending_row));
      h_count : assert (dut.u_pivot.pivot_count == dut.pivot_total + CNT_W'(dut.pivot_valid_s5));
      h_complete :
      assert (dut.complete == (dut.u_pivot.pivot_count == dut.u_pivot.k_minus_one + 1'b1));
      h_count_bound : assert (dut.u_pivot.pivot_count <= dut.u_pivot.k_minus_one + 1'b1);
      h_k_bound : assert (dut.u_pivot.k_minus_one < CNT_W'(K));
    end
    if (rst_n && reduced) begin
      h_retire : assert (retire_q == (dut.pivot_valid_s5 || deferred_q));
      h_retire_kind : assert (!(dut.pivot_valid_s5 && deferred_q));
      if (dut.u_pivot.valid_s4 && !dut.complete) begin
        h_stage4 : assert (dut.u_pivot.column_s4 == column_of(dut.u_pivot.col_s4));
      end
      if (dut.u_pivot.valid_s3 && !dut.complete) begin
        h_stage3 :
        assert (fix(
            dut.u_pivot.column_s3, 1'b1, dut.u_pivot.late_onehot_s6, dut.u_pivot.pivot_colc_s6
        ) == column_of(
            dut.u_pivot.col_s3
        ));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && reduced) begin
      p_pivot_units : assert (units_ok);
      p_pivots_plus_deferred :
      assert ((POS_W + 1)'(dut.pivot_total) + deferred_count == processed_count);
    end
    if (rst_n && shadow_live) begin
      p_row_space : assert (row_space_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_four_pivots : cover (reduced && dut.pivot_total >= 4);
      c_late_pivot : cover (dut.u_pivot.take && dut.u_pivot.late_bit);
      c_deferred : cover (reduced && deferred_count >= 2 && dut.pivot_total >= 2);
      c_shortfall : cover (dut.finish && dut.shortfall);
      c_flush_run : cover (run && ctrl_all_flush && dut.pivot_total >= 1);
    end
  end

endmodule
