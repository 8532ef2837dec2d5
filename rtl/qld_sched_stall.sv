// =============================================================================
// qld_sched_stall.sv : stall stop tracking per context
// =============================================================================

`include "qld_assert.svh"

module qld_sched_stall
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [STALL_W-1:0] stall_passes_i,
    input  logic [NUM_CTX-1:0] decide_i,
    input  logic [NUM_CTX-1:0] first_pass_i,
    input  logic [COUNT_W-1:0] weight_i,
    output logic [NUM_CTX-1:0] stall_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Lowest weight so far, passes since it last fell, and whether one more
  // such pass reaches STALL_PASSES
  logic [NUM_CTX-1:0][COUNT_W-1:0] min_weight_q;
  logic [NUM_CTX-1:0][STALL_W-1:0] no_gain_q;
  logic [NUM_CTX-1:0][STALL_W-1:0] no_gain_d;
  logic [NUM_CTX-1:0]              stall_due_q;
  logic [NUM_CTX-1:0]              weight_fell;

  // stall_due_q is formed a cycle ahead, so a decision adds only the weight
  // compare to the self-loop pick
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_stall
    assign weight_fell[c] = (weight_i < min_weight_q[c]);
    assign stall_o[c]     = !first_pass_i[c] && !weight_fell[c] && stall_due_q[c];
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  // Pass 0 sets the minimum. Each later pass either sets a new, strictly
  // lower minimum or adds one to the count of passes without gain.
  always_comb begin
    no_gain_d = no_gain_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (decide_i[c]) begin
        if (first_pass_i[c] || weight_fell[c]) begin
          no_gain_d[c] = '0;
        end else if (no_gain_q[c] != '1) begin
          no_gain_d[c] = no_gain_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_weight_q <= '0;
      no_gain_q    <= '0;
      stall_due_q  <= '0;
    end else begin
      no_gain_q <= no_gain_d;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (decide_i[c] && (first_pass_i[c] || weight_fell[c])) begin
          min_weight_q[c] <= weight_i;
        end
        stall_due_q[c] <= (stall_passes_i != '0)
                          && ({1'b0, no_gain_d[c]} + 1'b1 >= {1'b0, stall_passes_i});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_one_decision, $onehot0(decide_i))
  `QLD_ASSERT(a_stall_off, stall_passes_i == '0 |=> stall_due_q == '0)
  `QLD_ASSERT_KNOWN(a_stall_known, stall_o & decide_i)

endmodule
