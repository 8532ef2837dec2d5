// =============================================================================
// qld_share_props.sv : credit conservation and bucket bounds
// =============================================================================

`include "qld_prop.svh"

module qld_share_props
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    // Only some fields of the structured ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input sched_cfg_t                                  sched_cfg_i,
    input ctx_info_t  [   NUM_CTX-1:0]                 ctx_info_i,
    input slot_meta_t                                  slot_i,
    input logic       [   TOKEN_W-1:0]                 tokens_o,
    input perf_t                                       perf_o,
    input logic       [NUM_QUEUES-1:0][   PERF_W-1:0] charged_o,
    input logic       [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o,

    // Live totals
    input logic [    PERF_W-1:0]                 granted,
    input logic [    PERF_W-1:0]                 forfeited,
    input logic [NUM_QUEUES-1:0][   PERF_W-1:0] charged_q,
    input logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_q,
    input logic                                  ev_issue_q,
    input logic [   QUEUE_W-1:0]                 ev_queue_q,
    input logic [TOKEN_W+TOKEN_FRAC-1:0]         level_q,
    input logic [NUM_QUEUES-1:0][ CREDIT_W-1:0]  gain_q,
    input logic [NUM_QUEUES-1:0][DEFICIT_W-1:0]  forfeit_amount,
    input logic [NUM_QUEUES-1:0]                 charge
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // qld_sched admits only from built queues
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_contract
    `QLD_REQUIRE(m_queue_range, {1'b0, ctx_info_i[c].queue} < QUEUE_LIMIT)
  end

  // ---------------------------------------------------------------------------
  // Sums and reference counts
  // ---------------------------------------------------------------------------
  logic [ PERF_W-1:0] charged_sum;
  logic [ PERF_W-1:0] deficit_sum;
  logic [ PERF_W-1:0] charged_snap_sum;
  logic [ PERF_W-1:0] deficit_snap_sum;
  logic [ PERF_W-1:0] issued_q;
  logic [TOKEN_W-1:0] depth_q;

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
    end else begin
      issued_q <= issued_q + PERF_W'(slot_i.valid);
      depth_q  <= sched_cfg_i.bucket_depth;
    end
  end

  // Credit of each queue, summed as it moves, and the deficit that follows
  // from it
  logic [NUM_QUEUES-1:0][   PERF_W-1:0] granted_to_q;
  logic [NUM_QUEUES-1:0][   PERF_W-1:0] forfeited_by_q;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] owed_q;
  logic [    PERF_W-1:0]             granted_exact;
  logic [    PERF_W-1:0]             forfeited_exact;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_to_q   <= '0;
      forfeited_by_q <= '0;
      owed_q         <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        granted_to_q[q]   <= granted_to_q[q] + PERF_W'(gain_q[q]);
        forfeited_by_q[q] <= forfeited_by_q[q] + forfeit_amount[q];
        owed_q[q]         <= owed_q[q] - forfeit_amount[q] + DEFICIT_W'(gain_q[q])
                             - DEFICIT_W'(charge[q]);
      end
    end
  end

  always_comb begin
    granted_exact   = '0;
    forfeited_exact = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      granted_exact   = granted_exact + granted_to_q[q];
      forfeited_exact = forfeited_exact + forfeited_by_q[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The deficit moves only by credit, charges and forfeits, so granted equals
  // charged plus forfeited plus outstanding for every queue
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    `QLD_PROVE(p_queue_accounted, deficit_q[q] == owed_q[q])
  end

  `QLD_PROVE(p_granted_total, granted == granted_exact)
  `QLD_PROVE(p_forfeited_total, forfeited == forfeited_exact)

  // Totals wrap at 2^32 together, so the identity holds modulo 2^32
  `QLD_PROVE(p_credit_conserved, granted == charged_sum + forfeited + deficit_sum)
  `QLD_PROVE(p_snapshot_conserved, perf_o.granted == charged_snap_sum + perf_o.forfeit
             + deficit_snap_sum)
  `QLD_PROVE(p_every_slot_charged, charged_sum == issued_q - PERF_W'(ev_issue_q))
  `QLD_PROVE(p_charge_queue, {1'b0, ev_queue_q} < QUEUE_LIMIT)
  `QLD_PROVE(p_bucket_cap, tokens_o <= depth_q)
  `QLD_PROVE(p_bucket_level, level_q <= {depth_q, TOKEN_FRAC'(0)})

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_forfeit_seen, perf_o.forfeit != '0 && perf_o.granted != '0)
  `QLD_REACH(r_bucket_full, tokens_o == depth_q && depth_q != '0)
  `QLD_REACH(r_bucket_drained, tokens_o == '0 && depth_q > 16'd2 && sched_cfg_i.bucket_rate != '0)
  `QLD_REACH(r_negative_deficit, deficit_o[0][DEFICIT_W-1] && perf_o.granted != '0)

endmodule

bind qld_share qld_share_props #(
    .NUM_CTX   (NUM_CTX),
    .NUM_QUEUES(NUM_QUEUES)
) u_share_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sched_cfg_i    (sched_cfg_i),
    .ctx_info_i     (ctx_info_i),
    .slot_i         (slot_i),
    .tokens_o       (tokens_o),
    .perf_o         (perf_o),
    .charged_o      (charged_o),
    .deficit_o      (deficit_o),
    .granted        (granted),
    .forfeited      (forfeited),
    .charged_q      (charged_q),
    .deficit_q      (deficit_q),
    .ev_issue_q     (ev_issue_q),
    .ev_queue_q     (ev_queue_q),
    .level_q        (level_q),
    .gain_q         (gain_q),
    .forfeit_amount (forfeit_amount),
    .charge         (charge)
);
