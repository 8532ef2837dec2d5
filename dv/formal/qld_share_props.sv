// =============================================================================
// qld_share_props.sv : credit conservation, limits and bucket bounds
// =============================================================================

`include "qld_prop.svh"

module qld_share_props
  import qld_pkg::*;
#(
    parameter  int unsigned NUM_CTX    = 4,
    parameter  int unsigned NUM_QUEUES = 16,
    localparam int unsigned LEVEL_W    = BUCKET_LEVEL_W + TOKEN_FRAC,
    localparam int unsigned DEBT_W     = ITER_W + NSLOT_W + 1
) (
    // Only some fields of the structured ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input queue_cfg_t [NUM_QUEUES-1:0]                queue_cfg_i,
    input sched_cfg_t                                 sched_cfg_i,
    input code_cfg_t  [CODE_SLOTS-1:0]                code_cfg_i,
    input ctx_info_t  [   NUM_CTX-1:0]                ctx_info_i,
    input slot_meta_t                                 slot_i,
    input logic       [   TOKEN_W+1:0]                tokens_o,
    input perf_t                                      perf_o,
    input logic       [NUM_QUEUES-1:0][   PERF_W-1:0] charged_o,
    input logic       [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o,

    // Live totals
    input logic        [    PERF_W-1:0]                granted,
    input logic        [    PERF_W-1:0]                forfeited,
    input logic        [    PERF_W-1:0]                forgiven,
    input logic        [NUM_QUEUES-1:0][   PERF_W-1:0] charged_q,
    input logic        [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_q,
    input logic                                        ev_issue_q,
    input logic        [   QUEUE_W-1:0]                ev_queue_q,
    input logic signed [   LEVEL_W-1:0]                level_q,
    input logic        [   TOKEN_W-1:0]                bucket_depth_q,
    input logic                                        ev_latency_q,
    input logic                                        ev_keep_q,
    input logic        [    DEBT_W-1:0]                ev_debt_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // qld_sched admits only from built queues, and a code slot holds at most
  // the specification's 296 slots (a larger value gets PSLVERR)
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_contract
    `QLD_REQUIRE(m_queue_range, {1'b0, ctx_info_i[c].queue} < QUEUE_LIMIT)
  end

  for (genvar k = 0; k < CODE_SLOTS; k++) begin : g_code_contract
    `QLD_REQUIRE(m_slots_range, code_cfg_i[k].slots <= NSLOT_W'(MAX_SLOTS))
  end

  // qld_intake raises the fill strobe in the cycle in which a BUCKET_DEPTH
  // write reaches the depth, and the depth resets to 0
  logic [TOKEN_W-1:0] depth_q;

  `QLD_REQUIRE(m_depth_with_fill, sched_cfg_i.bucket_depth == depth_q || sched_cfg_i.bucket_fill)

  // The bounded check of the carry-save totals runs at fixed weights 1 to
  // NUM_QUEUES and the reset quantum, because free credits defeat the solver
`ifdef QLD_FIXED_CREDIT
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fixed_weight
    `QLD_REQUIRE(m_fixed_weight, queue_cfg_i[q].weight == 8'(q + 1))
  end
  `QLD_REQUIRE(m_fixed_quantum, sched_cfg_i.quantum == QUANTUM_RESET)
`endif

  // ---------------------------------------------------------------------------
  // Sums and reference counts
  // ---------------------------------------------------------------------------
  logic [PERF_W-1:0] charged_sum;
  logic [PERF_W-1:0] deficit_sum;
  logic [PERF_W-1:0] charged_snap_sum;
  logic [PERF_W-1:0] deficit_snap_sum;
  logic [PERF_W-1:0] issued_q;

  // Bucket of the cycle before, with the debit it took and its floor
  localparam int unsigned FLOOR_W = LEVEL_W + 2;
  localparam logic signed [FLOOR_W-1:0] MAX_DEBT = FLOOR_W'((1 << ITER_W) * MAX_SLOTS) <<< TOKEN_FRAC;

  logic                      debit_q;
  logic                      fill_q;
  logic                      keep_q;
  logic signed [FLOOR_W-1:0] before_q;
  logic signed [FLOOR_W-1:0] floor_q;
  logic signed [FLOOR_W-1:0] level;
  logic signed [FLOOR_W-1:0] cap;

  assign level = FLOOR_W'(level_q);
  assign cap   = FLOOR_W'({depth_q, TOKEN_FRAC'(0)});

  always_comb begin
    charged_sum      = '0;
    deficit_sum      = '0;
    charged_snap_sum = '0;
    deficit_snap_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      charged_sum      = charged_sum + charged_q[q];
      deficit_sum      = deficit_sum + deficit_q[q];
      charged_snap_sum = charged_snap_sum + charged_o[q];
      deficit_snap_sum = deficit_snap_sum + deficit_o[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      depth_q  <= '0;
      debit_q  <= 1'b0;
      fill_q   <= 1'b0;
      keep_q   <= 1'b0;
      before_q <= '0;
      floor_q  <= '0;
    end else begin
      issued_q <= issued_q + PERF_W'(slot_i.valid);
      depth_q  <= sched_cfg_i.bucket_depth;
      debit_q  <= ev_latency_q && !sched_cfg_i.bucket_fill;
      fill_q   <= sched_cfg_i.bucket_fill;
      keep_q   <= ev_keep_q;
      before_q <= level;
      floor_q  <= -(FLOOR_W'(ev_debt_q) <<< TOKEN_FRAC);
    end
  end

  // Limits of the cycle before, and whether the debt limit has ever fallen.
  // A lowered debt limit can leave a deficit below it until it is paid back.
  logic [SHARE_LIMIT_W-1:0] credit_limit_q;
  logic [SHARE_LIMIT_W-1:0] debt_limit_q;
  logic                     debt_lowered;
  logic                     debt_lowered_q;

  assign debt_lowered = debt_lowered_q || (sched_cfg_i.debt_limit < debt_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_limit_q <= CREDIT_LIMIT_RESET;
      debt_limit_q   <= DEBT_LIMIT_RESET;
      debt_lowered_q <= 1'b0;
    end else begin
      credit_limit_q <= sched_cfg_i.credit_limit;
      debt_limit_q   <= sched_cfg_i.debt_limit;
      debt_lowered_q <= debt_lowered;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A deficit never leaves plus or minus 2^16 - 1, the widest limits, so the
  // sums that form the next deficit never wrap
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_RANGE = DEFICIT_W'((1 << SHARE_LIMIT_W) - 1);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_range
    `QLD_PROVE(p_deficit_range, $signed(deficit_q[q]) <= DEFICIT_RANGE && $signed(deficit_q[q]
               ) >= -DEFICIT_RANGE)
  end

  // Every deficit lies within the limits. The credit limit applies from the
  // cycle after it is written, and the debt limit while it has never fallen.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    `QLD_PROVE(p_credit_limit, sched_cfg_i.credit_limit != credit_limit_q || $signed(deficit_q[q]
               ) <= $signed(DEFICIT_W'(sched_cfg_i.credit_limit)))
    `QLD_PROVE(p_debt_limit, debt_lowered || $signed(deficit_q[q]) >= -$signed(
               DEFICIT_W'(sched_cfg_i.debt_limit)))
  end

  // Totals wrap at 2^32 together, so the identity holds modulo 2^32
  `QLD_PROVE(p_credit_conserved, granted == charged_sum + forfeited - forgiven + deficit_sum)
  `QLD_PROVE(
      p_snapshot_conserved,
      perf_o.granted == charged_snap_sum + perf_o.forfeit - perf_o.forgiven + deficit_snap_sum)
  `QLD_PROVE(p_every_slot_charged, charged_sum == issued_q - PERF_W'(ev_issue_q))
  `QLD_PROVE(p_charge_queue, {1'b0, ev_queue_q} < QUEUE_LIMIT)
  // The bucket stays at or below its depth and above the largest debt. A
  // debit of a job without kept priority stops at zero, and one of a job
  // that keeps it stops at minus its capped passes.
  `QLD_PROVE(p_depth_copy, bucket_depth_q == depth_q)
  `QLD_PROVE(p_bucket_cap, $signed(tokens_o) <= $signed({2'b00, depth_q}))
  `QLD_PROVE(p_bucket_level, level <= cap)
  `QLD_PROVE(p_bucket_filled, !fill_q || level == cap)
  `QLD_PROVE(p_bucket_debt, level >= -MAX_DEBT)
  `QLD_PROVE(p_debt_range, ev_debt_q <= DEBT_W'((1 << ITER_W) * MAX_SLOTS))
  `QLD_PROVE(p_debit_no_debt, !(debit_q && !keep_q && before_q >= 0) || level >= 0)
  `QLD_PROVE(p_debit_kept, !(debit_q && keep_q && before_q >= floor_q) || level >= floor_q)

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_totals_moving, granted != '0 && deficit_sum != '0 && charged_sum != '0)
  `QLD_REACH(r_forfeit_seen, perf_o.forfeit != '0 && perf_o.granted != '0)
  `QLD_REACH(r_forgiven_seen, perf_o.forgiven != '0 && perf_o.granted != '0)
  `QLD_REACH(r_credit_at_limit,
             deficit_q[0] == DEFICIT_W'(sched_cfg_i.credit_limit) && sched_cfg_i.credit_limit != '0)
  `QLD_REACH(r_debt_at_limit,
             deficit_q[1] == -DEFICIT_W'(sched_cfg_i.debt_limit) && sched_cfg_i.debt_limit != '0)
  `QLD_REACH(r_bucket_full, level == cap && depth_q != '0)
  `QLD_REACH(r_bucket_drained, level == '0 && depth_q > 16'd2 && sched_cfg_i.bucket_rate != '0)
  `QLD_REACH(r_bucket_refill, fill_q && before_q < cap && level == cap && depth_q != '0)
  `QLD_REACH(r_bucket_debt, debit_q && keep_q && level < 0 && level == floor_q)
  `QLD_REACH(r_negative_deficit, deficit_o[0][DEFICIT_W-1] && perf_o.granted != '0)

endmodule

bind qld_share qld_share_props #(
    .NUM_CTX   (NUM_CTX),
    .NUM_QUEUES(NUM_QUEUES)
) u_share_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .queue_cfg_i   (queue_cfg_i),
    .sched_cfg_i   (sched_cfg_i),
    .code_cfg_i    (code_cfg_i),
    .ctx_info_i    (ctx_info_i),
    .slot_i        (slot_i),
    .tokens_o      (tokens_o),
    .perf_o        (perf_o),
    .charged_o     (charged_o),
    .deficit_o     (deficit_o),
    .granted       (granted),
    .forfeited     (forfeited),
    .forgiven      (forgiven),
    .charged_q     (charged_q),
    .deficit_q     (deficit_q),
    .ev_issue_q    (ev_issue_q),
    .ev_queue_q    (ev_queue_q),
    .level_q       (level_q),
    .bucket_depth_q(depth_q),
    .ev_latency_q  (ev_latency_q),
    .ev_keep_q     (ev_keep_q),
    .ev_debt_q     (ev_debt_q)
);
