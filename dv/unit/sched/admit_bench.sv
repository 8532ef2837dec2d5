// =============================================================================
// admit_bench.sv : qld_admit tier checks, directed and random
// =============================================================================

module admit_bench
  import qld_pkg::*;
#(
    parameter int unsigned     NUM_CTX    = 4,
    parameter int unsigned     NUM_QUEUES = 8,
    parameter longint unsigned SEED       = 1,
    parameter int              TRIALS     = 2000,
    parameter bit              DIRECTED   = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  // Bench integers are wider than the fields they fill, and only some fields
  // of the records are read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  // Eligibility 4 x B x weight >= F4 x Wb, and the register stages that a
  // change needs before the pick sees it
  localparam int F4 = 4;
  localparam int RESERVED = NUM_CTX - 1;
  localparam int SETTLE = 10;
  localparam int WAIT_LIMIT = 12;
  localparam int MAX_REPORTS = 12;

  // Pass-overs at which a bulk queue is overdue, and the most that a bulk or
  // a latency-class head can be passed over before its admission
  localparam int OVERDUE = 64;
  localparam int BULK_BOUND = OVERDUE + NUM_QUEUES - 2;
  localparam int LATENCY_BOUND = NUM_QUEUES - 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic       [NUM_QUEUES-1:0]                 head_valid;
  desc_t      [NUM_QUEUES-1:0]                 head_desc;
  logic       [NUM_QUEUES-1:0][     SEQ_W-1:0] head_seq;
  reason_e    [NUM_QUEUES-1:0]                 head_reason;
  logic       [NUM_QUEUES-1:0]                 head_pop;
  queue_cfg_t [NUM_QUEUES-1:0]                 queue_cfg;
  code_cfg_t  [CODE_SLOTS-1:0]                 code_cfg;
  logic                                        reserve_in;
  logic                                        reserve_effect;
  ctx_info_t  [   NUM_CTX-1:0]                 ctx_info;
  logic       [NUM_QUEUES-1:0]                 backlog;
  logic       [NUM_QUEUES-1:0]                 owed_in;
  logic       [NUM_QUEUES-1:0]                 at_limit;
  logic       [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead;
  logic       [   QUEUE_W-1:0]                 adm_last;
  admit_t                                      admission;
  logic                                        admit_valid;
  logic       [     CTX_W-1:0]                 admit_ctx;
  logic       [     TBL_W-1:0]                 admit_tbl;
  logic                                        sreq_valid;
  logic                                        sreq_ready;
  sense_req_t                                  sreq;
  logic                                        abort_valid;
  logic       [   QUEUE_W-1:0]                 abort_queue;

  // Each directed case starts from a reset of its own
  logic                                        case_reset;

  qld_admit #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_admit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni && !case_reset),
      .head_valid_i    (head_valid),
      .head_desc_i     (head_desc),
      .head_seq_i      (head_seq),
      .head_reason_i   (head_reason),
      .head_pop_o      (head_pop),
      .queue_cfg_i     (queue_cfg),
      .code_cfg_i      (code_cfg),
      .abort_valid_i   (abort_valid),
      .abort_queue_i   (abort_queue),
      .reserve_i       (reserve_in),
      .reserve_effect_o(reserve_effect),
      .ctx_info_i      (ctx_info),
      .backlog_i       (backlog),
      .owed_i          (owed_in),
      .at_limit_i      (at_limit),
      .queue_ahead_i   (queue_ahead),
      .adm_last_o      (adm_last),
      .admission_o     (admission),
      .admit_valid_o   (admit_valid),
      .admit_ctx_o     (admit_ctx),
      .admit_tbl_o     (admit_tbl),
      .sreq_valid_o    (sreq_valid),
      .sreq_ready_i    (sreq_ready),
      .sreq_o          (sreq)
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

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int seen_tier[6];
  int seen_unowed;
  int most_bulk_wait;
  int most_latency_wait;

  // Record-only admissions by cause (head DESC, head marked ABORT, abort at
  // the pick, abort at the admission), and the cases where the displaced
  // flags must stay as they were
  int seen_record[4];
  int seen_bad_pick;
  int seen_loads;
  int seen_record_passing;
  int seen_record_displaced;
  int seen_sreq_held;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      if (failed < MAX_REPORTS) begin
        $display("admit[%0d ctx %0d queues]: %s", NUM_CTX, NUM_QUEUES, what);
      end
      failed++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  // Contexts are FREE, LOADING, DECODING or DONE, each with its queue. Keys
  // stand in for the admission order of qld_share, larger first.
  bit         reserve;
  ctx_state_e state          [   NUM_CTX];
  int         owner          [   NUM_CTX];
  int         heads          [NUM_QUEUES];
  int         weight         [NUM_QUEUES];
  bit         latency        [NUM_QUEUES];
  bit         enabled        [NUM_QUEUES];
  bit         owed           [NUM_QUEUES];
  bit         limit          [NUM_QUEUES];
  int         key            [NUM_QUEUES];
  bit         ref_displaced  [NUM_QUEUES];

  // Round-robin pointers, bulk pass-overs (not saturated) and latency-path
  // admissions of other queues while a latency head waits, with the cycles
  // each queue has had a head that can be admitted in its class
  int         latency_last;
  int         bulk_last;
  int         bulk_wait      [NUM_QUEUES];
  int         latency_wait   [NUM_QUEUES];
  int         head_age       [NUM_QUEUES];
  int         admitted_wait;
  int         admitted_queue;
  int         admitted_tier;
  int         seen_queue;
  int         seen_ctx;
  int         pend_queue;
  int         pend_ctx;
  bit         pend_record;
  int         free_request;
  int         expect_queue;

  // Reasons of the waiting descriptors from the head, and the generation of
  // every context. DESC heads name code slot 1, which stays disabled.
  reason_e    reason         [NUM_QUEUES] [QUEUE_DEPTH];
  int         generation     [   NUM_CTX];

  // Queue aborts: the one planned, the one driven now and the one of the last
  // cycle, with the head reasons of the last cycle (the pick of an admission)
  int         cycle;
  int         abort_at;
  int         abort_target;
  int         abort_now;
  int         abort_last;
  int         abort_offset;
  bit         abort_random;
  reason_e    reason_last    [NUM_QUEUES];
  bit         sreq_due;
  desc_t      sreq_desc;
  tag_t       sreq_tag;
  bit         sreq_stall;

  bit         holds          [NUM_QUEUES];
  bit         backlogged     [NUM_QUEUES];
  int         tier           [NUM_QUEUES];

  function automatic bit holding(int c);
    return state[c] == CTX_LOADING || state[c] == CTX_READY || state[c] == CTX_DECODING;
  endfunction

  // A head can be admitted when it has a reason or its queue is enabled. Good
  // heads name code slot 0, which stays enabled.
  function automatic bit head_ok(int q);
    return heads[q] != 0 && (reason[q][0] != REASON_NONE || enabled[q]);
  endfunction

  function automatic bit latency_job(int c);
    return state[c] != CTX_FREE && owner[c] >= 0 && latency[owner[c]];
  endfunction

  // First candidate after queue last, wrapping at NUM_QUEUES
  function automatic int round_robin_first(bit cand[NUM_QUEUES], int last);
    for (int k = 1; k <= NUM_QUEUES; k++) begin
      if (cand[(last+k)%NUM_QUEUES]) return (last + k) % NUM_QUEUES;
    end
    return -1;
  endfunction

  // Contexts held and backlog of every queue, then the tiers
  task automatic update_queues();
    int sum;
    int ahead;
    bit eligible [NUM_QUEUES];
    bit entitled;
    for (int q = 0; q < NUM_QUEUES; q++) holds[q] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) if (holding(c) && owner[c] >= 0) holds[owner[c]] = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) backlogged[q] = (heads[q] != 0 && enabled[q]) || holds[q];

    // Eligible bulk queues, and entitled the first B - 1 by weight, then index
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (backlogged[q] && !latency[q]) sum += weight[q];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = backlogged[q] && !latency[q] && 4 * bulk_contexts() * weight[q] >= F4 * sum;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ahead = 0;
      for (int y = 0; y < NUM_QUEUES; y++) begin
        if (eligible[y] && (weight[y] > weight[q] || (weight[y] == weight[q] && y < q))) ahead++;
      end
      entitled = eligible[q] && ahead < bulk_contexts() - 1;
      if (bulk_wait[q] >= OVERDUE) tier[q] = 1;
      else if (reason[q][0] != REASON_NONE) tier[q] = 2;
      else if (entitled && !holds[q]) tier[q] = 3;
      else if (ref_displaced[q] || (limit[q] && !holds[q])) tier[q] = 4;
      else tier[q] = 5;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference of the tiers
  // ---------------------------------------------------------------------------
  // B is one less while the reserve is set, a latency queue is backlogged or
  // a context that is not FREE is shown as latency class
  function automatic int bulk_contexts();
    bit fewer;
    fewer = reserve;
    for (int q = 0; q < NUM_QUEUES; q++) if (backlogged[q] && latency[q]) fewer = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] != CTX_FREE && ((reserve && c == RESERVED) || latency_job(c))) fewer = 1'b1;
    end
    return fewer ? NUM_CTX - 1 : NUM_CTX;
  endfunction

  // Queue expected at the next admission, or -1
  function automatic int expected_queue();
    bit shared_free;
    bit reserved_free;
    bit bulk_waiting;
    bit latency_held;
    bit latency_room;
    bit cand          [NUM_QUEUES];
    int best;
    int best_tier;
    shared_free   = 1'b0;
    reserved_free = reserve && state[RESERVED] == CTX_FREE;
    latency_held  = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] == CTX_FREE && !(reserve && c == RESERVED)) shared_free = 1'b1;
      if (latency_job(c)) latency_held = 1'b1;
    end
    bulk_waiting = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) if (head_ok(q) && !latency[q]) bulk_waiting = 1'b1;

    // Latency class first, in turn after the last latency admission. With the
    // reserve clear a latency head may take a shared context while a bulk
    // head waits only when no context holds a latency job.
    latency_room = reserved_free || (shared_free && !bulk_waiting)
                   || (shared_free && !reserve && !latency_held);
    for (int q = 0; q < NUM_QUEUES; q++) cand[q] = latency_room && head_ok(q) && latency[q];
    best = round_robin_first(cand, latency_last);
    if (best >= 0 || !shared_free) return best;

    // Bulk: first non-empty tier. Overdue and record-only heads go in turn
    // after the last bulk admission, the others by key.
    best_tier = 6;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head_ok(q) && !latency[q] && tier[q] < best_tier) best_tier = tier[q];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cand[q] = head_ok(q) && !latency[q] && tier[q] == best_tier;
    end
    if (best_tier >= 3) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cand[q] && (best < 0 || key[q] > key[best])) best = q;
      end
      return best;
    end
    return round_robin_first(cand, bulk_last);
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge. An admission seen now takes its
  // context and pops its head from the next cycle, as qld_sched and the
  // queues do. The flags follow the inputs of this cycle and change at its end.
  task automatic drive();
    update_queues();
    reserve_in  = reserve;
    sreq_ready  = !sreq_stall || below(4) != 0;
    abort_valid = abort_now >= 0;
    abort_queue = QUEUE_W'(abort_now < 0 ? 0 : abort_now);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_valid[q]        = heads[q] != 0;
      head_reason[q]       = heads[q] != 0 ? reason[q][0] : REASON_NONE;
      head_desc[q]         = '0;
      head_desc[q].queue   = QUEUE_W'(q);
      head_desc[q].job     = JOB_W'(q);
      head_desc[q].llr_tbl = TBL_W'(q);
      head_desc[q].code    = head_reason[q] == REASON_DESC;
      head_seq[q]          = '0;
      queue_cfg[q].enable  = enabled[q];
      queue_cfg[q].latency = latency[q];
      queue_cfg[q].weight  = 8'(weight[q]);
      owed_in[q]           = owed[q];
      at_limit[q]          = limit[q];
      backlog[q]           = backlogged[q];
      for (int y = 0; y < NUM_QUEUES; y++) begin
        queue_ahead[q][y] = key[q] > key[y];
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_info[c]         = '0;
      ctx_info[c].state   = state[c];
      ctx_info[c].queue   = QUEUE_W'(owner[c] < 0 ? 0 : owner[c]);
      // While the reserve is set the reserved context is shown as latency
      // class, so the reserve stays in effect as the design keeps it, though
      // the bench fills it with jobs of any queue
      ctx_info[c].latency = (reserve && c == RESERVED) || (owner[c] >= 0 && latency[owner[c]]);
      ctx_info[c].tag.ctx = CTX_W'(c);
      ctx_info[c].tag.gen = GEN_W'(generation[c]);
    end
  endtask

  // Heads taken and added keep the reasons of the others. A new descriptor
  // fails its check now and then.
  task automatic set_heads(int q, int count);
    for (int i = heads[q]; i < count; i++) begin
      reason[q][i] = below(8) == 0 ? REASON_DESC : REASON_NONE;
    end
    heads[q] = count;
  endtask

  task automatic pop_head(int q);
    for (int i = 0; i < QUEUE_DEPTH - 1; i++) reason[q][i] = reason[q][i+1];
    if (heads[q] > 0) heads[q]--;
  endtask

  task automatic step();
    int      popped;
    bit      bulk_admission;
    bit      passed_over;
    bit      record;
    bit      abort_hit;
    reason_e cause;
    tag_t    tag;

    // Admission of the last cycle takes effect. A record-only admission
    // leaves its context DONE with the generation it had.
    if (pend_queue >= 0) begin
      state[pend_ctx] = pend_record ? CTX_DONE : CTX_LOADING;
      owner[pend_ctx] = pend_queue;
      if (!pend_record) generation[pend_ctx]++;
      pop_head(pend_queue);
      pend_queue = -1;
    end

    // A context freed by the test, with the admission the reference expects
    // and now and then a queue abort a few cycles later. The tiers are taken
    // before the free, because a DONE latency job that leaves reaches the
    // registered bulk context count only after the pick.
    if (free_request >= 0) begin
      update_queues();
      state[free_request] = CTX_FREE;
      expect_queue = expected_queue();
      seen_queue   = -1;
      free_request = -1;
      if (abort_random && below(5) == 0) begin
        abort_offset = below(7);
        abort_target = (expect_queue >= 0 && below(4) != 0) ? expect_queue : below(NUM_QUEUES);
      end
      if (abort_offset >= 0) abort_at = cycle + abort_offset;
      abort_offset = -1;
    end
    if (abort_at == cycle) begin
      abort_now = abort_target;
      abort_at  = -1;
    end
    drive();
    #1ps;

    popped = -1;
    for (int q = 0; q < NUM_QUEUES; q++) if (head_pop[q]) popped = q;
    check($countones(head_pop) <= 1, "more than one head popped");
    check((popped >= 0) == admission.valid, "admission without a head pop, or the reverse");

    // The sense request of a load follows its admission by one cycle and
    // stays until it is taken
    check(sreq_valid == sreq_due, "sense request without a load, or a load without one");
    if (sreq_valid && sreq_due) begin
      check(sreq.job == sreq_desc.job && sreq.queue == sreq_desc.queue, $sformatf(
            "sense request for job %0d, expected %0d", sreq.job, sreq_desc.job));
      check(sreq.tag == sreq_tag, $sformatf(
            "sense request generation %0d, expected %0d", sreq.tag.gen, sreq_tag.gen));
    end
    if (sreq_valid && !sreq_ready) seen_sreq_held++;
    sreq_due = sreq_due && !sreq_ready;

    // A head with a reason at its pick, or an abort of its queue at the pick
    // or the admission, is admitted as a record only, and an abort wins
    record   = 1'b0;
    if (popped >= 0) begin
      abort_hit = abort_now == popped || abort_last == popped;
      record    = abort_hit || reason_last[popped] != REASON_NONE;
      cause     = abort_hit ? REASON_ABORT : reason_last[popped];
      tag.ctx   = CTX_W'(admit_ctx);
      tag.gen   = GEN_W'(generation[admit_ctx] + (record ? 0 : 1));
      if (abort_now == popped) seen_record[3]++;
      else if (abort_last == popped) seen_record[2]++;
      else if (reason_last[popped] == REASON_ABORT) seen_record[1]++;
      else if (reason_last[popped] == REASON_DESC) seen_record[0]++;
      if (abort_last == popped && abort_now != popped && reason_last[popped] == REASON_DESC) begin
        seen_bad_pick++;
      end

      check(state[admit_ctx] == CTX_FREE, $sformatf("admission into busy context %0d", admit_ctx));
      check(admit_valid == !record, $sformatf(
            "queue %0d: admit_valid_o %0d, record expected %0d", popped, admit_valid, record));
      check(admission.record == record, $sformatf(
            "queue %0d: record-only %0d, expected %0d", popped, admission.record, record));
      check(!record || admission.reason == cause, $sformatf(
            "queue %0d: reason %0d, expected %0d", popped, admission.reason, cause));
      check(admission.ctx == admit_ctx && admission.tag.ctx == admit_ctx, $sformatf(
            "queue %0d: context of the admission differs from admit_ctx_o", popped));
      check(admission.tag.gen == tag.gen, $sformatf(
            "queue %0d: generation %0d, expected %0d", popped, admission.tag.gen, tag.gen));
      check(admission.desc.job == JOB_W'(popped), $sformatf(
            "queue %0d: job %0d in the admission", popped, admission.desc.job));
      check(admission.latency == latency[popped], $sformatf(
            "queue %0d: class %0d in the admission", popped, admission.latency));
      seen_loads += !record;
      seen_queue  = popped;
      seen_ctx    = int'(admit_ctx);
      pend_queue  = popped;
      pend_ctx    = int'(admit_ctx);
      pend_record = record;
      sreq_due    = !record;
      sreq_desc   = admission.desc;
      sreq_tag    = tag;
    end else begin
      check(!admit_valid, "admit_valid_o without a head pop");
    end

    // Flags change at the end of the cycle. A bulk admission that loads a job
    // marks every other bulk queue that waits with no context and is owed
    // credit. A record-only admission marks none and leaves its own flag.
    bulk_admission = popped >= 0 && !latency[popped] && !record;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      passed_over = bulk_admission && popped != q && !latency[q] && heads[q] != 0 && enabled[q]
          && !holds[q];
      if (passed_over && !owed[q]) seen_unowed++;
      if (record && !latency[popped] && popped != q && !latency[q] && heads[q] != 0 && !holds[q]
          && owed[q] && !ref_displaced[q]) begin
        seen_record_passing++;
      end
      if (record && popped == q && ref_displaced[q] && backlogged[q] && (heads[q] > 1 || holds[q])) begin
        seen_record_displaced++;
      end
      ref_displaced[q] = (ref_displaced[q] && backlogged[q] && !(popped == q && !record))
          || (passed_over && owed[q]);
    end

    // Waits in admissions of other queues. A bulk queue counts every bulk
    // admission in a cycle where it has a head that can be admitted. A latency
    // head counts only latency admissions picked after it showed, which is
    // two cycles before the admission.
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (popped == q && !latency[q]) begin
        check(bulk_wait[q] <= BULK_BOUND, $sformatf(
              "queue %0d admitted after %0d bulk pass-overs", q, bulk_wait[q]));
        if (bulk_wait[q] > most_bulk_wait) most_bulk_wait = bulk_wait[q];
        admitted_wait = bulk_wait[q];
      end
      if (popped == q && latency[q]) begin
        check(latency_wait[q] <= LATENCY_BOUND, $sformatf(
              "latency queue %0d admitted after %0d latency admissions", q, latency_wait[q]));
        if (latency_wait[q] > most_latency_wait) most_latency_wait = latency_wait[q];
        admitted_wait = latency_wait[q];
      end
      head_age[q] = head_ok(q) ? head_age[q] + 1 : 0;
      if (!head_ok(q) || latency[q] || popped == q) bulk_wait[q] = 0;
      else if (popped >= 0 && !latency[popped]) bulk_wait[q]++;
      if (!head_ok(q) || !latency[q] || popped == q) latency_wait[q] = 0;
      else if (popped >= 0 && latency[popped] && head_age[q] > 2) latency_wait[q]++;
    end
    if (popped >= 0 && latency[popped]) latency_last = popped;
    if (popped >= 0 && !latency[popped]) bulk_last = popped;

    // An abort marks every descriptor still waiting in its queue, and the
    // heads show the mark from the next cycle
    if (abort_now >= 0) begin
      for (int i = 0; i < heads[abort_now]; i++) reason[abort_now][i] = REASON_ABORT;
    end
    for (int q = 0; q < NUM_QUEUES; q++) reason_last[q] = head_reason[q];
    abort_last = abort_now;
    abort_now  = -1;
    cycle++;
  endtask

  always @(negedge clk_i) begin
    if (rst_ni && !case_reset) step();
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_i);
  endtask

  // Free one context after the inputs have settled and check the admission.
  // A job in the context ends first, as contexts are freed only from DONE.
  task automatic free_and_check(int c, int want, string what);
    int expect_q;
    if (holding(c)) state[c] = CTX_DONE;
    wait_cycles(SETTLE);
    free_request = c;
    wait_cycles(1);
    expect_q = expect_queue;
    check(want < 0 || want == expect_q, $sformatf(
          "%s: reference expects queue %0d, the test %0d", what, expect_q, want));
    admitted_tier = expect_q < 0 || latency[expect_q] ? 0 : tier[expect_q];
    if (expect_q >= 0) seen_tier[admitted_tier]++;
    for (int i = 0; i < WAIT_LIMIT && seen_queue < 0; i++) wait_cycles(1);
    admitted_queue = seen_queue;
    check(seen_queue == expect_q, $sformatf(
          "%s: queue %0d admitted, expected %0d", what, seen_queue, expect_q));
    check(expect_q < 0 || seen_ctx == c, $sformatf(
          "%s: context %0d taken, expected %0d", what, seen_ctx, c));

    // Further admissions to contexts left free end before the next case
    for (int quiet = 0; quiet < 8; quiet++) begin
      seen_queue = -1;
      wait_cycles(1);
      if (seen_queue >= 0) quiet = 0;
    end
  endtask

  // A job ends: its context goes DONE and stays until freed
  task automatic job_end(int c);
    state[c] = CTX_DONE;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  task automatic clear_all();
    for (int c = 0; c < NUM_CTX; c++) begin
      state[c]      = CTX_DECODING;
      owner[c]      = -1;
      generation[c] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      heads[q]   = 0;
      weight[q]  = 1;
      latency[q] = 1'b0;
      enabled[q] = 1'b1;
      owed[q]    = 1'b0;
      limit[q]   = 1'b0;
      key[q]     = 0;
      for (int i = 0; i < QUEUE_DEPTH; i++) reason[q][i] = REASON_NONE;
    end
    pend_queue   = -1;
    free_request = -1;
    clear_pipeline();
  endtask

  // Nothing of an admission, an abort or a wait survives a reset of the design
  task automatic clear_pipeline();
    latency_last = NUM_QUEUES - 1;
    bulk_last    = NUM_QUEUES - 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bulk_wait[q]    = 0;
      latency_wait[q] = 0;
      head_age[q]     = 0;
    end
    sreq_due     = 1'b0;
    abort_at     = -1;
    abort_offset = -1;
    abort_now    = -1;
    abort_last   = -1;
    for (int q = 0; q < NUM_QUEUES; q++) reason_last[q] = REASON_NONE;
  endtask

  // Reset of the design and the flags of the reference
  task automatic restart();
    case_reset = 1'b1;
    wait_cycles(2);
    pend_queue   = -1;
    free_request = -1;
    clear_pipeline();
    for (int q = 0; q < NUM_QUEUES; q++) ref_displaced[q] = 1'b0;
    wait_cycles(1);
    case_reset = 1'b0;
    wait_cycles(2);
  endtask

  // Contexts held by queues, with every queue given its weight and key
  task automatic setup(int owners[], int weights[], int keys[], int head_count[]);
    case_reset = 1'b1;
    wait_cycles(2);
    clear_all();
    for (int q = 0; q < NUM_QUEUES; q++) ref_displaced[q] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      owner[c] = owners[c];
      state[c] = owners[c] < 0 ? CTX_FREE : CTX_DECODING;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weight[q] = weights[q];
      key[q]    = keys[q];
      heads[q]  = head_count[q];
    end
    wait_cycles(1);
    case_reset = 1'b0;
    wait_cycles(SETTLE);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases with the reserve set, B = 3 on four contexts and 1 on two
  // ---------------------------------------------------------------------------
  // Queues owed credit, set after the case has settled
  task automatic set_owed(bit flags[]);
    for (int q = 0; q < NUM_QUEUES; q++) owed[q] = flags[q];
  endtask

  task automatic directed();
    bit none_marked;
    reserve = 1'b1;

    // No entitlement with one bulk context. The admission of queue 3 marks
    // queues 0 and 1, which are owed credit, and not queue 2, which is not.
    if (NUM_CTX == 2) begin
      setup('{0, -1}, '{8, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
            '{1, 1, 1, 1, 0, 0, 0, 0});
      set_owed('{1, 1, 0, 0, 0, 0, 0, 0});
      job_end(0);
      free_and_check(0, 3, "no entitled queue with B = 1");
      check(ref_displaced[0] && ref_displaced[1] && !ref_displaced[2],
            "queues 0 and 1 alone not displaced in the reference");
      job_end(0);
      free_and_check(0, 1, "displaced queue 1 by key ahead of queue 2, not owed credit");
      job_end(0);
      free_and_check(0, 0, "displaced queue 0 ahead of the key tier");
      job_end(0);
      free_and_check(0, 2, "queue 2 by key once nobody is displaced");
      directed_latency_work();
      directed_records();
      directed_bounds();
      return;
    end

    // An entitled queue retakes the context its job freed. At 4:4:1:1 (Wb
    // 10) queues 0 and 1 are eligible (12 x w >= 40) and entitled, though
    // queues 2 and 3 have the larger keys. The admission of queue 0 displaces
    // queue 3, which waits owed credit. Queue 1 still goes ahead of it, and
    // it goes ahead of queue 2, which held a context at both admissions.
    setup('{0, 1, 2, -1}, '{4, 4, 1, 1, 1, 1, 1, 1}, '{10, 20, 40, 30, 0, 0, 0, 0},
          '{2, 2, 2, 2, 0, 0, 0, 0});
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    job_end(0);
    free_and_check(0, 0, "entitled queue 0 after its job");
    check(ref_displaced[3] && !ref_displaced[2], "queue 3 alone not displaced in the reference");
    job_end(1);
    free_and_check(1, 1, "entitled queue 1 after its job, ahead of displaced");
    job_end(2);
    free_and_check(2, 3, "displaced queue 3 ahead of queue 2 with the larger key");
    check(ref_displaced[2], "queue 2 not displaced in the reference");

    // At most B - 1 = 2 entitled: three queues of weight 4 (Wb 12) are all
    // eligible, and only queues 0 and 1 are entitled. Queue 2 then goes by
    // key behind queue 0, and entitled queue 1 goes ahead of queue 2, which
    // the admission of queue 0 displaced.
    setup('{0, 1, 2, -1}, '{4, 4, 4, 1, 1, 1, 1, 1}, '{30, 20, 10, 0, 0, 0, 0, 0},
          '{2, 2, 2, 0, 0, 0, 0, 0});
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    job_end(2);
    free_and_check(2, 0, "eligible but not entitled, key tier");
    job_end(1);
    free_and_check(1, 1, "entitled ahead of displaced");
    check(ref_displaced[2], "queue 2 not displaced in the reference");

    // A displaced queue goes ahead of the key tier, displaced queues go by
    // key, and a queue not owed credit is never displaced. Eight queues of
    // weight 1 (none eligible, 12 < 32), queues 0 to 2 owed. Queues 0 and 1
    // end jobs, and queue 7 takes the first free context by key. That
    // displaces queues 0 and 1, and not queues 3 to 6, which wait with larger
    // keys. Queue 1 then goes ahead of queue 0, which is first in turn after
    // queue 7.
    setup('{0, 1, 2, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
          '{1, 1, 1, 1, 1, 1, 1, 1});
    set_owed('{1, 1, 1, 0, 0, 0, 0, 0});
    job_end(0);
    job_end(1);
    free_and_check(1, 7, "key tier before any displacement");
    none_marked = 1'b1;
    for (int q = 3; q < 7; q++) if (ref_displaced[q]) none_marked = 1'b0;
    check(ref_displaced[0] && ref_displaced[1] && none_marked,
          "queues 0 and 1 alone not displaced in the reference");
    free_and_check(0, 1, "displaced queue 1 by key, queues 3 to 6 not owed credit");
    job_end(2);
    free_and_check(2, 0, "displaced queue 0 ahead of the key tier");
    job_end(1);
    free_and_check(1, 2, "queue 2, displaced at the admission of queue 0");
    job_end(0);
    free_and_check(0, 6, "key tier once nobody is displaced");

    // A displaced queue that leaves the backlog loses its flag
    setup('{5, 6, 7, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
          '{1, 0, 0, 1, 1, 0, 0, 0});
    set_owed('{1, 0, 0, 0, 0, 0, 0, 0});
    job_end(0);
    free_and_check(0, 4, "key tier, queue 0 passed over");
    check(ref_displaced[0], "queue 0 not displaced in the reference");
    heads[0] = 0;
    wait_cycles(3);
    heads[0] = 1;
    check(!ref_displaced[0], "queue 0 still displaced in the reference after it left");
    job_end(1);
    free_and_check(1, 3, "queue 0 by key again after it left the backlog");

    // A waiting queue at the credit limit counts as displaced. One that
    // holds a context does not. Only the queues at the limit are owed credit.
    setup('{0, 1, 2, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
          '{0, 0, 1, 1, 1, 1, 1, 1});
    set_owed('{0, 0, 1, 1, 0, 0, 0, 0});
    limit[3] = 1'b1;
    limit[2] = 1'b1;
    job_end(0);
    free_and_check(0, 3, "waiting queue at the credit limit");
    job_end(1);
    free_and_check(1, 7, "queue at the credit limit that holds a context");

    // Entitled goes ahead of displaced, and a latency head ahead of both. With
    // the reserve clear a latency head takes a shared context while no
    // context holds a latency job, and waits behind bulk heads while one does.
    setup('{0, 1, 2, 3}, '{8, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
          '{1, 1, 1, 1, 1, 1, 1, 1});
    limit[5] = 1'b1;
    job_end(0);
    free_and_check(0, 0, "entitled ahead of a queue at the credit limit");
    latency[6] = 1'b1;
    latency[4] = 1'b1;
    reserve = 1'b0;
    job_end(1);
    free_and_check(1, 4, "latency head takes a shared context, none holds a latency job");
    job_end(2);
    free_and_check(2, 5, "latency head waits while a latency job holds a context");
    reserve = 1'b1;
    free_and_check(3, 6, "latency head takes the reserved context");
    latency[6] = 1'b0;
    latency[4] = 1'b0;
    directed_records();
    directed_bounds();
  endtask

  // ---------------------------------------------------------------------------
  // Directed latency work beside bulk, reserve clear, two contexts
  // ---------------------------------------------------------------------------
  // Bulk queues 0 and 1 at 3:1 share context 0, and both are owed credit.
  // With B = 2 queue 0 is entitled (24 >= 16). While latency queue 5 holds
  // context 1 and has a head waiting, or leaves a DONE context there, B is 1
  // and nobody is entitled. Queue 0 then takes context 0 by key once, which
  // displaces queue 1, and queue 1 goes next from the displaced tier.
  task automatic directed_latency_work();
    int others;
    reserve = 1'b0;
    setup('{0, 5}, '{3, 1, 1, 1, 1, 1, 1, 1}, '{20, 10, 0, 0, 0, 0, 0, 0},
          '{2, 2, 0, 0, 0, 1, 0, 0});
    latency[5] = 1'b1;
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    wait_cycles(SETTLE);
    free_until(1, OVERDUE + 2 * NUM_QUEUES, 2, "3:1 beside a backlogged latency queue", others);
    check(admitted_tier == 4 && others == 1, $sformatf(
          "3:1 beside a backlogged latency queue: queue 1 from tier %0d after %0d others, %s",
          admitted_tier, others, "expected the displaced tier after one"));

    // Latency queue 5 has no head and its job is DONE in context 1
    setup('{0, 5}, '{3, 1, 1, 1, 1, 1, 1, 1}, '{20, 10, 0, 0, 0, 0, 0, 0},
          '{2, 2, 0, 0, 0, 0, 0, 0});
    latency[5] = 1'b1;
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    job_end(1);
    wait_cycles(SETTLE);
    free_until(1, OVERDUE + 2 * NUM_QUEUES, 2, "3:1 beside a DONE latency job", others);
    check(admitted_tier == 4 && others == 1, $sformatf(
          "3:1 beside a DONE latency job: queue 1 from tier %0d after %0d others, %s",
          admitted_tier, others, "expected the displaced tier after one"));

    // No latency work: queue 2 of weight 1 holds context 1, Wb is 5 and
    // queue 0 is entitled (24 >= 20). It retakes context 0 at every job end
    // ahead of queue 1, displaced and with the larger key.
    setup('{0, 2}, '{3, 1, 1, 1, 1, 1, 1, 1}, '{0, 10, 0, 0, 0, 0, 0, 0},
          '{2, 2, 0, 0, 0, 0, 0, 0});
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    for (int n = 0; n < 3; n++) begin
      job_end(0);
      free_and_check(0, 0, $sformatf("3:1 with no latency work, entitled queue 0, free %0d", n));
      check(admitted_tier == 3, $sformatf(
            "3:1 with no latency work: queue 0 from tier %0d, expected entitled", admitted_tier));
      refill(0, 2);
      refill(1, 2);
    end
    check(ref_displaced[1], "queue 1 not displaced in the reference");
    reserve = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed record-only admissions
  // ---------------------------------------------------------------------------
  // A record-only admission neither marks the queues it passes over nor
  // clears its own flag. At least four queues of weight 1 stay backlogged, so
  // none is eligible. Queue 7 has a bad head and goes first by key, and queues
  // 0 and 1, owed credit, wait with no context. Context 0 is the only shared
  // one at NUM_CTX = 2, so the test frees it each time.
  task automatic directed_records();
    int first;
    int second;
    int third;
    int loads;
    int records;
    bit loaded;
    first  = 1;
    second = 0;
    third  = 2;
    if (NUM_CTX == 2) begin
      first = 0;
      third = 0;
      setup('{0, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
            '{1, 1, 0, 0, 0, 0, 1, 1});
    end else begin
      setup('{0, 1, 2, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
            '{1, 1, 1, 0, 0, 0, 1, 1});
      job_end(1);
    end
    set_owed('{1, 1, 1, 0, 0, 0, 0, 0});
    reason[7][0] = REASON_DESC;
    job_end(0);
    free_and_check(first, 7, "record-only tier, queue 7");
    check(!ref_displaced[0] && !ref_displaced[1],
          "queues 0 or 1 displaced in the reference by a record-only admission");
    free_and_check(second, 6, "queue 6 by key, with nobody displaced by the record");
    check(ref_displaced[0] && ref_displaced[1], "queues 0 and 1 not displaced in the reference");

    // Queue 1 is displaced and its head is bad. It keeps the flag for the
    // good descriptor behind it, which goes ahead of displaced queue 0 by
    // key. On four contexts that admission displaces queue 2, whose job has
    // ended, and queue 2 then goes ahead of queue 0 by key.
    reason[1][0] = REASON_DESC;
    reason[1][1] = REASON_NONE;
    heads[1]     = 2;
    free_and_check(first, 1, "displaced queue 1 with a record-only head");
    check(ref_displaced[0] && ref_displaced[1],
          "queues 0 and 1 not displaced in the reference after the record");
    job_end(third);
    free_and_check(third, 1, "queue 1 still displaced after its record-only admission");
    check(ref_displaced[0] && (NUM_CTX == 2 || ref_displaced[2]),
          "queues 0 and 2 not displaced in the reference after the load of queue 1");
    if (NUM_CTX != 2) free_and_check(first, 2, "displaced queue 2 ahead of queue 0 by key");
    free_and_check(second, 0, "displaced queue 0 last");

    // A queue abort a few cycles after the free. An abort at or before the
    // pick or at the admission makes the admission of queue 7 record-only,
    // and then queue 0 is not displaced and queue 6 takes the next context.
    // A later abort leaves a load, which displaces queue 0. Queue 5 keeps
    // four bulk queues backlogged, so queue 0 is never entitled.
    loads   = 0;
    records = 0;
    for (int offset = 0; offset < 7; offset++) begin
      abort_after_free(offset, 1'b0, loaded);
      if (loaded) loads++;
      else records++;
    end
    check(loads > 0 && records > 0, $sformatf(
          "aborts after the free gave %0d loads and %0d records", loads, records));
    check(seen_record[1] > 0 && seen_record[2] > 0 && seen_record[3] > 0,
          "no abort before the pick, at the pick or at the admission");

    // The same with a bad head on queue 7. Its admission is record-only at
    // every offset, and the reason is ABORT whenever the abort comes by the
    // admission, the pick included, and DESC after it.
    for (int offset = 0; offset < 7; offset++) begin
      abort_after_free(offset, 1'b1, loaded);
      check(!loaded, $sformatf(
            "queue 0 displaced in the reference by the bad head of queue 7, offset %0d", offset));
    end
    check(seen_bad_pick > 0, "no bad head aborted at its pick");
  endtask

  // Queue 7 takes the free context 0 and is aborted offset cycles after the
  // free, then the next free context goes to displaced queue 0 or to queue 6
  task automatic abort_after_free(int offset, bit bad_head, output bit loaded);
    if (NUM_CTX == 2) begin
      setup('{0, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
            '{1, 0, 0, 0, 0, 1, 1, 1});
    end else begin
      setup('{0, 1, 2, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
            '{1, 0, 0, 0, 0, 1, 1, 1});
    end
    set_owed('{1, 0, 0, 0, 0, 0, 0, 0});
    if (bad_head) reason[7][0] = REASON_DESC;
    job_end(0);
    abort_target = 7;
    abort_offset = offset;
    free_and_check(0, 7, $sformatf("queue 7 aborted %0d cycles after the free", offset));
    loaded = ref_displaced[0];
    if (NUM_CTX == 2) begin
      free_and_check(0, ref_displaced[0] ? 0 : 6, "after the aborted admission of queue 7");
    end else begin
      job_end(1);
      free_and_check(1, ref_displaced[0] ? 0 : 6, "after the aborted admission of queue 7");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed waits and bounds
  // ---------------------------------------------------------------------------
  // Good descriptors topped up to count
  task automatic refill(int q, int count);
    for (int i = heads[q]; i < count; i++) reason[q][i] = REASON_NONE;
    if (heads[q] < count) heads[q] = count;
  endtask

  // Frees the shared contexts in turn, keeping the other waiting bulk queues
  // topped up, until queue target is admitted. Returns the admissions of
  // other queues.
  task automatic free_until(int target, int frees, int count, string what, output int others);
    int c;
    others = 0;
    c = 0;
    for (int n = 0; n < frees; n++) begin
      job_end(c);
      free_and_check(c, -1, $sformatf("%s, free %0d", what, n));
      if (admitted_queue == target) return;
      if (admitted_queue >= 0) others++;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q != target && !latency[q] && heads[q] != 0) refill(q, count);
      end
      c = (c + 1) % (NUM_CTX - 1);
    end
    check(1'b0, $sformatf("%s: queue %0d not admitted in %0d frees", what, target, frees));
  endtask

  // Admitted from the overdue tier within the bound, the only overdue queue
  task automatic check_overdue_admission(int q, int others, string what);
    check(admitted_queue == q && admitted_tier == 1, $sformatf(
          "%s: not admitted from the overdue tier", what));
    check(others == OVERDUE && admitted_wait <= BULK_BOUND, $sformatf(
          "%s: admitted after %0d other admissions and %0d pass-overs, expected %0d",
          what,
          others,
          admitted_wait,
          OVERDUE
          ));
  endtask

  task automatic directed_bounds();
    int others;
    int most;
    int c;
    bit admitted_once[NUM_QUEUES];
    reserve = 1'b1;

    // Queue 0 of weight 1 has the smallest key beside four queues of weight
    // 8, and every waiting queue is owed credit, so each bulk admission
    // displaces the others. The displaced tier goes by key, so queue 0 loses
    // every pick there and is admitted as soon as it is overdue.
    if (NUM_CTX == 2) begin
      setup('{1, 5, -1, -1}, '{1, 8, 8, 8, 8, 1, 1, 1}, '{0, 50, 60, 70, 80, 0, 0, 0},
            '{2, 2, 2, 2, 2, 0, 0, 0});
    end else begin
      setup('{1, 2, 3, 5}, '{1, 8, 8, 8, 8, 1, 1, 1}, '{0, 50, 60, 70, 80, 0, 0, 0},
            '{2, 2, 2, 2, 2, 0, 0, 0});
    end
    latency[5] = 1'b1;
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    free_until(0, OVERDUE + 2 * NUM_QUEUES, 2, "light queue among displaced heavy queues", others);
    check_overdue_admission(0, others, "light displaced queue");

    // The same with every waiting queue at the credit limit
    if (NUM_CTX == 2) begin
      setup('{1, -1, -1, -1}, '{1, 4, 4, 4, 1, 1, 1, 1}, '{0, 50, 60, 70, 0, 0, 0, 0},
            '{2, 2, 2, 2, 0, 0, 0, 0});
    end else begin
      setup('{1, 2, 3, -1}, '{1, 4, 4, 4, 1, 1, 1, 1}, '{0, 50, 60, 70, 0, 0, 0, 0},
            '{2, 2, 2, 2, 0, 0, 0, 0});
    end
    for (int q = 0; q < NUM_QUEUES; q++) limit[q] = 1'b1;
    refill(0, 2);
    free_until(0, OVERDUE + 2 * NUM_QUEUES, 2, "every waiting queue at the credit limit", others);
    check_overdue_admission(0, others, "queue 0 at the credit limit");

    // A disabled, aborted light queue: its marked heads complete as records
    // ahead of the weight-4 heads, and so does a bad head of a disabled queue
    if (NUM_CTX == 2) begin
      setup('{1, -1, -1, -1}, '{1, 4, 4, 4, 1, 1, 1, 1}, '{0, 50, 60, 70, 0, 0, 0, 0},
            '{3, 2, 2, 2, 0, 0, 0, 0});
    end else begin
      setup('{1, 2, 3, -1}, '{1, 4, 4, 4, 1, 1, 1, 1}, '{0, 50, 60, 70, 0, 0, 0, 0},
            '{3, 2, 2, 2, 0, 0, 0, 0});
    end
    set_owed('{1, 1, 1, 1, 1, 1, 1, 1});
    enabled[0] = 1'b0;
    wait_cycles(5);
    abort_target = 0;
    abort_at     = cycle;
    wait_cycles(SETTLE);
    for (int n = 0; n < 3; n++) begin
      job_end(0);
      free_and_check(0, 0, $sformatf("record %0d of the disabled, aborted queue 0", n));
      check(state[0] == CTX_DONE, "queue 0 admitted with a load");
    end
    enabled[4] = 1'b0;
    weight[4] = 1;
    heads[4] = 1;
    reason[4][0] = REASON_DESC;
    free_and_check(0, 4, "bad head of the disabled queue 4");

    // Two latency queues with the reserve set and a bulk head waiting. Queue
    // 3 of weight 8 has the larger key and keeps two heads waiting, and queue
    // 2 of weight 1 still gets the reserved context in its turn.
    if (NUM_CTX == 2) begin
      setup('{0, 3, -1, -1}, '{1, 1, 1, 8, 1, 1, 1, 1}, '{0, 0, 10, 90, 0, 0, 0, 0},
            '{2, 0, 0, 2, 0, 0, 0, 0});
    end else begin
      setup('{0, 1, 2, 3}, '{1, 1, 1, 8, 1, 1, 1, 1}, '{0, 0, 10, 90, 0, 0, 0, 0},
            '{2, 0, 0, 2, 0, 0, 0, 0});
    end
    latency[2] = 1'b1;
    latency[3] = 1'b1;
    free_and_check(RESERVED, 3, "latency queue 3 alone");
    refill(3, 2);
    heads[2] = 1;
    free_and_check(RESERVED, 2, "latency queue 2 in turn after queue 3, with the smaller key");
    free_and_check(RESERVED, 3, "latency queue 3 again");

    // Every queue latency class with two heads: a queue admitted waits for
    // at most the other NUM_QUEUES - 1, and exactly that when all wait
    if (NUM_CTX == 2) begin
      setup('{0, 1, -1, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 10, 20, 30, 40, 50, 60, 70},
            '{2, 2, 2, 2, 2, 2, 2, 2});
    end else begin
      setup('{0, 1, 2, 3}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 10, 20, 30, 40, 50, 60, 70},
            '{2, 2, 2, 2, 2, 2, 2, 2});
    end
    for (int q = 0; q < NUM_QUEUES; q++) latency[q] = 1'b1;
    most = 0;
    for (int n = 0; n < 2 * NUM_QUEUES; n++) begin
      free_and_check(RESERVED, n % NUM_QUEUES, $sformatf("latency queues in turn, free %0d", n));
      if (admitted_wait > most) most = admitted_wait;
      for (int q = 0; q < NUM_QUEUES; q++) refill(q, 2);
    end
    check(most == LATENCY_BOUND, $sformatf(
          "longest latency wait %0d admissions, expected %0d", most, LATENCY_BOUND));

    // Reserve clear: a latency head takes a context once no context holds a
    // latency job, a DONE latency context still counts, and the records of an
    // aborted latency queue go the same way, one at a time
    reserve = 1'b0;
    if (NUM_CTX == 2) begin
      setup('{0, 1, -1, -1}, '{1, 1, 1, 8, 1, 1, 1, 1}, '{10, 20, 30, 0, 0, 0, 0, 0},
            '{2, 2, 2, 1, 0, 0, 0, 0});
    end else begin
      setup('{0, 1, 2, 0}, '{1, 1, 1, 8, 1, 1, 1, 1}, '{10, 20, 30, 0, 0, 0, 0, 0},
            '{2, 2, 2, 1, 0, 0, 0, 0});
    end
    latency[3] = 1'b1;
    wait_cycles(SETTLE);
    job_end(1);
    free_and_check(1, 3, "latency head, reserve clear, no latency job held");
    refill(3, 1);
    job_end(0);
    free_and_check(0, -1, "latency head behind bulk while a latency job loads");
    check(admitted_queue >= 0 && admitted_queue != 3, "latency head admitted beside a latency job");
    job_end(1);
    job_end(0);
    free_and_check(0, -1, "latency head behind bulk while a latency job is DONE");
    check(admitted_queue >= 0 && admitted_queue != 3,
          "latency head admitted beside a DONE latency job");
    free_and_check(1, 3, "latency head once the latency context is free");
    refill(3, 2);
    abort_target = 3;
    abort_at     = cycle;
    wait_cycles(SETTLE);
    job_end(1);
    free_and_check(1, 3, "first record of the aborted latency queue");
    job_end(0);
    free_and_check(0, -1, "bulk while the latency record waits for its output");
    check(admitted_queue >= 0 && admitted_queue != 3, "second latency record beside the first");
    free_and_check(1, 3, "second record of the aborted latency queue");
    reserve = 1'b1;

    // Overdue: queue 7 wins every key and is topped up, so the other queues
    // reach OVERDUE together and go in turn after it, the last one after
    // exactly OVERDUE + NUM_QUEUES - 2 pass-overs
    if (NUM_CTX == 2) begin
      setup('{0, -1, -1, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 10, 20, 30, 40, 50, 60, 90},
            '{2, 2, 2, 2, 2, 2, 2, 2});
    end else begin
      setup('{0, 1, 2, -1}, '{1, 1, 1, 1, 1, 1, 1, 1}, '{0, 10, 20, 30, 40, 50, 60, 90},
            '{2, 2, 2, 2, 2, 2, 2, 2});
    end
    for (int q = 0; q < NUM_QUEUES; q++) admitted_once[q] = 1'b0;
    most = 0;
    c = 0;
    for (int n = 0; n < OVERDUE + 2 * NUM_QUEUES; n++) begin
      job_end(c);
      free_and_check(c, n < OVERDUE ? NUM_QUEUES - 1 : -1, $sformatf("overdue case, free %0d", n));
      if (admitted_queue >= 0) admitted_once[admitted_queue] = 1'b1;
      if (admitted_queue >= 0 && admitted_wait > most) most = admitted_wait;
      for (int q = 0; q < NUM_QUEUES; q++) refill(q, 2);
      c = (c + 1) % (NUM_CTX - 1);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      check(admitted_once[q], $sformatf("queue %0d never admitted in the overdue case", q));
    end
    check(most == BULK_BOUND, $sformatf(
          "longest bulk wait %0d pass-overs, expected %0d", most, BULK_BOUND));
  endtask

  // ---------------------------------------------------------------------------
  // Random trials
  // ---------------------------------------------------------------------------
  // Each trial changes a few things, lets them settle, then frees a busy
  // context and checks the admission against the reference
  task automatic random_trials();
    int c;
    int q;
    clear_all();
    for (int y = 0; y < NUM_QUEUES; y++) begin
      weight[y]  = 1 + below(below(2) == 0 ? 8 : 255);
      latency[y] = y == NUM_QUEUES - 1 || below(8) == 0;
      key[y]     = below(1000) * NUM_QUEUES + y;
      owed[y]    = below(2);
      set_heads(y, below(3));
    end
    for (int k = 0; k < NUM_CTX; k++) begin
      owner[k] = below(NUM_QUEUES);
      state[k] = CTX_DECODING;
    end
    reserve = below(2);
    abort_random = 1'b1;
    sreq_stall = 1'b1;
    wait_cycles(SETTLE);

    for (int t = 0; t < TRIALS; t++) begin
      // Flags build up over a run, so it starts again now and then
      if (t % 50 == 49) restart();

      // Contexts left free had no head to take, so they can be filled again
      // before anything changes
      for (int k = 0; k < NUM_CTX; k++) begin
        if (state[k] == CTX_FREE) begin
          state[k] = CTX_DECODING;
          owner[k] = below(NUM_QUEUES);
        end
      end
      for (int y = 0; y < NUM_QUEUES; y++) begin
        if (heads[y] == 0 && below(4) == 0) set_heads(y, 1 + below(3));
      end
      for (int n = below(4); n >= 0; n--) begin
        q = below(NUM_QUEUES);
        case (below(
            9
        ))
          0: set_heads(q, below(4));
          1: limit[q] = below(3) == 0;
          2: key[q] = below(1000) * NUM_QUEUES + q;
          3: weight[q] = 1 + below(below(2) == 0 ? 8 : 255);
          4: if (below(8) == 0) reserve = !reserve;
          5: owed[q] = below(2);
          6: if (below(8) == 0) latency[q] = !latency[q];
          7: begin
            if (below(4) == 0) begin
              abort_target = q;
              abort_at     = cycle;
              wait_cycles(2);
            end
          end
          default: begin
            c = below(NUM_CTX);
            if (holding(c)) job_end(c);
          end
        endcase
      end
      free_and_check(below(NUM_CTX), -1, $sformatf("trial %0d", t));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    done_o = 1'b0;
    case_reset = 1'b0;
    passed = 0;
    failed = 0;
    reserve = 1'b1;
    for (int k = 0; k < 6; k++) seen_tier[k] = 0;
    most_bulk_wait    = 0;
    most_latency_wait = 0;
    for (int k = 0; k < 4; k++) seen_record[k] = 0;
    seen_bad_pick         = 0;
    seen_unowed           = 0;
    seen_loads            = 0;
    seen_record_passing   = 0;
    seen_record_displaced = 0;
    seen_sreq_held        = 0;
    cycle                 = 0;
    abort_random          = 1'b0;
    sreq_stall            = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) ref_displaced[q] = 1'b0;
    code_cfg = '0;
    code_cfg[0].enable = 1'b1;
    clear_all();
    drive();
    wait (rst_ni);
    if (DIRECTED) directed();
    random_trials();
    check(
        seen_tier[1] > 0 && seen_tier[2] > 0 && seen_tier[3] > 0 && seen_tier[4] > 0
          && seen_tier[5] > 0,
        $sformatf(
        "tiers admitted %0d %0d %0d %0d %0d",
        seen_tier[1],
        seen_tier[2],
        seen_tier[3],
        seen_tier[4],
        seen_tier[5]
        ));
    check(seen_unowed > 0, "no waiting queue passed over without credit owed");
    check(seen_record[0] > 0 && seen_record[1] > 0 && seen_record[2] > 0 && seen_record[3] > 0,
          "a cause of record-only admissions was never reached");
    check(seen_record_passing > 0 && seen_record_displaced > 0,
          "no record-only admission past an owed queue or of a displaced queue");
    check(seen_sreq_held > 0, "no sense request held by backpressure");
    $display("admit[%0d ctx %0d queues]: admissions: %0d latency, %0d overdue, %0d record-only, %s",
             NUM_CTX, NUM_QUEUES, seen_tier[0], seen_tier[1], seen_tier[2],
             $sformatf("%0d entitled, %0d displaced, %0d by key", seen_tier[3], seen_tier[4],
                       seen_tier[5]));
    $display("admit[%0d ctx %0d queues]: longest waits: %0d bulk pass-overs (bound %0d), %s",
             NUM_CTX, NUM_QUEUES, most_bulk_wait, BULK_BOUND,
             $sformatf("%0d latency admissions (bound %0d)", most_latency_wait, LATENCY_BOUND));
    $display("admit[%0d ctx %0d queues]: waiting queues passed over without credit owed: %0d",
             NUM_CTX, NUM_QUEUES, seen_unowed);
    $display("admit[%0d ctx %0d queues]: %0d loads, record-only admissions: %0d bad heads, %s",
             NUM_CTX, NUM_QUEUES, seen_loads, seen_record[0],
             $sformatf(
                 "%0d marked, %0d aborted at the pick (%0d of them bad), %0d at the admission",
                 seen_record[1], seen_record[2], seen_bad_pick, seen_record[3]));
    $display("admit[%0d ctx %0d queues]: record-only admissions past an owed queue: %0d, %s",
             NUM_CTX, NUM_QUEUES, seen_record_passing, $sformatf("of a displaced queue: %0d",
                                                                 seen_record_displaced));
    $display("admit[%0d ctx %0d queues]: cycles of a sense request held by backpressure: %0d",
             NUM_CTX, NUM_QUEUES, seen_sreq_held);
    $display("admit[%0d ctx %0d queues]: %0d passed, %0d failed", NUM_CTX, NUM_QUEUES, passed,
             failed);
    passed_o = passed;
    failed_o = failed;
    done_o   = 1'b1;
  end

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
