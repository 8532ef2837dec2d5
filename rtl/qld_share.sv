// =============================================================================
// qld_share.sv : deficits, pick order, token bucket and counters
// =============================================================================

`include "qld_assert.svh"

module qld_share
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration (weights, code slot sizes, quantum and bucket)
    input queue_cfg_t [NUM_QUEUES-1:0] queue_cfg_i,
    // Only the slot counts, quantum and bucket settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input code_cfg_t  [CODE_SLOTS-1:0] code_cfg_i,
    input sched_cfg_t                  sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Contexts, queue heads and the issued slot (state, queue, class, code and tag)
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_info_t  [   NUM_CTX-1:0] ctx_info_i,
    input logic       [NUM_QUEUES-1:0] head_valid_i,
    input slot_meta_t                  slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [   NUM_CTX-1:0] occupied_i,

    // Latency priority kept for the whole job, and held pass starts
    input logic [NUM_CTX-1:0] keep_i,
    input logic               held_pass_i,

    // Pick order: [i][j] set when i goes ahead of j
    input  logic [     CTX_W-1:0]                 pass_last_i,
    input  logic [   QUEUE_W-1:0]                 adm_last_i,
    output logic [   NUM_CTX-1:0][   NUM_CTX-1:0] ctx_ahead_o,
    output logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead_o,
    output logic [   NUM_CTX-1:0]                 ctx_urgent_o,
    output logic [   NUM_CTX-1:0][   NUM_CTX-1:0] ctx_owed_o,
    output logic [   TOKEN_W+1:0]                 tokens_o,

    // Backlog, owed queues and queues at the credit limit, for admission
    output logic [NUM_QUEUES-1:0] backlog_o,
    output logic [NUM_QUEUES-1:0] owed_o,
    output logic [NUM_QUEUES-1:0] at_limit_o,

    // Counter control and snapshot
    input  logic                                  perf_snapshot_i,
    input  logic                                  perf_clear_i,
    output perf_t                                 perf_o,
    output logic  [NUM_QUEUES-1:0][   PERF_W-1:0] charged_o,
    output logic  [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned QIDX_W = clog2_min1(NUM_QUEUES);
  localparam int unsigned LEVEL_W = BUCKET_LEVEL_W + TOKEN_FRAC;
  localparam int unsigned BUCKET_W = LEVEL_W + 1;
  localparam int unsigned DEBT_W = ITER_W + NSLOT_W + 1;

  localparam logic [QIDX_W-1:0] LAST_QUEUE = QIDX_W'(NUM_QUEUES - 1);
  localparam logic signed [KEY_W-1:0] KEY_MAX = {1'b0, {(KEY_W - 1) {1'b1}}};
  localparam logic signed [KEY_W-1:0] KEY_MIN = {1'b1, {(KEY_W - 1) {1'b0}}};
  localparam logic signed [BUCKET_W-1:0] ONE_TOKEN = BUCKET_W'(1 << TOKEN_FRAC);

  // Admission keys are deficits per unit of weight. RECIP_FRAC fraction bits
  // of 1 / weight, HELD_SHIFT such that a held context counts 1,024 slots.
  localparam int unsigned RECIP_FRAC = 16;
  localparam int unsigned RECIP_W = RECIP_FRAC + 1;
  localparam int unsigned HELD_SLOTS_LOG2 = 10;
  localparam int unsigned HELD_SHIFT = RECIP_FRAC - HELD_SLOTS_LOG2;
  localparam int unsigned SCALED_W = 20;
  localparam int unsigned PRODUCT_W = SCALED_W + RECIP_W;
  localparam int unsigned HELD_W = clog2_min1(MAX_CTX + 1);
  localparam int unsigned HELD_TERM_W = RECIP_W + HELD_W;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = {1'b1, {(SCALED_W - 1) {1'b0}}};

  typedef logic [255:0][RECIP_W-1:0] recip_table_t;
  typedef logic [127:0][RECIP_W-1:0] recip_half_t;

  // Constant table of round(2^16 / w), 0 for the invalid weight 0
  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    table_out[0] = '0;
    for (int w = 1; w < 256; w++) begin
      table_out[w] = RECIP_W'(((1 << RECIP_FRAC) + w / 2) / w);
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Synthesis turns a constant table into a ROM, and the flow refuses one of
  // 4,352 bits, so the lookup is made in two halves of 2,176 bits
  localparam recip_half_t RECIP_LOW = RECIP[127:0];
  localparam recip_half_t RECIP_HIGH = RECIP[255:128];

  if (NUM_QUEUES < 2 || NUM_QUEUES > MAX_QUEUES || NUM_CTX > MAX_CTX) begin : g_param_check
    $error("qld_share: NUM_QUEUES must be 2 to 16 and NUM_CTX at most 8");
  end

  // Ordering of two requesters: larger key first, then the one that comes
  // sooner after the last winner in round-robin order
  function automatic logic ahead(input logic [KEY_W:0] prio_a, input logic [KEY_W:0] prio_b,
                                 input logic [QUEUE_W-1:0] rank_a,
                                 input logic [QUEUE_W-1:0] rank_b);
    logic signed [KEY_W-1:0] key_a;
    logic signed [KEY_W-1:0] key_b;
    key_a = prio_a[KEY_W-1:0];
    key_b = prio_b[KEY_W-1:0];
    if (prio_a[KEY_W] != prio_b[KEY_W]) begin
      return prio_a[KEY_W];
    end
    if (key_a != key_b) begin
      return key_a > key_b;
    end
    return rank_a < rank_b;
  endfunction

  // ---------------------------------------------------------------------------
  // Charges and backlog
  // ---------------------------------------------------------------------------
  // Every issued slot is charged to the queue of its context. A queue is
  // backlogged while its head waits in an enabled queue or one of its jobs
  // is admitted and not yet decided.
  logic [   QUEUE_W-1:0] issue_queue;
  logic                  issue_latency;
  logic                  issue_keep;
  logic [    DEBT_W-1:0] issue_passes;
  logic [    DEBT_W-1:0] issue_debt;
  logic [NUM_QUEUES-1:0] backlog;

  always_comb begin
    issue_queue   = '0;
    issue_latency = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (slot_i.tag.ctx == CTX_W'(c)) begin
        issue_queue   = ctx_info_i[c].queue;
        issue_latency = ctx_info_i[c].latency;
      end
    end
  end

  // A job that keeps its priority may run the bucket into debt by its
  // capped passes, (iter_cap + 1) x slots
  always_comb begin
    issue_keep   = 1'b0;
    issue_passes = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (slot_i.tag.ctx == CTX_W'(c)) begin
        issue_keep   = keep_i[c];
        issue_passes = DEBT_W'(ctx_info_i[c].iter_cap) + 1'b1;
      end
    end
  end

  assign issue_debt = DEBT_W'(issue_passes * DEBT_W'(code_cfg_i[slot_i.code].slots));

  // Contexts held undecided per queue
  logic [NUM_QUEUES-1:0][HELD_W-1:0] held;
  logic [NUM_QUEUES-1:0]             holder;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[q] = '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_info_i[c].queue == QUEUE_W'(q) && (ctx_info_i[c].state == CTX_LOADING
            || ctx_info_i[c].state == CTX_READY || ctx_info_i[c].state == CTX_DECODING)) begin
          held[q] = held[q] + 1'b1;
        end
      end
      holder[q] = (held[q] != '0);
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      backlog[q] = head_valid_i[q] && queue_cfg_i[q].enable;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_info_i[c].queue == QUEUE_W'(q) && (ctx_info_i[c].state == CTX_LOADING
            || ctx_info_i[c].state == CTX_READY || ctx_info_i[c].state == CTX_DECODING)) begin
          backlog[q] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  logic                  ev_issue_q;
  logic [   QUEUE_W-1:0] ev_queue_q;
  logic                  ev_latency_q;
  logic                  ev_keep_q;
  logic [    DEBT_W-1:0] ev_debt_q;
  logic                  ev_held_q;
  logic                  ev_occ1_q;
  logic                  ev_occ2_q;
  logic [NUM_QUEUES-1:0] backlog_q;
  logic                  occ_any;
  logic                  occ_many;

  assign occ_any  = |occupied_i;
  assign occ_many = |(occupied_i & (occupied_i - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_issue_q   <= 1'b0;
      ev_queue_q   <= '0;
      ev_latency_q <= 1'b0;
      ev_keep_q    <= 1'b0;
      ev_debt_q    <= '0;
      ev_held_q    <= 1'b0;
      ev_occ1_q    <= 1'b0;
      ev_occ2_q    <= 1'b0;
      backlog_q    <= '0;
    end else begin
      ev_issue_q   <= slot_i.valid;
      ev_queue_q   <= issue_queue;
      ev_latency_q <= slot_i.valid && issue_latency;
      ev_keep_q    <= issue_keep;
      ev_debt_q    <= issue_debt;
      ev_held_q    <= held_pass_i;
      ev_occ1_q    <= occ_any && !occ_many;
      ev_occ2_q    <= occ_many;
      backlog_q    <= backlog;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit per round
  // ---------------------------------------------------------------------------
  // weight x QUANTUM is recomputed for one queue per cycle through one shared
  // multiplier, so a configuration write takes effect within NUM_QUEUES + 2
  // cycles. The reset values match the reset weight and quantum.
  logic [    QIDX_W-1:0]               credit_next_q;
  logic [    QIDX_W-1:0]               mul_queue_q;
  logic [  WEIGHT_W-1:0]               mul_weight_q;
  logic [ QUANTUM_W-1:0]               mul_quantum_q;
  logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit_q;
  logic [  WEIGHT_W-1:0]               next_weight;

  always_comb begin
    next_weight = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (credit_next_q == QIDX_W'(q)) begin
        next_weight = queue_cfg_i[q].weight;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_next_q <= '0;
      mul_queue_q   <= '0;
      mul_weight_q  <= WEIGHT_W'(1);
      mul_quantum_q <= QUANTUM_RESET;
      credit_q      <= {NUM_QUEUES{CREDIT_W'(QUANTUM_RESET)}};
    end else begin
      credit_next_q <= (credit_next_q == LAST_QUEUE) ? '0 : credit_next_q + 1'b1;
      mul_queue_q   <= credit_next_q;
      mul_weight_q  <= next_weight;
      mul_quantum_q <= sched_cfg_i.quantum;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (mul_queue_q == QIDX_W'(q)) begin
          credit_q[q] <= CREDIT_W'(mul_weight_q) * CREDIT_W'(mul_quantum_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounds, deficits and credit totals
  // ---------------------------------------------------------------------------
  // deficit_q, round_q and forfeit keep the names that the harness trace reads
  logic [NUM_QUEUES-1:0]                charge;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_q;
  logic                                 round_q;
  logic [NUM_QUEUES-1:0]                forfeit;
  logic [NUM_QUEUES-1:0]                at_limit;
  logic [    PERF_W-1:0]                granted;
  logic [    PERF_W-1:0]                forfeited;
  logic [    PERF_W-1:0]                forgiven;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      charge[q] = ev_issue_q && (ev_queue_q == QUEUE_W'(q));
    end
  end

  qld_share_credit #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_cfg_i   (queue_cfg_i),
      .sched_cfg_i   (sched_cfg_i),
      .credit_i      (credit_q),
      .backlog_i     (backlog_q),
      .backlog_next_i(backlog),
      .issue_i       (ev_issue_q),
      .charge_i      (charge),
      .deficit_o     (deficit_q),
      .at_limit_o    (at_limit),
      .round_o       (round_q),
      .forfeit_o     (forfeit),
      .granted_o     (granted),
      .forfeited_o   (forfeited),
      .forgiven_o    (forgiven)
  );

  assign backlog_o  = backlog_q;
  assign at_limit_o = at_limit;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_owed
    assign owed_o[q] = !deficit_q[q][DEFICIT_W-1] && (deficit_q[q] != '0);
  end

  // Keys for the picks, saturated to KEY_W
  logic [NUM_QUEUES-1:0][KEY_W-1:0] key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (deficit_q[q][DEFICIT_W-1:KEY_W-1] == '0 || deficit_q[q][DEFICIT_W-1:KEY_W-1] == '1)
        begin
          key_q[q] <= deficit_q[q][KEY_W-1:0];
        end else begin
          key_q[q] <= deficit_q[q][DEFICIT_W-1] ? KEY_MIN : KEY_MAX;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission keys
  // ---------------------------------------------------------------------------
  // The key of a queue is its deficit less 1,024 slots for the job it would
  // start and for each context it holds undecided, per unit of weight. A queue
  // that holds no context goes ahead of every queue that holds one. The
  // quotient is refreshed for one queue a cycle behind the credit counter,
  // while the held term uses the live count, so a new admission shows in the
  // next key.
  logic signed [  SCALED_W-1:0]                  scaled_deficit;
  logic signed [  SCALED_W-1:0]                  div_deficit_q;
  logic        [   RECIP_W-1:0]                  div_recip_q;
  logic signed [   PRODUCT_W:0]                  div_product;
  logic        [NUM_QUEUES-1:0][    RECIP_W-1:0] recip_q;
  logic signed [NUM_QUEUES-1:0][   SCALED_W-1:0] per_weight_q;
  logic signed [NUM_QUEUES-1:0][      KEY_W-1:0] adm_key_q;
  logic        [NUM_QUEUES-1:0]                  idle_q;
  logic signed [NUM_QUEUES-1:0][     SCALED_W:0] adm_key;
  logic        [NUM_QUEUES-1:0][HELD_TERM_W-1:0] held_term;
  logic        [ DEFICIT_W-1:0]                  next_deficit;
  logic        [   RECIP_W-1:0]                  next_recip;

  always_comb begin
    next_deficit = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (credit_next_q == QIDX_W'(q)) begin
        next_deficit = deficit_q[q];
      end
    end
  end

  always_comb begin
    if (next_deficit[DEFICIT_W-1:SCALED_W-1] == '0
        || next_deficit[DEFICIT_W-1:SCALED_W-1] == '1) begin
      scaled_deficit = next_deficit[SCALED_W-1:0];
    end else begin
      scaled_deficit = next_deficit[DEFICIT_W-1] ? SCALED_MIN : SCALED_MAX;
    end
  end

  assign next_recip  = next_weight[7] ? RECIP_HIGH[next_weight[6:0]] : RECIP_LOW[next_weight[6:0]];
  assign div_product = div_deficit_q * $signed({1'b0, div_recip_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_deficit_q <= '0;
      div_recip_q   <= RECIP[1];
      recip_q       <= {NUM_QUEUES{RECIP[1]}};
      per_weight_q  <= '0;
    end else begin
      div_deficit_q <= scaled_deficit;
      div_recip_q   <= next_recip;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (mul_queue_q == QIDX_W'(q)) begin
          recip_q[q]      <= div_recip_q;
          per_weight_q[q] <= SCALED_W'(div_product >>> RECIP_FRAC);
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_term[q] = HELD_TERM_W'((HELD_TERM_W'(held[q] + 1'b1) * HELD_TERM_W'(recip_q[q]))
                                  >> HELD_SHIFT);
      adm_key[q] = {per_weight_q[q][SCALED_W-1], per_weight_q[q]} - (SCALED_W + 1)'(held_term[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_key_q <= '0;
      idle_q    <= '0;
    end else begin
      idle_q <= ~holder;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (adm_key[q][SCALED_W:KEY_W-1] == '0 || adm_key[q][SCALED_W:KEY_W-1] == '1) begin
          adm_key_q[q] <= adm_key[q][KEY_W-1:0];
        end else begin
          adm_key_q[q] <= adm_key[q][SCALED_W] ? KEY_MIN : KEY_MAX;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pick order
  // ---------------------------------------------------------------------------
  // Every pair of requesters is compared one cycle ahead and the outcome is
  // registered, so a pick is only an AND over the candidates. Keys and
  // tokens are a few cycles old by then, which only delays a change of order.
  // A context's priority is its latency class while the bucket holds a pass
  // of its code, then the key of its queue.
  logic [   NUM_CTX-1:0][       KEY_W:0] ctx_prio_q;
  logic [   NUM_CTX-1:0][   NUM_CTX-1:0] ctx_ahead_q;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead_q;
  logic [NUM_QUEUES-1:0][       KEY_W:0] queue_prio;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_prio
    assign queue_prio[q] = {idle_q[q], adm_key_q[q]};
  end

  // The bucket holds a pass of the context's code
  logic [NUM_CTX-1:0] bucket_ok;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bucket_ok
    assign bucket_ok[c] = $signed(
        tokens_o
    ) >= $signed(
        BUCKET_LEVEL_W'(code_cfg_i[ctx_info_i[c].code].slots)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_prio_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_prio_q[c][KEY_W] <= ctx_info_i[c].latency && (keep_i[c] || bucket_ok[c]);
        ctx_prio_q[c][KEY_W-1:0] <= '0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (ctx_info_i[c].queue == QUEUE_W'(q)) begin
            ctx_prio_q[c][KEY_W-1:0] <= key_q[q];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_ahead_q   <= '0;
      queue_ahead_q <= '0;
    end else begin
      for (int i = 0; i < NUM_CTX; i++) begin
        for (int j = 0; j < NUM_CTX; j++) begin
          ctx_ahead_q[i][j] <= ahead(
              ctx_prio_q[i],
              ctx_prio_q[j],
              QUEUE_W'(CTX_W'(i) - pass_last_i - 1'b1),
              QUEUE_W'(CTX_W'(j) - pass_last_i - 1'b1)
          );
        end
      end
      for (int i = 0; i < NUM_QUEUES; i++) begin
        for (int j = 0; j < NUM_QUEUES; j++) begin
          queue_ahead_q[i][j] <= ahead(
              queue_prio[i],
              queue_prio[j],
              QUEUE_W'(i) - adm_last_i - 1'b1,
              QUEUE_W'(j) - adm_last_i - 1'b1
          );
        end
      end
    end
  end

  assign ctx_ahead_o   = ctx_ahead_q;
  assign queue_ahead_o = queue_ahead_q;

  // Owed more than one pass of slots beyond another context's queue, for
  // held passes
  logic [NUM_CTX-1:0][NUM_CTX-1:0] ctx_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_owed_q <= '0;
    end else begin
      for (int i = 0; i < NUM_CTX; i++) begin
        for (int j = 0; j < NUM_CTX; j++) begin
          ctx_owed_q[i][j] <= ($signed({ctx_prio_q[i][KEY_W-1], ctx_prio_q[i][KEY_W-1:0]}) -
                               $signed({ctx_prio_q[j][KEY_W-1], ctx_prio_q[j][KEY_W-1:0]})) >
              $signed((KEY_W + 1)'(code_cfg_i[ctx_info_i[i].code].slots));
        end
      end
    end
  end

  assign ctx_owed_o = ctx_owed_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_urgent
    assign ctx_urgent_o[c] = ctx_prio_q[c][KEY_W];
  end

  // ---------------------------------------------------------------------------
  // Token bucket
  // ---------------------------------------------------------------------------
  // The level is signed and kept in 1/256 slot. Refill and cap come first,
  // then the debit of a latency-class slot, with both outcomes formed in
  // parallel. A debit stops at zero, or at the debt of a job that keeps its
  // priority, and a level already below that stops only refilling. Every
  // BUCKET_DEPTH write fills the bucket, so latency work has its burst from
  // the start, and the fill takes the place of a debit in the same cycle.
  // Rate and depth are registered here, so a write to BUCKET_RATE refills
  // at the new rate from the second cycle after it lands, and the refill
  // path starts at flops rather than at the register file.
  logic signed [ LEVEL_W-1:0] level_q;
  logic signed [ LEVEL_W-1:0] level_d;
  logic signed [ LEVEL_W-1:0] fill;
  logic        [ TOKEN_W-1:0] depth_q;
  logic        [ TOKEN_W-1:0] rate_q;
  logic signed [BUCKET_W-1:0] cap;
  logic signed [BUCKET_W-1:0] refill;
  logic signed [BUCKET_W-1:0] capped;
  logic signed [BUCKET_W-1:0] debited;
  logic signed [BUCKET_W-1:0] floor;

  assign cap     = BUCKET_W'({depth_q, TOKEN_FRAC'(0)});
  assign fill    = LEVEL_W'({sched_cfg_i.bucket_depth, TOKEN_FRAC'(0)});
  assign refill  = BUCKET_W'(level_q) + BUCKET_W'(rate_q);
  assign capped  = (refill > cap) ? cap : refill;
  assign debited = capped - ONE_TOKEN;
  assign floor   = ev_keep_q ? -BUCKET_W'({ev_debt_q, TOKEN_FRAC'(0)}) : '0;

  always_comb begin
    if (sched_cfg_i.bucket_fill) begin
      level_d = fill;
    end else if (ev_latency_q && debited < floor) begin
      level_d = LEVEL_W'((capped < floor) ? capped : floor);
    end else if (ev_latency_q) begin
      level_d = LEVEL_W'(debited);
    end else begin
      level_d = LEVEL_W'(capped);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
      rate_q  <= '0;
      level_q <= '0;
    end else begin
      depth_q <= sched_cfg_i.bucket_depth;
      rate_q  <= sched_cfg_i.bucket_rate;
      level_q <= level_d;
    end
  end

  assign tokens_o = level_q[LEVEL_W-1:TOKEN_FRAC];

  // ---------------------------------------------------------------------------
  // Performance counters and snapshot
  // ---------------------------------------------------------------------------
  // Clear leaves the credit totals, the charged counts and the deficits alone,
  // so the conservation identity holds in every snapshot.
  perf_t                                 count_q;
  perf_t                                 count_now;
  perf_t                                 snap_q;
  logic  [NUM_QUEUES-1:0][   PERF_W-1:0] charged_q;
  logic  [NUM_QUEUES-1:0][   PERF_W-1:0] charged_snap_q;
  logic  [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_snap_q;

  always_comb begin
    count_now          = count_q;
    count_now.granted  = granted;
    count_now.forfeit  = forfeited;
    count_now.forgiven = forgiven;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      charged_q <= '0;
    end else begin
      if (perf_clear_i) begin
        count_q <= '0;
      end else begin
        count_q.cycles     <= count_q.cycles + 1'b1;
        count_q.issue      <= count_q.issue + PERF_W'(ev_issue_q);
        count_q.occ1       <= count_q.occ1 + PERF_W'(ev_occ1_q);
        count_q.occ1_issue <= count_q.occ1_issue + PERF_W'(ev_occ1_q && ev_issue_q);
        count_q.occ2       <= count_q.occ2 + PERF_W'(ev_occ2_q);
        count_q.occ2_issue <= count_q.occ2_issue + PERF_W'(ev_occ2_q && ev_issue_q);
        count_q.held       <= count_q.held + PERF_W'(ev_held_q);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        charged_q[q] <= charged_q[q] + PERF_W'(charge[q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q         <= '0;
      charged_snap_q <= '0;
      deficit_snap_q <= '0;
    end else if (perf_snapshot_i) begin
      snap_q         <= count_now;
      charged_snap_q <= charged_q;
      deficit_snap_q <= deficit_q;
    end
  end

  assign perf_o    = snap_q;
  assign charged_o = charged_snap_q;
  assign deficit_o = deficit_snap_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Charged total summed in the cycle of each slot
  logic [PERF_W-1:0] exact_charged_q;
  logic [PERF_W-1:0] deficit_sum;
  logic [PERF_W-1:0] charged_sum;

  always_comb begin
    deficit_sum = '0;
    charged_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      deficit_sum = deficit_sum + deficit_q[q];
      charged_sum = charged_sum + charged_q[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_charged_q <= '0;
    end else begin
      exact_charged_q <= exact_charged_q + PERF_W'(ev_issue_q);
    end
  end

  // Totals wrap at 2^32 together, so the identity holds modulo 2^32
  `QLD_ASSERT(a_credit_conserved, granted == charged_sum + forfeited - forgiven + deficit_sum)
  `QLD_ASSERT(a_charged_total, charged_sum == exact_charged_q)
  `QLD_ASSERT(a_depth_with_fill, sched_cfg_i.bucket_depth == depth_q || sched_cfg_i.bucket_fill)
  `QLD_ASSERT(a_bucket_cap, BUCKET_W'(level_q) <= cap)
  `QLD_ASSERT(a_bucket_filled, sched_cfg_i.bucket_fill |=> BUCKET_W'(level_q) == cap)
  `QLD_ASSERT_KNOWN(a_order_known, {ctx_ahead_o, queue_ahead_o})
  `QLD_ASSERT_KNOWN(a_tokens_known, tokens_o)
  `QLD_COVER(c_round, round_q)
  `QLD_COVER(c_forfeit, |forfeit)
  `QLD_COVER(c_bucket_empty_debit, ev_latency_q && !ev_keep_q && level_q < LEVEL_W'(ONE_TOKEN))
  `QLD_COVER(c_bucket_debt, ev_latency_q && ev_keep_q && level_q < 0)
  `QLD_COVER(c_bucket_debt_floor, ev_latency_q && ev_keep_q && debited < floor)
  `QLD_COVER(c_bucket_full, BUCKET_W'(level_q) == cap && cap != '0)
  `QLD_COVER(c_bucket_refill, sched_cfg_i.bucket_fill && BUCKET_W'(level_q) < BUCKET_W'(fill))
  `QLD_COVER(
      c_bucket_refill_same,
      sched_cfg_i.bucket_fill && sched_cfg_i.bucket_depth == depth_q && BUCKET_W'(level_q) < cap)
`endif

endmodule
