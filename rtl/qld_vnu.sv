// =============================================================================
// qld_vnu.sv : posterior, v2c, hard decisions and flips
// =============================================================================

`include "qld_assert.svh"

module qld_vnu
  import qld_pkg::*;
#(
    parameter int unsigned Z     = 256,
    parameter int unsigned MSG_W = 5
) (
    input logic                       clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input code_cfg_t [CODE_SLOTS-1:0] code_cfg_i,

    // Channel word of the slot read one cycle after issue
    input logic [Z-1:0][LLR_W-1:0] chan_rdata_i,

    // c2v in variable order
    input slot_meta_t                               c2v_meta_i,
    input logic       [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_i,

    // v2c and hard decisions in variable order
    output slot_meta_t                             v2c_meta_o,
    output logic       [LANES-1:0][Z-1:0][MSG_W:0] v2c_o,

    // Hard-decision writes
    output logic             hd_wr_valid_o,
    output tag_t             hd_wr_tag_o,
    output logic [COL_W-1:0] hd_wr_addr_o,
    output logic [    Z-1:0] hd_wr_data_o,

    // Flip count of the pass
    output logic               pass_flips_valid_o,
    output logic [COUNT_W-1:0] pass_flips_o
);

  // Four c2v, LLR plus four c2v (also the clamped posterior), exact column sum
  localparam int unsigned SUM_W = MSG_W + 2;
  localparam int unsigned POST_W = MSG_W + 3;
  localparam int unsigned WIDE_W = MSG_W + 4;
  localparam int unsigned LIMIT_W = MSG_W - 1;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = Z / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP) + 1;
  localparam int unsigned COLUMN_W = $clog2(Z) + 1;
  localparam int unsigned TREE_LEVELS = $clog2(GROUPS);

  if (LANES != 4 || GROUPS * GROUP != Z || MSG_W < 4 || LIMIT_W > ARITH_W) begin : g_bad_params
    $error("qld_vnu: four lanes, Z a multiple of 16 and MSG_W of at least 4 are required");
  end

  // ---------------------------------------------------------------------------
  // Channel word delay, cycles 1 to 4
  // ---------------------------------------------------------------------------
  logic [Z-1:0][LLR_W-1:0] chan_c2_q;
  logic [Z-1:0][LLR_W-1:0] chan_c3_q;
  logic [Z-1:0][LLR_W-1:0] chan_c4_q;

  always_ff @(posedge clk_i) begin
    chan_c2_q <= chan_rdata_i;
    chan_c3_q <= chan_c2_q;
    chan_c4_q <= chan_c3_q;
  end

  // ---------------------------------------------------------------------------
  // Cycle 4: slot sums
  // ---------------------------------------------------------------------------
  logic signed [MSG_W-1:0] c2v_in[LANES][Z];
  logic signed [SUM_W-1:0] in_sum[Z];
  logic signed [POST_W-1:0] in_base[Z];

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < Z; j++) begin
        c2v_in[l][j] = c2v_meta_i.lane[l].valid ? $signed(c2v_i[l][j]) : '0;
      end
    end

    for (int unsigned j = 0; j < Z; j++) begin
      in_sum[j] = (SUM_W'(c2v_in[0][j]) + SUM_W'(c2v_in[1][j]))
          + (SUM_W'(c2v_in[2][j]) + SUM_W'(c2v_in[3][j]));
      in_base[j] = POST_W'(in_sum[j]) + POST_W'($signed(chan_c4_q[j]));
    end
  end

  // ---------------------------------------------------------------------------
  // Split-column hold, cycle 5
  // ---------------------------------------------------------------------------
  slot_meta_t               hold_meta_q;
  logic signed [ MSG_W-1:0] hold_c2v_q  [LANES] [Z];
  logic signed [ SUM_W-1:0] hold_sum_q  [    Z];
  logic signed [POST_W-1:0] hold_base_q [    Z];
  logic        [     Z-1:0] hold_hard_q;
  logic signed [ SUM_W-1:0] prev_sum_q  [    Z];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_meta_q <= '0;
    end else begin
      hold_meta_q <= c2v_meta_i;
    end
  end

  // prev_sum_q takes the sum leaving the hold, so a second slot finds its first there
  always_ff @(posedge clk_i) begin
    if (c2v_meta_i.valid) begin
      hold_c2v_q  <= c2v_in;
      hold_sum_q  <= in_sum;
      hold_base_q <= in_base;
      prev_sum_q  <= hold_sum_q;
      for (int unsigned j = 0; j < Z; j++) begin
        hold_hard_q[j] <= chan_c4_q[j][LLR_W-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: posterior
  // ---------------------------------------------------------------------------
  logic signed [ SUM_W-1:0] partner_sum    [Z];
  logic signed [WIDE_W-1:0] post_exact     [Z];
  logic signed [POST_W-1:0] post_clamped   [Z];
  logic        [     Z-1:0] post_saturated;

  // The exact sum is one bit wider than the posterior, so a clamp is needed
  // exactly when its top two bits differ
  always_comb begin
    for (int unsigned j = 0; j < Z; j++) begin
      if (hold_meta_q.split_first) begin
        partner_sum[j] = in_sum[j];
      end else if (hold_meta_q.split_second) begin
        partner_sum[j] = prev_sum_q[j];
      end else begin
        partner_sum[j] = '0;
      end

      post_exact[j] = WIDE_W'(hold_base_q[j]) + WIDE_W'(partner_sum[j]);
      post_saturated[j] = post_exact[j][WIDE_W-1] != post_exact[j][WIDE_W-2];
      if (post_saturated[j]) begin
        post_clamped[j] = {post_exact[j][WIDE_W-1], {(POST_W - 1) {!post_exact[j][WIDE_W-1]}}};
      end else begin
        post_clamped[j] = post_exact[j][POST_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Posterior stage, cycle 6
  // ---------------------------------------------------------------------------
  slot_meta_t                post_meta_q;
  logic signed [ POST_W-1:0] post_q       [    Z];
  logic signed [  MSG_W-1:0] post_c2v_q   [LANES] [Z];
  logic        [      Z-1:0] flip_q;
  logic signed [ WIDE_W-1:0] limit_high_q;
  logic signed [ WIDE_W-1:0] limit_low_q;
  logic        [LIMIT_W-1:0] limit;

  assign limit = code_cfg_i[hold_meta_q.code].limit[LIMIT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_meta_q  <= '0;
      limit_high_q <= '0;
      limit_low_q  <= '0;
    end else begin
      post_meta_q  <= hold_meta_q;
      limit_high_q <= $signed(WIDE_W'(limit));
      limit_low_q  <= -$signed(WIDE_W'(limit));
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_meta_q.valid) begin
      post_q     <= post_clamped;
      post_c2v_q <= hold_c2v_q;
      for (int unsigned j = 0; j < Z; j++) begin
        flip_q[j] <= post_exact[j][WIDE_W-1] ^ hold_hard_q[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: v2c and flip groups
  // ---------------------------------------------------------------------------
  logic signed [     WIDE_W-1:0] v2c_exact     [ LANES] [Z];
  logic signed [      MSG_W-1:0] v2c_clamped   [ LANES] [Z];
  logic        [          Z-1:0] hard_decision;
  logic        [GROUP_CNT_W-1:0] group_count   [GROUPS];

  function automatic logic [GROUP_CNT_W-1:0] count_group(logic [GROUP-1:0] bits);
    logic [1:0] pairs [8];
    logic [2:0] quads [4];
    logic [3:0] octets[2];
    for (int unsigned i = 0; i < 8; i++) begin
      pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    end
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < Z; j++) begin
      hard_decision[j] = post_q[j][POST_W-1];
      for (int unsigned l = 0; l < LANES; l++) begin
        v2c_exact[l][j] = WIDE_W'(post_q[j]) - WIDE_W'(post_c2v_q[l][j]);
        if (v2c_exact[l][j] > limit_high_q) begin
          v2c_clamped[l][j] = limit_high_q[MSG_W-1:0];
        end else if (v2c_exact[l][j] < limit_low_q) begin
          v2c_clamped[l][j] = limit_low_q[MSG_W-1:0];
        end else begin
          v2c_clamped[l][j] = v2c_exact[l][j][MSG_W-1:0];
        end
      end
    end

    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_count[g] = count_group(flip_q[g*GROUP+:GROUP]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage, cycle 7
  // ---------------------------------------------------------------------------
  slot_meta_t                    out_meta_q;
  logic signed [      MSG_W-1:0] v2c_q        [ LANES] [Z];
  logic        [          Z-1:0] hd_q;
  logic        [GROUP_CNT_W-1:0] group_count_q[GROUPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_meta_q <= '0;
    end else begin
      out_meta_q <= post_meta_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_meta_q.valid) begin
      v2c_q         <= v2c_clamped;
      hd_q          <= hard_decision;
      group_count_q <= group_count;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < Z; j++) begin
        v2c_o[l][j] = {hd_q[j], v2c_q[l][j]};
      end
    end
  end

  assign v2c_meta_o = out_meta_q;

  // A column writes its hard decisions and counts its flips on its last slot
  logic column_end;

  assign column_end    = out_meta_q.valid && !out_meta_q.split_first;
  assign hd_wr_valid_o = column_end;
  assign hd_wr_tag_o   = out_meta_q.tag;
  assign hd_wr_addr_o  = out_meta_q.col;
  assign hd_wr_data_o  = hd_q;

  // ---------------------------------------------------------------------------
  // Cycle 7: flip total of the pass
  // ---------------------------------------------------------------------------
  logic [COLUMN_W-1:0] count_tree    [TREE_LEVELS+1][GROUPS];
  logic [COLUMN_W-1:0] column_flips;
  logic [ COUNT_W-1:0] flips_d;
  logic [ COUNT_W-1:0] flips_q;
  logic                flips_valid_q;

  always_comb begin
    for (int unsigned level = 0; level <= TREE_LEVELS; level++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        count_tree[level][g] = '0;
      end
    end

    for (int unsigned g = 0; g < GROUPS; g++) begin
      count_tree[0][g] = COLUMN_W'(group_count_q[g]);
    end
    for (int level = 0; level < int'(TREE_LEVELS); level++) begin
      for (int unsigned g = 0; g < (GROUPS >> (level + 1)); g++) begin
        count_tree[level+1][g] = count_tree[level][2*g] + count_tree[level][2*g+1];
      end
    end
    column_flips = count_tree[TREE_LEVELS][0];

    flips_d = out_meta_q.pass_first ? '0 : flips_q;
    if (column_end) begin
      flips_d = flips_d + COUNT_W'(column_flips);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flips_q       <= '0;
      flips_valid_q <= 1'b0;
    end else begin
      flips_valid_q <= out_meta_q.valid && out_meta_q.pass_last;
      if (out_meta_q.valid) begin
        flips_q <= flips_d;
      end
    end
  end

  assign pass_flips_valid_o = flips_valid_q;
  assign pass_flips_o       = flips_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic second_matches;

  assign second_matches = c2v_meta_i.valid && c2v_meta_i.split_second
      && c2v_meta_i.col == hold_meta_q.col && c2v_meta_i.tag == hold_meta_q.tag;

  `QLD_ASSERT_KNOWN(a_meta_valid_known, c2v_meta_i.valid)
  `QLD_ASSERT(a_split_one_flag,
              c2v_meta_i.valid |-> !(c2v_meta_i.split_first && c2v_meta_i.split_second))
  `QLD_ASSERT(a_split_second_follows,
              hold_meta_q.valid && hold_meta_q.split_first |-> second_matches)
  `QLD_ASSERT(
      a_split_first_precedes,
      c2v_meta_i.valid && c2v_meta_i.split_second |-> hold_meta_q.valid && hold_meta_q.split_first)
  `QLD_ASSERT(a_chan_known, c2v_meta_i.valid |-> !$isunknown(chan_c4_q))
  `QLD_ASSERT(a_flips_no_wrap, out_meta_q.valid && !out_meta_q.pass_first |-> flips_d >= flips_q)
  `QLD_ASSERT(a_flips_known, pass_flips_valid_o |-> !$isunknown(pass_flips_o))
  `QLD_ASSERT(a_hd_known, hd_wr_valid_o |-> !$isunknown(hd_wr_data_o))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `QLD_ASSERT(a_c2v_known,
                c2v_meta_i.valid && c2v_meta_i.lane[lane].valid |-> !$isunknown(c2v_i[lane]))
  end

  `QLD_COVER(c_split_column, hold_meta_q.valid && hold_meta_q.split_first)
  `QLD_COVER(c_posterior_clamped, hold_meta_q.valid && |post_saturated)
  `QLD_COVER(c_pass_one_slot, out_meta_q.valid && out_meta_q.pass_first && out_meta_q.pass_last)

endmodule
