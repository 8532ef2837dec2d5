// =============================================================================
// qld_admit.sv : admission of queue heads and sense requests
// =============================================================================

`include "qld_assert.svh"

module qld_admit
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue heads and configuration
    input  logic       [NUM_QUEUES-1:0]            head_valid_i,
    input  desc_t      [NUM_QUEUES-1:0]            head_desc_i,
    input  logic       [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_i,
    input  reason_e    [NUM_QUEUES-1:0]            head_reason_i,
    output logic       [NUM_QUEUES-1:0]            head_pop_o,
    input  queue_cfg_t [NUM_QUEUES-1:0]            queue_cfg_i,
    // Only the enable and column count of each code slot are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t  [CODE_SLOTS-1:0]            code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue abort
    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    // Reserve control and status
    input  logic reserve_i,
    output logic reserve_effect_o,

    // Context states and generations
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_info_t [NUM_CTX-1:0] ctx_info_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Backlog, owed queues and queues at the credit limit
    input logic [NUM_QUEUES-1:0] backlog_i,
    input logic [NUM_QUEUES-1:0] owed_i,
    input logic [NUM_QUEUES-1:0] at_limit_i,

    // Admission order: [i][j] set when queue i goes ahead of queue j
    input  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead_i,
    output logic [   QUEUE_W-1:0]                 adm_last_o,

    // Admission to the context table and the loader
    output admit_t             admission_o,
    output logic               admit_valid_o,
    output logic   [CTX_W-1:0] admit_ctx_o,
    output logic   [TBL_W-1:0] admit_tbl_o,

    // Sense requests
    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned RESERVED = NUM_CTX - 1;

  // A bulk queue is eligible for entitlement when its weight share of the B
  // bulk contexts is at least F4 quarters of a context, 4 x B x w >= F4 x Wb.
  // F4 = 4 asks for a whole context.
  localparam int unsigned F4 = 4;
  localparam int unsigned WSUM_W = WEIGHT_W + 4;
  localparam int unsigned SHARE_W = WSUM_W + 4;
  localparam int unsigned RANK_W = $clog2(NUM_QUEUES + 1);
  localparam logic [SHARE_W-1:0] SHARE_RESERVED = SHARE_W'(4 * (NUM_CTX - 1));
  localparam logic [SHARE_W-1:0] SHARE_OPEN = SHARE_W'(4 * NUM_CTX);

  // Bulk pass-overs after which a queue goes ahead of every other tier
  localparam int unsigned PASS_W = 7;
  localparam logic [PASS_W-1:0] OVERDUE = 7'd64;

  typedef enum logic [2:0] {
    TIER_OVERDUE,
    TIER_RECORD,
    TIER_ENTITLED,
    TIER_DISPLACED,
    TIER_KEY
  } tier_e;

  typedef struct packed {
    logic             found;
    logic [CTX_W-1:0] index;
  } ctx_pick_t;

  typedef struct packed {
    logic               found;
    logic [QUEUE_W-1:0] index;
  } queue_pick_t;

  // Lowest free context
  function automatic ctx_pick_t first_free(input logic [NUM_CTX-1:0] free);
    ctx_pick_t pick;
    pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (free[c]) begin
        pick.found = 1'b1;
        pick.index = CTX_W'(c);
      end
    end
    return pick;
  endfunction

  // The winner is the candidate that no other candidate is ahead of
  function automatic logic [NUM_QUEUES-1:0] queue_wins(
      input logic [NUM_QUEUES-1:0] cand, input logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] order);
    logic [NUM_QUEUES-1:0] win;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      win[i] = cand[i];
      for (int j = 0; j < NUM_QUEUES; j++) begin
        if (j != i && cand[j] && !order[i][j]) begin
          win[i] = 1'b0;
        end
      end
    end
    return win;
  endfunction

  function automatic queue_pick_t queue_encode(input logic [NUM_QUEUES-1:0] win);
    queue_pick_t pick;
    pick = '0;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      if (win[i]) begin
        pick.found = 1'b1;
        pick.index = pick.index | QUEUE_W'(i);
      end
    end
    return pick;
  endfunction

  // Round-robin order after queue last: [i][j] set when queue i goes first
  function automatic logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] round_robin(
      input logic [QUEUE_W-1:0] last);
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] order;
    logic [NUM_QUEUES-1:0]                 after;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      after[i] = QUEUE_W'(i) > last;
    end
    for (int i = 0; i < NUM_QUEUES; i++) begin
      for (int j = 0; j < NUM_QUEUES; j++) begin
        order[i][j] = (after[i] && !after[j]) || ((after[i] == after[j]) && (i < j));
      end
    end
    return order;
  endfunction

  logic [NUM_CTX-1:0] is_free;

  // Admission in flight
  logic               adm_pend_q;
  logic [        1:0] adm_hold_q;
  logic               adm_latency_q;
  logic [QUEUE_W-1:0] adm_queue_q;
  logic [  CTX_W-1:0] adm_ctx_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_free
    assign is_free[c] = (ctx_info_i[c].state == CTX_FREE);
  end

  // ---------------------------------------------------------------------------
  // Entitlement
  // ---------------------------------------------------------------------------
  // Three registered stages: the summed bulk weight Wb with the weight
  // ranking, eligibility, then the first B - 1 eligible queues by rank. A
  // change of backlog reaches the pick five cycles later.
  logic [NUM_QUEUES-1:0]                 bulk_backlog_q;
  logic [    WSUM_W-1:0]                 weight_sum;
  logic [    WSUM_W-1:0]                 weight_sum_q;
  logic [NUM_QUEUES-1:0][   SHARE_W-1:0] weight_share_q;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] heavier_q;
  logic [     CTX_W-1:0]                 quota_q;
  logic [NUM_QUEUES-1:0]                 eligible_q;
  logic [     CTX_W-1:0]                 quota_eligible_q;
  logic [NUM_QUEUES-1:0]                 entitled_q;

  // Wb is summed as a balanced tree of 16 terms, because a chain of adders
  // from the weight registers does not fit in the cycle
  logic [MAX_QUEUES-1:0][    WSUM_W-1:0] weight_term;
  logic [           7:0][    WSUM_W-1:0] weight_pair;
  logic [           3:0][    WSUM_W-1:0] weight_quad;
  logic [           1:0][    WSUM_W-1:0] weight_half;

  always_comb begin
    weight_term = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (backlog_i[q] && !queue_cfg_i[q].latency) begin
        weight_term[q] = WSUM_W'(queue_cfg_i[q].weight);
      end
    end
    for (int k = 0; k < 8; k++) begin
      weight_pair[k] = weight_term[2*k] + weight_term[2*k+1];
    end
    for (int k = 0; k < 4; k++) begin
      weight_quad[k] = weight_pair[2*k] + weight_pair[2*k+1];
    end
    for (int k = 0; k < 2; k++) begin
      weight_half[k] = weight_quad[2*k] + weight_quad[2*k+1];
    end
    weight_sum = weight_half[0] + weight_half[1];
  end

  // Latency work holds a context while the reserve is clear too, so bulk
  // has one context fewer whenever a latency queue is backlogged or a
  // context holds a latency job
  logic bulk_short;

  always_comb begin
    bulk_short = reserve_i;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bulk_short = bulk_short || (backlog_i[q] && queue_cfg_i[q].latency);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      bulk_short = bulk_short || ((ctx_info_i[c].state != CTX_FREE) && ctx_info_i[c].latency);
    end
  end

  // Heaviest first, and the lower index first among equal weights
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_backlog_q <= '0;
      weight_sum_q   <= '0;
      weight_share_q <= '0;
      heavier_q      <= '0;
      quota_q        <= '0;
    end else begin
      weight_sum_q <= weight_sum;
      quota_q      <= bulk_short ? CTX_W'(NUM_CTX - 2) : CTX_W'(NUM_CTX - 1);
      for (int i = 0; i < NUM_QUEUES; i++) begin
        bulk_backlog_q[i] <= backlog_i[i] && !queue_cfg_i[i].latency;
        if (bulk_short) begin
          weight_share_q[i] <= SHARE_RESERVED * SHARE_W'(queue_cfg_i[i].weight);
        end else begin
          weight_share_q[i] <= SHARE_OPEN * SHARE_W'(queue_cfg_i[i].weight);
        end
        for (int j = 0; j < NUM_QUEUES; j++) begin
          heavier_q[i][j] <= (queue_cfg_i[i].weight > queue_cfg_i[j].weight)
                             || (queue_cfg_i[i].weight == queue_cfg_i[j].weight && i < j);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q       <= '0;
      quota_eligible_q <= '0;
    end else begin
      quota_eligible_q <= quota_q;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        eligible_q[q] <= bulk_backlog_q[q]
                         && (weight_share_q[q] >= SHARE_W'(F4) * SHARE_W'(weight_sum_q));
      end
    end
  end

  // Eligible queues ranked ahead of each queue
  logic [NUM_QUEUES-1:0][RANK_W-1:0] rank;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rank[q] = '0;
      for (int j = 0; j < NUM_QUEUES; j++) begin
        rank[q] = rank[q] + RANK_W'(eligible_q[j] && heavier_q[j][q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entitled_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entitled_q[q] <= eligible_q[q] && (rank[q] < RANK_W'(quota_eligible_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Displaced queues
  // ---------------------------------------------------------------------------
  // At a bulk admission that loads a job, every other bulk queue that waits
  // with no context and is owed credit is displaced, until it is admitted or
  // leaves the backlog. Record-only admissions neither clear nor mark the flags.
  logic [   NUM_CTX-1:0] ctx_holds;
  logic [NUM_QUEUES-1:0] holds;
  logic [NUM_QUEUES-1:0] waiting;
  logic [NUM_QUEUES-1:0] backlogged;
  logic [NUM_QUEUES-1:0] admitted;
  logic                  bulk_admitted;
  logic [NUM_QUEUES-1:0] displaced_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_holds
    assign ctx_holds[c] = (ctx_info_i[c].state == CTX_LOADING)
                          || (ctx_info_i[c].state == CTX_READY)
                          || (ctx_info_i[c].state == CTX_DECODING);
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      holds[q] = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_info_i[c].queue == QUEUE_W'(q)) begin
          holds[q] = holds[q] || ctx_holds[c];
        end
      end
      waiting[q]    = head_valid_i[q] && queue_cfg_i[q].enable;
      backlogged[q] = waiting[q] || holds[q];
      admitted[q]   = admit_valid_o && (adm_queue_q == QUEUE_W'(q));
    end
  end

  assign bulk_admitted = admit_valid_o && !adm_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      displaced_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        displaced_q[q] <= (displaced_q[q] && backlogged[q] && !admitted[q])
                          || (bulk_admitted && !admitted[q] && !queue_cfg_i[q].latency
                              && owed_i[q] && waiting[q] && !holds[q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass-over counts
  // ---------------------------------------------------------------------------
  // A bulk queue with a head that can be admitted counts the bulk-path
  // admissions of other queues, records included, up to OVERDUE.
  logic [NUM_QUEUES-1:0]             queue_ok;
  logic [NUM_QUEUES-1:0]             queue_latency;
  logic [NUM_QUEUES-1:0]             head_record;
  logic [NUM_QUEUES-1:0]             bulk_ok;
  logic [NUM_QUEUES-1:0]             adm_any;
  logic                              bulk_turn;
  logic [NUM_QUEUES-1:0][PASS_W-1:0] passed_q;
  logic [NUM_QUEUES-1:0]             overdue;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ok
    assign queue_ok[q] = head_valid_i[q] && ((head_reason_i[q] != REASON_NONE)
                         || (queue_cfg_i[q].enable && code_cfg_i[head_desc_i[q].code].enable));
    assign queue_latency[q] = queue_cfg_i[q].latency;
    assign head_record[q] = head_valid_i[q] && (head_reason_i[q] != REASON_NONE);
    assign adm_any[q] = adm_pend_q && (adm_queue_q == QUEUE_W'(q));
    assign overdue[q] = (passed_q[q] == OVERDUE);
  end

  assign bulk_ok   = queue_ok & ~queue_latency;
  assign bulk_turn = adm_pend_q && !adm_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!bulk_ok[q] || adm_any[q]) begin
          passed_q[q] <= '0;
        end else if (bulk_turn && !overdue[q]) begin
          passed_q[q] <= passed_q[q] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin order
  // ---------------------------------------------------------------------------
  // The pointers move at the admission and the orders are registered after
  // them, so both are settled by the next pick.
  logic [   QUEUE_W-1:0]                 latency_last_q;
  logic [   QUEUE_W-1:0]                 bulk_last_q;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] latency_ahead_q;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] bulk_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_last_q  <= QUEUE_W'(NUM_QUEUES - 1);
      bulk_last_q     <= QUEUE_W'(NUM_QUEUES - 1);
      latency_ahead_q <= '0;
      bulk_ahead_q    <= '0;
    end else begin
      if (adm_pend_q && adm_latency_q) begin
        latency_last_q <= adm_queue_q;
      end
      if (bulk_turn) begin
        bulk_last_q <= adm_queue_q;
      end
      latency_ahead_q <= round_robin(latency_last_q);
      bulk_ahead_q    <= round_robin(bulk_last_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Admission pick
  // ---------------------------------------------------------------------------
  // Queue heads and free contexts are judged one cycle ahead of the pick.
  // Those registers lag the popped head and the new context state by one
  // cycle after an admission, and the admission keys of qld_share by two, so
  // picks pause until the admission shows in both.
  logic        [NUM_QUEUES-1:0]                 latency_ready;
  logic        [   NUM_CTX-1:0]                 ctx_latency;
  logic                                         latency_held;
  logic                                         bulk_waiting;
  logic                                         latency_room;
  logic                                         reserved_open;
  logic                                         reserved_bulk;
  logic        [   NUM_CTX-1:0]                 shared_free;
  ctx_pick_t                                    shared_pick;
  logic        [NUM_QUEUES-1:0]                 admit_cand;
  logic        [NUM_QUEUES-1:0][NUM_QUEUES-1:0] pick_order;
  logic        [NUM_QUEUES-1:0]                 admit_win;
  queue_pick_t                                  queue_pick;
  logic                                         admit_go;

  logic        [NUM_QUEUES-1:0]                 ready_latency_q;
  logic        [NUM_QUEUES-1:0]                 ready_bulk_q;
  logic        [NUM_QUEUES-1:0]                 overdue_wait;
  logic        [NUM_QUEUES-1:0]                 record_wait;
  logic        [NUM_QUEUES-1:0]                 entitled_wait;
  logic        [NUM_QUEUES-1:0]                 displaced_wait;
  logic        [NUM_QUEUES-1:0]                 bulk_tier;
  tier_e                                        bulk_level;
  logic        [NUM_QUEUES-1:0]                 bulk_tier_q;
  tier_e                                        bulk_level_q;
  logic                                         bulk_by_key;
  logic                                         any_latency_q;
  logic        [     CTX_W-1:0]                 latency_ctx_q;
  logic        [     CTX_W-1:0]                 bulk_ctx_q;

  // The highest context is shared by every class while the reserve is off
  always_comb begin
    shared_free = is_free;
    if (reserve_i) begin
      shared_free[RESERVED] = 1'b0;
    end
  end

  // A context holds a latency job from its admission until it is free again
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_latency_held
    assign ctx_latency[c] = !is_free[c] && ctx_info_i[c].latency;
  end

  assign latency_held = (|ctx_latency) || (adm_pend_q && adm_latency_q);

  // While bulk work waits, latency jobs are held to the reserved context, or
  // with the reserve off to one context at a time, so that a stream of them
  // cannot take every shared context
  assign reserved_open = reserve_i && is_free[RESERVED];
  assign bulk_waiting = |bulk_ok;
  assign latency_room = reserved_open
                        || ((|shared_free) && (!bulk_waiting || (!reserve_i && !latency_held)));
  assign latency_ready = queue_ok & queue_latency & {NUM_QUEUES{latency_room}};
  assign shared_pick = first_free(shared_free);

  // Bulk tiers, the first that is not empty
  assign overdue_wait = bulk_ok & overdue;
  assign record_wait = bulk_ok & head_record;
  assign entitled_wait = bulk_ok & entitled_q & ~holds;
  assign displaced_wait = bulk_ok & (displaced_q | (at_limit_i & ~holds));

  always_comb begin
    if (overdue_wait != '0) begin
      bulk_tier  = overdue_wait;
      bulk_level = TIER_OVERDUE;
    end else if (record_wait != '0) begin
      bulk_tier  = record_wait;
      bulk_level = TIER_RECORD;
    end else if (entitled_wait != '0) begin
      bulk_tier  = entitled_wait;
      bulk_level = TIER_ENTITLED;
    end else if (displaced_wait != '0) begin
      bulk_tier  = displaced_wait;
      bulk_level = TIER_DISPLACED;
    end else begin
      bulk_tier  = '1;
      bulk_level = TIER_KEY;
    end
  end

  // Latency jobs take the reserved context first, so shared ones stay for bulk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_latency_q <= '0;
      ready_bulk_q    <= '0;
      bulk_tier_q     <= '0;
      bulk_level_q    <= TIER_KEY;
      any_latency_q   <= 1'b0;
      latency_ctx_q   <= '0;
      bulk_ctx_q      <= '0;
    end else begin
      ready_latency_q <= latency_ready;
      ready_bulk_q    <= queue_ok & ~queue_latency & {NUM_QUEUES{|shared_free}};
      bulk_tier_q     <= bulk_tier;
      bulk_level_q    <= bulk_level;
      any_latency_q   <= |latency_ready;
      latency_ctx_q   <= reserved_open ? CTX_W'(RESERVED) : shared_pick.index;
      bulk_ctx_q      <= shared_pick.index;
    end
  end

  // Latency heads and the overdue and record-only tiers go in round-robin
  // order, the other tiers by admission key
  assign bulk_by_key = (bulk_level_q == TIER_ENTITLED) || (bulk_level_q == TIER_DISPLACED)
                       || (bulk_level_q == TIER_KEY);
  assign pick_order = any_latency_q ? latency_ahead_q : bulk_by_key ? queue_ahead_i : bulk_ahead_q;

  assign admit_cand = any_latency_q ? ready_latency_q : (ready_bulk_q & bulk_tier_q);
  assign admit_win = queue_wins(admit_cand, pick_order);
  assign queue_pick = queue_encode(admit_win);
  // The pick registers lag a reserve write by a cycle, so a bulk pick of the
  // highest context is held back by the live bit
  assign reserved_bulk = !any_latency_q && (bulk_ctx_q == CTX_W'(RESERVED)) && reserve_i;
  assign admit_go   = !adm_pend_q && (adm_hold_q == '0) && (!sreq_valid_o || sreq_ready_i)
                      && queue_pick.found && !reserved_bulk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_pend_q    <= 1'b0;
      adm_hold_q    <= '0;
      adm_latency_q <= 1'b0;
      adm_queue_q   <= '0;
      adm_ctx_q     <= '0;
    end else begin
      adm_pend_q <= admit_go;
      adm_hold_q <= {adm_hold_q[0], adm_pend_q};
      if (admit_go) begin
        adm_latency_q <= any_latency_q;
        adm_queue_q   <= queue_pick.index;
        adm_ctx_q     <= any_latency_q ? latency_ctx_q : bulk_ctx_q;
      end
    end
  end

  // The queue of the latest admission, for round-robin order
  assign adm_last_o = adm_queue_q;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  desc_t             adm_desc;
  logic  [SEQ_W-1:0] adm_seq;
  tag_t              adm_tag;

  always_comb begin
    adm_desc = '0;
    adm_seq  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (adm_queue_q == QUEUE_W'(q)) begin
        adm_desc = head_desc_i[q];
        adm_seq  = head_seq_i[q];
      end
    end
  end

  // Record-only admissions
  logic    adm_record_q;
  reason_e adm_reason_q;
  logic    adm_abort;
  logic    adm_record;
  reason_e adm_reason;

  // A record-only admission keeps the generation, so the next load of the
  // context always differs from its previous load however many records pass.
  always_comb begin
    adm_tag = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (adm_ctx_q == CTX_W'(c)) begin
        adm_tag.ctx = CTX_W'(c);
        adm_tag.gen = ctx_info_i[c].tag.gen + GEN_W'(!adm_record);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pop
    assign head_pop_o[q] = adm_pend_q && (adm_queue_q == QUEUE_W'(q));
  end

  // A head with a reason, or one whose queue is aborted in the cycle of its
  // pick or its admission, takes a context straight to DONE. The head can
  // still be marked ABORT between pick and admission, so both cycles count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_record_q <= 1'b0;
      adm_reason_q <= REASON_NONE;
    end else if (admit_go) begin
      adm_record_q <= abort_valid_i && (abort_queue_i == queue_pick.index);
      adm_reason_q <= REASON_ABORT;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_pick.index == QUEUE_W'(q) && head_reason_i[q] != REASON_NONE) begin
          adm_record_q <= 1'b1;
          if (!(abort_valid_i && abort_queue_i == QUEUE_W'(q))) begin
            adm_reason_q <= head_reason_i[q];
          end
        end
      end
    end
  end

  assign adm_abort  = abort_valid_i && (abort_queue_i == adm_queue_q);
  assign adm_record = adm_record_q || adm_abort;
  assign adm_reason = adm_abort ? REASON_ABORT : adm_reason_q;

  always_comb begin
    admission_o         = '0;
    admission_o.valid   = adm_pend_q;
    admission_o.ctx     = adm_ctx_q;
    admission_o.tag     = adm_tag;
    admission_o.latency = adm_latency_q;
    admission_o.record  = adm_record;
    admission_o.reason  = adm_reason;
    admission_o.seq     = adm_seq;
    admission_o.desc    = adm_desc;
  end

  assign admit_valid_o = adm_pend_q && !adm_record;
  assign admit_ctx_o   = adm_ctx_q;
  assign admit_tbl_o   = adm_desc.llr_tbl;

  // ---------------------------------------------------------------------------
  // Reserve status
  // ---------------------------------------------------------------------------
  // An admission in flight to the highest context counts as held by its class
  logic adm_reserved;

  assign adm_reserved = adm_pend_q && (adm_ctx_q == CTX_W'(RESERVED));
  assign reserve_effect_o = reserve_i && (is_free[RESERVED] || ctx_info_i[RESERVED].latency)
                            && !(adm_reserved && !adm_latency_q);

  // ---------------------------------------------------------------------------
  // Sense request
  // ---------------------------------------------------------------------------
  logic       sreq_valid_q;
  sense_req_t sreq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sreq_valid_q <= 1'b0;
      sreq_q       <= '0;
    end else if (adm_pend_q && !adm_record) begin
      sreq_valid_q     <= 1'b1;
      sreq_q.job       <= adm_desc.job;
      sreq_q.queue     <= adm_desc.queue;
      sreq_q.tag       <= adm_tag;
      sreq_q.planes_m1 <= adm_desc.sense[PLANE_W-1:0];
      sreq_q.latency   <= adm_latency_q;
      sreq_q.cols      <= code_cfg_i[adm_desc.code].cols;
    end else if (sreq_ready_i) begin
      sreq_valid_q <= 1'b0;
    end
  end

  assign sreq_valid_o = sreq_valid_q;
  assign sreq_o       = sreq_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] admit_hot;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    assign admit_hot[c] = (admit_ctx_o == CTX_W'(c));
  end

  `QLD_ASSERT(a_one_queue, $onehot0(admit_win) && ((admit_cand != '0) == (admit_win != '0)))
  `QLD_ASSERT(a_pop_valid, (head_pop_o & ~head_valid_i) == '0)
  `QLD_ASSERT(a_admit_free, adm_pend_q |-> (admit_hot & ~is_free) == '0)
  `QLD_ASSERT(a_admit_class, adm_pend_q && !adm_latency_q && admit_hot[RESERVED] |-> !$past
                             (reserve_i))
  `QLD_ASSERT(a_reserve_kept, reserve_effect_o && reserve_i |=> reserve_effect_o || !reserve_i)
  `QLD_ASSERT(a_record_no_load, adm_pend_q && adm_record |=> !sreq_valid_o)
  `QLD_ASSERT(a_shared_found, |shared_free |-> shared_pick.found)
  `QLD_ASSERT(a_admit_found, |admit_cand |-> queue_pick.found)
  `QLD_ASSERT(a_sreq_stable, sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o))
  `QLD_ASSERT(a_no_admit_over_sreq, admit_valid_o |-> !sreq_valid_o)

  // Pass-over counts and round-robin pointers
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pass_check
    `QLD_ASSERT(a_pass_restart, !bulk_ok[q] || adm_any[q] |=> passed_q[q] == '0)
    `QLD_ASSERT(a_pass_step,
                bulk_ok[q] && !adm_any[q] && bulk_turn && !overdue[q] |=> passed_q[q] == $past(
                    passed_q[q] + 1'b1
                ))
    `QLD_ASSERT(a_pass_hold,
                bulk_ok[q] && !adm_any[q] && (!bulk_turn || overdue[q]) |=> $stable(passed_q[q]))
  end
  `QLD_ASSERT(a_last_moves, !adm_pend_q |=> $stable(latency_last_q) && $stable(bulk_last_q))

  // With the reserve off, a latency admission picked while a bulk head waited
  // finds no other context holding a latency job
  `QLD_ASSERT(a_latency_alone, adm_pend_q && adm_latency_q && $past(!reserve_i && bulk_waiting, 2)
                               |-> ctx_latency == '0)

  `QLD_COVER(c_overdue_admit, bulk_turn && $past(bulk_level_q == TIER_OVERDUE))
  `QLD_COVER(c_record_tier, bulk_turn && $past(bulk_level_q == TIER_RECORD))
  `QLD_COVER(c_latency_shared, adm_pend_q && adm_latency_q && $past(!reserve_i && bulk_waiting, 2))
  `QLD_COVER(c_abort_admit, adm_pend_q && adm_abort)
  `QLD_COVER(c_record_head, adm_pend_q && adm_record_q)
  `QLD_COVER(c_bulk_reserved, adm_pend_q && !adm_latency_q && admit_hot[RESERVED])
  `QLD_COVER(c_reserve_wait, reserve_i && !reserve_effect_o)

endmodule
