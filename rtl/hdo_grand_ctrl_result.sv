// =============================================================================
// hdo_grand_ctrl_result.sv : codeword rebuild, result FIFO and stream
// =============================================================================

module hdo_grand_ctrl_result
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter int BANK = (NMAX < BANK_RANKS) ? NMAX : BANK_RANKS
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

  localparam int DEPTH = 2;
  localparam int CW_BEATS = GRAND_RESULT_BEATS - 1;
  localparam int CW_W = CW_BEATS * BEAT_W;
  localparam int FLIPS = HEAD_LEVELS + TAIL_RANKS;
  localparam int BEAT_INDEX_W = $clog2(GRAND_RESULT_BEATS);
  localparam int CW_BEAT_SHIFT = $clog2(BEAT_W);

  typedef struct packed {
    logic                    ctx;
    logic                    short_result;
    logic [BEAT_INDEX_W-1:0] last_beat;
    grand_status_t           status;
  } job_info_t;

  typedef struct packed {
    logic [BEAT_INDEX_W-1:0]                   last_beat;
    logic [GRAND_RESULT_BEATS-1:0][BEAT_W-1:0] beats;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  logic                       valid_taken;
  logic                       valid_located;
  logic                       valid_masked;
  logic [                2:0] occupancy;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic                       space;
  logic                       accept;

  assign occupancy = 3'(count) + 3'(valid_taken) + 3'(valid_located) + 3'(valid_masked);
  assign space = occupancy < 3'(DEPTH);
  assign ctrl_search_ready = space && !seq_all_abort_pending;
  assign accept = search_ctrl_valid && ctrl_search_ready;

  // Aborted results commit only after the flush has emptied the rebuild, so
  // their room is the FIFO count alone, which keeps the occupancy sum off the
  // FIFO write enables
  assign result_seq_space = count < 2'(DEPTH);

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  grand_token_t               token;
  grand_guess_t               guess;
  grand_status_t              status;
  job_info_t                  info_in;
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
    info_in.ctx          = token.ctx;
    info_in.short_result = token.cause != CAUSE_NONE;
    info_in.status       = status;
    info_in.last_beat    = '0;
    if (token.cause == CAUSE_NONE) begin
      info_in.last_beat = BEAT_INDEX_W'(n_minus_one >> CW_BEAT_SHIFT) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: flips of the guess
  // ---------------------------------------------------------------------------
  // Head level l holds the (l+1)-th largest part, and tail bit j rank j + 1
  logic                                    apply;
  logic      [      FLIPS-1:0]             flip_in;
  logic      [HEAD_LEVELS-1:0][PART_W-1:0] index_in;
  job_info_t                               info_taken;
  logic      [      FLIPS-1:0]             flip_taken;
  logic      [HEAD_LEVELS-1:0][PART_W-1:0] index_taken;

  assign apply = guess.found && (token.cause == CAUSE_NONE);

  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_head_in
    assign flip_in[level]  = apply && (guess.parts[level] != '0);
    assign index_in[level] = guess.parts[level] - 1'b1;
  end

  for (genvar bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin : g_tail_in
    assign flip_in[HEAD_LEVELS+bit_index] = apply && guess.tail[bit_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_taken <= 1'b0;
    end else if (accept || valid_taken) begin
      valid_taken <= accept && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      info_taken  <= info_in;
      flip_taken  <= flip_in;
      index_taken <= index_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: positions of the flipped ranks
  // ---------------------------------------------------------------------------
  // Parts are distinct and sum to at most LIM_MAX, so the part on level l is
  // at most (LIM_MAX - l(l+1)/2) / (l+1). Only that range of the bank is
  // wired to each level.
  logic      [FLIPS-1:0][POSITION_W-1:0] position_next;
  job_info_t                             info_located;
  logic      [FLIPS-1:0]                 flip_located;
  logic      [FLIPS-1:0][POSITION_W-1:0] position_located;

  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_head_lookup
    localparam int PART_LIMIT = (LIM_MAX - level * (level + 1) / 2) / (level + 1);
    localparam int RANK_LIMIT = (PART_LIMIT < BANK) ? PART_LIMIT : BANK;

    always_comb begin
      position_next[level] = '0;
      for (int context_index = 0; context_index < GRAND_CONTEXTS; context_index++) begin
        for (int rank = HEAD_PART_MIN - 1; rank < RANK_LIMIT; rank++) begin
          position_next[level] |= gather_all_perm[context_index][rank] &
              {POSITION_W{(info_taken.ctx == 1'(context_index)) &&
                          (index_taken[level] == PART_W'(rank))}};
        end
      end
    end
  end

  for (genvar bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin : g_tail_lookup
    assign position_next[HEAD_LEVELS+bit_index] = gather_all_perm[info_taken.ctx][bit_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_located <= 1'b0;
    end else if (valid_taken || valid_located) begin
      valid_located <= valid_taken && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_taken) begin
      info_located     <= info_taken;
      flip_located     <= flip_taken;
      position_located <= position_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: flip mask
  // ---------------------------------------------------------------------------
  logic      [NMAX-1:0] mask_next;
  job_info_t            info_masked;
  logic      [NMAX-1:0] mask_masked;

  for (genvar position = 0; position < NMAX; position++) begin : g_mask
    logic [FLIPS-1:0] hit;
    for (genvar flip = 0; flip < FLIPS; flip++) begin : g_hit
      assign hit[flip] = flip_located[flip] && (position_located[flip] == POSITION_W'(position));
    end
    assign mask_next[position] = |hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_masked <= 1'b0;
    end else if (valid_located || valid_masked) begin
      valid_masked <= valid_located && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_located) begin
      info_masked <= info_located;
      mask_masked <= mask_next;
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
    codeword[NMAX-1:0] = ingest_all_hd[info_masked.ctx] ^ mask_masked;
  end

  always_comb begin
    incoming = '0;
    if (valid_masked) begin
      incoming.last_beat = info_masked.last_beat;
      incoming.beats[0]  = info_masked.status;
      if (!info_masked.short_result) begin
        incoming.beats[GRAND_RESULT_BEATS-1:1] = codeword;
      end
    end else begin
      incoming.beats[0] = abort_status;
    end
  end

  assign commit = valid_masked || seq_result_abort_valid;
  assign result_all_commit = commit;
  assign result_all_commit_error = valid_masked ? info_masked.short_result : seq_result_abort_valid;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  entry_t                    entries       [DEPTH];
  logic                      write_pointer;
  logic                      read_pointer;
  logic                      pop;
  logic   [BEAT_INDEX_W-1:0] beat_index;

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
      count <= count + 2'(commit) - 2'(pop);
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
      if (beat_index == BEAT_INDEX_W'(beat)) begin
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
