// =============================================================================
// hdo_ctrl_result.sv : result formatter, two-result FIFO and serializer
// =============================================================================

module hdo_ctrl_result
  import hdo_pkg::*;
#(
    parameter int NMAX = hdo_pkg::NMAX,
    parameter int KMAX = hdo_pkg::KMAX
) (
    input logic clk,
    input logic rst_n,

    // Decoded and failed jobs
    input logic               stop_ctrl_result_valid,
    input result_t            stop_ctrl_result,
    input logic    [NMAX-1:0] stop_ctrl_result_cw,

    // Aborted jobs
    input logic             seq_result_abort_valid,
    input logic [TAG_W-1:0] seq_result_abort_tag,
    input logic             seq_result_abort_slot,

    // Commit events
    output logic       result_all_commit,
    output logic       result_all_commit_error,
    output logic [1:0] result_seq_count_next,
    output logic       result_seq_space,

    // Result stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast
);

  localparam int DEPTH = 2;
  localparam int BEATS = 4;
  localparam int CW_W = 2 * BEAT_W;
  localparam int BEAT_INDEX_W = $clog2(BEATS);

  typedef enum logic [BEAT_INDEX_W-1:0] {
    BEAT_STATUS  = 2'd0,
    BEAT_MESSAGE = 2'd1,
    BEAT_CW_LOW  = 2'd2,
    BEAT_CW_HIGH = 2'd3
  } beat_e;

  typedef struct packed {
    logic                         short_result;
    logic [BEATS-1:0][BEAT_W-1:0] beats;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  // Only the fields of the status word are used
  /* verilator lint_off UNUSEDSIGNAL */
  token_t  token;
  /* verilator lint_on UNUSEDSIGNAL */
  status_t status;
  logic    decoded;

  assign token   = stop_ctrl_result.token;
  assign decoded = stop_ctrl_result_valid && (token.cause == CAUSE_NONE);

  always_comb begin
    status = '0;
    if (stop_ctrl_result_valid) begin
      status.tag  = token.desc.job_word.tag;
      status.slot = token.desc.job_word.slot;
      if (token.cause != CAUSE_NONE) begin
        status.outcome = OUTCOME_ERROR;
        status.cause   = token.cause;
      end else begin
        if (token.sat_count > token.desc.sat_limit) begin
          status.outcome = OUTCOME_SATURATED;
        end else if (stop_ctrl_result.stop_fired) begin
          status.outcome = OUTCOME_CERTIFIED;
        end else begin
          status.outcome = OUTCOME_EXHAUSTED;
        end
        status.stop_fired = stop_ctrl_result.stop_fired;
        status.no_runner  = stop_ctrl_result.no_runner;
        status.patterns   = stop_ctrl_result.patterns;
        status.metric     = stop_ctrl_result.metric;
        status.margin     = stop_ctrl_result.margin;
        status.sat_count  = token.sat_count;
      end
    end else begin
      status.tag     = seq_result_abort_tag;
      status.slot    = seq_result_abort_slot;
      status.outcome = OUTCOME_ERROR;
      status.cause   = CAUSE_ABORTED;
    end
  end

  // ---------------------------------------------------------------------------
  // Message and codeword masks
  // ---------------------------------------------------------------------------
  logic [  CW_W-1:0] codeword;
  logic [  CW_W-1:0] length_mask;
  logic [BEAT_W-1:0] message_mask;

  always_comb begin
    codeword           = '0;
    codeword[NMAX-1:0] = stop_ctrl_result_cw;
  end

  for (genvar index = 0; index < CW_W; index++) begin : g_length_mask
    assign length_mask[index] = token.desc.slot_param.n > N_W'(index);
  end

  for (genvar index = 0; index < BEAT_W; index++) begin : g_message_mask
    if (index < KMAX) begin : g_used
      assign message_mask[index] = token.desc.slot_param.k > K_W'(index);
    end else begin : g_unused
      assign message_mask[index] = 1'b0;
    end
  end

  entry_t incoming;

  always_comb begin
    incoming                    = '0;
    incoming.short_result       = !decoded;
    incoming.beats[BEAT_STATUS] = status;
    if (decoded) begin
      incoming.beats[BEAT_MESSAGE] = codeword[BEAT_W-1:0] & message_mask;
      incoming.beats[BEAT_CW_LOW]  = codeword[BEAT_W-1:0] & length_mask[BEAT_W-1:0];
      incoming.beats[BEAT_CW_HIGH] = codeword[CW_W-1:BEAT_W] & length_mask[CW_W-1:BEAT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  logic commit;
  logic pop;

  assign commit                  = stop_ctrl_result_valid || seq_result_abort_valid;
  assign result_all_commit       = commit;
  assign result_all_commit_error = commit && !decoded;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  entry_t                    entries       [DEPTH];
  logic                      write_pointer;
  logic                      read_pointer;
  logic   [             1:0] count;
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

  assign result_seq_count_next = count + 2'(commit) - 2'(pop);
  assign result_seq_space      = count < 2'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (commit || pop) begin
      count <= result_seq_count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat serializer
  // ---------------------------------------------------------------------------
  entry_t head;
  logic   beat_accept;

  assign head          = entries[read_pointer];
  assign m_axis_tvalid = count != '0;
  assign m_axis_tdata  = head.beats[beat_index];
  assign m_axis_tlast  = m_axis_tvalid && (head.short_result || (beat_index == BEAT_CW_HIGH));
  assign beat_accept   = m_axis_tvalid && m_axis_tready;
  assign pop           = beat_accept && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= BEAT_STATUS;
    end else if (beat_accept) begin
      beat_index <= m_axis_tlast ? BEAT_STATUS : beat_index + 1'b1;
    end
  end

endmodule
