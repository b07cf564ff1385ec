// =============================================================================
// hdo_comb_pkg.sv : combining buffer sizes, formats and tokens
// =============================================================================

package hdo_comb_pkg;

  import hdo_pkg::BEAT_W;
  import hdo_pkg::SYMS_PER_BEAT;
  import hdo_pkg::LANE_W;
  import hdo_pkg::SOFT_W;
  import hdo_pkg::TUSER_W;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int COMB_PROCS = 16;
  localparam int COMB_BEATS_MAX = 32;
  localparam int COMB_BANKS = 2;
  localparam int COMB_FIFO_DEPTH = 8;
  localparam int COMB_QUEUE_DEPTH = 8;
  localparam int COMB_COPIES_MAX = 15;

  // Read issue to write issue, in cycles; must stay odd
  localparam int COMB_D = 3;

  // ---------------------------------------------------------------------------
  // Sizes that follow the process count and the largest packet
  // ---------------------------------------------------------------------------
  // The units take the process count and the largest beat count as
  // parameters, so a proof can build the block small, and work out their
  // widths with these functions. Both counts must be powers of two, and the
  // beat count at least 4.
  function automatic int comb_process_w(input int procs);
    return (procs > 1) ? $clog2(procs) : 1;
  endfunction

  function automatic int comb_index_w(input int beats_max);
    return $clog2(beats_max);
  endfunction

  function automatic int comb_bank_words(input int procs, input int beats_max);
    return procs * beats_max / COMB_BANKS;
  endfunction

  function automatic int comb_word_addr_w(input int procs, input int beats_max);
    return $clog2(comb_bank_words(procs, beats_max));
  endfunction

  function automatic int comb_entries_w(input int procs);
    return $clog2(procs + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  // The stream and register fields keep these widths at every size
  localparam int PROC_W = comb_process_w(COMB_PROCS);
  localparam int OP_W = 2;
  localparam int SHIFT_W = 2;
  localparam int NB_W = comb_index_w(COMB_BEATS_MAX);
  localparam int COPIES_W = 4;
  localparam int COMB_TUSER_W = 35;
  localparam int DOWN_W = TUSER_W;
  localparam int INFLIGHT_W = 4;
  localparam int ENTRIES_W = comb_entries_w(COMB_PROCS);

  // Soft values inside the block
  localparam int SUM_W = 8;
  localparam int SUM_MAX = 127;
  localparam int Y_MAX = 31;
  localparam int LEVEL_W = 7;
  localparam int LEVELS = 8;
  localparam int THRESHOLDS = 7;
  localparam int Q_W = 3;
  localparam int CODE_W = 4;

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  // Beat b of process p is in bank b % 2 at word {p, b / 2}. A word holds the
  // codes of lanes 0 to 7 at [4j+3:4j] and two even-parity bits, [32] over
  // [15:0] and [33] over [31:16].
  localparam int HALVES = 2;
  localparam int HALF_LANES = SYMS_PER_BEAT / HALVES;
  localparam int CODES_W = SYMS_PER_BEAT * CODE_W;
  localparam int WORD_W = CODES_W + HALVES;
  localparam int BANK_WORDS = comb_bank_words(COMB_PROCS, COMB_BEATS_MAX);
  localparam int WORD_ADDR_W = comb_word_addr_w(COMB_PROCS, COMB_BEATS_MAX);

  // ---------------------------------------------------------------------------
  // Operations and entry decisions
  // ---------------------------------------------------------------------------
  typedef enum logic [OP_W-1:0] {
    OP_PASS    = 2'd0,
    OP_STORE   = 2'd1,
    OP_COMBINE = 2'd2,
    OP_FINAL   = 2'd3
  } comb_op_e;

  // Fixed at admission from the entry seen then
  typedef enum logic [1:0] {
    COPY_NONE     = 2'd0,
    COPY_USED     = 2'd1,
    COPY_MISSING  = 2'd2,
    COPY_MISMATCH = 2'd3
  } comb_copy_e;

  // ---------------------------------------------------------------------------
  // Stream formats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NB_W-1:0]    nb_m1;
    logic [SHIFT_W-1:0] shift;
    comb_op_e           op;
    logic [PROC_W-1:0]  proc;
  } comb_job_t;

  typedef struct packed {
    comb_job_t         job;
    logic [DOWN_W-1:0] down;
  } comb_tuser_t;

  // ---------------------------------------------------------------------------
  // Quantizer table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [THRESHOLDS-1:0][LEVEL_W-1:0] threshold;
    logic [LEVELS-1:0][LEVEL_W-1:0]     level;
  } comb_table_t;

  // Reset values, T1..T7 and R0..R7 with index 0 in the low bits
  localparam comb_table_t COMB_TABLE_RESET = '{
      threshold: {7'd43, 7'd29, 7'd21, 7'd15, 7'd11, 7'd7, 7'd4},
      level: {7'd50, 7'd33, 7'd25, 7'd17, 7'd12, 7'd8, 7'd5, 7'd1}
  };

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic [NB_W-1:0]     nb_m1;
    logic [COPIES_W-1:0] copies;
  } comb_entry_t;

  // ---------------------------------------------------------------------------
  // Pipeline token
  // ---------------------------------------------------------------------------
  // One token enters the pipeline a cycle at most. A token with beat clear
  // closes a packet cut by a start of frame and carries no data.
  typedef struct packed {
    logic              beat;
    logic              pass;
    logic [BEAT_W-1:0] data;
    logic              last;
    logic [DOWN_W-1:0] down;
    comb_job_t         job;
    logic [NB_W-1:0]   index;
    logic              read;
    logic              write;
    logic              first;
    logic              end_packet;
    logic              frame_error;
    comb_copy_e        copy;
  } comb_token_t;

  // A packet as the commit queue keeps it
  typedef struct packed {
    comb_job_t  job;
    comb_copy_e copy;
  } comb_packet_t;

  // Committed packet, from the write-issue stage
  typedef struct packed {
    comb_job_t  job;
    comb_copy_e copy;
    logic       frame_error;
  } comb_commit_t;

  // One half-word parity failure
  typedef struct packed {
    logic [PROC_W-1:0] proc;
    logic [NB_W-1:0]   index;
  } comb_parity_t;

  // Output beat into the FIFO
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic [DOWN_W-1:0] down;
  } comb_out_beat_t;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int COMB_EVENTS = 4;
  localparam int EVENT_PARITY = 0;
  localparam int EVENT_FRAME = 1;
  localparam int EVENT_MISMATCH = 2;
  localparam int EVENT_NO_COPY = 3;

endpackage
