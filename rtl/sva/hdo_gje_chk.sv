// =============================================================================
// hdo_gje_chk.sv : reduction handshakes, pivots and row space
// =============================================================================

module hdo_gje_chk #(
    parameter int NMAX = hdo_pkg::NMAX,
    parameter int KMAX = hdo_pkg::KMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Load port
    input logic                    ctrl_gje_load_start,
    input logic                    ctrl_gje_load_valid,
    input logic [$clog2(KMAX)-1:0] ctrl_gje_load_row,
    input logic [        NMAX-1:0] ctrl_gje_load_data,
    input logic                    ctrl_gje_load_done,

    // Token handshakes
    input logic            rank_gje_valid,
    input logic            gje_rank_ready,
    input hdo_pkg::token_t rank_gje_token,
    input logic            gje_reenc_valid,
    input logic            reenc_gje_ready,
    input hdo_pkg::token_t gje_reenc_token,

    // Results
    input logic [hdo_pkg::CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_perm,
    input logic [KMAX-1:0][NMAX-1:0] gje_reenc_array,
    input logic [KMAX-1:0][$clog2(KMAX)-1:0] gje_reenc_pivot_row,
    input logic [KMAX-1:0][$clog2(NMAX)-1:0] gje_reenc_pivot_col,

    // Internal state
    input logic                      idle,
    input logic                      load_ready,
    input logic                      job_start,
    input logic                      finish,
    input logic [$clog2(KMAX+1)-1:0] pivot_total,
    input logic                      pipe_busy,
    input logic                      retire,
    input logic                      found,
    input logic [  $clog2(NMAX)-1:0] retire_col,
    input logic                      pivot_valid_s5,
    input logic [          KMAX-1:0] pivot_onehot_s5,
    input logic [          KMAX-1:0] pivot_colc_s5,
    input logic [          KMAX-1:0] late_onehot_s5,
    input logic [          KMAX-1:0] pivot_mask
);

  localparam int POS_W = $clog2(NMAX);
  localparam int ROW_W = $clog2(KMAX);
  localparam int CNT_W = $clog2(KMAX + 1);

  // ---------------------------------------------------------------------------
  // Job bookkeeping
  // ---------------------------------------------------------------------------
  logic             job_ctx;
  logic [POS_W-1:0] job_last;
  logic [CNT_W-1:0] job_k;
  logic             reduced;
  logic [  POS_W:0] retired_count;
  logic [  POS_W:0] processed_count;
  logic [  POS_W:0] deferred_count;
  logic             retire_q;
  logic             deferred_q;
  logic [POS_W-1:0] deferred_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ctx         <= 1'b0;
      job_last        <= '0;
      job_k           <= '0;
      reduced         <= 1'b0;
      retired_count   <= '0;
      processed_count <= '0;
      deferred_count  <= '0;
      retire_q        <= 1'b0;
      deferred_q      <= 1'b0;
      deferred_col_q  <= '0;
    end else begin
      retire_q       <= retire && !ctrl_all_flush && !job_start;
      deferred_q     <= retire && !found && !ctrl_all_flush && !job_start;
      deferred_col_q <= retire_col;
      if (ctrl_gje_load_start || ctrl_all_flush) begin
        reduced <= 1'b0;
      end
      if (job_start) begin
        job_ctx         <= rank_gje_token.ctx;
        job_last        <= POS_W'(rank_gje_token.desc.slot_param.n - 1'b1);
        job_k           <= CNT_W'(rank_gje_token.desc.slot_param.k);
        reduced         <= 1'b1;
        retired_count   <= '0;
        processed_count <= '0;
        deferred_count  <= '0;
      end else begin
        retired_count   <= retired_count + (POS_W + 1)'(retire);
        processed_count <= processed_count + (POS_W + 1)'(retire_q);
        deferred_count  <= deferred_count + (POS_W + 1)'(deferred_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow transform
  // ---------------------------------------------------------------------------
  // Rows are checked against T * loaded, with T taking every row operation
  logic [KMAX-1:0][NMAX-1:0] loaded;
  logic [KMAX-1:0][KMAX-1:0] transform;
  logic                      shadow_live;
  logic [KMAX-1:0][NMAX-1:0] product;
  logic [KMAX-1:0]           pivot_transform;
  logic                      row_space_ok;

  always_comb begin
    pivot_transform = '0;
    for (int row = 0; row < KMAX; row++) begin
      if (pivot_onehot_s5[row]) begin
        pivot_transform = pivot_transform | transform[row];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live <= 1'b0;
    end else if (ctrl_gje_load_start) begin
      shadow_live <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < KMAX; row++) begin
      if (ctrl_gje_load_start) begin
        loaded[row]    <= '0;
        transform[row] <= KMAX'(1) << row;
      end else if (ctrl_gje_load_valid && ctrl_gje_load_row == ROW_W'(row)) begin
        loaded[row] <= ctrl_gje_load_data;
      end else if (pivot_valid_s5 && pivot_colc_s5[row] && !pivot_onehot_s5[row]) begin
        transform[row] <= transform[row] ^ pivot_transform;
      end
    end
  end

  always_comb begin
    row_space_ok = 1'b1;
    for (int row = 0; row < KMAX; row++) begin
      product[row] = '0;
      for (int term = 0; term < KMAX; term++) begin
        if (transform[row][term]) begin
          product[row] = product[row] ^ loaded[term];
        end
      end
      if (product[row] != gje_reenc_array[row]) begin
        row_space_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pivot columns and deferred columns
  // ---------------------------------------------------------------------------
  logic units_ok;
  logic deferred_ok;

  always_comb begin
    units_ok = 1'b1;
    for (int entry = 0; entry < KMAX; entry++) begin
      if (CNT_W'(entry) < pivot_total) begin
        for (int row = 0; row < KMAX; row++) begin
          if (gje_reenc_array[row][gje_reenc_pivot_col[entry]]
              != (gje_reenc_pivot_row[entry] == ROW_W'(row))) begin
            units_ok = 1'b0;
          end
        end
      end
    end
  end

  // A deferred column has nothing left outside the pivot rows once the
  // pivots found before it have landed, one cycle after it retires.
  always_comb begin
    deferred_ok = 1'b1;
    for (int row = 0; row < KMAX; row++) begin
      if (!pivot_mask[row] && gje_reenc_array[row][deferred_col_q]) begin
        deferred_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes and load protocol
  // ---------------------------------------------------------------------------
  a_rank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rank_gje_valid && !gje_rank_ready && !ctrl_all_flush
    |=> rank_gje_valid && $stable(
      rank_gje_token
  ));

  a_reenc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gje_reenc_valid && !reenc_gje_ready && !ctrl_all_flush
    |=> gje_reenc_valid && $stable(
      gje_reenc_token
  ));

  a_reenc_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gje_reenc_valid && !ctrl_gje_load_start
    |=> $stable(
      gje_reenc_array
  ) && $stable(
      gje_reenc_pivot_row
  ) && $stable(
      gje_reenc_pivot_col
  ));

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_gje_load_start || ctrl_gje_load_valid |-> idle && !load_ready);

  a_load_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_gje_load_done |-> !load_ready);

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gje_rank_ready |-> idle);

  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !pipe_busy);

  // ---------------------------------------------------------------------------
  // Reduction invariants
  // ---------------------------------------------------------------------------
  a_pivot_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_valid_s5 |-> $onehot(
      pivot_onehot_s5
  ) && (pivot_onehot_s5 & pivot_colc_s5) != '0);

  a_late_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_onehot_s5 == (pivot_valid_s5 ? pivot_onehot_s5 : '0));

  a_pivot_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !reduced || pivot_total <= job_k);

  a_columns_in_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> retire_col == rank_all_perm[job_ctx][retired_count[POS_W-1:0]]
               && retired_count <= (POS_W + 1)'(job_last));

  a_pivots_plus_deferred :
  assert property (@(posedge clk) disable iff (!rst_n)
    reduced |-> (POS_W + 1)'(pivot_total) + deferred_count == processed_count);

  a_finish_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish |=> pivot_total == job_k || processed_count == (POS_W + 1)'(job_last) + 1'b1);

  a_pivot_units :
  assert property (@(posedge clk) disable iff (!rst_n) reduced |-> units_ok);

  a_deferred_dependent :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_q |-> deferred_ok);

  a_row_space :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_live |-> row_space_ok);

