// =============================================================================
// hdo_reenc.sv : base codeword, window snapshot and MRB mask
// =============================================================================

module hdo_reenc #(
    parameter int NMAX   = hdo_pkg::NMAX,
    parameter int KMAX   = hdo_pkg::KMAX,
    parameter int WINDOW = hdo_pkg::WINDOW
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Reduced array from reduction
    input  logic                                                      gje_reenc_valid,
    output logic                                                      reenc_gje_ready,
    input  hdo_pkg::token_t                                           gje_reenc_token,
    input  logic            [             KMAX-1:0][        NMAX-1:0] gje_reenc_array,
    input  logic            [             KMAX-1:0][$clog2(KMAX)-1:0] gje_reenc_pivot_row,
    input  logic            [             KMAX-1:0][$clog2(NMAX)-1:0] gje_reenc_pivot_col,
    input  logic            [hdo_pkg::CONTEXTS-1:0][        NMAX-1:0] ingest_all_hd,

    // Window banks
    output logic [hdo_pkg::CONTEXTS-1:0][WINDOW-1:0][NMAX-1:0] reenc_cand_window,
    output logic [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_cand_base,
    output logic [hdo_pkg::CONTEXTS-1:0][  NMAX-1:0]           reenc_stop_mrb,

    // Token to candidate generation
    output logic reenc_cand_valid,
    input logic cand_reenc_ready,
    output hdo_pkg::token_t reenc_cand_token
);

  import hdo_pkg::CONTEXTS;
  import hdo_pkg::K_W;
  import hdo_pkg::CAUSE_NONE;
  import hdo_pkg::token_t;

  localparam int POS_W = $clog2(NMAX);
  localparam int ROW_W = $clog2(KMAX);
  localparam int SLOT_W = $clog2(WINDOW);
  localparam int READS = 2;
  localparam int STEP_W = ROW_W - $clog2(READS);
  localparam logic [K_W-1:0] READS_K = K_W'(READS);
  localparam logic [K_W-1:0] WINDOW_K = K_W'(WINDOW);
  localparam logic [KMAX-1:0] ROW_ONE = KMAX'(1);
  localparam logic [NMAX-1:0] POS_ONE = NMAX'(1);

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    REENC_IDLE,
    REENC_WORK,
    REENC_OFFER
  } state_e;

  state_e              state_q;
  token_t              token_q;
  logic                ctx_q;
  logic   [   K_W-1:0] k_q;
  logic                clear_q;
  logic                issue_q;
  logic   [STEP_W-1:0] step_q;
  logic                accept;
  logic                plain;
  logic                last_step;
  logic                drained;
  logic   [   K_W-1:0] next_first;

  logic   [ READS-1:0] valid_s1;
  logic   [ READS-1:0] valid_s2;

  assign reenc_gje_ready  = (state_q == REENC_IDLE) && !ctrl_all_flush;
  assign accept           = gje_reenc_valid && reenc_gje_ready;
  assign plain            = gje_reenc_token.cause == CAUSE_NONE;
  assign reenc_cand_valid = state_q == REENC_OFFER;
  assign reenc_cand_token = token_q;

  assign next_first       = K_W'({step_q, 1'b0}) + READS_K;
  assign last_step        = next_first >= k_q;
  assign drained          = !issue_q && !(|valid_s1) && !(|valid_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REENC_IDLE;
      clear_q <= 1'b0;
      issue_q <= 1'b0;
      step_q  <= '0;
    end else if (ctrl_all_flush) begin
      state_q <= REENC_IDLE;
      clear_q <= 1'b0;
      issue_q <= 1'b0;
    end else begin
      clear_q <= accept && plain;
      case (state_q)
        REENC_IDLE: begin
          if (accept) begin
            state_q <= plain ? REENC_WORK : REENC_OFFER;
            issue_q <= plain && (gje_reenc_token.desc.slot_param.k != '0);
            step_q  <= '0;
          end
        end
        REENC_WORK: begin
          if (issue_q) begin
            step_q <= step_q + 1'b1;
            if (last_step) begin
              issue_q <= 1'b0;
            end
          end
          if (drained && !clear_q) begin
            state_q <= REENC_OFFER;
          end
        end
        REENC_OFFER: begin
          if (cand_reenc_ready) begin
            state_q <= REENC_IDLE;
          end
        end
        default: state_q <= REENC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      token_q <= gje_reenc_token;
      ctx_q   <= gje_reenc_token.ctx;
      k_q     <= gje_reenc_token.desc.slot_param.k;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: pivot list select
  // ---------------------------------------------------------------------------
  logic [READS-1:0][  KMAX-1:0] onehot_s1;
  logic [READS-1:0][ POS_W-1:0] col_s1;
  logic [READS-1:0]             window_s1;
  logic [READS-1:0][SLOT_W-1:0] slot_s1;
  logic [READS-1:0][ ROW_W-1:0] pivot;
  logic [READS-1:0][   K_W-1:0] slot;
  logic [READS-1:0]             live;

  always_comb begin
    for (int port = 0; port < READS; port++) begin
      pivot[port] = {step_q, 1'(port)};
      live[port]  = issue_q && (K_W'(pivot[port]) < k_q);
      slot[port]  = k_q - K_W'(pivot[port]) - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
    end else if (ctrl_all_flush) begin
      valid_s1 <= '0;
    end else begin
      valid_s1 <= live;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < READS; port++) begin
      if (live[port]) begin
        onehot_s1[port] <= ROW_ONE << gje_reenc_pivot_row[pivot[port]];
        col_s1[port]    <= gje_reenc_pivot_col[pivot[port]];
        window_s1[port] <= slot[port] < WINDOW_K;
        slot_s1[port]   <= SLOT_W'(slot[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: row and hard-decision select
  // ---------------------------------------------------------------------------
  logic [READS-1:0][  NMAX-1:0] row_s2;
  logic [READS-1:0]             hd_s2;
  logic [READS-1:0]             window_s2;
  logic [READS-1:0][SLOT_W-1:0] slot_s2;
  logic [READS-1:0][  NMAX-1:0] row;

  // AND-OR tree on the decoded row keeps the 64-way select shallow
  function automatic logic [NMAX-1:0] select_row(input logic [KMAX-1:0][NMAX-1:0] rows,
                                                 input logic [KMAX-1:0] onehot);
    logic [KMAX-1:0][NMAX-1:0] terms;
    for (int index = 0; index < KMAX; index++) begin
      terms[index] = rows[index] & {NMAX{onehot[index]}};
    end
    for (int span = 1; span < KMAX; span = span * 2) begin
      for (int index = 0; index + span < KMAX; index = index + 2 * span) begin
        terms[index] = terms[index] | terms[index+span];
      end
    end
    return terms[0];
  endfunction

  always_comb begin
    for (int port = 0; port < READS; port++) begin
      row[port] = select_row(gje_reenc_array, onehot_s1[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= '0;
    end else if (ctrl_all_flush) begin
      valid_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < READS; port++) begin
      if (valid_s1[port]) begin
        row_s2[port]    <= row[port];
        hd_s2[port]     <= ingest_all_hd[ctx_q][col_s1[port]];
        window_s2[port] <= window_s1[port];
        slot_s2[port]   <= slot_s1[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  logic [NMAX-1:0] mrb_set;
  logic [NMAX-1:0] base_flip;

  always_comb begin
    mrb_set   = '0;
    base_flip = '0;
    for (int port = 0; port < READS; port++) begin
      if (valid_s1[port]) begin
        mrb_set = mrb_set | (POS_ONE << col_s1[port]);
      end
      if (valid_s2[port] && hd_s2[port]) begin
        base_flip = base_flip ^ row_s2[port];
      end
    end
  end

  // The banks are cleared in the cycle after the accept, ahead of the first
  // write, so the wide clear enable starts from a flop.
  for (genvar context_id = 0; context_id < CONTEXTS; context_id++) begin : g_bank
    localparam logic CONTEXT_BIT = 1'(context_id);
    logic own;
    assign own = ctx_q == CONTEXT_BIT;

    always_ff @(posedge clk) begin
      if (own && clear_q) begin
        reenc_cand_base[context_id] <= '0;
        reenc_stop_mrb[context_id]  <= '0;
      end else if (own) begin
        if (|valid_s2) begin
          reenc_cand_base[context_id] <= reenc_cand_base[context_id] ^ base_flip;
        end
        if (|valid_s1) begin
          reenc_stop_mrb[context_id] <= reenc_stop_mrb[context_id] | mrb_set;
        end
      end
    end

    for (genvar slot_id = 0; slot_id < WINDOW; slot_id++) begin : g_row
      localparam logic [SLOT_W-1:0] SLOT_ID = SLOT_W'(slot_id);
      logic [READS-1:0] hit;
      logic [ NMAX-1:0] data;

      always_comb begin
        data = '0;
        for (int port = 0; port < READS; port++) begin
          hit[port] = valid_s2[port] && window_s2[port] && (slot_s2[port] == SLOT_ID);
          if (hit[port]) begin
            data = row_s2[port];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (own && (clear_q || |hit)) begin
          reenc_cand_window[context_id][slot_id] <= data;
        end
      end
    end
  end

endmodule
