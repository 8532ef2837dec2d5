// =============================================================================
// qld_rotator.sv : two-cycle barrel rotator of Z lanes
// =============================================================================

`include "qld_assert.svh"

module qld_rotator
  import qld_pkg::*;
#(
    parameter int unsigned Z       = 256,
    parameter int unsigned W       = 5,
    parameter bit          INVERSE = 1'b0
) (
    input  logic                      clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      valid_i,
    input  logic [SHIFT_W-1:0]        shift_i,
    input  logic [      Z-1:0][W-1:0] data_i,
    output logic [      Z-1:0][W-1:0] data_o
);

  localparam int unsigned STAGES = $clog2(Z);
  localparam int unsigned FIRST_STAGES = (STAGES + 1) / 2;
  localparam int unsigned LAST_STAGES = STAGES - FIRST_STAGES;

  if (Z < 4 || (Z & (Z - 1)) != 0 || STAGES > SHIFT_W) begin : g_bad_z
    $error("qld_rotator: Z must be a power of two of at most 2^SHIFT_W");
  end

  typedef logic [Z-1:0][W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Rotation by one power of two
  // ---------------------------------------------------------------------------
  // Inverse moves lane j to lane j + step, forward moves lane j + step to j.
  function automatic word_t rotate_step(word_t data, int unsigned step);
    word_t rotated;
    for (int unsigned j = 0; j < Z; j++) begin
      if (INVERSE) begin
        rotated[j] = data[(j+Z-step)&(Z-1)];
      end else begin
        rotated[j] = data[(j+step)&(Z-1)];
      end
    end
    return rotated;
  endfunction

  // ---------------------------------------------------------------------------
  // First cycle: low shift bits
  // ---------------------------------------------------------------------------
  word_t                   first_stage    [FIRST_STAGES+1];
  word_t                   middle_q;
  logic                    middle_valid_q;
  logic  [LAST_STAGES-1:0] middle_shift_q;

  always_comb begin
    first_stage[0] = data_i;
    for (int unsigned k = 0; k < FIRST_STAGES; k++) begin
      first_stage[k+1] = shift_i[k] ? rotate_step(first_stage[k], 1 << k) : first_stage[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      middle_valid_q <= 1'b0;
    end else begin
      middle_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      middle_q       <= first_stage[FIRST_STAGES];
      middle_shift_q <= shift_i[STAGES-1:FIRST_STAGES];
    end
  end

  // ---------------------------------------------------------------------------
  // Second cycle: high shift bits
  // ---------------------------------------------------------------------------
  word_t last_stage[LAST_STAGES+1];

  always_comb begin
    last_stage[0] = middle_q;
    for (int unsigned k = 0; k < LAST_STAGES; k++) begin
      last_stage[k+1] = middle_shift_q[k] ? rotate_step(last_stage[k], 1 << (k + FIRST_STAGES)) :
          last_stage[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (middle_valid_q) begin
      data_o <= last_stage[LAST_STAGES];
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT_KNOWN(a_valid_known, valid_i)
  `QLD_ASSERT(a_shift_in_range, valid_i |-> !$isunknown(shift_i) && 32'(shift_i) < Z)

endmodule