endmodule

bind hdo_gje hdo_gje_chk #(
    .NMAX(NMAX),
    .KMAX(KMAX)
) u_gje_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_all_flush(ctrl_all_flush),
    .ctrl_gje_load_start(ctrl_gje_load_start),
    .ctrl_gje_load_valid(ctrl_gje_load_valid),
    .ctrl_gje_load_row(ctrl_gje_load_row),
    .ctrl_gje_load_data(ctrl_gje_load_data),
    .ctrl_gje_load_done(ctrl_gje_load_done),
    .rank_gje_valid(rank_gje_valid),
    .gje_rank_ready(gje_rank_ready),
    .rank_gje_token(rank_gje_token),
    .gje_reenc_valid(gje_reenc_valid),
    .reenc_gje_ready(reenc_gje_ready),
    .gje_reenc_token(gje_reenc_token),
    .rank_all_perm(rank_all_perm),
    .gje_reenc_array(gje_reenc_array),
    .gje_reenc_pivot_row(gje_reenc_pivot_row),
    .gje_reenc_pivot_col(gje_reenc_pivot_col),
    .idle(idle),
    .load_ready(load_ready),
    .job_start(job_start),
    .finish(finish),
    .pivot_total(pivot_total),
    .pipe_busy(u_pivot.valid_s1 || u_pivot.valid_s2 || u_pivot.valid_s3 || u_pivot.valid_s4),
    .retire(u_pivot.retire),
    .found(u_pivot.found),
    .retire_col(u_pivot.col_s4),
    .pivot_valid_s5(pivot_valid_s5),
    .pivot_onehot_s5(pivot_onehot_s5),
    .pivot_colc_s5(pivot_colc_s5),
    .late_onehot_s5(u_pivot.late_onehot_s5),
    .pivot_mask(u_pivot.pivot_mask)
);
