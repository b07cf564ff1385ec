// =============================================================================
// hdo_pkg.sv : shared sizes, formats and inter-unit types
// =============================================================================

package hdo_pkg;

  // ---------------------------------------------------------------------------
  // Default sizes
  // ---------------------------------------------------------------------------
  localparam int NMAX = 128;
  localparam int KMAX = 64;
  localparam int WINDOW = 24;
  localparam int LANES = 4;
  localparam int PATTERNS = 1024;
  localparam int CONTEXTS = 2;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int BEAT_W = 64;
  localparam int SYMS_PER_BEAT = 8;
  localparam int LANE_W = 8;
  localparam int SOFT_W = 6;
  localparam int MAG_W = 5;
  localparam int MAG_MAX = 31;
  localparam int MAG_BITS_W = 3;
  localparam int TAG_W = 8;
  localparam int PAT_W = 10;
  localparam int PAT_CNT_W = 11;
  localparam int METRIC_W = 12;
  localparam int SAT_W = 8;
  localparam int N_W = 8;
  localparam int K_W = 7;
  localparam int D_W = 8;
  localparam int WCOUNT_W = 5;
  localparam int CAUSE_W = 3;
  localparam int TUSER_W = 22;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  localparam int GEN_ROWS = 64;
  localparam int GEN_ADDR_W = 6;
  localparam int GEN_DATA_W = 128;
  localparam int GEN_CHECK_W = 8;
  localparam int GEN_CODE_W = GEN_DATA_W + GEN_CHECK_W + 1;
  localparam int GEN_SYN_W = GEN_CHECK_W + 1;
  localparam int PAT_DATA_W = 24;
  localparam int PAT_CHECK_W = 5;
  localparam int PAT_CODE_W = PAT_DATA_W + PAT_CHECK_W + 1;
  localparam int PAT_SYN_W = PAT_CHECK_W + 1;
  localparam int PAT_WORDS = 256;
  localparam int PAT_ADDR_W = 8;
  localparam int PAT_RAM_W = 4 * PAT_CODE_W;
  localparam int PAT_RD_LATENCY = 3;
  localparam int ECC_SYN_W = GEN_SYN_W;
  localparam int ECC_ADDR_W = 10;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = 4;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    STOP_OFF      = 2'd0,
    STOP_BGWG     = 2'd1,
    STOP_GMD      = 2'd2,
    STOP_RESERVED = 2'd3
  } stop_rule_e;

  // Lower nonzero code wins when a job has more than one cause
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE        = 3'd0,
    CAUSE_ABORTED     = 3'd1,
    CAUSE_LENGTH      = 3'd2,
    CAUSE_CONFIG      = 3'd3,
    CAUSE_CODE_MEM    = 3'd4,
    CAUSE_RANK        = 3'd5,
    CAUSE_PATTERN_MEM = 3'd6,
    CAUSE_RESERVED    = 3'd7
  } cause_e;

  typedef enum logic [1:0] {
    OUTCOME_CERTIFIED = 2'd0,
    OUTCOME_EXHAUSTED = 2'd1,
    OUTCOME_SATURATED = 2'd2,
    OUTCOME_ERROR     = 2'd3
  } outcome_e;

  typedef enum logic [1:0] {
    MEM_SLOT0   = 2'd0,
    MEM_SLOT1   = 2'd1,
    MEM_PATTERN = 2'd2,
    MEM_NONE    = 2'd3
  } mem_sel_e;

  // ---------------------------------------------------------------------------
  // Stream formats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    stop_rule_e       stop_rule;
    logic [PAT_W-1:0] budget_m1;
    logic             slot;
  } job_word_t;

  typedef struct packed {
    job_word_t job_word;
    logic      sof;
  } tuser_t;

  typedef struct packed {
    logic [SAT_W-1:0]     sat_count;
    logic [METRIC_W-1:0]  margin;
    logic [METRIC_W-1:0]  metric;
    logic [4:0]           zero;
    logic [PAT_CNT_W-1:0] patterns;
    logic                 no_runner;
    logic                 stop_fired;
    cause_e               cause;
    outcome_e             outcome;
    logic                 slot;
    logic [TAG_W-1:0]     tag;
  } status_t;

  // ---------------------------------------------------------------------------
  // Code slots and job descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [N_W-1:0]   n;
    logic [K_W-1:0]   k;
    logic [D_W-1:0]   d;
    logic [PAT_W-1:0] base;
  } slot_param_t;

  typedef struct packed {
    logic        enable;
    slot_param_t param;
  } slot_cfg_t;

  typedef struct packed {
    job_word_t             job_word;
    slot_param_t           slot_param;
    logic [MAG_BITS_W-1:0] mag_bits;
    logic [SAT_W-1:0]      sat_limit;
  } job_desc_t;

  // Travels unit to unit with every job, failed ones included
  typedef struct packed {
    logic                ctx;
    job_desc_t           desc;
    cause_e              cause;
    logic [SAT_W-1:0]    sat_count;
    logic [METRIC_W-1:0] mag_sum;
    logic [MAG_W-1:0]    mag_max;
  } token_t;

  // ---------------------------------------------------------------------------
  // Reprocessing stream
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 single;
    logic                 double;
    logic [PAT_SYN_W-1:0] syndrome;
  } pat_ecc_t;

  typedef struct packed {
    logic                valid;
    logic [WINDOW-1:0]   mask;
    logic [WCOUNT_W-1:0] weight;
    pat_ecc_t            ecc;
  } lane_info_t;

  // One beat per pattern group; index is the pattern number of lane 0
  typedef struct packed {
    token_t               token;
    logic                 last;
    logic [PAT_CNT_W-1:0] index;
  } group_t;

  typedef struct packed {
    logic                new_best;
    logic                has_runner;
    logic [METRIC_W-1:0] metric;
    logic [METRIC_W-1:0] runner;
  } compare_t;

  typedef struct packed {
    logic                 valid;
    logic                 has_runner;
    logic [PAT_CNT_W-1:0] index;
    logic [WINDOW-1:0]    mask;
    logic [METRIC_W-1:0]  metric;
    logic [METRIC_W-1:0]  runner;
  } best_t;

  typedef struct packed {
    token_t               token;
    logic                 stop_fired;
    logic                 no_runner;
    logic [PAT_CNT_W-1:0] patterns;
    logic [METRIC_W-1:0]  metric;
    logic [METRIC_W-1:0]  margin;
  } result_t;

  typedef struct packed {
    logic                  valid;
    logic                  uncorrectable;
    mem_sel_e              memory;
    logic [ECC_ADDR_W-1:0] address;
    logic [ECC_SYN_W-1:0]  syndrome;
  } ecc_event_t;

endpackage
