// =============================================================================
// sched_bench.sv : qld_sched stimulus, reference models and checks
// =============================================================================

module sched_bench
  import qld_pkg::*;
#(
    parameter int unsigned     NUM_CTX      = 4,
    parameter int unsigned     NUM_QUEUES   = 6,
    parameter longint unsigned SEED         = 1,
    parameter int              CYCLES       = 30000,
    parameter int unsigned     LATENCY_MASK = 0,
    parameter int              QUANTUM      = 8,
    parameter int              CREDIT_LIMIT = 48,
    parameter int              DEBT_LIMIT   = 32,
    parameter int              GRACE        = 400,
    parameter int              RATE         = 0,
    parameter int              DEPTH        = 0,
    parameter int              SECOND_RATE  = 0,
    parameter int              RATE_PERIOD  = 0,
    parameter int              SECOND_DEPTH = -1,
    parameter int              CHUNKS       = 6,
    parameter int              PAUSE_PCT    = 2,
    parameter int              ARRIVE_PPM   = 20000,
    parameter int              STALL        = 0,
    parameter int              SOFT_PCT     = 0,
    parameter int              BAD_PPM      = 0,
    parameter int              FAIL_PPM     = 0,
    parameter int              ABORT_PPM    = 0,
    parameter int              SLOTS0       = 0,
    parameter int              SLOTS1       = 0,
    parameter int              HOLD0        = 0,
    parameter int              HOLD1        = 0,
    parameter bit              EVERY_CASE   = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o,
    output int   abort_seen_o[10],
    output int   tier_seen_o [ 4]
);

  // Bench integers are wider than the fields they fill, and only some fields
  // of the records are read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int RESERVED = NUM_CTX - 1;
  localparam int HISTORY = 32;
  localparam int FILL_PERIOD = 3001;
  localparam int MAX_REPORTS = 12;
  localparam int DRAIN_LIMIT = 60000;
  localparam int SETTLE = 64;
  localparam int KEY_MAX = 32767;
  localparam int KEY_MIN = -32768;
  localparam int NO_VERSION = -1;
  localparam int VOID_VERSION = -2;
  localparam int WEIGHTS = 9;
  localparam int GRACE_STEP = 64;
  localparam longint ISSUED_TOP = (longint'(1) << (QUANTUM_W + WEIGHT_W + 5)) - 1;
  localparam int TIER = 1 << 20;
  localparam int RESERVE_PPM = 1000;

  // Admission tiers: eligibility 4 x B x weight >= F4 x Wb, the credit limit
  // of a waiting queue, and the code size below which a bulk pass never holds
  localparam int F4 = 4;
  localparam int NO_TIER = 6;

  // Tiers of a bulk head, first served first, the bulk pass-overs after
  // which a queue is overdue, and the most a bulk head can see before its
  // admission
  localparam int TIER_OVERDUE = 1;
  localparam int TIER_RECORD = 2;
  localparam int TIER_ENTITLED = 3;
  localparam int TIER_DISPLACED = 4;
  localparam int TIER_KEY = 5;
  localparam int OVERDUE = 64;
  localparam int BULK_BOUND = OVERDUE + NUM_QUEUES - 2;

  // The credit table of qld_share refreshes one queue a cycle from its reset
  // values, and rounds repeat while no queue holds a context, so descriptors
  // arrive only once the table holds the configured credits
  localparam int CREDIT_SETTLE = NUM_QUEUES + 4;

  typedef struct {
    int      queue;
    int      id;
    bit      latency;
    int      code;
    int      sense;
    int      iter_cap;
    int      seq;
    int      ctx;
    tag_t    tag;
    bit      admitted;
    bit      done;
    bit      released;
    bit      gave_up;
    int      next_pass;
    int      decided;
    int      final_flips;
    int      final_syn;
    reason_e head_reason;
    bit      marked;
    bit      aborted;
    int      abort_cycle;
    reason_e fail;
    int      fail_after;
    bit      stopped;
    int      stop_cycle;
    int      keep_from;
  } job_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic         [NUM_QUEUES-1:0]                head_valid;
  desc_t        [NUM_QUEUES-1:0]                head_desc;
  logic         [NUM_QUEUES-1:0][    SEQ_W-1:0] head_seq;
  reason_e      [NUM_QUEUES-1:0]                head_reason;
  logic         [NUM_QUEUES-1:0]                head_pop;
  logic                                         abort_valid;
  logic         [   QUEUE_W-1:0]                abort_queue;
  logic         [CODE_SLOTS-1:0]                code_busy;
  queue_cfg_t   [NUM_QUEUES-1:0]                queue_cfg;
  code_cfg_t    [CODE_SLOTS-1:0]                code_cfg;
  sched_cfg_t                                   sched_cfg;
  ctx_info_t    [   NUM_CTX-1:0]                ctx_info;
  logic                                         admit_valid;
  logic         [     CTX_W-1:0]                admit_ctx;
  logic         [     TBL_W-1:0]                admit_tbl;
  logic                                         reserve_effect;
  logic                                         sreq_valid;
  logic                                         sreq_ready;
  sense_req_t                                   sreq;
  logic         [   NUM_CTX-1:0][    COL_W-1:0] load_cols;
  logic                                         load_end;
  tag_t                                         load_end_tag;
  reason_e                                      load_end_reason;
  logic                                         pass_start;
  pass_cmd_t                                    pass_cmd;
  logic                                         seq_ready;
  logic                                         seq_ready_next;
  slot_meta_t                                   slot;
  logic                                         give_up_now;
  logic                                         abandon_valid;
  tag_t                                         abandon_tag;
  logic                                         result_valid;
  pass_result_t                                 result;
  logic                                         restore_valid;
  tag_t                                         restore_tag;
  logic                                         s_cancel_drain;
  logic                                         s_cancel_restore;
  logic                                         s_loaded;
  tag_t                                         s_loaded_tag;
  logic                                         drain_done;
  logic                                         restore_done;
  logic         [   NUM_CTX-1:0]                out_started;
  logic                                         release_valid;
  logic         [     CTX_W-1:0]                release_ctx;
  logic                                         perf_snapshot;
  logic                                         perf_clear;
  perf_t                                        perf;
  logic         [NUM_QUEUES-1:0][   PERF_W-1:0] charged;
  logic         [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit;
  logic         [   TOKEN_W+1:0]                tokens;

  qld_sched #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_valid_i       (head_valid),
      .head_desc_i        (head_desc),
      .head_seq_i         (head_seq),
      .head_reason_i      (head_reason),
      .head_pop_o         (head_pop),
      .queue_cfg_i        (queue_cfg),
      .code_cfg_i         (code_cfg),
      .sched_cfg_i        (sched_cfg),
      .abort_valid_i      (abort_valid),
      .abort_queue_i      (abort_queue),
      .ctx_info_o         (ctx_info),
      .code_busy_o        (code_busy),
      .admit_valid_o      (admit_valid),
      .admit_ctx_o        (admit_ctx),
      .admit_tbl_o        (admit_tbl),
      .sreq_valid_o       (sreq_valid),
      .sreq_ready_i       (sreq_ready),
      .sreq_o             (sreq),
      .load_cols_i        (load_cols),
      .load_end_valid_i   (load_end),
      .load_end_tag_i     (load_end_tag),
      .load_end_reason_i  (load_end_reason),
      .pass_start_o       (pass_start),
      .pass_cmd_o         (pass_cmd),
      .seq_ready_i        (seq_ready),
      .seq_ready_next_i   (seq_ready_next),
      .slot_i             (slot),
      .give_up_i          (give_up_now),
      .abandon_valid_i    (abandon_valid),
      .abandon_tag_i      (abandon_tag),
      .pass_result_valid_i(result_valid),
      .pass_result_i      (result),
      .restore_valid_o    (restore_valid),
      .restore_tag_o      (restore_tag),
      .s_cancel_drain_o   (s_cancel_drain),
      .s_cancel_restore_o (s_cancel_restore),
      .s_loaded_i         (s_loaded),
      .s_loaded_tag_i     (s_loaded_tag),
      .drain_done_i       (drain_done),
      .restore_done_i     (restore_done),
      .out_started_i      (out_started),
      .release_valid_i    (release_valid),
      .release_ctx_i      (release_ctx),
      .perf_snapshot_i    (perf_snapshot),
      .perf_clear_i       (perf_clear),
      .perf_o             (perf),
      .charged_o          (charged),
      .deficit_o          (deficit),
      .tokens_o           (tokens),
      .reserve_effect_o   (reserve_effect)
  );

  // ---------------------------------------------------------------------------
  // Random source (splitmix64)
  // ---------------------------------------------------------------------------
  longint unsigned rng_state = SEED;

  function automatic longint unsigned next_random();
    longint unsigned value;
    rng_state = rng_state + 64'h9e37_79b9_7f4a_7c15;
    value = rng_state;
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic int below(int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance_ppm(int ppm);
    return below(1000000) < ppm;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int cycle;
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      if (failed < MAX_REPORTS) begin
        $display("sched[%0d ctx %0d queues]: cycle %0d: %s", NUM_CTX, NUM_QUEUES, cycle, what);
      end
      failed++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int code_slots[CODE_SLOTS];
  int weights[NUM_QUEUES];

  function automatic bit is_latency(int q);
    return LATENCY_MASK[q];
  endfunction

  // Place of queue q in round-robin order after queue last, 0 first
  function automatic int turn(int q, int last);
    return (q - last - 1 + 2 * NUM_QUEUES) % NUM_QUEUES;
  endfunction

  function automatic int credit(int q);
    return weights[q] * QUANTUM;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs, queues and contexts
  // ---------------------------------------------------------------------------
  job_t       jobs                 [         $];
  int         fifo                 [NUM_QUEUES] [         $];
  int         next_seq             [NUM_QUEUES];
  int         ctx_job              [   NUM_CTX];
  int         release_at           [   NUM_CTX];
  bit         arrivals_open;
  int         jobs_done;

  // Loads
  bit         loading              [   NUM_CTX];
  int         load_start           [   NUM_CTX];
  int         load_next            [   NUM_CTX];
  int         written              [   NUM_CTX];
  bit         done_sent            [   NUM_CTX];
  tag_t       done_fifo            [         $];
  reason_e    done_reason          [         $];

  // Syndrome weight of every pass of every job, WEIGHTS entries a job
  int         weight_tab           [         $];

  // Output model: when each finished context starts its packet
  int         start_at             [   NUM_CTX];
  int         due_at               [   NUM_CTX];
  int         clear_at             [   NUM_CTX];
  int         abort_queue_now;
  int         close_ctx;
  int         cancel_drain_at;
  int         cancel_restore_at;
  int         admit_cycle          [   NUM_CTX];

  // Sequencer model
  bit         sq_active;
  tag_t       sq_tag;
  int         sq_job;
  bit         sq_code;
  int         sq_pass;
  bit         sq_chase;
  bit         sq_take;
  int         sq_index;
  int         sq_last;
  int         sq_stall;
  slot_meta_t sq_slot;
  bit         sq_slot_void;
  bit         sq_abandon;
  tag_t       sq_abandon_tag;

  // Issued slots by cycle, for accumulate and result
  slot_meta_t slot_hist            [   HISTORY];
  bit         void_hist            [   HISTORY];
  int         job_hist             [   HISTORY];

  // Check-node bank S control, as built in qld_cnu
  tag_t       cb_tag;
  bit         cs_loaded;
  tag_t       cs_loaded_tag;
  bit         cd_active;
  int         cd_index;
  tag_t       cd_tag;
  bit         cd_done;
  bit         cr_read;
  int         cr_index;
  tag_t       cr_tag;
  bit         cr_fill;
  bit         cr_fill_last;
  bit         cr_done;

  // Where each version of check state lives, a version being job x 256 + pass
  int         b_version;
  bit         b_complete;
  int         s_version;
  int         drain_version;
  int         drain_ctx;
  int         restore_ctx;
  int         save_version         [   NUM_CTX];
  int         busy_until;

  // Free timing, from the bank S handshakes at the ports
  bit         free_take_q;
  tag_t       free_take_tag_q;
  bit         free_drain_q;
  tag_t       free_drain_tag_q;
  bit         free_restore_q;
  tag_t       free_restore_tag_q;
  tag_t       free_last_tag_q;
  bit         free_inflight_q      [   NUM_CTX];
  bit         free_released_q      [   NUM_CTX];
  bit         free_done_q          [   NUM_CTX];
  bit         free_clear_q         [   NUM_CTX];
  int         seen_free;

  // Fair-share reference
  longint     ref_deficit          [NUM_QUEUES];
  bit         ref_backlog_q        [NUM_QUEUES];
  bit         ref_round_q;
  longint     ref_gain_q           [NUM_QUEUES];
  longint     ref_granted;
  longint     ref_forfeited;
  longint     ref_forgiven;
  longint     ref_weight_sum_q;
  longint     ref_span_q;
  bit         ref_span_live_q;
  longint     ref_issued_q;
  longint     ref_spent_q;
  int         ref_prescale_q;
  int         ref_idle_steps_q     [NUM_QUEUES];
  bit         ref_due_q            [NUM_QUEUES];
  bit         ref_settled_q        [NUM_QUEUES];
  longint     ref_charged          [NUM_QUEUES];
  bit         ref_ev_issue;
  int         ref_ev_queue;
  bit         ref_ev_latency;
  bit         ref_ev_keep;
  longint     ref_ev_debt;
  bit         ref_ev_occ1;
  bit         ref_ev_occ2;
  longint     ref_count            [ PERF_REGS];
  longint     ref_level;
  longint     ref_rate_q;
  longint     ref_depth_q;
  bit         ref_occupied         [   NUM_CTX];
  int         ref_deficit_hist     [   HISTORY] [NUM_QUEUES];
  int         ref_tokens_hist      [   HISTORY];

  // Snapshot expectations, one cycle behind
  bit         snap_taken;
  longint     snap_count           [ PERF_REGS];
  longint     snap_charged         [NUM_QUEUES];
  longint     snap_deficit         [NUM_QUEUES];

  // Events seen, so a run that misses a case fails
  int         seen_chase;
  int         seen_abandon;
  int         seen_restore;
  int         seen_take;
  int         seen_cancel;
  int         seen_round;
  int         seen_forfeit;
  int         seen_forgiven;
  int         seen_grace_end;
  int         seen_latency_pick;
  int         seen_from_s;
  int         seen_hold;
  int         seen_rate_change;
  int         seen_depth_change;
  int         seen_refill;
  bit         refill_due;
  int         seen_keep_either;
  int         seen_stall;
  int         seen_soft;
  int         seen_bad;
  int         seen_fail;
  int         seen_fail_chase;
  int         seen_abort_fifo;
  int         seen_abort_admit;
  int         seen_abort_loading;
  int         seen_abort_ready;
  int         seen_abort_staged;
  int         seen_abort_draining;
  int         seen_abort_restoring;
  int         seen_abort_flight;
  int         seen_abort_done;
  int         seen_abort_sent;
  int         expect_self_at;
  tag_t       expect_self_tag;
  bit         hist_held            [   HISTORY] [   NUM_CTX];

  // Admission history
  bit         hist_latency_ready   [   HISTORY] [NUM_QUEUES];
  bit         hist_bulk_ready      [   HISTORY] [NUM_QUEUES];
  bit         hist_bulk_waiting    [   HISTORY];
  bit         hist_latency_held    [   HISTORY];
  bit         hist_reserve         [   HISTORY];
  bit         bulk_reserved_pop;
  int         seen_bulk_reserved;
  int         most_bulk_wait;
  int         seen_reserve_set;
  bit         hist_ready_ctx       [   HISTORY] [   NUM_CTX];
  ctx_state_e hist_state           [   HISTORY] [   NUM_CTX];
  int         hist_held_count      [   HISTORY] [NUM_QUEUES];
  int         pop_queue;
  bit         void_pending         [   NUM_CTX];

  // Tier reference: flags as the rules define them, histories for the pick
  bit         ref_displaced_any    [NUM_QUEUES];
  bit         ref_displaced_all    [NUM_QUEUES];
  int         load_admit_queue;
  int         any_admit_queue;
  int         latency_last;
  int         bulk_last;
  int         pass_count           [NUM_QUEUES];
  bit         hist_overdue         [   HISTORY] [NUM_QUEUES];
  bit         hist_record          [   HISTORY] [NUM_QUEUES];
  bit         hist_entitled        [   HISTORY] [NUM_QUEUES];
  bit         hist_displaced_any   [   HISTORY] [NUM_QUEUES];
  bit         hist_displaced_all   [   HISTORY] [NUM_QUEUES];
  bit         hist_idle            [   HISTORY];
  bit         hist_hold_code       [   HISTORY];
  int         seen_tier            [         6];
  int         seen_bulk_hold;

  function automatic int version(int job, int pass);
    return job * 256 + pass;
  endfunction

  function automatic int weight_at(int job, int pass);
    return weight_tab[job*WEIGHTS+pass];
  endfunction

  // Termination rule, written out independently: CORRECTED at weight 0, then
  // UNCORRECTABLE at the cap, then STALLED after STALL passes with no new
  // minimum
  function automatic int final_at(int job);
    int lowest;
    int since;
    lowest = weight_at(job, 0);
    since  = 0;
    for (int p = 0; p < WEIGHTS; p++) begin
      if (p > 0) begin
        if (weight_at(job, p) < lowest) begin
          lowest = weight_at(job, p);
          since  = 0;
        end else begin
          since++;
        end
      end
      if (weight_at(job, p) == 0 || p == jobs[job].iter_cap) return p;
      if (STALL != 0 && since >= STALL) return p;
    end
    return WEIGHTS - 1;
  endfunction

  function automatic result_e final_result(int job);
    int p;
    p = final_at(job);
    if (weight_at(job, p) == 0) return RES_CORRECTED;
    if (p == jobs[job].iter_cap) return RES_UNCORRECTABLE;
    return RES_STALLED;
  endfunction

  function automatic bit final_pass(int job, int pass);
    return pass == final_at(job);
  endfunction

  // A job that never decodes to its own end
  function automatic bit cut_short(int job);
    return jobs[job].aborted || jobs[job].head_reason != REASON_NONE || jobs[job].stopped;
  endfunction

  // State of a pass is needed while its job may run the next pass from it
  function automatic bit needed(int ver);
    int job;
    int pass;
    if (ver < 0) return 1'b0;
    job  = ver / 256;
    pass = ver % 256;
    return !jobs[job].done && !cut_short(
        job
    ) && jobs[job].next_pass == pass + 1 && jobs[job].decided <= pass + 1 && !final_pass(
        job, pass
    );
  endfunction

  function automatic bit kept_elsewhere(int ver, int except);
    bit found;
    found = 1'b0;
    if (except != 0 && b_complete && b_version == ver) found = 1'b1;
    if (except != 1 && s_version == ver && !cr_read && !cr_fill) found = 1'b1;
    if (except != 2) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (save_version[c] == ver) found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int job_of_tag(tag_t tag);
    int c;
    c = int'(tag.ctx);
    if (c >= NUM_CTX || ctx_job[c] < 0) return -1;
    if (jobs[ctx_job[c]].tag != tag) return -1;
    return ctx_job[c];
  endfunction

  function automatic int saturate(longint value);
    if (value > KEY_MAX) return KEY_MAX;
    if (value < KEY_MIN) return KEY_MIN;
    return int'(value);
  endfunction

  // A latency job that started pass 0 with priority keeps it to its end
  function automatic bit kept(int job);
    return jobs[job].keep_from >= 0 && cycle >= jobs[job].keep_from;
  endfunction

  // Latency class with tokens for a pass of its code, as seen by a pick in
  // the cycle after token_at
  function automatic bit urgent(int c, int token_at);
    int job;
    job = ctx_job[c];
    return job >= 0 && jobs[job].latency && (ref_tokens_hist[token_at] >= code_slots[jobs[job].code]
        || kept(
        job
    ));
  endfunction

  // A pass of the job is in flight and its result will be a decision
  function automatic bit awaiting(int c);
    int job;
    job = ctx_job[c];
    return job >= 0 && !jobs[job].done && jobs[job].next_pass > jobs[job].decided
        && !void_pending[c];
  endfunction

  // Priority of a context for pass picks: latency with tokens, then deficit
  function automatic longint ctx_priority(int c, int token_at, int deficit_at);
    int job;
    int key;
    job = ctx_job[c];
    if (job < 0) return -(longint'(1) << 40);
    key = saturate(ref_deficit_hist[deficit_at][jobs[job].queue]);
    return (jobs[job].latency && (ref_tokens_hist[token_at] >= code_slots[jobs[job].code] || kept(
        job
    )) ? (longint'(1) << 20) : 0) + longint'(key);
  endfunction

  // Weights fall by a few checks a pass, sometimes rise, and reach zero at a
  // random pass, so every termination rule is met
  task automatic push_weights();
    int weight;
    int zero_at;
    weight  = between(4, 40);
    zero_at = between(0, WEIGHTS + 2);
    for (int p = 0; p < WEIGHTS; p++) begin
      weight_tab.push_back(p == zero_at ? 0 : weight);
      weight = weight + between(-4, 2);
      if (weight < 1) weight = 1;
    end
  endtask

  // Admission key of the specification: deficit less 1,024 slots for the job
  // to start and for each context held undecided, per unit of weight. A queue
  // that holds no context goes first.
  function automatic int admission_key(longint owed, int weight, int held);
    longint recip;
    longint scaled;
    recip  = ((longint'(1) << 16) + weight / 2) / weight;
    scaled = owed > 524287 ? 524287 : (owed < -524288 ? -524288 : owed);
    return saturate(
        ((scaled * recip) >>> 16) - (((held + 1) * recip) >>> 6)
    ) + (held == 0 ? TIER : 0);
  endfunction

  // Highest (or lowest) key over the deficit ages and held counts a pick may see
  function automatic int admission_key_range(int q, bit highest);
    int bound;
    int k;
    int d;
    int held;
    bound = highest ? KEY_MIN : KEY_MAX + TIER;
    for (int age = 4; age <= NUM_QUEUES + 5; age++) begin
      d = ref_deficit_hist[(cycle+HISTORY-age)%HISTORY][q];
      for (int back = 2; back <= 3; back++) begin
        held = hist_held_count[(cycle+HISTORY-back)%HISTORY][q];
        k = admission_key(d, weights[q], held);
        bound = highest ? (k > bound ? k : bound) : (k < bound ? k : bound);
      end
    end
    return bound;
  endfunction

  // ---------------------------------------------------------------------------
  // Admission tiers
  // ---------------------------------------------------------------------------
  // Best and worst tier of a bulk queue over the register ages the pick of
  // the admission seen now may use: heads, reasons, pass-over counts,
  // contexts and displaced flags two cycles back, the credit limit three or
  // four, entitlement two to nine. The
  // displaced flag is followed twice, with a queue owed credit at any and at
  // every deficit age of one to three, so both bound the flag of the RTL.
  function automatic void tier_range(int q, output int best, output int worst);
    int old2;
    int t;
    bit holds;
    bit limit;
    bit displaced;
    old2  = (cycle + HISTORY - 2) % HISTORY;
    holds = hist_held_count[old2][q] != 0;
    best  = NO_TIER;
    worst = 0;
    for (int age_e = 2; age_e <= 9; age_e++) begin
      for (int age_l = 3; age_l <= 4; age_l++) begin
        for (int any = 0; any < 2; any++) begin
          limit = ref_deficit_hist[(cycle+HISTORY-age_l)%HISTORY][q] >= CREDIT_LIMIT;
          displaced = any ? hist_displaced_any[old2][q] : hist_displaced_all[old2][q];
          if (hist_overdue[old2][q]) t = TIER_OVERDUE;
          else if (hist_record[old2][q]) t = TIER_RECORD;
          else if (hist_entitled[(cycle+HISTORY-age_e)%HISTORY][q] && !holds) t = TIER_ENTITLED;
          else if (displaced || (limit && !holds)) t = TIER_DISPLACED;
          else t = TIER_KEY;
          best  = (t < best) ? t : best;
          worst = (t > worst) ? t : worst;
        end
      end
    end
  endfunction

  // Entitlement and displaced flags as the rules state them. Heads are those
  // driven for this cycle, and the admission is the one seen now.
  task automatic track_tiers(int h);
    int bulk_ctx;
    int sum;
    int taken;
    bit holds          [NUM_QUEUES];
    bit owed_any;
    bit owed_all;
    bit owed;
    bit backlogged     [NUM_QUEUES];
    bit eligible       [NUM_QUEUES];
    bit holding;
    bit admitted;
    bit bulk_admission;

    for (int q = 0; q < NUM_QUEUES; q++) holds[q] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      holding = ctx_info[c].state == CTX_LOADING || ctx_info[c].state == CTX_READY
          || ctx_info[c].state == CTX_DECODING;
      if (holding) holds[int'(ctx_info[c].queue)] = 1'b1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) backlogged[q] = head_valid[q] || holds[q];

    // B is one context fewer while the reserve is set, a latency queue is
    // backlogged or a context that is not FREE holds a latency job
    bulk_ctx = sched_cfg.reserve ? NUM_CTX - 1 : NUM_CTX;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (backlogged[q] && is_latency(q)) bulk_ctx = NUM_CTX - 1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_info[c].state != CTX_FREE && is_latency(int'(ctx_info[c].queue))) begin
        bulk_ctx = NUM_CTX - 1;
      end
    end

    // Eligible when 4 x B x weight >= F4 x Wb, entitled the first B - 1 of
    // those, heaviest first and the lower index first
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (backlogged[q] && !is_latency(q)) sum += weights[q];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = backlogged[q] && !is_latency(q) && 4 * bulk_ctx * weights[q] >= F4 * sum;
      hist_entitled[h][q] = 1'b0;
    end
    taken = 0;
    for (int w = 255; w >= 1; w--) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (eligible[q] && weights[q] == w && taken < bulk_ctx - 1) begin
          hist_entitled[h][q] = 1'b1;
          taken++;
        end
      end
    end

    // Pass-over counts and record-only heads as the pick sees them in this
    // cycle, then the count of a bulk admission, records included, in it
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hist_overdue[h][q] = pass_count[q] >= OVERDUE;
      hist_record[h][q]  = head_valid[q] && head_reason[q] != REASON_NONE;
      if (!head_valid[q] || is_latency(q) || any_admit_queue == q) pass_count[q] = 0;
      else if (any_admit_queue >= 0 && !is_latency(any_admit_queue)) pass_count[q]++;
    end
    any_admit_queue = -1;

    // Flags held in this cycle, then their change at its end
    bulk_admission = load_admit_queue >= 0 && !is_latency(load_admit_queue);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hist_displaced_any[h][q] = ref_displaced_any[q];
      hist_displaced_all[h][q] = ref_displaced_all[q];
      admitted = (load_admit_queue == q);
      owed_any = 1'b0;
      owed_all = 1'b1;
      for (int age = 1; age <= 3; age++) begin
        owed = ref_deficit_hist[(cycle+HISTORY-age)%HISTORY][q] > 0;
        owed_any |= owed;
        owed_all &= owed;
      end
      ref_displaced_any[q] = (ref_displaced_any[q] && backlogged[q] && !admitted)
          || (bulk_admission && !admitted && !is_latency(q) && owed_any && head_valid[q] &&
          !holds[q]);
      ref_displaced_all[q] = (ref_displaced_all[q] && backlogged[q] && !admitted)
          || (bulk_admission && !admitted && !is_latency(q) && owed_all && head_valid[q] &&
          !holds[q]);
    end
    load_admit_queue = -1;
  endtask

  // A bulk pass is held only on a code of S >= 9 x (14 + H) slots. The
  // pipeline was held when it was free in the last cycle, a context surely
  // could start there, and no pass started. Latency priority can hold the
  // pipeline too, so only builds without a latency queue are checked.
  function automatic bit code_holds(int code);
    return code_slots[code] >= 9 * (14 + ((code == 0) ? HOLD0 : HOLD1));
  endfunction

  task automatic check_held(int h);
    int prev;
    bit other;
    prev  = (cycle + HISTORY - 1) % HISTORY;
    other = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) other = other || hist_ready_ctx[prev][c];
    if (LATENCY_MASK == 0 && cycle > 0 && hist_idle[prev] && other && !pass_start) begin
      seen_bulk_hold++;
      check(hist_hold_code[prev], "pipeline held for a bulk context whose code is too short");
    end
    hist_hold_code[h] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_job[c] < 0 || !awaiting(c)) continue;
      if (!jobs[ctx_job[c]].latency && code_holds(jobs[ctx_job[c]].code)) hist_hold_code[h] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the models
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      fifo[q].delete();
      next_seq[q]         = 0;
      ref_deficit[q]      = 0;
      ref_backlog_q[q]    = 1'b0;
      ref_gain_q[q]       = 0;
      ref_idle_steps_q[q] = 0;
      ref_due_q[q]        = 1'b0;
      ref_settled_q[q]    = 1'b1;
      ref_charged[q]      = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_job[c]      = -1;
      release_at[c]   = -1;
      loading[c]      = 1'b0;
      written[c]      = 0;
      done_sent[c]    = 1'b0;
      save_version[c] = NO_VERSION;
      ref_occupied[c] = 1'b0;
      start_at[c]     = -1;
      due_at[c]       = -1;
      clear_at[c]     = -1;
    end
    for (int r = 0; r < PERF_REGS; r++) ref_count[r] = 0;
    for (int h = 0; h < HISTORY; h++) begin
      slot_hist[h] = '0;
      void_hist[h] = 1'b0;
      job_hist[h]  = -1;
    end
    done_fifo.delete();
    done_reason.delete();
    pop_queue = -1;
    for (int c = 0; c < NUM_CTX; c++) void_pending[c] = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ref_displaced_any[q] = 1'b0;
      ref_displaced_all[q] = 1'b0;
    end
    for (int i = 0; i < HISTORY; i++) begin
      hist_idle[i]      = 1'b0;
      hist_hold_code[i] = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        hist_entitled[i][q]  = 1'b0;
        hist_overdue[i][q]   = 1'b0;
        hist_record[i][q]    = 1'b0;
        hist_displaced_any[i][q] = 1'b0;
        hist_displaced_all[i][q] = 1'b0;
      end
    end
    for (int k = 0; k < 6; k++) seen_tier[k] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) pass_count[q] = 0;
    seen_bulk_hold     = 0;
    load_admit_queue   = -1;
    any_admit_queue    = -1;
    latency_last       = NUM_QUEUES - 1;
    bulk_last          = NUM_QUEUES - 1;
    sq_active          = 1'b0;
    sq_slot            = '0;
    sq_slot_void       = 1'b0;
    sq_abandon         = 1'b0;
    sq_abandon_tag     = '0;
    sq_stall           = 0;
    cb_tag             = '0;
    cs_loaded          = 1'b0;
    cs_loaded_tag      = '0;
    cd_active          = 1'b0;
    cd_index           = 0;
    cd_tag             = '0;
    cd_done            = 1'b0;
    cr_read            = 1'b0;
    cr_index           = 0;
    cr_tag             = '0;
    cr_fill            = 1'b0;
    cr_fill_last       = 1'b0;
    cr_done            = 1'b0;
    b_version          = NO_VERSION;
    b_complete         = 1'b0;
    s_version          = NO_VERSION;
    drain_version      = NO_VERSION;
    drain_ctx          = -1;
    restore_ctx        = -1;
    busy_until         = 0;
    free_take_q        = 1'b0;
    free_take_tag_q    = '0;
    free_drain_q       = 1'b0;
    free_drain_tag_q   = '0;
    free_restore_q     = 1'b0;
    free_restore_tag_q = '0;
    free_last_tag_q    = '0;
    seen_free          = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      free_inflight_q[c] = 1'b0;
      free_released_q[c] = 1'b0;
      free_done_q[c]     = 1'b0;
      free_clear_q[c]    = 1'b0;
    end
    ref_round_q        = 1'b0;
    ref_granted        = 0;
    ref_forfeited      = 0;
    ref_forgiven       = 0;
    ref_weight_sum_q   = 0;
    ref_span_q         = 0;
    ref_span_live_q    = 1'b0;
    ref_issued_q       = 0;
    ref_spent_q        = 0;
    ref_prescale_q     = 0;
    ref_ev_issue       = 1'b0;
    ref_ev_queue       = 0;
    ref_ev_latency     = 1'b0;
    ref_ev_keep        = 1'b0;
    ref_ev_debt        = 0;
    ref_ev_occ1        = 1'b0;
    ref_ev_occ2        = 1'b0;
    ref_level          = 0;
    ref_rate_q         = 0;
    ref_depth_q        = 0;
    seen_rate_change   = 0;
    seen_depth_change  = 0;
    seen_refill        = 0;
    refill_due         = 1'b0;
    seen_keep_either   = 0;
    snap_taken         = 1'b0;
    seen_chase         = 0;
    seen_abandon       = 0;
    seen_restore       = 0;
    seen_take          = 0;
    seen_cancel        = 0;
    seen_round         = 0;
    seen_bulk_reserved = 0;
    most_bulk_wait     = 0;
    seen_reserve_set   = 0;
    for (int i = 0; i < HISTORY; i++) hist_reserve[i] = 1'b1;
    sched_cfg.reserve    = 1'b1;
    seen_forfeit         = 0;
    seen_forgiven        = 0;
    seen_grace_end       = 0;
    seen_latency_pick    = 0;
    seen_from_s          = 0;
    seen_hold            = 0;
    seen_stall           = 0;
    seen_soft            = 0;
    seen_bad             = 0;
    seen_fail            = 0;
    seen_fail_chase      = 0;
    seen_abort_fifo      = 0;
    seen_abort_admit     = 0;
    seen_abort_loading   = 0;
    seen_abort_ready     = 0;
    seen_abort_staged    = 0;
    seen_abort_draining  = 0;
    seen_abort_restoring = 0;
    seen_abort_flight    = 0;
    seen_abort_done      = 0;
    seen_abort_sent      = 0;
    expect_self_at       = -1;
    cancel_drain_at      = -1;
    cancel_restore_at    = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Inputs at rest
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    head_valid      = '0;
    head_desc       = '0;
    head_seq        = '0;
    head_reason     = '{default: REASON_NONE};
    abort_valid     = 1'b0;
    abort_queue     = '0;
    sreq_ready      = 1'b0;
    load_cols       = '0;
    load_end        = 1'b0;
    load_end_tag    = '0;
    load_end_reason = REASON_NONE;
    out_started     = '0;
    seq_ready       = 1'b1;
    seq_ready_next  = 1'b1;
    slot            = '0;
    give_up_now     = 1'b0;
    abandon_valid   = 1'b0;
    abandon_tag     = '0;
    result_valid    = 1'b0;
    result          = '0;
    s_loaded        = 1'b0;
    s_loaded_tag    = '0;
    drain_done      = 1'b0;
    restore_done    = 1'b0;
    release_valid   = 1'b0;
    release_ctx     = '0;
    perf_snapshot   = 1'b0;
    perf_clear      = 1'b0;
  endtask

  initial begin
    code_slots[0] = (SLOTS0 != 0) ? SLOTS0 : between(6, 14);
    code_slots[1] = (SLOTS1 != 0) ? SLOTS1 : between(1, 4);
    for (int q = 0; q < NUM_QUEUES; q++) weights[q] = between(1, 8);

    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q].enable  = 1'b1;
      queue_cfg[q].latency = is_latency(q);
      queue_cfg[q].weight  = 8'(weights[q]);
    end
    code_cfg = '0;
    for (int k = 0; k < CODE_SLOTS; k++) begin
      code_cfg[k].enable = 1'b1;
      code_cfg[k].cols   = COL_W'(code_slots[k]);
      code_cfg[k].slots  = NSLOT_W'(code_slots[k]);
      code_cfg[k].rows   = ROW_W'(4);
      code_cfg[k].hold   = HOLD_W'((k == 0) ? HOLD0 : HOLD1);
    end
    sched_cfg.quantum      = QUANTUM_W'(QUANTUM);
    sched_cfg.bucket_rate  = TOKEN_W'(RATE);
    sched_cfg.bucket_depth = TOKEN_W'(DEPTH);
    sched_cfg.bucket_fill  = 1'b0;
    sched_cfg.stall_passes = STALL_W'(STALL);
    sched_cfg.load_timeout = TIMEOUT_W'(65536);
    sched_cfg.reserve      = 1'b1;
    sched_cfg.credit_limit = SHARE_LIMIT_W'(CREDIT_LIMIT);
    sched_cfg.debt_limit   = SHARE_LIMIT_W'(DEBT_LIMIT);
    sched_cfg.grace        = GRACE_W'(GRACE);

    passed                 = 0;
    failed                 = 0;
    cycle                  = 0;
    done_o                 = 1'b0;
    arrivals_open          = 1'b1;
    jobs_done              = 0;
    model_reset();
    drive_idle();
  end

  // ---------------------------------------------------------------------------
  // One cycle of every model
  // ---------------------------------------------------------------------------
  // All outputs of qld_sched are registers, so the bench samples them at the
  // falling edge, updates its models as their registers would at the next
  // rising edge, and drives the inputs of the cycle.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      model_reset();
      drive_idle();
    end else if (!done_o) begin
      step();
    end
  end

  task automatic step();
    int h;
    h = cycle % HISTORY;

    // admit_valid_o follows abort_valid_i within the cycle, so the abort is
    // driven first and the outputs are sampled a moment later
    drive_output();
    drive_abort();
    #1ps;

    bulk_reserved_pop = 1'b0;
    observe_admission();
    check_reserve();
    observe_done();
    observe_release();
    drive_queues(h);
    track_tiers(h);
    observe_sreq();
    drive_counters();
    drive_bucket();
    drive_loads();
    check_held(h);
    drive_sequencer(h);
    drive_pipeline(h);
    drive_bank_s(h);
    check_free();
    track_occupancy();
    check_accounting(h);
    if (abort_queue_now >= 0) begin
      foreach (fifo[abort_queue_now][i]) begin
        if (!jobs[fifo[abort_queue_now][i]].aborted) begin
          jobs[fifo[abort_queue_now][i]].aborted     = 1'b1;
          jobs[fifo[abort_queue_now][i]].abort_cycle = cycle;
        end
        jobs[fifo[abort_queue_now][i]].marked = 1'b1;
      end
    end
    if (pop_queue >= 0) begin
      void'(fifo[pop_queue].pop_front());
      pop_queue = -1;
    end
    finish_check();
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // Picks are judged on registers a few cycles old: queue heads and free
  // contexts as they were two cycles back and deficits three. The histories
  // hold the value of the next cycle, so the deficit index is four back. The
  // popped head is still shown in this cycle, because qld_sched copies it now.
  task automatic observe_admission();
    int popped;
    int pops;
    int job;
    int c;
    int old1;
    int old2;
    int old4;
    int key;
    int popped_best;
    int popped_worst;
    int best;
    int worst;
    old1   = (cycle + HISTORY - 1) % HISTORY;
    old2   = (cycle + HISTORY - 2) % HISTORY;
    old4   = (cycle + HISTORY - 4) % HISTORY;
    pops   = 0;
    popped = -1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head_pop[q]) begin
        pops++;
        popped = q;
      end
    end
    check(pops <= 1, "more than one head popped");
    if (popped < 0) begin
      check(!admit_valid, "admission without a head pop");
      return;
    end

    job = fifo[popped][0];
    pop_queue = popped;
    any_admit_queue = popped;
    if (admit_valid) load_admit_queue = popped;
    check(admit_valid == !(jobs[job].head_reason != REASON_NONE || jobs[job].aborted), $sformatf(
          "admission of job %0d (reason %0d, aborted %0d) with admit_valid %0d",
          job,
          jobs[job].head_reason,
          jobs[job].aborted,
          admit_valid
          ));
    seen_bad += (jobs[job].head_reason != REASON_NONE);
    c = int'(admit_ctx);
    check(c < NUM_CTX && ctx_job[c] < 0 && ctx_info[c].state == CTX_FREE, $sformatf(
          "admission into context %0d, which is not free", c));
    check(jobs[job].latency || c != RESERVED || !hist_reserve[old1], $sformatf(
          "bulk job of queue %0d admitted into the reserved context", popped));
    bulk_reserved_pop = !jobs[job].latency && c == RESERVED;
    seen_bulk_reserved += bulk_reserved_pop;
    // With the reserve clear a latency job may take a context while bulk
    // work waits only when no context holds a latency job
    if (jobs[job].latency && (c != RESERVED || !hist_reserve[old2])) begin
      check(!hist_bulk_waiting[old2] || (!hist_reserve[old2] && !hist_latency_held[old2]),
            $sformatf(
            "latency job of queue %0d took shared context %0d while bulk work waited", popped, c));
    end
    if (!jobs[job].latency) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        check(!hist_latency_ready[old2][q], $sformatf(
              "bulk queue %0d admitted ahead of latency queue %0d", popped, q));
      end
    end

    // Bulk pass-overs seen by the head before this admission
    if (!jobs[job].latency) begin
      check(pass_count[popped] <= BULK_BOUND, $sformatf(
            "queue %0d admitted after %0d bulk pass-overs", popped, pass_count[popped]));
      if (pass_count[popped] > most_bulk_wait) most_bulk_wait = pass_count[popped];
    end

    // A bulk head of a better tier goes first. Tiers are judged over the
    // ages the pick may see, so only a queue surely in a better tier than the
    // one admitted is an error.
    if (!jobs[job].latency) begin
      tier_range(popped, popped_best, popped_worst);
      if ((admit_valid || popped_best == TIER_RECORD) && popped_best == popped_worst) begin
        seen_tier[popped_best]++;
        seen_tier[0] += (popped_best == TIER_DISPLACED && !hist_displaced_any[old2][popped]);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q == popped || !hist_bulk_ready[old2][q]) continue;
        tier_range(q, best, worst);
        check(worst >= popped_best, $sformatf(
              "queue %0d (tier %0d to %0d) admitted ahead of queue %0d (tier %0d to %0d)",
              popped,
              popped_best,
              popped_worst,
              q,
              best,
              worst
              ));
      end
    end

    // Latency heads, and the overdue and record-only tiers, go in round-robin
    // order after the last admission of their path. No candidate of the same
    // class and tier lies between that admission and this one.
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q == popped) continue;
      if (jobs[job].latency) begin
        if (hist_latency_ready[old2][q]) begin
          check(turn(q, latency_last) > turn(popped, latency_last), $sformatf(
                "latency queue %0d admitted out of turn after %0d, ahead of queue %0d",
                popped,
                latency_last,
                q
                ));
        end
      end else if (popped_best == popped_worst && popped_best <= TIER_RECORD
                   && hist_bulk_ready[old2][q]) begin
        tier_range(q, best, worst);
        if (best == worst && best == popped_best) begin
          check(turn(q, bulk_last) > turn(popped, bulk_last), $sformatf(
                "queue %0d (tier %0d) admitted out of turn after %0d, ahead of queue %0d",
                popped,
                popped_best,
                bulk_last,
                q
                ));
        end
      end
    end
    if (jobs[job].latency) latency_last = popped;
    else bulk_last = popped;

    // Largest admission key first within the entitled, displaced and key
    // tiers. The quotient of a queue is refreshed once every NUM_QUEUES
    // cycles, so only a candidate that is ahead for every deficit age in that
    // span is surely ahead.
    key = admission_key_range(popped, 1'b1);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (jobs[job].latency) continue;
      tier_range(q, best, worst);
      if (popped_best != popped_worst || best != worst || best != popped_best) continue;
      if (best < TIER_ENTITLED) continue;
      if (q != popped && hist_bulk_ready[old2][q]) begin
        check(admission_key_range(q, 1'b0) <= key, $sformatf(
              "queue %0d (admission key at most %0d) admitted ahead of queue %0d (key at least %0d)",
              popped,
              key,
              q,
              admission_key_range(
                  q, 1'b0
              )
              ));
      end
    end

    ctx_job[c]         = job;
    admit_cycle[c]     = cycle;
    jobs[job].ctx      = c;
    jobs[job].admitted = 1'b1;
    jobs[job].tag.ctx  = CTX_W'(c);
    jobs[job].tag.gen  = ctx_info[c].tag.gen + 1'b1;
    loading[c]         = 1'b0;
    written[c]         = 0;
    done_sent[c]       = 1'b0;
    release_at[c]      = -1;
    start_at[c]        = -1;
    due_at[c]          = -1;
    clear_at[c]        = -1;
    if (jobs[job].head_reason != REASON_NONE || jobs[job].aborted) due_at[c] = cycle + 1;
  endtask

  // SCHED_STATUS bit 0: reserve set, highest context free or latency class,
  // and no bulk admission to it in flight
  task automatic check_reserve();
    bit expected;
    int old1;
    old1 = (cycle + HISTORY - 1) % HISTORY;
    expected = hist_reserve[old1] && !bulk_reserved_pop
        && (ctx_info[RESERVED].state == CTX_FREE || ctx_info[RESERVED].latency);
    check(reserve_effect == expected, $sformatf(
          "reserve in effect %0d, expected %0d", reserve_effect, expected));
    seen_reserve_set += (hist_reserve[old1] && !expected);
  endtask

  task automatic observe_sreq();
    int c;
    int job;
    if (!sreq_valid || !sreq_ready) return;
    c   = int'(sreq.tag.ctx);
    job = (c < NUM_CTX) ? ctx_job[c] : -1;
    check(job >= 0, "sense request for a context without a job");
    if (job < 0) return;
    check(
        sreq.tag == jobs[job].tag && sreq.job == JOB_W'(jobs[job].id)
          && sreq.queue == QUEUE_W'(jobs[job].queue) && sreq.latency == jobs[job].latency
          && sreq.cols == COL_W'(code_slots[jobs[job].code])
          && sreq.planes_m1 == PLANE_W'(jobs[job].sense),
        $sformatf("sense request fields wrong for job %0d", job));
    check(
        jobs[job].head_reason == REASON_NONE && !(jobs[job].aborted
          && jobs[job].abort_cycle <= admit_cycle[c]),
        $sformatf("sense request for job %0d, which completes without a load", job));
    loading[c]    = 1'b1;
    load_start[c] = cycle + between(1, 20);
    load_next[c]  = load_start[c];
    seen_soft += (jobs[job].sense != 0);
    if (chance_ppm((jobs[job].latency && jobs[job].sense == 0) ? 4 * FAIL_PPM : FAIL_PPM)) begin
      jobs[job].fail       = chance_ppm(500000) ? REASON_INPUT : REASON_TIMEOUT;
      jobs[job].fail_after = below(code_slots[jobs[job].code]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job ends and release
  // ---------------------------------------------------------------------------
  task automatic observe_done();
    int job;
    if (cancel_drain_at == cycle) begin
      check(s_cancel_drain, "drain of an aborted job not cancelled");
      cancel_drain_at = -1;
    end
    if (cancel_restore_at == cycle) begin
      check(s_cancel_restore, "restore of an aborted job not cancelled");
      cancel_restore_at = -1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      job = ctx_job[c];
      if (due_at[c] == cycle) begin
        check(
            ctx_info[c].state == CTX_DONE || (pass_start && job >= 0
              && pass_cmd.tag == jobs[job].tag),
            $sformatf(
            "job %0d in context %0d did not end in the cycle after its abort or load end", job, c));
        due_at[c] = -1;
      end
      if (job < 0 || ctx_info[c].state != CTX_DONE || jobs[job].done) continue;
      jobs[job].done = 1'b1;
      if (!cut_short(job)) begin
        check(jobs[job].decided == final_at(job) + 1, $sformatf(
              "job %0d ended before the decision of pass %0d", job, final_at(job)));
      end
      start_at[c]   = cycle + (chance_ppm(100000) ? between(60, 300) : between(1, 12));
      release_at[c] = start_at[c] + between(1, 20);
    end
  endtask

  // The record is final once the packet has started, so it is checked when
  // the context is released
  task automatic check_record(int c, int job);
    result_e want_result;
    reason_e want_reason;
    int      pass;
    int      flips;
    int      syn;
    pass  = 0;
    flips = 0;
    syn   = 0;
    if (jobs[job].aborted) begin
      want_result = RES_ABORTED;
      want_reason = REASON_ABORT;
    end else if (jobs[job].head_reason != REASON_NONE) begin
      want_result = RES_ABORTED;
      want_reason = jobs[job].head_reason;
    end else if (jobs[job].stopped) begin
      want_result = RES_ABORTED;
      want_reason = jobs[job].fail;
    end else begin
      want_result = final_result(job);
      want_reason = REASON_NONE;
      pass   = final_at(job);
      flips  = jobs[job].final_flips;
      syn    = jobs[job].final_syn;
      seen_stall += (want_result == RES_STALLED);
    end
    check(
        ctx_info[c].result == want_result && ctx_info[c].reason == want_reason
          && int'(ctx_info[c].pass) == pass && int'(ctx_info[c].flips) == flips
          && int'(ctx_info[c].syn_weight) == syn,
        $sformatf(
        "job %0d record %0d reason %0d pass %0d flips %0d weight %0d, expected %0d %0d %0d %0d %0d",
        job,
        ctx_info[c].result,
        ctx_info[c].reason,
        ctx_info[c].pass,
        ctx_info[c].flips,
        ctx_info[c].syn_weight,
        want_result,
        want_reason,
        pass,
        flips,
        syn
        ));
  endtask

  task automatic drive_output();
    for (int c = 0; c < NUM_CTX; c++) begin
      out_started[c] = ctx_job[c] >= 0 && start_at[c] >= 0 && cycle >= start_at[c];
    end
  endtask

  task automatic observe_release();
    bit busy[CODE_SLOTS];
    release_valid = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_job[c] >= 0 && jobs[ctx_job[c]].done && ctx_info[c].state == CTX_FREE) begin
        ctx_job[c]  = -1;
        start_at[c] = -1;
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (release_at[c] >= 0 && cycle >= release_at[c] && !release_valid) begin
        check(ctx_info[c].state == CTX_DONE, $sformatf("context %0d left DONE unreleased", c));
        check_record(c, ctx_job[c]);
        check(!jobs[ctx_job[c]].released, "job released twice");
        jobs[ctx_job[c]].released = 1'b1;
        jobs_done++;
        release_valid = 1'b1;
        release_ctx   = CTX_W'(c);
        release_at[c] = -1;
      end
    end

    // A code slot is busy from the cycle after the pop until the context is free
    for (int k = 0; k < CODE_SLOTS; k++) busy[k] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_job[c] >= 0 && admit_cycle[c] < cycle) busy[jobs[ctx_job[c]].code] = 1'b1;
    end
    for (int k = 0; k < CODE_SLOTS; k++) begin
      check(code_busy[k] == busy[k], $sformatf(
            "code slot %0d busy %0d, expected %0d", k, code_busy[k], busy[k]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Queue abort
  // ---------------------------------------------------------------------------
  // A random queue now and then, and more often the queue of a context that
  // S is draining, restoring or holding, so every case is reached
  task automatic drive_abort();
    int q;
    int job;
    bit flight;
    bit s_case;
    abort_valid     = 1'b0;
    abort_queue_now = -1;
    if (!arrivals_open || ABORT_PPM == 0) return;
    q = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      job = ctx_job[c];
      if (job < 0 || jobs[job].aborted) continue;
      s_case = ctx_info[c].state == CTX_DECODING && ((cd_active && cd_tag == jobs[job].tag)
          || ((cr_read || cr_fill) && cr_tag == jobs[job].tag)
          || (s_version >= 0 && s_version / 256 == job && !cd_active && !cr_read && !cr_fill));
      if (chance_ppm(ABORT_PPM * ((s_case || ctx_info[c].state == CTX_READY) ? 20 : 2))) begin
        q = jobs[job].queue;
      end
    end
    for (int y = 0; y < NUM_QUEUES; y++) begin
      if (head_pop[y] && chance_ppm(ABORT_PPM * 40)) q = y;
    end
    if (q < 0 && chance_ppm(ABORT_PPM)) q = below(NUM_QUEUES);
    if (q < 0) return;
    abort_valid     = 1'b1;
    abort_queue     = QUEUE_W'(q);
    abort_queue_now = q;

    // Descriptors in the queue, the one popped now included
    foreach (fifo[q][i]) begin
      job                   = fifo[q][i];
      jobs[job].aborted     = 1'b1;
      jobs[job].abort_cycle = cycle;
      if (i == 0 && head_pop[q]) seen_abort_admit++;
      else seen_abort_fifo++;
    end

    // Jobs holding a context, unless their packet has started
    for (int c = 0; c < NUM_CTX; c++) begin
      job = ctx_job[c];
      if (job < 0 || jobs[job].queue != q || jobs[job].aborted || jobs[job].released) continue;
      if (ctx_info[c].state == CTX_DONE && out_started[c]) begin
        seen_abort_sent++;
        continue;
      end
      jobs[job].aborted = 1'b1;
      jobs[job].abort_cycle = cycle;
      flight = jobs[job].next_pass > jobs[job].decided || void_pending[c]
          || (pass_start && pass_cmd.tag == jobs[job].tag);
      case (ctx_info[c].state)
        CTX_DONE: seen_abort_done++;
        CTX_LOADING: seen_abort_loading++;
        default: begin
          if (flight) begin
            seen_abort_flight++;
          end else begin
            // A transfer of the job's state still running is cancelled
            if (ctx_info[c].state == CTX_READY) begin
              seen_abort_ready++;
            end else if (cd_active && cd_tag == jobs[job].tag) begin
              seen_abort_draining++;
              if (!drain_done) cancel_drain_at = cycle + 1;
            end else if ((cr_read || cr_fill) && cr_tag == jobs[job].tag) begin
              seen_abort_restoring++;
              if (!restore_done) cancel_restore_at = cycle + 1;
            end else if (s_version >= 0 && s_version / 256 == job) begin
              seen_abort_staged++;
            end
            due_at[c]   = cycle + 1;
            clear_at[c] = cycle + 1;
          end
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  task automatic drive_loads();
    int job;
    int end_ctx;
    load_end = 1'b0;
    if (done_fifo.size() != 0) begin
      load_end        = 1'b1;
      load_end_tag    = done_fifo.pop_front();
      load_end_reason = done_reason.pop_front();
      job             = job_of_tag(load_end_tag);
      end_ctx         = int'(load_end_tag.ctx);
      check(job >= 0, "load end for a tag with no job");
      if (job >= 0) begin
        if (load_end_reason != REASON_NONE || jobs[job].aborted) due_at[end_ctx] = cycle + 1;
        if (load_end_reason != REASON_NONE) begin
          jobs[job].stopped    = 1'b1;
          jobs[job].stop_cycle = cycle;
          seen_fail++;
          seen_fail_chase += (sq_active && sq_job == job) || void_pending[end_ctx];
        end
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      job = ctx_job[c];
      if (!loading[c] || job < 0 || cycle < load_next[c]) continue;

      // A failed load is reported with every column marked written
      if (jobs[job].fail != REASON_NONE && written[c] == jobs[job].fail_after) begin
        written[c]   = code_slots[jobs[job].code];
        done_sent[c] = 1'b1;
        loading[c]   = 1'b0;
        done_fifo.push_back(jobs[job].tag);
        done_reason.push_back(jobs[job].fail);
        continue;
      end
      if (written[c] < code_slots[jobs[job].code]) begin
        written[c]++;
        load_next[c] = cycle + (chance_ppm(PAUSE_PCT * 10000) ? between(40, 90) : between(1, 3));
      end
      if (written[c] == code_slots[jobs[job].code] && !done_sent[c]) begin
        done_sent[c] = 1'b1;
        loading[c]   = 1'b0;
        done_fifo.push_back(jobs[job].tag);
        done_reason.push_back(REASON_NONE);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) load_cols[c] = COL_W'(written[c]);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // Slot i of a pass carries block column i. A chased pass issues a slot
  // once its column is written and gives up after CHASE_LIMIT bubbles.
  task automatic drive_sequencer(int h);
    bit         start;
    bit         active;
    tag_t       tag;
    int         job;
    int         pass;
    bit         chase;
    bit         take;
    int         index;
    int         last;
    bit         issue;
    bit         give_up;
    bit         pass_end;
    slot_meta_t next;

    seq_ready = !sq_active;
    start     = pass_start && !sq_active;
    check(!pass_start || !sq_active, "pass start while the sequencer is busy");
    if (start) begin
      start_pass();
    end

    active = start || sq_active;
    tag    = start ? pass_cmd.tag : sq_tag;
    job    = start ? job_of_tag(pass_cmd.tag) : sq_job;
    pass   = start ? int'(pass_cmd.pass) : sq_pass;
    chase  = start ? pass_cmd.chase : sq_chase;
    take   = start ? pass_cmd.s_take_b : sq_take;
    index  = start ? 0 : sq_index;
    last   = start ? code_slots[pass_cmd.code] - 1 : sq_last;

    issue   = active && (!chase || index < int'(load_cols[tag.ctx]));
    give_up = active && !issue && chase && sq_stall == CHASE_LIMIT;
    pass_end = (issue && index == last) || give_up;

    next = '0;
    if (issue || give_up) begin
      next.valid      = 1'b1;
      next.tag        = tag;
      next.code       = start ? pass_cmd.code : sq_code;
      next.pass       = ITER_W'(pass);
      next.pass_first = (index == 0);
      next.pass_last  = pass_end;
      next.s_take_b   = take && index == 0;
      next.col        = issue ? COL_W'(index) : '0;
    end

    seq_ready_next = !(sq_active && !pass_end);
    hist_idle[h]   = seq_ready_next && !pass_start;
    give_up_now    = give_up;
    slot           = sq_slot;
    abandon_valid  = sq_abandon;
    abandon_tag    = sq_abandon_tag;
    slot_hist[h]   = sq_slot;
    void_hist[h]   = sq_slot_void;
    job_hist[h]    = sq_job;

    seen_abandon += give_up;
    if (give_up && job >= 0) begin
      jobs[job].gave_up = 1'b1;
      jobs[job].next_pass = 0;
      void_pending[tag.ctx] = 1'b1;
      hist_held[h][tag.ctx] = 1'b0;
    end

    if (start) begin
      sq_tag   = pass_cmd.tag;
      sq_job   = job;
      sq_code  = pass_cmd.code;
      sq_pass  = pass;
      sq_chase = chase;
      sq_take  = take;
      sq_last  = last;
    end
    sq_slot        = next;
    sq_slot_void   = give_up;
    sq_abandon     = give_up;
    sq_abandon_tag = tag;
    sq_active      = active && !pass_end;
    sq_index       = issue ? index + 1 : index;
    sq_stall       = (active && !issue && !give_up) ? sq_stall + 1 : 0;
  endtask

  // Pass start rules: the pass index, the F source and the chase conditions
  task automatic start_pass();
    int job;
    int c;
    int p;
    int need;
    int prev;
    int token_at;
    int deficit_at;
    bit held;
    bit keep;
    longint mine;
    job = job_of_tag(pass_cmd.tag);
    check(job >= 0, "pass start for a tag with no job");
    if (job < 0) return;
    c = jobs[job].ctx;
    p = int'(pass_cmd.pass);
    check(p == jobs[job].next_pass && jobs[job].decided == p && (!jobs[job].done || cut_short(job)),
          $sformatf(
          "job %0d starts pass %0d, expected %0d (decided %0d, done %0d, stopped %0d, aborted %0d)",
          job,
          p,
          jobs[job].next_pass,
          jobs[job].decided,
          jobs[job].done,
          jobs[job].stopped,
          jobs[job].aborted
          ));
    need = (p > 0) ? version(job, p - 1) : NO_VERSION;
    if (p == 0) begin
      check(pass_cmd.f_src == FSRC_NONE, "pass 0 loads bank F");
    end else if (pass_cmd.f_src == FSRC_B) begin
      check(b_version == need && b_complete, $sformatf(
            "job %0d pass %0d takes F from B, which holds %0d", job, p, b_version));
    end else if (pass_cmd.f_src == FSRC_S) begin
      check(s_version == need && !cd_active && !cr_read && !cr_fill, $sformatf(
            "job %0d pass %0d takes F from S, which holds %0d in order %0d",
            job,
            p,
            s_version,
            !cd_active && !cr_read && !cr_fill
            ));
    end else begin
      check(1'b0, $sformatf("job %0d pass %0d starts with no F", job, p));
    end

    // The pick was made in the previous cycle, on tokens two cycles older
    // and deficits three (history indices one further back)
    prev = (cycle + HISTORY - 1) % HISTORY;
    token_at = (cycle + HISTORY - 4) % HISTORY;
    deficit_at = (cycle + HISTORY - 5) % HISTORY;
    if (expect_self_at >= 0) begin
      check(cycle == expect_self_at && pass_cmd.tag == expect_self_tag,
            "latency context with tokens does not run again after the self-loop turnaround");
      expect_self_at = -1;
      seen_hold++;
    end
    // Pass 0 keeps priority when it starts with it. Priority is tested alone,
    // because the key added to it can be negative. The keep is decided on a
    // bucket level one cycle younger than the pick order uses, and the token
    // age is not specified, so where the level crosses S between the two the
    // bench follows the keep_q of the design.
    if (p == 0 && jobs[job].keep_from < 0) begin
      keep = urgent(c, token_at);
      if (keep != urgent(c, (token_at + 1) % HISTORY)) begin
        keep = u_sched.keep_q[c];
        seen_keep_either++;
      end
      if (keep) jobs[job].keep_from = cycle + 1;
    end
    seen_chase += pass_cmd.chase;
    seen_from_s += (pass_cmd.f_src == FSRC_S);
    if (urgent(c, token_at)) seen_latency_pick++;
    check(
        !(jobs[job].stopped && cycle > jobs[job].stop_cycle + 1)
          && !(jobs[job].aborted && cycle > jobs[job].abort_cycle + 1),
        $sformatf(
        "job %0d starts pass %0d after its end (stopped %0d at %0d, aborted %0d at %0d, chase %0d)",
        job,
        p,
        jobs[job].stopped,
        jobs[job].stop_cycle,
        jobs[job].aborted,
        jobs[job].abort_cycle,
        pass_cmd.chase
        ));
    if (pass_cmd.chase) begin
      check(
          p == 0 && !jobs[job].gave_up && hist_state[prev][c] == CTX_LOADING && written[c] > 0
            && jobs[job].latency && jobs[job].sense == 0,
          $sformatf("job %0d chases against the rules", job));
    end else if (p == 0) begin
      check(hist_state[prev][c] == CTX_READY, $sformatf("job %0d starts before its load", job));
    end

    // A latency context with tokens awaiting its decision holds the pipeline
    held = 1'b0;
    for (int y = 0; y < NUM_CTX; y++) begin
      if (hist_held[prev][y]) begin
        held = 1'b1;
        check(y == c, $sformatf(
              "context %0d starts while latency context %0d awaits its decision", c, y));
      end
    end

    // No context that surely could start was ahead in pick order
    mine = ctx_priority(c, token_at, deficit_at);
    for (int y = 0; y < NUM_CTX; y++) begin
      if (held || y == c || !hist_ready_ctx[prev][y]) continue;
      check(ctx_priority(y, token_at, deficit_at) <= mine, $sformatf(
            "context %0d picked over ready context %0d, which is ahead", c, y));
    end

    jobs[job].next_pass = p + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Decode pipeline: pass results
  // ---------------------------------------------------------------------------
  task automatic drive_pipeline(int h);
    int         r;
    int         job;
    int         pass;
    slot_meta_t done_slot;
    r = (cycle + HISTORY - ST_RESULT) % HISTORY;
    done_slot    = slot_hist[r];
    result_valid = 1'b0;
    close_ctx    = -1;
    if (!done_slot.valid || !done_slot.pass_last || cycle < ST_RESULT) return;
    job          = job_hist[r];
    pass         = int'(done_slot.pass);
    result_valid = 1'b1;
    result.tag   = done_slot.tag;
    result.flips = COUNT_W'(between(0, 500));
    if (void_hist[r]) begin
      result.syn_weight = COUNT_W'(below(3));
      void_pending[done_slot.tag.ctx] = 1'b0;
      close_ctx = int'(done_slot.tag.ctx);
      return;
    end
    result.syn_weight = COUNT_W'(weight_at(job, pass));
    close_ctx = int'(done_slot.tag.ctx);
    if (cut_short(job)) begin
      if (jobs[job].aborted) due_at[close_ctx] = cycle + 1;
      return;
    end
    if (final_pass(job, pass)) close_ctx = int'(done_slot.tag.ctx);
    else close_ctx = -1;
    if (!final_pass(
            job, pass
        ) && urgent(
            int'(done_slot.tag.ctx), (cycle + HISTORY - 2) % HISTORY
        ) && hist_held[(cycle+HISTORY-1)%HISTORY][done_slot.tag.ctx] && !sq_active &&
            !pass_start) begin
      expect_self_at  = cycle + 1;
      expect_self_tag = done_slot.tag;
    end
    jobs[job].decided     = pass + 1;
    jobs[job].final_flips = int'(result.flips);
    jobs[job].final_syn   = int'(result.syn_weight);
  endtask

  // ---------------------------------------------------------------------------
  // Bank S and the versions of check state
  // ---------------------------------------------------------------------------
  task automatic drive_bank_s(int h);
    int         a;
    slot_meta_t acc;
    int         acc_job;
    bit         take;
    bit         drain_finish;
    bit         read_last;
    bit         save_read;
    bit         chain_fill;

    s_loaded     = cs_loaded;
    s_loaded_tag = cs_loaded_tag;
    drain_done   = cd_done;
    restore_done = cr_done;

    a            = (cycle + HISTORY - ST_ACC) % HISTORY;
    acc          = (cycle >= ST_ACC) ? slot_hist[a] : '0;
    acc_job      = job_hist[a];
    take         = acc.valid && acc.pass_first && acc.s_take_b;

    if (s_loaded || drain_done || restore_done || restore_valid || s_cancel_drain
        || s_cancel_restore || take || cd_active || cr_read || cr_fill) begin
      busy_until = cycle + 3;
    end
    if (pass_start && pass_cmd.s_take_b) begin
      busy_until = cycle + ST_ACC + CHASE_LIMIT + 8;
    end

    // Drain and restore ends reported now were complete in the last cycle
    if (drain_done && drain_ctx >= 0 && drain_ctx < NUM_CTX) begin
      save_version[drain_ctx] = drain_version;
    end
    if (restore_done && restore_ctx >= 0 && restore_ctx < NUM_CTX) begin
      s_version = save_version[restore_ctx];
    end

    seen_take += take;
    seen_cancel += s_cancel_drain || s_cancel_restore;
    seen_restore += restore_valid;

    // A drain cancel loses the chain and the partly written save RAM. A
    // restore cancel loses only the chain, which a restore has already claimed.
    if (s_cancel_drain && cd_active) begin
      check(!(s_version >= 0 && needed(s_version) && !kept_elsewhere(s_version, 1)), $sformatf(
            "drain cancel drops the only copy of version %0d", s_version));
      check(!(needed(drain_version) && !(b_complete && b_version == drain_version)), $sformatf(
            "drain cancel drops version %0d", drain_version));
      if (drain_ctx >= 0 && drain_ctx < NUM_CTX) save_version[drain_ctx] = NO_VERSION;
      s_version = NO_VERSION;
    end
    if (s_cancel_restore && (cr_read || cr_fill)) begin
      s_version = NO_VERSION;
    end

    // Restore start
    if (restore_valid) begin
      restore_ctx = int'(restore_tag.ctx);
      // A restore requested in the cycle before an abort is cancelled later
      check(
          restore_ctx < NUM_CTX && ctx_job[restore_ctx] >= 0 && save_version[restore_ctx] >= 0
            && (needed(
          save_version[restore_ctx]
          ) || (jobs[ctx_job[restore_ctx]].aborted &&
                jobs[ctx_job[restore_ctx]].abort_cycle == cycle)),
          $sformatf(
          "restore of context %0d, whose save RAM holds %0d",
          restore_ctx,
          (restore_ctx < NUM_CTX) ? save_version[restore_ctx] : -9
          ));
      check(!(s_version >= 0 && needed(s_version) && !kept_elsewhere(s_version, 1
            ) && !(cd_active && drain_version == s_version)), $sformatf(
            "restore of context %0d overwrites the only copy of version %0d (drain %0d of %0d)",
            restore_ctx,
            s_version,
            cd_active,
            drain_version
            ));
      s_version = NO_VERSION;
    end

    // Accumulate of a first slot: S may take B, then B is overwritten
    if (acc.valid && acc.pass_first) begin
      if (take) begin
        check(!(s_version >= 0 && needed(s_version) && !kept_elsewhere(s_version, 1)), $sformatf(
              "take overwrites the only copy of version %0d in S", s_version));
        check(!(b_complete && b_version == VOID_VERSION),
              "take of the state of a chased pass that was given up");
        s_version     = b_complete ? b_version : VOID_VERSION;
        drain_version = s_version;
        drain_ctx     = int'(cb_tag.ctx);
        if (drain_ctx < NUM_CTX) begin
          check(!(needed(save_version[drain_ctx]) && !kept_elsewhere(save_version[drain_ctx], 2)),
                "drain overwrites a needed save RAM");
          save_version[drain_ctx] = NO_VERSION;
        end
      end else begin
        check(!(b_complete && needed(b_version) && !kept_elsewhere(b_version, 0)), $sformatf(
              "pass of %0d overwrites version %0d in B with no copy", acc_job, b_version));
      end
      b_version  = void_hist[a] ? VOID_VERSION : version(acc_job, int'(acc.pass));
      b_complete = 1'b0;
    end
    if (acc.valid && acc.pass_last) begin
      b_complete = 1'b1;
      if (void_hist[a]) b_version = VOID_VERSION;
    end

    // Register model of the qld_cnu control
    drain_finish = cd_active && cd_index == CHUNKS - 1 && !s_cancel_drain;
    read_last    = cr_read && cr_index == CHUNKS - 1;
    save_read    = cr_read && !s_cancel_restore;
    chain_fill   = cr_fill && !s_cancel_restore;
    cs_loaded    = take;
    if (take) cs_loaded_tag = cb_tag;
    cd_done      = drain_finish;
    cr_done      = chain_fill && cr_fill_last;
    cr_fill_last = read_last;
    cr_fill      = save_read;
    if (take) begin
      cd_active = 1'b1;
      cd_index  = 0;
      cd_tag    = cb_tag;
    end else if (s_cancel_drain || drain_finish) begin
      cd_active = 1'b0;
    end else if (cd_active) begin
      cd_index++;
    end
    if (restore_valid) begin
      cr_read  = 1'b1;
      cr_index = 0;
      cr_tag   = restore_tag;
    end else if (s_cancel_restore || read_last) begin
      cr_read = 1'b0;
    end else if (cr_read) begin
      cr_index++;
    end
    if (acc.valid) cb_tag = acc.tag;
  endtask

  // ---------------------------------------------------------------------------
  // Context free timing
  // ---------------------------------------------------------------------------
  // A finished context is clear once its status is released and no pass,
  // take, drain or restore of its job is under way. It must show FREE in the
  // next cycle and not before. A held copy ends with its job, so none is
  // tracked. Any cancel holds every free from the cycle before its pulse, so
  // a clear cycle is judged one cycle later.
  task automatic check_free();
    bit   cancel;
    bit   take;
    tag_t take_owner;
    bit   restore;
    tag_t restore_owner;
    bit   inflight;
    bit   released;
    bit   clear;
    tag_t owner;

    cancel = s_cancel_drain || s_cancel_restore;

    // Frees due now
    for (int c = 0; c < NUM_CTX; c++) begin
      if (free_clear_q[c] && !cancel) begin
        seen_free++;
        check(ctx_info[c].state == CTX_FREE, $sformatf(
              "context %0d not freed in the cycle after its job was clear", c));
      end else if (free_done_q[c]) begin
        check(ctx_info[c].state != CTX_FREE, $sformatf(
              "context %0d freed while its job was not clear", c));
      end
    end

    // Bank S from its handshakes
    take          = free_take_q || (pass_start && pass_cmd.s_take_b);
    take_owner    = free_take_q ? free_take_tag_q : free_last_tag_q;
    restore       = free_restore_q || restore_valid;
    restore_owner = restore_valid ? restore_tag : free_restore_tag_q;

    for (int c = 0; c < NUM_CTX; c++) begin
      inflight = free_inflight_q[c] || (pass_start && int'(pass_cmd.tag.ctx) == c);
      released = free_released_q[c] || (release_valid && int'(release_ctx) == c);
      clear = 1'b0;
      if (ctx_info[c].state == CTX_DONE && ctx_job[c] >= 0) begin
        owner = jobs[ctx_job[c]].tag;
        clear = released && !inflight && !cancel && !(take && take_owner == owner)
            && !(free_drain_q && free_drain_tag_q == owner) && !(restore && restore_owner == owner);
      end
      free_clear_q[c]    = clear;
      free_done_q[c]     = ctx_info[c].state == CTX_DONE;
      free_inflight_q[c] = inflight && !(result_valid && int'(result.tag.ctx) == c);
      free_released_q[c] = released && ctx_info[c].state != CTX_FREE;
    end

    // Next cycle
    free_take_q     = take && !s_loaded;
    free_take_tag_q = take_owner;
    if (pass_start) free_last_tag_q = pass_cmd.tag;
    if (s_loaded) begin
      free_drain_q     = 1'b1;
      free_drain_tag_q = s_loaded_tag;
    end else if (drain_done || s_cancel_drain) begin
      free_drain_q = 1'b0;
    end
    free_restore_q     = restore && !restore_done && !s_cancel_restore;
    free_restore_tag_q = restore_owner;
  endtask

  // ---------------------------------------------------------------------------
  // Occupancy and fair-share reference
  // ---------------------------------------------------------------------------
  task automatic track_occupancy();
    int job;
    for (int c = 0; c < NUM_CTX; c++) begin
      job = ctx_job[c];
      if (clear_at[c] == cycle) begin
        if (!(pass_start && job >= 0 && pass_cmd.tag == jobs[job].tag)) ref_occupied[c] = 1'b0;
        clear_at[c] = -1;
      end
      if (slot.valid && slot.pass_first && slot.pass == '0 && int'(slot.tag.ctx) == c) begin
        ref_occupied[c] = 1'b1;
      end
    end
  endtask

  // One latency slot off the bucket. A debit stops at its floor, and a level
  // already below the floor stays where it is.
  function automatic longint debit(longint level, longint floor);
    if (level - (1 << TOKEN_FRAC) >= floor) return level - (1 << TOKEN_FRAC);
    return level > floor ? floor : level;
  endfunction

  task automatic check_accounting(int h);
    bit     backlog        [NUM_QUEUES];
    bit     expire         [NUM_QUEUES];
    bit     due            [NUM_QUEUES];
    bit     graced         [NUM_QUEUES];
    bit     charge;
    bit     round_next;
    longint settled;
    longint weight_sum;
    int     occupied_count;
    int     issue_job;
    longint next_level;
    longint floor;
    longint cap;
    bit     occupied_now   [   NUM_CTX];

    // Registered outputs against the model of the previous cycle
    check(int'($signed(tokens)) == int'(ref_level >>> TOKEN_FRAC), $sformatf(
          "BUCKET_LEVEL %0d, expected %0d", $signed(tokens), ref_level >>> TOKEN_FRAC));
    if (snap_taken) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        check($signed(deficit[q]) == int'(snap_deficit[q]), $sformatf(
              "deficit of queue %0d is %0d, expected %0d", q, $signed(deficit[q]), snap_deficit[q]
              ));
        check(charged[q] == PERF_W'(snap_charged[q]), $sformatf(
              "queue %0d charged %0d, expected %0d", q, charged[q], snap_charged[q]));
      end
      check(
          perf.cycles == PERF_W'(snap_count[0]) && perf.issue == PERF_W'(snap_count[1])
            && perf.occ1 == PERF_W'(snap_count[2]) && perf.occ1_issue == PERF_W'(snap_count[3])
            && perf.occ2 == PERF_W'(snap_count[4]) && perf.occ2_issue == PERF_W'(snap_count[5]),
          $sformatf(
          "counters %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
          perf.cycles,
          perf.issue,
          perf.occ1,
          perf.occ1_issue,
          perf.occ2,
          perf.occ2_issue,
          snap_count[0],
          snap_count[1],
          snap_count[2],
          snap_count[3],
          snap_count[4],
          snap_count[5]
          ));
      check(
          perf.granted == PERF_W'(snap_count[6]) && perf.forfeit == PERF_W'(snap_count[7])
              && perf.forgiven == PERF_W'(snap_count[9]),
          $sformatf(
          "granted %0d forfeited %0d forgiven %0d, expected %0d %0d %0d",
          perf.granted,
          perf.forfeit,
          perf.forgiven,
          snap_count[6],
          snap_count[7],
          snap_count[9]
          ));
    end

    // Credit conservation within one snapshot, as software sees it
    begin
      logic [PERF_W-1:0] sum;
      sum = perf.forfeit - perf.forgiven;
      for (int q = 0; q < NUM_QUEUES; q++) sum = sum + charged[q] + deficit[q];
      check(perf.granted == sum, "credit not conserved in the snapshot");
    end

    // Snapshot of this cycle: values of the model registers now
    snap_taken = perf_snapshot;
    if (perf_snapshot) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        snap_deficit[q] = ref_deficit[q];
        snap_charged[q] = ref_charged[q];
      end
      for (int r = 0; r < 6; r++) snap_count[r] = ref_count[r];
      snap_count[6] = ref_granted;
      snap_count[7] = ref_forfeited;
      snap_count[9] = ref_forgiven;
    end

    // Backlog as defined: a head waiting or a job admitted and not decided
    for (int q = 0; q < NUM_QUEUES; q++) begin
      backlog[q] = fifo[q].size() != 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_info[c].state == CTX_LOADING || ctx_info[c].state == CTX_READY
          || ctx_info[c].state == CTX_DECODING) begin
        backlog[int'(ctx_info[c].queue)] = 1'b1;
      end
    end

    // Rounds, limits and grace, with the registers of qld_share. A round is
    // due once QUANTUM x W slots have issued, W and its product being
    // registered one after the other. Idle time counts in 64-cycle steps, and
    // a queue within its grace is credited as if backlogged.
    round_next = ref_span_live_q && !ref_round_q && ref_issued_q >= ref_span_q;
    seen_round += round_next;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      due[q] = !ref_backlog_q[q] && (GRACE == 0 ||
                                     ref_idle_steps_q[q] > (GRACE + GRACE_STEP - 1) / GRACE_STEP);
      expire[q] = ref_due_q[q] && !ref_backlog_q[q];
      graced[q] = !ref_backlog_q[q] && !ref_settled_q[q] && !due[q] && !ref_due_q[q];
      charge = ref_ev_issue && ref_ev_queue == q;
      settled = ref_deficit[q] + ref_gain_q[q] - charge;
      ref_granted += ref_gain_q[q];
      if (charge) ref_charged[q]++;
      if (expire[q]) begin
        if (settled != 0) seen_grace_end++;
        if (settled > 0) ref_forfeited += settled;
        if (settled < 0) ref_forgiven -= settled;
        ref_deficit[q] = 0;
      end else if (charge && settled < -DEBT_LIMIT) begin
        seen_forgiven++;
        ref_forgiven++;
        ref_deficit[q] = settled + 1;
      end else if (settled > CREDIT_LIMIT) begin
        seen_forfeit++;
        ref_forfeited += settled - CREDIT_LIMIT;
        ref_deficit[q] = CREDIT_LIMIT;
      end else begin
        ref_deficit[q] = settled;
      end
    end
    weight_sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (ref_backlog_q[q] || graced[q]) weight_sum += weights[q];
      if (ref_backlog_q[q]) begin
        ref_idle_steps_q[q] = 0;
      end else if (ref_prescale_q == GRACE_STEP - 1) begin
        ref_idle_steps_q[q]++;
      end
      ref_gain_q[q] = (round_next && (backlog[q] || graced[q])) ? credit(q) : 0;
      if (ref_backlog_q[q]) begin
        ref_settled_q[q] = 1'b0;
      end else if (expire[q]) begin
        ref_settled_q[q] = 1'b1;
      end
      ref_due_q[q] = due[q];
      ref_backlog_q[q] = backlog[q];
      ref_deficit_hist[h][q] = int'(ref_deficit[q]);
    end
    ref_prescale_q = (ref_prescale_q + 1) % GRACE_STEP;
    if (ref_ev_issue && ref_issued_q != ISSUED_TOP) ref_issued_q++;
    ref_issued_q -= ref_spent_q;
    ref_spent_q = round_next ? ref_span_q : 0;
    ref_span_q = longint'(QUANTUM) * ref_weight_sum_q;
    ref_span_live_q = ref_weight_sum_q != 0;
    ref_weight_sum_q = weight_sum;
    ref_round_q = round_next;

    // Counters of the previous cycle's events
    ref_count[0]++;
    ref_count[1] += ref_ev_issue;
    ref_count[2] += ref_ev_occ1;
    ref_count[3] += ref_ev_occ1 && ref_ev_issue;
    ref_count[4] += ref_ev_occ2;
    ref_count[5] += ref_ev_occ2 && ref_ev_issue;
    if (perf_clear) begin
      for (int r = 0; r < 6; r++) ref_count[r] = 0;
    end

    // Token bucket. Rate and depth are registered beside it, so a new rate
    // refills from the next cycle. The fill strobe of a depth write sets the
    // level to the depth at once and drops a debit of the same cycle.
    floor = ref_ev_keep ? -(ref_ev_debt << TOKEN_FRAC) : 0;
    cap = ref_depth_q << TOKEN_FRAC;
    next_level = ref_level + ref_rate_q;
    if (next_level > cap) next_level = cap;
    if (ref_ev_latency) next_level = debit(next_level, floor);
    if (sched_cfg.bucket_fill) begin
      if (longint'(sched_cfg.bucket_depth) == ref_depth_q && ref_level < cap) seen_refill++;
      next_level = longint'(sched_cfg.bucket_depth) << TOKEN_FRAC;
    end
    ref_level = next_level;
    ref_rate_q = longint'(sched_cfg.bucket_rate);
    ref_depth_q = longint'(sched_cfg.bucket_depth);
    ref_tokens_hist[h] = int'(ref_level >>> TOKEN_FRAC);

    // Events of this cycle
    issue_job = job_of_tag(slot.tag);
    occupied_count = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      occupied_count += ref_occupied[c];
    end
    ref_ev_issue   = slot.valid;
    ref_ev_queue   = (slot.valid && issue_job >= 0) ? jobs[issue_job].queue : 0;
    ref_ev_latency = slot.valid && issue_job >= 0 && jobs[issue_job].latency;
    ref_ev_keep    = issue_job >= 0 && kept(issue_job);
    ref_ev_debt    = issue_job >= 0 ? (jobs[issue_job].iter_cap + 1) * code_slots[slot.code] : 0;
    ref_ev_occ1    = occupied_count == 1;
    ref_ev_occ2    = occupied_count >= 2;
    check(!slot.valid || issue_job >= 0, "slot issued for a tag with no job");

    // Final decisions and void results close the occupancy of this cycle
    if (close_ctx >= 0) ref_occupied[close_ctx] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Queues and admission history
  // ---------------------------------------------------------------------------
  task automatic drive_queues(int h);
    bit shared_free;
    bit reserved_free;
    bit bulk_waiting;
    bit latency_held;
    bit latency_room;
    int job;

    // New descriptors
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (arrivals_open && cycle >= CREDIT_SETTLE && fifo[q].size() < QUEUE_DEPTH && chance_ppm(
              ARRIVE_PPM
          )) begin
        job_t record;
        record             = '{default: 0, head_reason: REASON_NONE, fail: REASON_NONE};
        record.queue       = q;
        record.id          = jobs.size() & 16'hFFFF;
        record.latency     = is_latency(q);
        record.code        = below(CODE_SLOTS);
        record.iter_cap    = between(0, 6);
        record.seq         = next_seq[q];
        record.ctx         = -1;
        record.keep_from   = -1;
        record.sense       = chance_ppm(SOFT_PCT * 10000) ? between(1, 3) : 0;
        record.fail        = REASON_NONE;
        record.head_reason = REASON_NONE;
        if (chance_ppm(BAD_PPM)) begin
          record.head_reason = REASON_DESC;
          if (chance_ppm(500000)) record.sense = between(4, 7);
        end
        next_seq[q] = (next_seq[q] + 1) % 256;
        push_weights();
        jobs.push_back(record);
        fifo[q].push_back(jobs.size() - 1);
      end
    end
    if (cycle > CYCLES) arrivals_open = 1'b0;

    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_valid[q] = fifo[q].size() != 0;
      if (fifo[q].size() != 0) begin
        job                   = fifo[q][0];
        head_desc[q].queue    = QUEUE_W'(q);
        head_desc[q].job      = JOB_W'(jobs[job].id);
        head_desc[q].code     = jobs[job].code[0];
        head_desc[q].sense    = SENSE_W'(jobs[job].sense);
        head_desc[q].llr_tbl  = TBL_W'(q);
        head_desc[q].iter_cap = ITER_W'(jobs[job].iter_cap);
        head_seq[q]           = SEQ_W'(jobs[job].seq);
        head_reason[q]        = jobs[job].marked ? REASON_ABORT : jobs[job].head_reason;
      end else begin
        head_desc[q]   = '0;
        head_seq[q]    = '0;
        head_reason[q] = REASON_NONE;
      end
    end

    // The reserve is cleared and set again now and then
    if (chance_ppm(RESERVE_PPM)) sched_cfg.reserve = !sched_cfg.reserve;
    hist_reserve[h] = sched_cfg.reserve;

    // What the admission rule allows in this cycle
    shared_free = !sched_cfg.reserve && ctx_info[RESERVED].state == CTX_FREE;
    reserved_free = sched_cfg.reserve && ctx_info[RESERVED].state == CTX_FREE;
    for (int c = 0; c < RESERVED; c++) begin
      if (ctx_info[c].state == CTX_FREE) shared_free = 1'b1;
    end
    bulk_waiting = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head_valid[q] && !is_latency(q)) bulk_waiting = 1'b1;
    end
    latency_held = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_info[c].state != CTX_FREE && ctx_info[c].latency) latency_held = 1'b1;
    end
    latency_room = reserved_free || (!bulk_waiting && shared_free)
        || (shared_free && !sched_cfg.reserve && !latency_held);
    hist_bulk_waiting[h] = bulk_waiting;
    hist_latency_held[h] = latency_held;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hist_latency_ready[h][q] = head_valid[q] && is_latency(q) && latency_room;
      hist_bulk_ready[h][q]    = head_valid[q] && !is_latency(q) && shared_free;
      hist_held_count[h][q]    = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      hist_held[h][c]  = urgent(c, (cycle + HISTORY - 2) % HISTORY) && awaiting(c);
      hist_state[h][c] = ctx_info[c].state;
      if (ctx_info[c].state == CTX_LOADING || ctx_info[c].state == CTX_READY
          || ctx_info[c].state == CTX_DECODING) begin
        hist_held_count[h][int'(ctx_info[c].queue)]++;
      end
      hist_ready_ctx[h][c] = ctx_info[c].state == CTX_READY && cycle > busy_until
          && ctx_job[c] >= 0 && jobs[ctx_job[c]].next_pass == 0 && !void_pending[c]
          && !(sq_active && sq_job == ctx_job[c]);
    end

    sreq_ready = chance_ppm(700000);
  endtask

  // The bucket rate alternates every RATE_PERIOD cycles, and the depth
  // changes once, halfway through the arrivals. The depth is written in the
  // first cycle and again with the same value every FILL_PERIOD cycles.
  // Each period also writes it once at the first cycle after its middle that
  // finds the bucket below its depth, because a bucket that is mostly full can
  // miss every periodic write, and whether it does depends on the admissions.
  task automatic drive_bucket();
    sched_cfg.bucket_fill = cycle % FILL_PERIOD == 0;
    if (cycle % FILL_PERIOD == FILL_PERIOD / 2) refill_due = 1'b1;
    if (refill_due && longint'(sched_cfg.bucket_depth) == ref_depth_q
        && ref_level < (ref_depth_q << TOKEN_FRAC)) begin
      sched_cfg.bucket_fill = 1'b1;
      refill_due            = 1'b0;
    end
    if (RATE_PERIOD > 0 && cycle % RATE_PERIOD == RATE_PERIOD - 1) begin
      sched_cfg.bucket_rate = (sched_cfg.bucket_rate == TOKEN_W'(RATE)) ? TOKEN_W'(SECOND_RATE)
          : TOKEN_W'(RATE);
      seen_rate_change++;
    end
    if (SECOND_DEPTH >= 0 && cycle == CYCLES / 2) begin
      sched_cfg.bucket_depth = TOKEN_W'(SECOND_DEPTH);
      sched_cfg.bucket_fill  = 1'b1;
      seen_depth_change++;
    end
  endtask

  task automatic drive_counters();
    perf_snapshot = !chance_ppm(100000);
    perf_clear    = chance_ppm(2000);
  endtask

  task automatic dump_contexts();
    for (int c = 0; c < NUM_CTX; c++) begin
      $display("  context %0d: state %0d job %0d pass %0d loading %0d written %0d", c,
               ctx_info[c].state, ctx_job[c], ctx_info[c].pass, loading[c], written[c]);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      $display("  queue %0d: %0d waiting", q, fifo[q].size());
    end
    $display("  sequencer active %0d, S version %0d, B version %0d", sq_active, s_version,
             b_version);
  endtask

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  task automatic finish_check();
    bit idle;
    if (arrivals_open) return;
    idle = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) if (fifo[q].size() != 0) idle = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) if (ctx_info[c].state != CTX_FREE) idle = 1'b0;
    if (jobs_done != jobs.size()) idle = 1'b0;
    if (idle || cycle > CYCLES + DRAIN_LIMIT) begin
      check(idle, "jobs still outstanding at the end of the run");
      if (!idle) dump_contexts();
      for (int j = 0; j < jobs.size(); j++) begin
        if (!jobs[j].done) begin
          $display("  job %0d of queue %0d not done: admitted %0d context %0d next pass %0d", j,
                   jobs[j].queue, jobs[j].admitted, jobs[j].ctx, jobs[j].next_pass);
        end
      end
      check(jobs_done == jobs.size(), $sformatf("%0d of %0d jobs completed", jobs_done, jobs.size()
            ));
      check(jobs.size() > 20, "too few jobs in the run");
      check(
          !EVERY_CASE || seen_chase > 0 && seen_abandon > 0 && (NUM_CTX < 3 || seen_restore > 0)
            && seen_take > 0 && seen_cancel > 0 && seen_round > 0 && seen_forfeit > 0
            && seen_forgiven > 0 && seen_grace_end > 0 && seen_from_s > 0
            && seen_bulk_reserved > 0 && seen_reserve_set > 0
            && (RATE == 0 || (seen_latency_pick > 0 && seen_hold > 0)),
          "a scheduling case was never reached");
      check(code_holds(0) == 1'b0 || seen_bulk_hold > 0, "no held pass on a code that may hold");
      check(seen_free > 0, "no context free was timed");
      check(RATE_PERIOD == 0 || seen_rate_change > 1, "the bucket rate never changed");
      check(SECOND_DEPTH < 0 || seen_depth_change == 1, "the bucket depth did not change once");
      check(DEPTH == 0 || seen_refill > 0, "no depth write refilled a bucket below its depth");
      check(
          !EVERY_CASE || (STALL == 0 || seen_stall > 0) && (SOFT_PCT == 0 || seen_soft > 0)
              && (BAD_PPM == 0 || seen_bad > 0)
              && (FAIL_PPM == 0 || (seen_fail > 0 && seen_fail_chase > 0)),
          "a termination or load failure case was never reached");
      abort_seen_o = '{
          seen_abort_fifo,
          seen_abort_admit,
          seen_abort_loading,
          seen_abort_ready,
          seen_abort_staged,
          seen_abort_draining,
          seen_abort_restoring,
          seen_abort_flight,
          seen_abort_done,
          seen_abort_sent
      };
      tier_seen_o = '{
          seen_tier[TIER_ENTITLED],
          seen_tier[TIER_DISPLACED],
          seen_tier[0],
          seen_bulk_hold
      };
      done_o = 1'b1;
      passed_o = passed;
      failed_o = failed;
      $display(
          "sched[%0d ctx %0d queues]: %0d jobs in %0d cycles, %0d chased passes, %0d given up, %0d restores, %0d takes, %0d cancels, %0d rounds, %0d forfeits, %0d forgiven, %0d grace ends, %0d latency picks, %0d held, %0d from S, %0d bucket rate changes, %0d depth changes, %0d keeps on a level crossing S",
          NUM_CTX, NUM_QUEUES, jobs.size(), cycle, seen_chase, seen_abandon, seen_restore,
          seen_take, seen_cancel, seen_round, seen_forfeit, seen_forgiven, seen_grace_end,
          seen_latency_pick, seen_hold, seen_from_s, seen_rate_change, seen_depth_change,
          seen_keep_either);
      $display(
          "sched[%0d ctx %0d queues]: %0d stalled, %0d soft, %0d bad, %0d failed loads (%0d chased), aborts: %0d queued, %0d admitted, %0d loading, %0d ready, %0d staged, %0d draining, %0d restoring, %0d in flight, %0d done, %0d sending, reserve: %0d bulk admissions to the highest context, %0d cycles set but not in effect",
          NUM_CTX, NUM_QUEUES, seen_stall, seen_soft, seen_bad, seen_fail, seen_fail_chase,
          seen_abort_fifo, seen_abort_admit, seen_abort_loading, seen_abort_ready,
          seen_abort_staged, seen_abort_draining, seen_abort_restoring, seen_abort_flight,
          seen_abort_done, seen_abort_sent, seen_bulk_reserved, seen_reserve_set);
      $display(
          "sched[%0d ctx %0d queues]: admissions by tier: %0d overdue, %0d record-only, %0d entitled, %0d displaced (%0d at the credit limit), %0d by key, %0d cycles held for bulk passes, %0d frees timed",
          NUM_CTX, NUM_QUEUES, seen_tier[TIER_OVERDUE], seen_tier[TIER_RECORD],
          seen_tier[TIER_ENTITLED], seen_tier[TIER_DISPLACED], seen_tier[0], seen_tier[TIER_KEY],
          seen_bulk_hold, seen_free);
      $display("sched[%0d ctx %0d queues]: longest bulk wait %0d pass-overs (bound %0d)", NUM_CTX,
               NUM_QUEUES, most_bulk_wait, BULK_BOUND);
    end
  endtask

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
