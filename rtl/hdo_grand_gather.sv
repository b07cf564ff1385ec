// =============================================================================
// hdo_grand_gather.sv : column gather, SECDED check and rank banks
// =============================================================================

module hdo_grand_gather
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter  int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter  int RMAX = hdo_grand_pkg::GRAND_RMAX,
    localparam int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    // Token and placement from ranking
    input  logic         rank_gather_valid,
    output logic         gather_rank_ready,
    input  grand_token_t rank_gather_token,
    input  logic         rank_gather_rows,
    input  logic         rank_gather_place_valid,
    // Rows run from the token to the last flag, so first is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  grand_place_t rank_gather_place,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stored row, in step with its placement
    input logic [COL_ROW_W-1:0] ctrl_gather_read_data,

    // Banks per context
    output logic [GRAND_CONTEXTS-1:0][BANK-1:0][      RMAX-1:0] gather_all_column,
    output logic [GRAND_CONTEXTS-1:0][RMAX-1:0]                 gather_all_syndrome,
    output logic [GRAND_CONTEXTS-1:0][BANK-1:0][POSITION_W-1:0] gather_all_perm,
    input  logic [GRAND_CONTEXTS-1:0][NMAX-1:0]                 ingest_all_hd,

    // Memory events and end of gather
    output grand_ecc_event_t [COLS_PER_ROW-1:0] gather_ctrl_ecc,
    output logic                                gather_ctrl_done,
    output logic                                gather_ctrl_done_slot,

    // Token to search
    output logic         gather_search_valid,
    input  logic         search_gather_ready,
    output grand_token_t gather_search_token
);

  localparam int ROWS = frame_rows(NMAX);
  localparam int GROUP_W = RANK_W / 2;
  localparam int GROUP_SIZE = 1 << GROUP_W;
  localparam int RANK_GROUPS = 1 << (RANK_W - GROUP_W);

  if (RMAX > COL_DATA_W || NMAX > GRAND_NMAX) begin : g_size_check
    $error("hdo_grand_gather: RMAX %0d or NMAX %0d exceeds the column memory", RMAX, NMAX);
  end

  typedef enum logic [1:0] {
    GATHER_IDLE,
    GATHER_ROWS,
    GATHER_OFFER
  } gather_state_e;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  gather_state_e                    state;
  grand_token_t                     token_q;
  logic          [        RMAX-1:0] r_mask_q;
  logic                             accept;
  logic                             accept_rows;
  logic                             offer_taken;
  logic                             place_take;
  logic                             row_valid_s2;
  logic                             row_last_s2;
  logic                             memory_error;
  logic          [COLS_PER_ROW-1:0] uncorrectable_event_s2;
  logic                             finish;

  assign gather_rank_ready = state == GATHER_IDLE;
  assign accept            = rank_gather_valid && gather_rank_ready && !ctrl_all_flush;
  assign accept_rows       = accept && rank_gather_rows;
  assign offer_taken       = gather_search_valid && search_gather_ready;
  assign place_take        = rank_gather_place_valid && (state == GATHER_ROWS) && !ctrl_all_flush;
  assign finish            = row_valid_s2 && row_last_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= GATHER_IDLE;
    end else if (ctrl_all_flush) begin
      state <= GATHER_IDLE;
    end else begin
      unique case (state)
        GATHER_IDLE: begin
          if (accept) begin
            state <= rank_gather_rows ? GATHER_ROWS : GATHER_OFFER;
          end
        end
        GATHER_ROWS: begin
          if (finish) begin
            state <= GATHER_OFFER;
          end
        end
        GATHER_OFFER: begin
          if (offer_taken) begin
            state <= GATHER_IDLE;
          end
        end
        default: state <= GATHER_IDLE;
      endcase
    end
  end

  // A job that already has a cause keeps it, because the lower code wins
  always_ff @(posedge clk) begin
    if (accept) begin
      token_q <= rank_gather_token;
    end else if (finish && (memory_error || (|uncorrectable_event_s2)) &&
                 (token_q.cause == CAUSE_NONE)) begin
      token_q.cause <= CAUSE_CODE_MEM;
    end
  end

  for (genvar bit_index = 0; bit_index < RMAX; bit_index++) begin : g_r_mask
    always_ff @(posedge clk) begin
      if (accept_rows) begin
        r_mask_q[bit_index] <= R_W'(bit_index) < rank_gather_token.slot_param.r;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_error <= 1'b0;
    end else if (accept_rows) begin
      memory_error <= 1'b0;
    end else if (|uncorrectable_event_s2) begin
      memory_error <= 1'b1;
    end
  end

  assign gather_search_valid = state == GATHER_OFFER;
  assign gather_search_token = token_q;

  // ---------------------------------------------------------------------------
  // Stage 1: syndrome, placement alongside
  // ---------------------------------------------------------------------------
  // The stored row goes straight into the syndrome trees, and the decoder
  // registers behind them, so the placement is registered here to match.
  logic                                    row_valid_s1;
  logic                                    row_last_s1;
  logic [ GRAND_ROW_W-1:0]                 row_s1;
  logic [COLS_PER_ROW-1:0]                 used_s1;
  logic [COLS_PER_ROW-1:0][    RANK_W-1:0] rank_s1;
  logic [COLS_PER_ROW-1:0]                 hd_s1;
  logic [COLS_PER_ROW-1:0]                 hd_row;
  logic [        NMAX-1:0]                 hd_bank;
  logic [COLS_PER_ROW-1:0][COL_DATA_W-1:0] data_s2;
  logic [COLS_PER_ROW-1:0]                 corrected_s2;
  logic [COLS_PER_ROW-1:0]                 uncorrectable_s2;
  logic [COLS_PER_ROW-1:0][ COL_SYN_W-1:0] syndrome_s2;

  assign hd_bank = ingest_all_hd[token_q.ctx];

  always_comb begin
    hd_row = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (rank_gather_place.row == GRAND_ROW_W'(row)) begin
        for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
          if (COLS_PER_ROW * row + lane < NMAX) begin
            hd_row[lane] = hd_bank[COLS_PER_ROW*row+lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s1 <= 1'b0;
    end else begin
      row_valid_s1 <= place_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_s1 <= 1'b0;
      used_s1     <= '0;
    end else if (place_take) begin
      row_last_s1 <= rank_gather_place.last;
      used_s1     <= rank_gather_place.used;
    end
  end

  always_ff @(posedge clk) begin
    if (place_take) begin
      row_s1  <= rank_gather_place.row;
      rank_s1 <= rank_gather_place.rank;
      hd_s1   <= hd_row;
    end
  end

  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_dec
    hdo_secded_dec #(
        .DATA_W(COL_DATA_W)
    ) u_dec (
        .clk          (clk),
        .enable       (place_take),
        .code         (ctrl_gather_read_data[COL_CODE_W*lane+:COL_CODE_W]),
        .data         (data_s2[lane]),
        .corrected    (corrected_s2[lane]),
        .uncorrectable(uncorrectable_s2[lane]),
        .syndrome     (syndrome_s2[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 2: correction, r mask and events
  // ---------------------------------------------------------------------------
  logic [ GRAND_ROW_W-1:0]                  row_s2;
  logic [COLS_PER_ROW-1:0]                  used_s2;
  logic [COLS_PER_ROW-1:0][RANK_GROUPS-1:0] rank_high_s2;
  logic [COLS_PER_ROW-1:0][ GROUP_SIZE-1:0] rank_low_s2;
  logic [COLS_PER_ROW-1:0]                  hd_s2;
  logic [COLS_PER_ROW-1:0][       RMAX-1:0] column_s2;
  logic [COLS_PER_ROW-1:0]                  event_valid_s2;
  logic [COLS_PER_ROW-1:0]                  event_uncorrectable_s2;
  logic [COLS_PER_ROW-1:0][  COL_SYN_W-1:0] event_syndrome_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s2   <= 1'b0;
      event_valid_s2 <= '0;
    end else if (ctrl_all_flush) begin
      row_valid_s2   <= 1'b0;
      event_valid_s2 <= '0;
    end else begin
      row_valid_s2   <= row_valid_s1;
      event_valid_s2 <= {COLS_PER_ROW{row_valid_s1}} & used_s1 & (corrected_s2 | uncorrectable_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_s2 <= 1'b0;
      used_s2     <= '0;
    end else if (row_valid_s1) begin
      row_last_s2 <= row_last_s1;
      used_s2     <= used_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s1) begin
      row_s2                 <= row_s1;
      hd_s2                  <= hd_s1;
      event_uncorrectable_s2 <= uncorrectable_s2;
      event_syndrome_s2      <= syndrome_s2;
    end
  end

  // Ranks are predecoded into two one-hot halves here, so each bank entry
  // needs a single AND per lane in stage 3. An unused or empty lane decodes
  // to nothing.
  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_rank_decode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rank_high_s2[lane] <= '0;
      end else if (ctrl_all_flush || !row_valid_s1 || !used_s1[lane]) begin
        rank_high_s2[lane] <= '0;
      end else begin
        rank_high_s2[lane] <= RANK_GROUPS'(1) << rank_s1[lane][RANK_W-1:GROUP_W];
      end
    end

    always_ff @(posedge clk) begin
      if (row_valid_s1) begin
        rank_low_s2[lane] <= GROUP_SIZE'(1) << rank_s1[lane][GROUP_W-1:0];
      end
    end
  end

  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_column
    always_ff @(posedge clk) begin
      if (row_valid_s1) begin
        column_s2[lane] <= data_s2[lane][RMAX-1:0] & r_mask_q;
      end
    end

    assign gather_ctrl_ecc[lane] = '{
            valid: event_valid_s2[lane],
            uncorrectable: event_uncorrectable_s2[lane],
            slot: token_q.job_word.slot,
            column: {row_s2, COL_LANE_W'(lane)},
            syndrome: event_syndrome_s2[lane]
        };
  end

  assign uncorrectable_event_s2 = event_valid_s2 & event_uncorrectable_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_ctrl_done      <= 1'b0;
      gather_ctrl_done_slot <= 1'b0;
    end else begin
      gather_ctrl_done <= finish && !ctrl_all_flush;
      if (finish) begin
        gather_ctrl_done_slot <= token_q.job_word.slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: bank writes and s0
  // ---------------------------------------------------------------------------
  // Every entry compares the eight ranks of the row. Ranks of one row are
  // distinct, so the column select is a plain AND-OR.
  logic [BANK-1:0][COLS_PER_ROW-1:0] hit;
  logic [BANK-1:0]                   bank_write;
  logic [BANK-1:0][        RMAX-1:0] column_next;
  logic [BANK-1:0][  POSITION_W-1:0] perm_next;
  logic [RMAX-1:0]                   syndrome_term;

  always_comb begin
    for (int entry = 0; entry < BANK; entry++) begin
      column_next[entry] = '0;
      perm_next[entry]   = '0;
      for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
        hit[entry][lane] = rank_high_s2[lane][entry/GROUP_SIZE] &&
            rank_low_s2[lane][entry%GROUP_SIZE];
        if (hit[entry][lane]) begin
          column_next[entry] = column_next[entry] | column_s2[lane];
          perm_next[entry]   = perm_next[entry] | {row_s2, COL_LANE_W'(lane)};
        end
      end
      bank_write[entry] = |hit[entry];
    end
  end

  always_comb begin
    syndrome_term = '0;
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      if (used_s2[lane] && hd_s2[lane]) begin
        syndrome_term = syndrome_term ^ column_s2[lane];
      end
    end
  end

  // Banks of a context are cleared in the cycle after its next job with rows
  // is taken, so ranks at or above n read zero and nothing of an older job
  // remains. The clear is registered to keep the token handshake off the
  // enables of the banks, and no row reaches stage 3 before it.
  for (genvar ctx = 0; ctx < GRAND_CONTEXTS; ctx++) begin : g_context
    logic clear;
    logic owner;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear <= 1'b0;
      end else begin
        clear <= accept_rows && (rank_gather_token.ctx == 1'(ctx));
      end
    end

    assign owner = (state == GATHER_ROWS) && (token_q.ctx == 1'(ctx));

    always_ff @(posedge clk) begin
      if (clear) begin
        gather_all_syndrome[ctx] <= '0;
      end else if (owner && row_valid_s2) begin
        gather_all_syndrome[ctx] <= gather_all_syndrome[ctx] ^ syndrome_term;
      end
    end

    for (genvar entry = 0; entry < BANK; entry++) begin : g_entry
      always_ff @(posedge clk) begin
        if (clear || (owner && bank_write[entry])) begin
          gather_all_column[ctx][entry] <= column_next[entry];
          gather_all_perm[ctx][entry]   <= perm_next[entry];
        end
      end
    end
  end

endmodule
