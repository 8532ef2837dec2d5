// =============================================================================
// qld_pkg.sv : shared limits, types and pipeline timing
// =============================================================================

package qld_pkg;

  // ---------------------------------------------------------------------------
  // Fixed limits
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES = 4;
  localparam int unsigned MAX_COLS = 160;
  localparam int unsigned MAX_SLOTS = 296;
  localparam int unsigned MAX_LANE_CIRC = 176;
  localparam int unsigned SIGN_BANK_DEPTH = MAX_LANE_CIRC / 2;
  localparam int unsigned MAX_ROW_WEIGHT = 160;
  localparam int unsigned MAX_HOLD = 4;
  localparam int unsigned MAX_CTX = 8;
  localparam int unsigned MAX_QUEUES = 16;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CODE_SLOTS = 2;
  localparam int unsigned LLR_TABLES = 8;
  localparam int unsigned LLR_ENTRIES = 8;
  localparam int unsigned LLR_W = 4;
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned SEG_BEATS = 16;
  localparam int unsigned SAVE_W = 1024;
  localparam int unsigned MAX_PLANES = 4;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ROW_W = 5;
  localparam int unsigned COL_W = 8;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned POS_W = 8;
  localparam int unsigned SADDR_W = 8;
  localparam int unsigned SLOT_W = 9;
  localparam int unsigned NSLOT_W = 9;
  localparam int unsigned HOLD_W = 3;
  localparam int unsigned STALL_W = 8;
  localparam int unsigned TIMEOUT_W = 20;
  localparam int unsigned CTX_W = 3;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned JOB_W = 16;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TBL_W = 3;
  localparam int unsigned SENSE_W = 3;
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned ARITH_W = 5;
  localparam int unsigned APB_AW = 16;
  localparam int unsigned APB_DW = 32;

  // ---------------------------------------------------------------------------
  // Fair share, token bucket and performance counters
  // ---------------------------------------------------------------------------
  localparam int unsigned PERF_W = 32;
  localparam int unsigned DEFICIT_W = 32;
  localparam int unsigned KEY_W = 16;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned CREDIT_W = WEIGHT_W + QUANTUM_W;
  localparam int unsigned TOKEN_W = 16;
  localparam int unsigned TOKEN_FRAC = 8;
  localparam int unsigned SHARE_LIMIT_W = 16;
  localparam int unsigned GRACE_W = 20;
  localparam int unsigned PERF_REGS = 10;

  // Signed whole tokens. The debt of a latency job reaches 256 passes of 296 slots.
  localparam int unsigned BUCKET_LEVEL_W = TOKEN_W + 2;

  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET = 16'd8;
  localparam logic [SHARE_LIMIT_W-1:0] CREDIT_LIMIT_RESET = 16'd640;
  localparam logic [SHARE_LIMIT_W-1:0] DEBT_LIMIT_RESET = 16'd1280;
  localparam logic [GRACE_W-1:0] GRACE_RESET = 20'd2048;

  // A chased pass that issues this many bubbles in total is abandoned
  localparam int unsigned CHASE_LIMIT = 32;

  // ---------------------------------------------------------------------------
  // Pipeline timing, in cycles after a slot issues
  // ---------------------------------------------------------------------------
  // Stages from ST_V2C on are reached H cycles later, where H is the hold of
  // the slot's code. The values below are those of H = 0.
  localparam int unsigned ST_READ = 1;
  localparam int unsigned ST_C2V = 2;
  localparam int unsigned ST_INV = 4;
  localparam int unsigned ST_V2C = 7;
  localparam int unsigned ST_FLIPS = 8;
  localparam int unsigned ST_ACC = 9;
  localparam int unsigned ST_RESULT = 12;
  localparam int unsigned PERM_LAT = 2;

  // Sign words are written at the accumulate stage. The code compiler uses
  // this distance to keep a read and a write of one lane in different banks.
  localparam int unsigned SIGN_DELAY = ST_ACC;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [SENSE_W-1:0] {
    SENSE_HARD  = 3'd0,
    SENSE_SOFT1 = 3'd1,
    SENSE_SOFT2 = 3'd2,
    SENSE_SOFT3 = 3'd3
  } sense_e;

  typedef enum logic [1:0] {
    RES_CORRECTED     = 2'd0,
    RES_UNCORRECTABLE = 2'd1,
    RES_STALLED       = 2'd2,
    RES_ABORTED       = 2'd3
  } result_e;

  typedef enum logic [2:0] {
    REASON_NONE    = 3'd0,
    REASON_DESC    = 3'd1,
    REASON_INPUT   = 3'd2,
    REASON_TIMEOUT = 3'd3,
    REASON_ABORT   = 3'd4
  } reason_e;

  typedef enum logic [2:0] {
    CTX_FREE     = 3'd0,
    CTX_LOADING  = 3'd1,
    CTX_READY    = 3'd2,
    CTX_DECODING = 3'd3,
    CTX_DONE     = 3'd4
  } ctx_state_e;

  typedef enum logic [1:0] {
    FSRC_NONE = 2'd0,
    FSRC_S    = 2'd1,
    FSRC_B    = 2'd2
  } fsrc_e;

  // ---------------------------------------------------------------------------
  // Descriptor, tags and configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ITER_W-1:0]  iter_cap;
    logic [TBL_W-1:0]   llr_tbl;
    logic [SENSE_W-1:0] sense;
    logic               code;
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
  } desc_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } tag_t;

  typedef struct packed {
    logic [7:0] weight;
    logic       latency;
    logic       enable;
  } queue_cfg_t;

  typedef struct packed {
    logic [HOLD_W-1:0]  hold;
    logic [ARITH_W-1:0] limit;
    logic [ARITH_W-1:0] offset;
    logic [NSLOT_W-1:0] slots;
    logic [COL_W-1:0]   data_cols;
    logic [COL_W-1:0]   cols;
    logic [ROW_W-1:0]   rows;
    logic               full_out;
    logic               enable;
  } code_cfg_t;

  // ---------------------------------------------------------------------------
  // Code table entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic               row_last;
    logic [SADDR_W-1:0] saddr;
    logic [POS_W-1:0]   pos;
    logic [SHIFT_W-1:0] shift;
    logic [ROW_W-1:0]   row;
  } lane_entry_t;

  typedef struct packed {
    logic                    col_last;
    logic                    col_first;
    logic [COL_W-1:0]        col;
    lane_entry_t [LANES-1:0] lane;
  } slot_entry_t;

  typedef struct packed {
    logic [GRACE_W-1:0]       grace;
    logic [SHARE_LIMIT_W-1:0] debt_limit;
    logic [SHARE_LIMIT_W-1:0] credit_limit;
    logic [TIMEOUT_W-1:0]     load_timeout;
    logic [STALL_W-1:0]       stall_passes;
    // Strobe, high for one cycle with every BUCKET_DEPTH write
    logic                     bucket_fill;
    logic [TOKEN_W-1:0]       bucket_depth;
    logic [TOKEN_W-1:0]       bucket_rate;
    logic [QUANTUM_W-1:0]     quantum;
    logic                     reserve;
  } sched_cfg_t;

  // ---------------------------------------------------------------------------
  // Pipeline slot and pass control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    tag_t                    tag;
    logic                    code;
    logic [ITER_W-1:0]       pass;
    logic                    pass_first;
    logic                    pass_last;
    logic                    s_take_b;
    logic                    col_first;
    logic                    col_last;
    logic [COL_W-1:0]        col;
    lane_entry_t [LANES-1:0] lane;
  } slot_meta_t;

  typedef struct packed {
    logic              chase;
    tag_t              tag;
    logic              code;
    logic [ITER_W-1:0] pass;
    fsrc_e             f_src;
    logic              s_take_b;
  } pass_cmd_t;

  typedef struct packed {
    tag_t               tag;
    logic [COUNT_W-1:0] syn_weight;
    logic [COUNT_W-1:0] flips;
  } pass_result_t;

  // ---------------------------------------------------------------------------
  // Context table view
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctx_state_e         state;
    tag_t               tag;
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
    logic [SEQ_W-1:0]   seq;
    logic               code;
    logic [SENSE_W-1:0] sense;
    logic               latency;
    logic [ITER_W-1:0]  iter_cap;
    logic [ITER_W-1:0]  pass;
    result_e            result;
    reason_e            reason;
    logic [COUNT_W-1:0] flips;
    logic [COUNT_W-1:0] syn_weight;
  } ctx_info_t;

  // Admission of a queue head, valid for one cycle
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    tag_t             tag;
    logic             latency;
    logic             record;
    reason_e          reason;
    logic [SEQ_W-1:0] seq;
    desc_t            desc;
  } admit_t;

  // ---------------------------------------------------------------------------
  // Stream side bands and records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
    tag_t               tag;
    logic [PLANE_W-1:0] planes_m1;
    logic               latency;
    logic [COL_W-1:0]   cols;
  } sense_req_t;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    tag_t               tag;
    logic [PLANE_W-1:0] plane;
    logic [COL_W-1:0]   beat;
  } sense_user_t;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [QUEUE_W-1:0] queue;
    logic               status;
    logic [COL_W-1:0]   beat;
  } out_user_t;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [COUNT_W-1:0] syn_weight;
    logic [COUNT_W-1:0] flips;
    logic [ITER_W-1:0]  iterations;
    reason_e            reason;
    result_e            result;
    logic [QUEUE_W-1:0] queue;
    logic [JOB_W-1:0]   job;
  } status_t;

  // Counters in register order, PERF_CYCLES first
  typedef struct packed {
    logic [PERF_W-1:0] forgiven;
    logic [PERF_W-1:0] held;
    logic [PERF_W-1:0] forfeit;
    logic [PERF_W-1:0] granted;
    logic [PERF_W-1:0] occ2_issue;
    logic [PERF_W-1:0] occ2;
    logic [PERF_W-1:0] occ1_issue;
    logic [PERF_W-1:0] occ1;
    logic [PERF_W-1:0] issue;
    logic [PERF_W-1:0] cycles;
  } perf_t;

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------
  function automatic int unsigned check_state_width(int unsigned msg_w);
    return 2 * (msg_w - 1) + POS_W + 1;
  endfunction

  function automatic int unsigned save_chunks(int unsigned z, int unsigned msg_w,
                                              int unsigned max_rows);
    return (max_rows * z * check_state_width(msg_w) + SAVE_W - 1) / SAVE_W;
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
