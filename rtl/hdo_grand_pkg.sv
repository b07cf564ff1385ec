// =============================================================================
// hdo_grand_pkg.sv : ORBGRAND block sizes, formats and tokens
// =============================================================================

package hdo_grand_pkg;

  import hdo_pkg::TAG_W;
  import hdo_pkg::BEAT_W;
  import hdo_pkg::SYMS_PER_BEAT;
  import hdo_pkg::cause_e;

  // ---------------------------------------------------------------------------
  // Default sizes
  // ---------------------------------------------------------------------------
  localparam int GRAND_NMAX = 256;
  localparam int GRAND_RMAX = 32;
  localparam int GRAND_NMIN = 16;
  localparam int LIM_MAX = 127;
  localparam int BANK_RANKS = 127;
  localparam int HEAD_LEVELS = 9;
  localparam int HEAD_PART_MIN = 9;
  localparam int TAIL_RANKS = 8;
  localparam int TAILS = 256;
  localparam int GRAND_CONTEXTS = 2;
  localparam int GRAND_SLOTS = 2;
  localparam int GRAND_RESULT_DEPTH = 2;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int LIM_W = 7;
  localparam int NPOS_W = 9;
  localparam int POSITION_W = 8;
  localparam int RANK_W = 8;
  localparam int PART_W = 7;
  localparam int LW_W = 7;
  localparam int HW_W = 5;
  localparam int R_W = 6;
  localparam int GRAND_TUSER_W = 17;
  localparam int GRAND_ROW_W = 5;
  localparam int GRAND_RESULT_BEATS = 5;
  localparam int CW_BEAT_SHIFT = $clog2(BEAT_W);
  localparam int GRAND_JOBS_W = $clog2(GRAND_CONTEXTS + 1);
  localparam int RESULT_COUNT_W = $clog2(GRAND_RESULT_DEPTH + 1);
  localparam int RESULT_BEAT_W = $clog2(GRAND_RESULT_BEATS);

  // Head sums, and the bound of the head walk, which reaches LIM + 1
  localparam int HEAD_SUMS = LIM_MAX + 1;
  localparam int BOUND_W = LW_W + 1;

  // Tail weights
  localparam int TAIL_WEIGHT_MAX = (TAIL_RANKS * (TAIL_RANKS + 1)) / 2;
  localparam int TAIL_WEIGHT_W = $clog2(TAIL_WEIGHT_MAX + 1);

  // ---------------------------------------------------------------------------
  // Column memory
  // ---------------------------------------------------------------------------
  // Rows are {slot, position / 8}, and column q of a row sits at
  // [COL_CODE_W*q +: COL_CODE_W] as [31:0] data, [37:32] check, [38] parity.
  localparam int COL_DATA_W = 32;
  localparam int COL_CHECK_W = 6;
  localparam int COL_CODE_W = COL_DATA_W + COL_CHECK_W + 1;
  localparam int COL_SYN_W = COL_CHECK_W + 1;
  localparam int COLS_PER_ROW = 8;
  localparam int COL_ROW_W = COLS_PER_ROW * COL_CODE_W;
  localparam int COL_ROWS = 64;
  localparam int COL_ADDR_W = 6;
  localparam int COL_SLOT_ROWS = COL_ROWS / GRAND_SLOTS;
  localparam int COL_LANE_W = $clog2(COLS_PER_ROW);
  localparam int COL_COUNT_W = $clog2(COLS_PER_ROW + 1);

  // Cycles from a row read request to its stored word at gather
  localparam int GRAND_MEM_LATENCY = 2;

  // ---------------------------------------------------------------------------
  // Sizes of a build
  // ---------------------------------------------------------------------------
  // Ranks held in the column and permutation banks
  function automatic int bank_ranks(int nmax);
    return (nmax < BANK_RANKS) ? nmax : BANK_RANKS;
  endfunction

  // Rows of the column memory and beats of the input stream in a frame
  function automatic int frame_rows(int nmax);
    return (nmax + COLS_PER_ROW - 1) / COLS_PER_ROW;
  endfunction

  function automatic int frame_beats(int nmax);
    return (nmax + SYMS_PER_BEAT - 1) / SYMS_PER_BEAT;
  endfunction

  // Largest rank on head level l: the parts are distinct and sum to at most
  // LIM_MAX, so the part on level l is at most (LIM_MAX - l(l+1)/2) / (l+1)
  function automatic int level_ranks(int level, int bank);
    int part_max;
    part_max = (LIM_MAX - level * (level + 1) / 2) / (level + 1);
    return (part_max < bank) ? part_max : bank;
  endfunction

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    GRAND_DECODED   = 2'd0,
    GRAND_ABANDONED = 2'd1,
    GRAND_SATURATED = 2'd2,
    GRAND_ERROR     = 2'd3
  } grand_outcome_e;

  // ---------------------------------------------------------------------------
  // Stream formats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LIM_W-1:0] lim;
    logic             slot;
  } grand_job_word_t;

  typedef struct packed {
    grand_job_word_t job_word;
    logic            sof;
  } grand_tuser_t;

  typedef struct packed {
    logic [22:0]       reserved_63;
    logic [NPOS_W-1:0] sat_count;
    logic [2:0]        reserved_31;
    logic [HW_W-1:0]   hw;
    logic              reserved_23;
    logic [LW_W-1:0]   lw;
    logic              reserved_15;
    logic              abandoned;
    cause_e            cause;
    grand_outcome_e    outcome;
    logic              slot;
    logic [TAG_W-1:0]  tag;
  } grand_status_t;

  // ---------------------------------------------------------------------------
  // Code slots and job token
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NPOS_W-1:0] n;
    logic [R_W-1:0]    r;
  } grand_slot_param_t;

  typedef struct packed {
    logic              enable;
    grand_slot_param_t param;
  } grand_slot_cfg_t;

  // Travels unit to unit with every job, failed ones included
  typedef struct packed {
    logic              ctx;
    grand_job_word_t   job_word;
    grand_slot_param_t slot_param;
    logic [NPOS_W-1:0] sat_limit;
    cause_e            cause;
    logic [NPOS_W-1:0] sat_count;
  } grand_token_t;

  // ---------------------------------------------------------------------------
  // Search result
  // ---------------------------------------------------------------------------
  // Head parts are rank values with parts[0] the largest, and zero on an
  // empty level. Tail bit j stands for rank j + 1.
  typedef struct packed {
    logic                               found;
    logic [LW_W-1:0]                    lw;
    logic [HW_W-1:0]                    hw;
    logic [HEAD_LEVELS-1:0][PART_W-1:0] parts;
    logic [TAIL_RANKS-1:0]              tail;
  } grand_guess_t;

  typedef struct packed {
    grand_token_t token;
    grand_guess_t guess;
  } grand_record_t;

  // ---------------------------------------------------------------------------
  // Placement and memory events
  // ---------------------------------------------------------------------------
  // Ranks are zero-based here, so entry q holds rank q + 1
  typedef struct packed {
    logic                                     first;
    logic                                     last;
    logic [GRAND_ROW_W-1:0]                   row;
    logic [COLS_PER_ROW-1:0]                  used;
    logic [COLS_PER_ROW-1:0][RANK_W-1:0]      rank;
  } grand_place_t;

  typedef struct packed {
    logic                  valid;
    logic                  uncorrectable;
    logic                  slot;
    logic [POSITION_W-1:0] column;
    logic [COL_SYN_W-1:0]  syndrome;
  } grand_ecc_event_t;

endpackage
