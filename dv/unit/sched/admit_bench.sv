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
  sense_req_t                                  sreq;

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
      .abort_valid_i   (1'b0),
      .abort_queue_i   ('0),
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
      .sreq_ready_i    (1'b1),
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
  int seen_tier[4];
  int seen_unowed;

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
  ctx_state_e state        [   NUM_CTX];
  int         owner        [   NUM_CTX];
  int         heads        [NUM_QUEUES];
  int         weight       [NUM_QUEUES];
  bit         latency      [NUM_QUEUES];
  bit         owed         [NUM_QUEUES];
  bit         limit        [NUM_QUEUES];
  int         key          [NUM_QUEUES];
  bit         ref_displaced[NUM_QUEUES];
  int         seen_queue;
  int         seen_ctx;
  int         pend_queue;
  int         pend_ctx;
  int         free_request;
  int         expect_queue;

  bit         holds        [NUM_QUEUES];
  bit         backlogged   [NUM_QUEUES];
  int         tier         [NUM_QUEUES];

  function automatic bit holding(int c);
    return state[c] == CTX_LOADING || state[c] == CTX_READY || state[c] == CTX_DECODING;
  endfunction

  // Contexts held and backlog of every queue, then the tiers
  task automatic update_queues();
    int sum;
    int ahead;
    bit eligible [NUM_QUEUES];
    bit entitled;
    for (int q = 0; q < NUM_QUEUES; q++) holds[q] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) if (holding(c) && owner[c] >= 0) holds[owner[c]] = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) backlogged[q] = heads[q] != 0 || holds[q];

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
      if (entitled && !holds[q]) tier[q] = 1;
      else if (ref_displaced[q] || (limit[q] && !holds[q])) tier[q] = 2;
      else tier[q] = 3;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference of the tiers
  // ---------------------------------------------------------------------------
  function automatic int bulk_contexts();
    return reserve ? NUM_CTX - 1 : NUM_CTX;
  endfunction

  // Queue expected at the next admission, or -1
  function automatic int expected_queue();
    bit shared_free;
    bit reserved_free;
    bit bulk_waiting;
    int best;
    int best_tier;
    shared_free   = 1'b0;
    reserved_free = reserve && state[RESERVED] == CTX_FREE;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] == CTX_FREE && !(reserve && c == RESERVED)) shared_free = 1'b1;
    end
    bulk_waiting = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) if (heads[q] != 0 && !latency[q]) bulk_waiting = 1'b1;

    // Latency class first, by key
    best = -1;
    if (reserved_free || (!bulk_waiting && shared_free)) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (heads[q] != 0 && latency[q] && (best < 0 || key[q] > key[best])) best = q;
      end
    end
    if (best >= 0 || !shared_free) return best;

    // Bulk: first non-empty tier, then by key
    best_tier = 4;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (heads[q] == 0 || latency[q]) continue;
      if (tier[q] < best_tier || (tier[q] == best_tier && key[q] > key[best])) begin
        best      = q;
        best_tier = tier[q];
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge. An admission seen now takes its
  // context and pops its head from the next cycle, as qld_sched and the
  // queues do. The flags follow the inputs of this cycle and change at its end.
  task automatic drive();
    update_queues();
    reserve_in = reserve;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_valid[q]        = heads[q] != 0;
      head_desc[q]         = '0;
      head_desc[q].queue   = QUEUE_W'(q);
      head_desc[q].job     = JOB_W'(q);
      head_desc[q].llr_tbl = TBL_W'(q);
      head_seq[q]          = '0;
      head_reason[q]       = REASON_NONE;
      queue_cfg[q].enable  = 1'b1;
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
      // The reserved context is shown as latency class, so the reserve stays in
      // effect as the design keeps it
      ctx_info[c].latency = c == RESERVED || (owner[c] >= 0 && latency[owner[c]]);
      ctx_info[c].tag.ctx = CTX_W'(c);
    end
  endtask

  task automatic step();
    int popped;
    bit bulk_admission;
    bit passed_over;

    // Admission of the last cycle takes effect
    if (pend_queue >= 0) begin
      state[pend_ctx] = CTX_LOADING;
      owner[pend_ctx] = pend_queue;
      if (heads[pend_queue] > 0) heads[pend_queue]--;
      pend_queue = -1;
    end

    // A context freed by the test, with the admission the reference expects
    if (free_request >= 0) begin
      state[free_request] = CTX_FREE;
      update_queues();
      expect_queue = expected_queue();
      seen_queue   = -1;
      free_request = -1;
    end
    drive();
    #1ps;

    popped = -1;
    for (int q = 0; q < NUM_QUEUES; q++) if (head_pop[q]) popped = q;
    check($countones(head_pop) <= 1, "more than one head popped");
    check((popped >= 0) == admit_valid, "admission without a head pop, or the reverse");
    if (popped >= 0) begin
      check(state[admit_ctx] == CTX_FREE, $sformatf("admission into busy context %0d", admit_ctx));
      seen_queue = popped;
      seen_ctx   = int'(admit_ctx);
      pend_queue = popped;
      pend_ctx   = int'(admit_ctx);
    end

    // Flags change at the end of the cycle. A bulk admission marks every
    // other bulk queue that waits with no context and is owed credit.
    bulk_admission = popped >= 0 && !latency[popped];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      passed_over = bulk_admission && popped != q && !latency[q] && heads[q] != 0 && !holds[q];
      if (passed_over && !owed[q]) seen_unowed++;
      ref_displaced[q] = (ref_displaced[q] && backlogged[q] && popped != q)
          || (passed_over && owed[q]);
    end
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
    if (expect_q >= 0) seen_tier[latency[expect_q]?0 : tier[expect_q]]++;
    for (int i = 0; i < WAIT_LIMIT && seen_queue < 0; i++) wait_cycles(1);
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
      state[c] = CTX_DECODING;
      owner[c] = -1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      heads[q]   = 0;
      weight[q]  = 1;
      latency[q] = 1'b0;
      owed[q]    = 1'b0;
      limit[q]   = 1'b0;
      key[q]     = 0;
    end
    pend_queue   = -1;
    free_request = -1;
  endtask

  // Reset of the design and the flags of the reference
  task automatic restart();
    case_reset = 1'b1;
    wait_cycles(2);
    pend_queue   = -1;
    free_request = -1;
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
      free_and_check(0, 1, "displaced queue 1 ahead of queue 2, not owed credit");
      job_end(0);
      free_and_check(0, 0, "displaced queue 0 ahead of the key tier");
      job_end(0);
      free_and_check(0, 2, "queue 2 by key once nobody is displaced");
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

    // A displaced queue goes ahead of the key tier, and a queue not owed
    // credit is never displaced. Eight queues of weight 1 (none eligible,
    // 12 < 32), queues 0 to 2 owed. Queues 0 and 1 end jobs, and queue 7
    // takes the first free context by key. That displaces queues 0 and 1,
    // and not queues 3 to 6, which wait with larger keys.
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
    free_and_check(0, 1, "displaced queue 1 ahead of queues 3 to 6, not owed credit");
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

    // Entitled goes ahead of displaced, and a latency head ahead of both
    setup('{0, 1, 2, 3}, '{8, 1, 1, 1, 1, 1, 1, 1}, '{0, 1, 2, 3, 4, 5, 6, 7},
          '{1, 1, 1, 1, 1, 1, 1, 1});
    limit[5] = 1'b1;
    job_end(0);
    free_and_check(0, 0, "entitled ahead of a queue at the credit limit");
    latency[6] = 1'b1;
    reserve = 1'b0;
    job_end(1);
    free_and_check(1, 5, "latency head waits while bulk heads wait");
    reserve = 1'b1;
    free_and_check(3, 6, "latency head takes the reserved context");
    latency[6] = 1'b0;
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
      heads[y]   = below(3);
      owed[y]    = below(2);
    end
    for (int k = 0; k < NUM_CTX; k++) begin
      owner[k] = below(NUM_QUEUES);
      state[k] = CTX_DECODING;
    end
    reserve = below(2);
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
        if (heads[y] == 0 && below(4) == 0) heads[y] = 1 + below(3);
      end
      for (int n = below(4); n >= 0; n--) begin
        q = below(NUM_QUEUES);
        case (below(
            8
        ))
          0: heads[q] = below(4);
          1: limit[q] = below(3) == 0;
          2: key[q] = below(1000) * NUM_QUEUES + q;
          3: weight[q] = 1 + below(below(2) == 0 ? 8 : 255);
          4: if (below(8) == 0) reserve = !reserve;
          5: owed[q] = below(2);
          6: if (below(8) == 0) latency[q] = !latency[q];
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
    for (int k = 0; k < 4; k++) seen_tier[k] = 0;
    seen_unowed = 0;
    for (int q = 0; q < NUM_QUEUES; q++) ref_displaced[q] = 1'b0;
    code_cfg = '0;
    for (int k = 0; k < CODE_SLOTS; k++) code_cfg[k].enable = 1'b1;
    clear_all();
    drive();
    wait (rst_ni);
    if (DIRECTED) directed();
    random_trials();
    check(seen_tier[1] > 0 && seen_tier[2] > 0 && seen_tier[3] > 0, $sformatf(
          "tiers admitted %0d %0d %0d", seen_tier[1], seen_tier[2], seen_tier[3]));
    check(seen_unowed > 0, "no waiting queue passed over without credit owed");
    $display(
        "admit[%0d ctx %0d queues]: admissions: %0d latency, %0d entitled, %0d displaced, %0d %s",
        NUM_CTX, NUM_QUEUES, seen_tier[0], seen_tier[1], seen_tier[2], seen_tier[3], "by key");
    $display("admit[%0d ctx %0d queues]: waiting queues passed over without credit owed: %0d",
             NUM_CTX, NUM_QUEUES, seen_unowed);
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
