// =============================================================================
// hdo_reenc_chk.sv : re-encoding handshake and bank checks
// =============================================================================

module hdo_reenc_chk #(
    parameter int NMAX   = hdo_pkg::NMAX,
    parameter int KMAX   = hdo_pkg::KMAX,
    parameter int WINDOW = hdo_pkg::WINDOW
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic                                                      gje_reenc_valid,
    input logic                                                      reenc_gje_ready,
    input hdo_pkg::token_t                                           gje_reenc_token,
    input logic            [             KMAX-1:0][        NMAX-1:0] gje_reenc_array,
    input logic            [             KMAX-1:0][$clog2(KMAX)-1:0] gje_reenc_pivot_row,
    input logic            [             KMAX-1:0][$clog2(NMAX)-1:0] gje_reenc_pivot_col,
    input logic            [hdo_pkg::CONTEXTS-1:0][        NMAX-1:0] ingest_all_hd,

    input logic [hdo_pkg::CONTEXTS-1:0][WINDOW-1:0][NMAX-1:0] reenc_cand_window,
    input logic [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_cand_base,
    input logic [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_stop_mrb,

    input logic            reenc_cand_valid,
    input logic            cand_reenc_ready,
    input hdo_pkg::token_t reenc_cand_token
);

  import hdo_pkg::CONTEXTS;
  import hdo_pkg::K_W;
  import hdo_pkg::CAUSE_NONE;
  import hdo_pkg::token_t;

  // Accept to offer, two rows a cycle plus the pipeline
  localparam int OFFER_BOUND = KMAX / 2 + 6;

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, so a flush pulse from a flop does not
  // disable an attempt that sampled it. Properties that span a flush name it.
  logic quiet;
  logic in_reset;
  assign quiet    = rst_n && !ctrl_all_flush;

  // Reset goes through a net, or lint takes rst_n for a synchronous reset
  assign in_reset = !rst_n;

  default disable iff (in_reset);

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  logic   accept;
  logic   hand_off;
  logic   held_q;
  logic   offered_q;
  token_t held_token_q;
  logic   held_plain;

  assign accept     = gje_reenc_valid && reenc_gje_ready;
  assign hand_off   = reenc_cand_valid && cand_reenc_ready;
  assign held_plain = held_q && (held_token_q.cause == CAUSE_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      offered_q <= 1'b0;
    end else if (ctrl_all_flush) begin
      held_q    <= 1'b0;
      offered_q <= 1'b0;
    end else if (accept) begin
      held_q    <= 1'b1;
      offered_q <= 1'b0;
    end else if (hand_off) begin
      held_q    <= 1'b0;
      offered_q <= 1'b0;
    end else if (reenc_cand_valid) begin
      offered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      held_token_q <= gje_reenc_token;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference re-encoding
  // ---------------------------------------------------------------------------
  logic [  NMAX-1:0]           expect_base;
  logic [  NMAX-1:0]           expect_mrb;
  logic [WINDOW-1:0][NMAX-1:0] expect_window;

  always_comb begin
    int k;
    k             = int'(held_token_q.desc.slot_param.k);
    expect_base   = '0;
    expect_mrb    = '0;
    expect_window = '0;
    for (int pivot = 0; pivot < KMAX; pivot++) begin
      if (pivot < k) begin
        expect_mrb[gje_reenc_pivot_col[pivot]] = 1'b1;
        if (ingest_all_hd[held_token_q.ctx][gje_reenc_pivot_col[pivot]]) begin
          expect_base = expect_base ^ gje_reenc_array[gje_reenc_pivot_row[pivot]];
        end
        if (k - 1 - pivot < WINDOW) begin
          expect_window[k-1-pivot] = gje_reenc_array[gje_reenc_pivot_row[pivot]];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                                              in_wait_d1;
  logic                                              out_wait_d1;
  logic                                              owner_d1;
  logic                                              owner_ctx_d1;
  token_t                                            in_token_d1;
  token_t                                            out_token_d1;
  logic   [    KMAX-1:0][        NMAX-1:0]           array_d1;
  logic   [    KMAX-1:0][$clog2(KMAX)-1:0]           pivot_row_d1;
  logic   [    KMAX-1:0][$clog2(NMAX)-1:0]           pivot_col_d1;
  logic   [CONTEXTS-1:0][      WINDOW-1:0][NMAX-1:0] window_d1;
  logic   [CONTEXTS-1:0][        NMAX-1:0]           base_d1;
  logic   [CONTEXTS-1:0][        NMAX-1:0]           mrb_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wait_d1  <= 1'b0;
      out_wait_d1 <= 1'b0;
      owner_d1    <= 1'b0;
    end else begin
      in_wait_d1  <= quiet && gje_reenc_valid && !reenc_gje_ready;
      out_wait_d1 <= quiet && reenc_cand_valid && !cand_reenc_ready;
      owner_d1    <= held_plain;
    end
  end

  always_ff @(posedge clk) begin
    owner_ctx_d1 <= held_token_q.ctx;
    in_token_d1  <= gje_reenc_token;
    out_token_d1 <= reenc_cand_token;
    array_d1     <= gje_reenc_array;
    pivot_row_d1 <= gje_reenc_pivot_row;
    pivot_col_d1 <= gje_reenc_pivot_col;
    window_d1    <= reenc_cand_window;
    base_d1      <= reenc_cand_base;
    mrb_d1       <= reenc_stop_mrb;
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  input_stable :
  assert property (in_wait_d1 |-> !quiet || (gje_reenc_valid && gje_reenc_token == in_token_d1));

  output_stable :
  assert property (out_wait_d1 |-> !quiet || (reenc_cand_valid && reenc_cand_token == out_token_d1));

  one_job :
  assert property (accept |-> !held_q);

  offer_held :
  assert property (reenc_cand_valid |-> held_q);

  pass_token :
  assert property (reenc_cand_valid |-> reenc_cand_token == held_token_q);

  offer_bound :
  assert property (accept |-> ##[1:OFFER_BOUND] (reenc_cand_valid || !quiet));

  // The working array belongs to this job until the token is offered
  array_stable :
  assert property (quiet && held_plain && !offered_q |->
                   gje_reenc_array == array_d1 && gje_reenc_pivot_row == pivot_row_d1 &&
                   gje_reenc_pivot_col == pivot_col_d1);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar context_id = 0; context_id < CONTEXTS; context_id++) begin : g_bank
    localparam logic CONTEXT_BIT = 1'(context_id);

    bank_owner :
    assert property (reenc_cand_window[context_id] != window_d1[context_id] ||
                     reenc_cand_base[context_id] != base_d1[context_id] ||
                     reenc_stop_mrb[context_id] != mrb_d1[context_id] |->
                     owner_d1 && (owner_ctx_d1 == CONTEXT_BIT));
  end

  bank_window :
  assert property (reenc_cand_valid && !offered_q && held_plain |->
                   reenc_cand_window[held_token_q.ctx] == expect_window);

  bank_base :
  assert property (reenc_cand_valid && !offered_q && held_plain |->
                   reenc_cand_base[held_token_q.ctx] == expect_base);

  bank_mrb :
  assert property (reenc_cand_valid && !offered_q && held_plain |->
                   reenc_stop_mrb[held_token_q.ctx] == expect_mrb);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover_plain :
  cover property (hand_off && held_plain);
  cover_passed :
  cover property (hand_off && !held_plain);
  cover_short_k :
  cover property (hand_off && held_plain && (held_token_q.desc.slot_param.k < K_W'(WINDOW)));
  cover_wait :
  cover property (reenc_cand_valid && !cand_reenc_ready);

endmodule

bind hdo_reenc hdo_reenc_chk #(
    .NMAX  (NMAX),
    .KMAX  (KMAX),
    .WINDOW(WINDOW)
) u_reenc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_flush     (ctrl_all_flush),
    .gje_reenc_valid    (gje_reenc_valid),
    .reenc_gje_ready    (reenc_gje_ready),
    .gje_reenc_token    (gje_reenc_token),
    .gje_reenc_array    (gje_reenc_array),
    .gje_reenc_pivot_row(gje_reenc_pivot_row),
    .gje_reenc_pivot_col(gje_reenc_pivot_col),
    .ingest_all_hd      (ingest_all_hd),
    .reenc_cand_window  (reenc_cand_window),
    .reenc_cand_base    (reenc_cand_base),
    .reenc_stop_mrb     (reenc_stop_mrb),
    .reenc_cand_valid   (reenc_cand_valid),
    .cand_reenc_ready   (cand_reenc_ready),
    .reenc_cand_token   (reenc_cand_token)
);
