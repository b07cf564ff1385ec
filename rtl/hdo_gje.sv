// =============================================================================
// hdo_gje.sv : Gauss-Jordan reduction of the working array
// =============================================================================

module hdo_gje #(
    parameter int NMAX = hdo_pkg::NMAX,
    parameter int KMAX = hdo_pkg::KMAX
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Working-array load
    input logic                               ctrl_gje_load_start,
    input logic                               ctrl_gje_load_valid,
    input logic            [$clog2(KMAX)-1:0] ctrl_gje_load_row,
    input logic            [        NMAX-1:0] ctrl_gje_load_data,
    input logic                               ctrl_gje_load_done,
    input hdo_pkg::cause_e                    ctrl_gje_load_cause,

    // Token from ranking
    input logic rank_gje_valid,
    output logic gje_rank_ready,
    input hdo_pkg::token_t rank_gje_token,
    input logic [hdo_pkg::CONTEXTS-1:0][NMAX-1:0][$clog2(NMAX)-1:0] rank_all_perm,

    // Token, reduced array and pivots to re-encoding
    output logic                                         gje_reenc_valid,
    input  logic                                         reenc_gje_ready,
    output hdo_pkg::token_t                              gje_reenc_token,
    output logic            [KMAX-1:0][        NMAX-1:0] gje_reenc_array,
    output logic            [KMAX-1:0][$clog2(KMAX)-1:0] gje_reenc_pivot_row,
    output logic            [KMAX-1:0][$clog2(NMAX)-1:0] gje_reenc_pivot_col
);

  import hdo_pkg::*;

  localparam int POS_W = $clog2(NMAX);
  localparam int ROW_W = $clog2(KMAX);
  localparam int CNT_W = $clog2(KMAX + 1);

  typedef enum logic [1:0] {
    STATE_IDLE = 2'd0,
    STATE_RUN  = 2'd1,
    STATE_OUT  = 2'd2
  } state_e;

  function automatic cause_e merge_cause(input cause_e first, input cause_e second);
    if (first == CAUSE_NONE) begin
      return second;
    end
    if (second == CAUSE_NONE || first < second) begin
      return first;
    end
    return second;
  endfunction

  function automatic logic [ROW_W-1:0] encode_row(input logic [KMAX-1:0] onehot);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int index = 0; index < KMAX; index++) begin
      if (onehot[index]) begin
        row = row | ROW_W'(index);
      end
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Load completion
  // ---------------------------------------------------------------------------
  state_e state;
  logic   idle;
  logic   load_ready;
  cause_e load_cause;
  logic   accept;

  assign idle           = state == STATE_IDLE;
  assign gje_rank_ready = idle && load_ready;
  assign accept         = rank_gje_valid && gje_rank_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
      load_cause <= CAUSE_NONE;
    end else if (ctrl_all_flush) begin
      load_ready <= 1'b0;
      load_cause <= CAUSE_NONE;
    end else if (ctrl_gje_load_done) begin
      load_ready <= 1'b1;
      load_cause <= ctrl_gje_load_cause;
    end else if (accept) begin
      load_ready <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  token_t             token_q;
  cause_e             accept_cause;
  logic               accept_skip;
  logic               job_start;
  logic   [CNT_W-1:0] job_k;
  logic               finish;
  logic               shortfall;

  logic               retire_last_s5;
  logic               pivot_valid_s5;
  logic   [ KMAX-1:0] pivot_onehot_s5;
  logic   [ KMAX-1:0] pivot_colc_s5;
  logic   [POS_W-1:0] pivot_col_s5;
  logic               complete;

  assign accept_cause = merge_cause(rank_gje_token.cause, load_cause);
  assign accept_skip  = accept_cause != CAUSE_NONE;
  assign job_start    = accept && !accept_skip;
  assign job_k        = CNT_W'(rank_gje_token.desc.slot_param.k);
  assign finish       = state == STATE_RUN && (complete || retire_last_s5);
  assign shortfall    = !complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (ctrl_all_flush) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (accept) begin
            state <= accept_skip ? STATE_OUT : STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (finish) begin
            state <= STATE_OUT;
          end
        end
        STATE_OUT: begin
          if (reenc_gje_ready) begin
            state <= STATE_IDLE;
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // The token and the job parameters are taken in every idle cycle, so the
  // last one taken is the accepted token and the port valid reaches only the
  // few flops that start the job.
  always_ff @(posedge clk) begin
    if (idle) begin
      token_q       <= rank_gje_token;
      token_q.cause <= accept_cause;
    end else if (finish && shortfall) begin
      token_q.cause <= CAUSE_RANK;
    end
  end

  assign gje_reenc_valid = state == STATE_OUT;
  assign gje_reenc_token = token_q;

  // ---------------------------------------------------------------------------
  // Column issue in rank order
  // ---------------------------------------------------------------------------
  logic             issuing;
  logic             issue_valid;
  logic             issue_last;
  logic [POS_W-1:0] issue_index;
  logic [POS_W-1:0] last_index;
  logic [POS_W-1:0] issue_col;

  assign issue_valid = issuing && !complete;
  assign issue_last  = issue_index == last_index;
  assign issue_col   = rank_all_perm[token_q.ctx][issue_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing     <= 1'b0;
      issue_index <= '0;
      last_index  <= '0;
    end else if (ctrl_all_flush) begin
      issuing     <= 1'b0;
      issue_index <= '0;
    end else if (idle) begin
      issuing     <= job_start;
      issue_index <= '0;
      last_index  <= POS_W'(rank_gje_token.desc.slot_param.n - 1'b1);
    end else if (issue_valid) begin
      issuing     <= !issue_last;
      issue_index <= issue_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Column pipeline and pivot loop
  // ---------------------------------------------------------------------------
  logic [KMAX-1:0][NMAX-1:0] array;

  hdo_gje_pivot #(
      .NMAX(NMAX),
      .KMAX(KMAX)
  ) u_pivot (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (ctrl_all_flush),
      .job_idle       (idle),
      .job_k          (job_k),
      .issue_valid    (issue_valid),
      .issue_col      (issue_col),
      .issue_last     (issue_last),
      .array          (array),
      .retire_last_s5 (retire_last_s5),
      .pivot_valid_s5 (pivot_valid_s5),
      .pivot_onehot_s5(pivot_onehot_s5),
      .pivot_colc_s5  (pivot_colc_s5),
      .pivot_col_s5   (pivot_col_s5),
      .complete       (complete)
  );

  // ---------------------------------------------------------------------------
  // Working array
  // ---------------------------------------------------------------------------
  logic [NMAX-1:0] pivot_data;

  always_comb begin
    pivot_data = '0;
    for (int row = 0; row < KMAX; row++) begin
      pivot_data = pivot_data | (array[row] & {NMAX{pivot_onehot_s5[row]}});
    end
  end

  // Rows are not reset, because every job clears them with the load start
  always_ff @(posedge clk) begin
    for (int row = 0; row < KMAX; row++) begin
      if (ctrl_gje_load_start) begin
        array[row] <= '0;
      end else if (ctrl_gje_load_valid && ctrl_gje_load_row == ROW_W'(row)) begin
        array[row] <= ctrl_gje_load_data;
      end else if (pivot_valid_s5 && pivot_colc_s5[row] && !pivot_onehot_s5[row]) begin
        array[row] <= array[row] ^ pivot_data;
      end
    end
  end

  assign gje_reenc_array = array;

  // ---------------------------------------------------------------------------
  // Pivot list
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] pivot_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_total <= '0;
    end else if (job_start) begin
      pivot_total <= '0;
    end else if (pivot_valid_s5) begin
      pivot_total <= pivot_total + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < KMAX; entry++) begin
      if (pivot_valid_s5 && pivot_total == CNT_W'(entry)) begin
        gje_reenc_pivot_row[entry] <= encode_row(pivot_onehot_s5);
        gje_reenc_pivot_col[entry] <= pivot_col_s5;
      end
    end
  end

endmodule
