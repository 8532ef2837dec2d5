// =============================================================================
// qld_share_credit_props.sv : per-queue credit accounting and totals
// =============================================================================

`include "qld_prop.svh"

module qld_share_credit_props
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_QUEUES-1:0]                charge_i,
    input logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_q,
    input logic [NUM_QUEUES-1:0][ CREDIT_W-1:0] gain_q,
    input logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forfeit_amount,
    input logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] forgiven_amount,
    input logic [    PERF_W-1:0]                granted_o,
    input logic [    PERF_W-1:0]                forfeited_o,
    input logic [    PERF_W-1:0]                forgiven_o
);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Reference sums
  // ---------------------------------------------------------------------------
  // Credit of each queue, summed as it moves, and the deficit that follows
  // from it
  logic [NUM_QUEUES-1:0][   PERF_W-1:0] granted_to_q;
  logic [NUM_QUEUES-1:0][   PERF_W-1:0] forfeited_by_q;
  logic [NUM_QUEUES-1:0][   PERF_W-1:0] forgiven_to_q;
  logic [NUM_QUEUES-1:0][DEFICIT_W-1:0] owed_q;
  logic [    PERF_W-1:0]                granted_exact;
  logic [    PERF_W-1:0]                forfeited_exact;
  logic [    PERF_W-1:0]                forgiven_exact;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_to_q   <= '0;
      forfeited_by_q <= '0;
      forgiven_to_q  <= '0;
      owed_q         <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        granted_to_q[q] <= granted_to_q[q] + PERF_W'(gain_q[q]);
        forfeited_by_q[q] <= forfeited_by_q[q] + forfeit_amount[q];
        forgiven_to_q[q] <= forgiven_to_q[q] + forgiven_amount[q];
        owed_q[q] <= owed_q[q] + DEFICIT_W'(gain_q[q]) - DEFICIT_W'(charge_i[q])
                     - forfeit_amount[q] + forgiven_amount[q];
      end
    end
  end

  always_comb begin
    granted_exact   = '0;
    forfeited_exact = '0;
    forgiven_exact  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      granted_exact   = granted_exact + granted_to_q[q];
      forfeited_exact = forfeited_exact + forfeited_by_q[q];
      forgiven_exact  = forgiven_exact + forgiven_to_q[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The deficit moves only by credit, charges, forfeits and forgiven debt, so
  // granted equals charged plus forfeited less forgiven plus outstanding for
  // every queue
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    `QLD_PROVE(p_queue_accounted, deficit_q[q] == owed_q[q])
    `QLD_PROVE(p_settled_one_way, forgiven_amount[q] == '0 || forfeit_amount[q] == '0)
  end

  `QLD_PROVE(p_granted_total, granted_o == granted_exact)
  `QLD_PROVE(p_forfeited_total, forfeited_o == forfeited_exact)
  `QLD_PROVE(p_forgiven_total, forgiven_o == forgiven_exact)

endmodule

bind qld_share_credit qld_share_credit_props #(
    .NUM_QUEUES(NUM_QUEUES)
) u_credit_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .charge_i       (charge_i),
    .deficit_q      (deficit_q),
    .gain_q         (gain_q),
    .forfeit_amount (forfeit_amount),
    .forgiven_amount(forgiven_amount),
    .granted_o      (granted_o),
    .forfeited_o    (forfeited_o),
    .forgiven_o     (forgiven_o)
);
