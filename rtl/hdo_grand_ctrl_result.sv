// =============================================================================
// hdo_grand_ctrl_result.sv : codeword rebuild, result FIFO and stream
// =============================================================================

module hdo_grand_ctrl_result
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter int BANK = bank_ranks(NMAX)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,
    input logic seq_all_abort_pending,

    // Search records
    input  logic          search_ctrl_valid,
    output logic          ctrl_search_ready,
    input  grand_record_t search_ctrl_record,

    // Hard decisions and ranking of both contexts
    input logic [GRAND_CONTEXTS-1:0][NMAX-1:0]                 ingest_all_hd,
    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][POSITION_W-1:0] gather_all_perm,

    // Aborted jobs
    input logic             seq_result_abort_valid,
    input logic [TAG_W-1:0] seq_result_abort_tag,
    input logic             seq_result_abort_slot,

    // Commit events
    output logic result_all_commit,
    output logic result_all_commit_error,
    output logic result_seq_space,

    // Result stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast
);

  localparam int DEPTH = GRAND_RESULT_DEPTH;
  localparam int CW_BEATS = GRAND_RESULT_BEATS - 1;
  localparam int CW_W = CW_BEATS * BEAT_W;
  localparam int FLIPS = HEAD_LEVELS + TAIL_RANKS;

  typedef struct packed {
    logic                     ctx;
    logic                     short_result;
    logic [RESULT_BEAT_W-1:0] last_beat;
    grand_status_t            status;
  } job_info_t;

  typedef struct packed {
    logic [RESULT_BEAT_W-1:0]                  last_beat;
    logic [GRAND_RESULT_BEATS-1:0][BEAT_W-1:0] beats;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  logic                      valid_s1;
  logic                      valid_s2;
  logic                      valid_s3;
  logic [               2:0] occupancy;
  logic [RESULT_COUNT_W-1:0] count;
  logic                      space;
  logic                      accept;

  assign occupancy = 3'(count) + 3'(valid_s1) + 3'(valid_s2) + 3'(valid_s3);
  assign space = occupancy < 3'(DEPTH);
  assign ctrl_search_ready = space && !seq_all_abort_pending;
  assign accept = search_ctrl_valid && ctrl_search_ready;

  // Aborted results commit only after the flush has emptied the rebuild, so
  // their room is the FIFO count alone, which keeps the occupancy sum off the
  // FIFO write enables
  assign result_seq_space = count < RESULT_COUNT_W'(DEPTH);

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  grand_token_t               token;
  grand_guess_t               guess;
  grand_status_t              status;
  job_info_t                  info_s0;
  logic          [NPOS_W-1:0] n_minus_one;

  assign token = search_ctrl_record.token;
  assign guess = search_ctrl_record.guess;
  assign n_minus_one = token.slot_param.n - 1'b1;

  always_comb begin
    status      = '0;
    status.tag  = token.job_word.tag;
    status.slot = token.job_word.slot;
    if (token.cause != CAUSE_NONE) begin
      status.outcome = GRAND_ERROR;
      status.cause   = token.cause;
    end else begin
      status.abandoned = !guess.found;
      status.sat_count = token.sat_count;
      if (guess.found) begin
        status.lw = guess.lw;
        status.hw = guess.hw;
      end
      if (token.sat_count > token.sat_limit) begin
        status.outcome = GRAND_SATURATED;
      end else if (!guess.found) begin
        status.outcome = GRAND_ABANDONED;
      end else begin
        status.outcome = GRAND_DECODED;
      end
    end
  end

  always_comb begin
    info_s0.ctx          = token.ctx;
    info_s0.short_result = token.cause != CAUSE_NONE;
    info_s0.status       = status;
    info_s0.last_beat    = '0;
    if (token.cause == CAUSE_NONE) begin
      info_s0.last_beat = RESULT_BEAT_W'(n_minus_one >> CW_BEAT_SHIFT) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: flips of the guess
  // ---------------------------------------------------------------------------
  // Head level l holds the (l+1)-th largest part, and tail bit j rank j + 1
  logic                                    apply;
  logic      [      FLIPS-1:0]             flip_s0;
  logic      [HEAD_LEVELS-1:0][PART_W-1:0] index_s0;
  job_info_t                               info_s1;
  logic      [      FLIPS-1:0]             flip_s1;
  logic      [HEAD_LEVELS-1:0][PART_W-1:0] index_s1;

  assign apply = guess.found && (token.cause == CAUSE_NONE);

  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_head_in
    assign flip_s0[level]  = apply && (guess.parts[level] != '0);
    assign index_s0[level] = guess.parts[level] - 1'b1;
  end

  for (genvar bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin : g_tail_in
    assign flip_s0[HEAD_LEVELS+bit_index] = apply && guess.tail[bit_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (accept || valid_s1) begin
      valid_s1 <= accept && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      info_s1  <= info_s0;
      flip_s1  <= flip_s0;
      index_s1 <= index_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: positions of the flipped ranks
  // ---------------------------------------------------------------------------
  // Only the ranks that a part of each level can take are wired to it
  logic      [FLIPS-1:0][POSITION_W-1:0] position_next;
  job_info_t                             info_s2;
  logic      [FLIPS-1:0]                 flip_s2;
  logic      [FLIPS-1:0][POSITION_W-1:0] position_s2;

  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_head_lookup
    localparam int RANK_LIMIT = level_ranks(level, BANK);

    always_comb begin
      position_next[level] = '0;
      for (int context_index = 0; context_index < GRAND_CONTEXTS; context_index++) begin
        for (int rank = HEAD_PART_MIN - 1; rank < RANK_LIMIT; rank++) begin
          position_next[level] |= gather_all_perm[context_index][rank] &
              {POSITION_W{(info_s1.ctx == 1'(context_index)) &&
                          (index_s1[level] == PART_W'(rank))}};
        end
      end
    end
  end

  for (genvar bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin : g_tail_lookup
    assign position_next[HEAD_LEVELS+bit_index] = gather_all_perm[info_s1.ctx][bit_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (valid_s1 || valid_s2) begin
      valid_s2 <= valid_s1 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      info_s2     <= info_s1;
      flip_s2     <= flip_s1;
      position_s2 <= position_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: flip mask
  // ---------------------------------------------------------------------------
  logic      [NMAX-1:0] mask_next;
  job_info_t            info_s3;
  logic      [NMAX-1:0] mask_s3;

  for (genvar position = 0; position < NMAX; position++) begin : g_mask
    logic [FLIPS-1:0] hit;
    for (genvar flip = 0; flip < FLIPS; flip++) begin : g_hit
      assign hit[flip] = flip_s2[flip] && (position_s2[flip] == POSITION_W'(position));
    end
    assign mask_next[position] = |hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (valid_s2 || valid_s3) begin
      valid_s3 <= valid_s2 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      info_s3 <= info_s2;
      mask_s3 <= mask_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  // Positions at or above n read zero in the symbol bank, so the codeword
  // needs no length mask
  logic          [CW_W-1:0] codeword;
  grand_status_t            abort_status;
  entry_t                   incoming;
  logic                     commit;

  always_comb begin
    abort_status         = '0;
    abort_status.tag     = seq_result_abort_tag;
    abort_status.slot    = seq_result_abort_slot;
    abort_status.outcome = GRAND_ERROR;
    abort_status.cause   = CAUSE_ABORTED;
  end

  always_comb begin
    codeword           = '0;
    codeword[NMAX-1:0] = ingest_all_hd[info_s3.ctx] ^ mask_s3;
  end

  always_comb begin
    incoming = '0;
    if (valid_s3) begin
      incoming.last_beat = info_s3.last_beat;
      incoming.beats[0]  = info_s3.status;
      if (!info_s3.short_result) begin
        incoming.beats[GRAND_RESULT_BEATS-1:1] = codeword;
      end
    end else begin
      incoming.beats[0] = abort_status;
    end
  end

  assign commit = valid_s3 || seq_result_abort_valid;
  assign result_all_commit = commit;
  assign result_all_commit_error = valid_s3 ? info_s3.short_result : seq_result_abort_valid;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  entry_t                     entries       [DEPTH];
  logic                       write_pointer;
  logic                       read_pointer;
  logic                       pop;
  logic   [RESULT_BEAT_W-1:0] beat_index;

  always_ff @(posedge clk) begin
    if (commit) begin
      entries[write_pointer] <= incoming;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= 1'b0;
    end else if (commit) begin
      write_pointer <= !write_pointer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= 1'b0;
    end else if (pop) begin
      read_pointer <= !read_pointer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (commit || pop) begin
      count <= count + RESULT_COUNT_W'(commit) - RESULT_COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat serializer
  // ---------------------------------------------------------------------------
  entry_t head;
  logic   beat_accept;

  assign head          = entries[read_pointer];
  assign m_axis_tvalid = count != '0;

  always_comb begin
    m_axis_tdata = '0;
    for (int beat = 0; beat < GRAND_RESULT_BEATS; beat++) begin
      if (beat_index == RESULT_BEAT_W'(beat)) begin
        m_axis_tdata = head.beats[beat];
      end
    end
  end

  assign m_axis_tlast = m_axis_tvalid && (beat_index == head.last_beat);
  assign beat_accept  = m_axis_tvalid && m_axis_tready;
  assign pop          = beat_accept && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (beat_accept) begin
      beat_index <= m_axis_tlast ? '0 : beat_index + 1'b1;
    end
  end

endmodule
