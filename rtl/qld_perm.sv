// =============================================================================
// qld_perm.sv : inverse and forward rotators for four lanes
// =============================================================================

`include "qld_assert.svh"

module qld_perm
  import qld_pkg::*;
#(
    parameter int unsigned Z     = 256,
    parameter int unsigned INV_W = 5,
    parameter int unsigned FWD_W = 6
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Inverse rotation of c2v, check order to variable order
    input  slot_meta_t                               inv_meta_i,
    input  logic       [LANES-1:0][Z-1:0][INV_W-1:0] inv_data_i,
    output slot_meta_t                               inv_meta_o,
    output logic       [LANES-1:0][Z-1:0][INV_W-1:0] inv_data_o,

    // Forward rotation of v2c and hard decisions, variable order to check order
    input  slot_meta_t                               fwd_meta_i,
    input  logic       [LANES-1:0][Z-1:0][FWD_W-1:0] fwd_data_i,
    output slot_meta_t                               fwd_meta_o,
    output logic       [LANES-1:0][Z-1:0][FWD_W-1:0] fwd_data_o
);

  if (PERM_LAT != 2) begin : g_bad_latency
    $error("qld_perm: the rotators take exactly two cycles");
  end

  // ---------------------------------------------------------------------------
  // Rotators
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    qld_rotator #(
        .Z      (Z),
        .W      (INV_W),
        .INVERSE(1'b1)
    ) u_inverse (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(inv_meta_i.valid && inv_meta_i.lane[lane].valid),
        .shift_i(inv_meta_i.lane[lane].shift),
        .data_i (inv_data_i[lane]),
        .data_o (inv_data_o[lane])
    );

    qld_rotator #(
        .Z      (Z),
        .W      (FWD_W),
        .INVERSE(1'b0)
    ) u_forward (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(fwd_meta_i.valid && fwd_meta_i.lane[lane].valid),
        .shift_i(fwd_meta_i.lane[lane].shift),
        .data_i (fwd_data_i[lane]),
        .data_o (fwd_data_o[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Slot metadata, two cycles with bubbles
  // ---------------------------------------------------------------------------
  slot_meta_t [PERM_LAT-1:0] inv_meta_q;
  slot_meta_t [PERM_LAT-1:0] fwd_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_meta_q <= '0;
      fwd_meta_q <= '0;
    end else begin
      inv_meta_q <= {inv_meta_q[PERM_LAT-2:0], inv_meta_i};
      fwd_meta_q <= {fwd_meta_q[PERM_LAT-2:0], fwd_meta_i};
    end
  end

  assign inv_meta_o = inv_meta_q[PERM_LAT-1];
  assign fwd_meta_o = fwd_meta_q[PERM_LAT-1];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT_KNOWN(a_inv_valid_known, inv_meta_i.valid)
  `QLD_ASSERT_KNOWN(a_fwd_valid_known, fwd_meta_i.valid)
  `QLD_ASSERT(a_inv_meta_known, inv_meta_o.valid |-> !$isunknown(inv_meta_o))
  `QLD_ASSERT(a_fwd_meta_known, fwd_meta_o.valid |-> !$isunknown(fwd_meta_o))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `QLD_ASSERT(a_inv_data_known,
                inv_meta_o.valid && inv_meta_o.lane[lane].valid |-> !$isunknown(inv_data_o[lane]))
    `QLD_ASSERT(a_fwd_data_known,
                fwd_meta_o.valid && fwd_meta_o.lane[lane].valid |-> !$isunknown(fwd_data_o[lane]))
  end

endmodule
