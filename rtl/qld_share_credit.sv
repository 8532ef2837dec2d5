// =============================================================================
// qld_share_credit.sv : rounds, deficits, limits, grace and credit totals
// =============================================================================

`include "qld_assert.svh"

module qld_share_credit
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Weights, quantum, limits and grace
    /* verilator lint_off UNUSEDSIGNAL */
    input queue_cfg_t [NUM_QUEUES-1:0] queue_cfg_i,
    input sched_cfg_t                  sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // weight x QUANTUM of every queue
    input logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit_i,

    // Backlog as registered, and the value it takes next cycle
    input logic [NUM_QUEUES-1:0] backlog_i,
    input logic [NUM_QUEUES-1:0] backlog_next_i,

    // Issued slot and the queue it is charged to
    input logic                  issue_i,
    input logic [NUM_QUEUES-1:0] charge_i,

    output logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o,
    output logic [NUM_QUEUES-1:0]                at_limit_o,
    output logic                                 round_o,
    output logic [NUM_QUEUES-1:0]                forfeit_o,
    output logic [    PERF_W-1:0]                granted_o,
    output logic [    PERF_W-1:0]                forfeited_o,
    output logic [    PERF_W-1:0]                forgiven_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned WSUM_W = WEIGHT_W + 4;
  localparam int unsigned SPAN_W = QUANTUM_W + WSUM_W;
  localparam int unsigned ISSUED_W = SPAN_W + 1;
  localparam logic [DEFICIT_W-1:0] DEFICIT_RANGE = DEFICIT_W'((1 << SHARE_LIMIT_W) - 1);
  localparam int unsigned STEP_LOG2 = 6;
  localparam int unsigned STEPS_W = GRACE_W - STEP_LOG2 + 1;

  localparam logic [STEP_LOG2-1:0] STEP_ROUND = {STEP_LOG2{1'b1}};

  if (NUM_QUEUES > MAX_QUEUES) begin : g_param_check
    $error("qld_share_credit: NUM_QUEUES must be at most 16");
  end

  // ---------------------------------------------------------------------------
  // Backlogged weight
  // ---------------------------------------------------------------------------
  // W and QUANTUM x W are registered one after the other, so a round follows
  // a change of the backlog two cycles late. W is summed as a balanced tree of
  // 16 terms, because a chain of adders does not fit in the cycle.
  localparam int unsigned TREE_TERMS = 16;

  logic [TREE_TERMS-1:0][WSUM_W-1:0] weight_term;
  logic [           7:0][WSUM_W-1:0] weight_pair;
  logic [           3:0][WSUM_W-1:0] weight_quad;
  logic [           1:0][WSUM_W-1:0] weight_half;
  logic [    WSUM_W-1:0]             weight_sum;
  logic [    WSUM_W-1:0]             weight_sum_q;
  logic [NUM_QUEUES-1:0]             graced;
  logic [    SPAN_W-1:0]             span_q;
  logic                              span_live_q;

  always_comb begin
    weight_term = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (backlog_i[q] || graced[q]) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_sum_q <= '0;
      span_q       <= '0;
      span_live_q  <= 1'b0;
    end else begin
      weight_sum_q <= weight_sum;
      span_q       <= SPAN_W'(sched_cfg_i.quantum) * SPAN_W'(weight_sum_q);
      span_live_q  <= (weight_sum_q != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------
  // A round is decided one cycle ahead. Its credits land and its span leaves
  // issued_q in the next cycle, so two rounds are at least two cycles apart.
  // The count stops at its top, which only a zero QUANTUM can reach.
  logic                                issued_step;
  logic [  ISSUED_W-1:0]               issued_q;
  logic [    SPAN_W-1:0]               spent_q;
  logic                                round_next;
  logic                                round_q;
  logic [NUM_QUEUES-1:0][CREDIT_W-1:0] gain_q;

  assign issued_step = issue_i && !(&issued_q);
  assign round_next  = span_live_q && !round_q && (issued_q >= ISSUED_W'(span_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      spent_q  <= '0;
      round_q  <= 1'b0;
      gain_q   <= '0;
    end else begin
      issued_q <= issued_q + ISSUED_W'(issued_step) - ISSUED_W'(spent_q);
      spent_q  <= round_next ? span_q : '0;
      round_q  <= round_next;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        gain_q[q] <= (round_next && (backlog_next_i[q] || graced[q])) ? credit_i[q] : '0;
      end
    end
  end

  assign round_o = round_q;

  // ---------------------------------------------------------------------------
  // Grace
  // ---------------------------------------------------------------------------
  // Idle time is counted in steps of a free-running 64-cycle prescaler. A
  // queue's grace is due once it has been idle for more than
  // ceil(SHARE_GRACE / 64) steps, or at once when SHARE_GRACE is 0, and the
  // queue is settled in the next cycle. Until then it counts in W and gains
  // in every round as if backlogged. A settled queue gains nothing until it
  // is backlogged again. The due flag is registered so that a queue credited
  // in a round is never settled in the cycle its credit lands.
  logic [ STEP_LOG2-1:0]              prescale_q;
  logic [   STEPS_W-1:0]              grace_steps_q;
  logic                               grace_zero_q;
  logic [NUM_QUEUES-1:0][STEPS_W-1:0] idle_steps_q;
  logic [NUM_QUEUES-1:0]              due;
  logic [NUM_QUEUES-1:0]              due_q;
  logic [NUM_QUEUES-1:0]              settled_q;
  logic [NUM_QUEUES-1:0]              expire;
  logic                               step;

  assign step = (prescale_q == STEP_ROUND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q    <= '0;
      grace_steps_q <= STEPS_W'(({1'b0, GRACE_RESET} + (GRACE_W + 1)'(STEP_ROUND)) >> STEP_LOG2);
      grace_zero_q  <= (GRACE_RESET == '0);
      idle_steps_q  <= '0;
      due_q         <= '0;
      settled_q     <= '1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      grace_steps_q <= STEPS_W'(({1'b0, sched_cfg_i.grace} + (GRACE_W + 1)'(STEP_ROUND)) >> STEP_LOG2);
      grace_zero_q <= (sched_cfg_i.grace == '0);
      due_q <= due;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (backlog_i[q]) begin
          idle_steps_q[q] <= '0;
        end else if (step && !(&idle_steps_q[q])) begin
          idle_steps_q[q] <= idle_steps_q[q] + 1'b1;
        end
        if (backlog_i[q]) begin
          settled_q[q] <= 1'b0;
        end else if (expire[q]) begin
          settled_q[q] <= 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_expire
    assign due[q]    = !backlog_i[q] && (grace_zero_q || (idle_steps_q[q] > grace_steps_q));
    assign expire[q] = due_q[q] && !backlog_i[q];
    assign graced[q] = !backlog_i[q] && !settled_q[q] && !due[q] && !due_q[q];
  end

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------
  // Every outcome is formed in parallel and one is selected. A charge that
  // would pass -DEBT_LIMIT is forgiven, and anything above +CREDIT_LIMIT after
  // the gain and charge is forfeited. An idle queue past its grace is settled
  // to 0 with the charge of that cycle included, because the slots of a chased
  // pass still issue after its load has failed and its job has ended.
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_q;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_d;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forfeit_amount;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forgiven_amount;
  logic [NUM_QUEUES-1:0]                forgive;
  logic [NUM_QUEUES-1:0]                over;
  logic [NUM_QUEUES-1:0]                positive;
  logic [NUM_QUEUES-1:0]                settle_positive;
  logic [NUM_QUEUES-1:0]                settle_negative;
  logic [ DEFICIT_W-1:0]                credit_limit;
  logic [ DEFICIT_W-1:0]                debt_limit;

  assign credit_limit = DEFICIT_W'(sched_cfg_i.credit_limit);
  assign debt_limit   = DEFICIT_W'(sched_cfg_i.debt_limit);

  // A deficit stays within plus or minus 2^16 - 1 and a gain below 2^24, so
  // none of these sums wraps, and each test is the sign of one sum. A deficit
  // above the credit limit has charged - CREDIT_LIMIT - 1 (beyond) at 0 or
  // more. A forgiven charge leaves a sum below 0, so it is never over too.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_deficit
    logic [DEFICIT_W-1:0] gain;
    logic [DEFICIT_W-1:0] charge;
    logic [DEFICIT_W-1:0] gained;
    logic [DEFICIT_W-1:0] charged;
    logic [DEFICIT_W-1:0] repaid;
    logic [DEFICIT_W-1:0] above_debt;
    logic [DEFICIT_W-1:0] excess;
    logic [DEFICIT_W-1:0] beyond;

    assign gain               = DEFICIT_W'(gain_q[q]);
    assign charge             = DEFICIT_W'(charge_i[q]);
    assign gained             = deficit_q[q] + gain;
    assign charged            = deficit_q[q] + gain - charge;
    assign repaid             = charge - deficit_q[q] - gain;
    assign above_debt         = deficit_q[q] + gain - charge + debt_limit;
    assign excess             = deficit_q[q] + gain - charge - credit_limit;
    assign beyond             = deficit_q[q] + gain - charge + ~credit_limit;

    assign positive[q]        = $signed(deficit_q[q]) > 0;
    assign settle_positive[q] = $signed(charged) > 0;
    assign settle_negative[q] = $signed(charged) < 0;
    assign forgive[q]         = charge_i[q] && above_debt[DEFICIT_W-1];
    assign over[q]            = !beyond[DEFICIT_W-1];

    always_comb begin
      deficit_d[q]       = charged;
      forfeit_amount[q]  = '0;
      forgiven_amount[q] = '0;
      if (expire[q]) begin
        deficit_d[q] = '0;
        if (settle_positive[q]) begin
          forfeit_amount[q] = charged;
        end
        if (settle_negative[q]) begin
          forgiven_amount[q] = repaid;
        end
      end else if (forgive[q]) begin
        deficit_d[q]       = gained;
        forgiven_amount[q] = DEFICIT_W'(1);
      end else if (over[q]) begin
        deficit_d[q]      = credit_limit;
        forfeit_amount[q] = excess;
      end
    end
  end

  // The limit flag is a cycle behind the deficit
  logic [NUM_QUEUES-1:0] at_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q  <= '0;
      at_limit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        at_limit_q[q] <= $signed(deficit_q[q]) >= $signed(credit_limit);
      end
    end
  end

  assign deficit_o  = deficit_q;
  assign at_limit_o = at_limit_q;
  assign forfeit_o  = expire & positive;

  // ---------------------------------------------------------------------------
  // Credit totals
  // ---------------------------------------------------------------------------
  // The granted, forfeited and forgiven totals take up to NUM_QUEUES terms a
  // cycle. They are kept in carry-save form, a sum word and a carry word, so
  // each cycle is only a tree of 3:2 compressors with no carry chain. The
  // forfeited and forgiven amounts come late in the cycle, so they are
  // registered before the tree, and those two totals are read from the tree
  // output. Every total then covers the same cycles as the deficits.
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forfeit_amount_q;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forgiven_amount_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forfeit_amount_q  <= '0;
      forgiven_amount_q <= '0;
    end else begin
      forfeit_amount_q  <= forfeit_amount;
      forgiven_amount_q <= forgiven_amount;
    end
  end

  localparam int unsigned TOTALS = 3;
  localparam int unsigned T_GRANTED = 0;
  localparam int unsigned T_FORFEITED = 1;
  localparam int unsigned T_FORGIVEN = 2;

  typedef logic [TOTALS-1:0][PERF_W-1:0] word_set_t;

  function automatic int unsigned csa_terms(int unsigned level);
    int unsigned count;
    count = NUM_QUEUES + 2;
    for (int l = 0; l < 8; l++) begin
      if (l < int'(level)) begin
        count = (count / 3) * 2 + (count % 3);
      end
    end
    return count;
  endfunction

  function automatic int unsigned csa_levels();
    int unsigned levels;
    levels = 0;
    for (int l = 0; l < 8; l++) begin
      if (csa_terms(l) > 2) begin
        levels = l + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned CSA_LEVELS = csa_levels();

  word_set_t total_sum_q;
  word_set_t total_carry_q;
  word_set_t total_sum_d;
  word_set_t total_carry_d;

  for (genvar l = 0; l <= CSA_LEVELS; l++) begin : g_csa
    localparam int unsigned TERMS = csa_terms(l);
    word_set_t [TERMS-1:0] terms;

    if (l == 0) begin : g_input
      assign terms[0] = total_sum_q;
      assign terms[1] = total_carry_q;
      for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_term
        assign terms[q+2][T_GRANTED]   = PERF_W'(gain_q[q]);
        assign terms[q+2][T_FORFEITED] = forfeit_amount_q[q];
        assign terms[q+2][T_FORGIVEN]  = forgiven_amount_q[q];
      end
    end else begin : g_compress
      localparam int unsigned ABOVE = csa_terms(l - 1);
      for (genvar k = 0; k < ABOVE / 3; k++) begin : g_triple
        for (genvar w = 0; w < TOTALS; w++) begin : g_word
          logic [PERF_W-1:0] a;
          logic [PERF_W-1:0] b;
          logic [PERF_W-1:0] c;
          logic [PERF_W-2:0] majority;
          assign a = g_csa[l-1].terms[3*k][w];
          assign b = g_csa[l-1].terms[3*k+1][w];
          assign c = g_csa[l-1].terms[3*k+2][w];
          assign majority = (a[PERF_W-2:0] & b[PERF_W-2:0])
                            | (c[PERF_W-2:0] & (a[PERF_W-2:0] | b[PERF_W-2:0]));
          assign terms[2*k][w] = a ^ b ^ c;
          assign terms[2*k+1][w] = {majority, 1'b0};
        end
      end
      for (genvar k = 0; k < ABOVE % 3; k++) begin : g_pass
        assign terms[2*(ABOVE/3)+k] = g_csa[l-1].terms[3*(ABOVE/3)+k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_sum_q   <= '0;
      total_carry_q <= '0;
    end else begin
      total_sum_q   <= total_sum_d;
      total_carry_q <= total_carry_d;
    end
  end

  assign total_sum_d   = g_csa[CSA_LEVELS].terms[0];
  assign total_carry_d = g_csa[CSA_LEVELS].terms[1];
  assign granted_o     = total_sum_q[T_GRANTED] + total_carry_q[T_GRANTED];
  assign forfeited_o   = total_sum_d[T_FORFEITED] + total_carry_d[T_FORFEITED];
  assign forgiven_o    = total_sum_d[T_FORGIVEN] + total_carry_d[T_FORGIVEN];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Exact totals summed in the cycle of each event
  logic [       PERF_W-1:0] exact_granted_q;
  logic [       PERF_W-1:0] exact_forfeited_q;
  logic [       PERF_W-1:0] exact_forgiven_q;
  logic [       PERF_W-1:0] step_granted;
  logic [       PERF_W-1:0] step_forfeited;
  logic [       PERF_W-1:0] step_forgiven;
  logic [   NUM_QUEUES-1:0] credited;
  logic [   NUM_QUEUES-1:0] within_credit;
  logic [   NUM_QUEUES-1:0] within_debt;
  logic [   NUM_QUEUES-1:0] within_range;
  logic [SHARE_LIMIT_W-1:0] credit_limit_q;
  logic [SHARE_LIMIT_W-1:0] debt_limit_q;
  logic                     debt_lowered;
  logic                     debt_lowered_q;
  logic [   NUM_QUEUES-1:0] graced_q;

  assign debt_lowered = debt_lowered_q || (sched_cfg_i.debt_limit < debt_limit_q);

  always_comb begin
    step_granted   = '0;
    step_forfeited = '0;
    step_forgiven  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      step_granted = step_granted + PERF_W'(gain_q[q]);
      step_forfeited = step_forfeited + forfeit_amount[q];
      step_forgiven = step_forgiven + forgiven_amount[q];
      credited[q] = (gain_q[q] != '0);
      within_credit[q] = $signed(deficit_q[q]) <= $signed(credit_limit);
      within_debt[q] = $signed(deficit_q[q]) >= -$signed(debt_limit);
      within_range[q] = $signed(deficit_q[q]) <= $signed(DEFICIT_RANGE) &&
          $signed(deficit_q[q]) >= -$signed(DEFICIT_RANGE);
    end
  end

  // A lowered debt limit can leave deficits below it until they are paid
  // back, so the debt bound is checked only while the limit has never fallen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_granted_q   <= '0;
      exact_forfeited_q <= '0;
      exact_forgiven_q  <= '0;
      credit_limit_q    <= CREDIT_LIMIT_RESET;
      debt_limit_q      <= DEBT_LIMIT_RESET;
      debt_lowered_q    <= 1'b0;
      graced_q          <= '0;
    end else begin
      exact_granted_q   <= exact_granted_q + step_granted;
      exact_forfeited_q <= exact_forfeited_q + step_forfeited;
      exact_forgiven_q  <= exact_forgiven_q + step_forgiven;
      credit_limit_q    <= sched_cfg_i.credit_limit;
      debt_limit_q      <= sched_cfg_i.debt_limit;
      debt_lowered_q    <= debt_lowered;
      graced_q          <= graced;
    end
  end

  `QLD_ASSERT(a_granted_total, granted_o == exact_granted_q)
  `QLD_ASSERT(a_forfeited_total, forfeited_o == exact_forfeited_q)
  `QLD_ASSERT(a_forgiven_total, forgiven_o == exact_forgiven_q)
  `QLD_ASSERT(a_round_spacing, round_q |=> !round_q)
  `QLD_ASSERT(a_credit_in_round, credited != '0 |-> round_q)
  `QLD_ASSERT(a_credit_backlogged, (credited & ~(backlog_i | graced_q)) == '0)
  `QLD_ASSERT(a_expire_apart, (expire & credited) == '0)
  `QLD_ASSERT(a_span_covered, issued_q >= ISSUED_W'(spent_q))
  `QLD_ASSERT(a_credit_limit, sched_cfg_i.credit_limit != credit_limit_q || &within_credit)
  `QLD_ASSERT(a_debt_limit, debt_lowered || &within_debt)
  `QLD_ASSERT(a_deficit_range, &within_range)
  `QLD_COVER(c_forfeit_limit, |(over & ~expire))
  `QLD_COVER(c_forgive_charge, |(forgive & ~expire))
  `QLD_COVER(c_grace_forgive, |(expire & settle_negative))
  `QLD_COVER(c_at_limit, |at_limit_q)
  `QLD_COVER(c_grace_credit, |(credited & ~backlog_i))
`endif

endmodule
