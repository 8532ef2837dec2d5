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

  // Four c2v, the exact column total of the LLR and up to 20 c2v, the clamped
  // posterior and a posterior minus one c2v
  localparam int unsigned SUM_W = MSG_W + 2;
  localparam int unsigned TOTAL_W = MSG_W + 5;
  localparam int unsigned POST_W = MSG_W + 3;
  localparam int unsigned WIDE_W = MSG_W + 4;
  localparam int unsigned LIMIT_W = MSG_W - 1;
  localparam int unsigned STAGES = MAX_HOLD + 1;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = Z / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP) + 1;
  localparam int unsigned COLUMN_W = $clog2(Z) + 1;
  localparam int unsigned TREE_LEVELS = $clog2(GROUPS);

  if (LANES != 4 || GROUPS * GROUP != Z || MSG_W < 4 || LIMIT_W > ARITH_W) begin : g_bad_params
    $error("qld_vnu: four lanes, Z a multiple of 16 and MSG_W of at least 4 are required");
  end

  if ((LANES * STAGES) * (2 ** (MSG_W - 1)) + 2 ** (LLR_W - 1) > 2 ** (TOTAL_W - 1)) begin : g_bad_total
    $error("qld_vnu: the column total does not fit");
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
  // Hold line state
  // ---------------------------------------------------------------------------
  // Stage 0 is loaded in cycle 5 and a slot of hold H leaves from stage H. A
  // stage marked open belongs to a column whose last slot has not arrived yet.
  slot_meta_t                meta_q  [STAGES];
  logic        [ HOLD_W-1:0] hold_q  [STAGES];
  logic                      open_q  [STAGES];
  logic                      shift   [STAGES];
  logic        [ STAGES-1:0] tap;

  // Each stage's data is a register of its own in g_line (filled below). As
  // one array indexed by stage it is taken for a memory by synthesis, which
  // refuses memories of this size.
  logic signed [TOTAL_W-1:0] line_total0[Z];

  // ---------------------------------------------------------------------------
  // Cycle 4: slot sums and running column total
  // ---------------------------------------------------------------------------
  logic signed [  MSG_W-1:0] c2v_in  [ LANES] [    Z];
  logic signed [  SUM_W-1:0] in_sum  [     Z];
  logic signed [TOTAL_W-1:0] total_in[     Z];
  logic        [ HOLD_W-1:0] hold_in;
  logic                      close;

  assign hold_in = code_cfg_i[c2v_meta_i.code].hold;
  assign close   = c2v_meta_i.valid && c2v_meta_i.col_last;

  // A later slot of a column adds to the running total of the slot before it,
  // which is in stage 0 because the slots of a column arrive back to back
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < Z; j++) begin
        c2v_in[l][j] = c2v_meta_i.lane[l].valid ? $signed(c2v_i[l][j]) : '0;
      end
    end

    for (int unsigned j = 0; j < Z; j++) begin
      in_sum[j] = (SUM_W'(c2v_in[0][j]) + SUM_W'(c2v_in[1][j]))
          + (SUM_W'(c2v_in[2][j]) + SUM_W'(c2v_in[3][j]));
      if (c2v_meta_i.col_first) begin
        total_in[j] = TOTAL_W'(in_sum[j]) + TOTAL_W'($signed(chan_c4_q[j]));
      end else begin
        total_in[j] = TOTAL_W'(in_sum[j]) + line_total0[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Split-column hold, cycles 5 to 5 + H
  // ---------------------------------------------------------------------------
  // A slot moves on only until it reaches the stage of its own hold
  assign shift[0] = c2v_meta_i.valid;
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_shift
    assign shift[stage] = meta_q[stage-1].valid && (hold_q[stage-1] >= HOLD_W'(stage));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        meta_q[s] <= '0;
        hold_q[s] <= '0;
        open_q[s] <= 1'b0;
      end
    end else begin
      if (shift[0]) begin
        meta_q[0] <= c2v_meta_i;
        hold_q[0] <= hold_in;
      end else begin
        meta_q[0].valid <= 1'b0;
      end
      open_q[0] <= shift[0] && !c2v_meta_i.col_last;

      for (int unsigned s = 1; s < STAGES; s++) begin
        if (shift[s]) begin
          meta_q[s] <= meta_q[s-1];
          hold_q[s] <= hold_q[s-1];
        end else begin
          meta_q[s].valid <= 1'b0;
        end
        open_q[s] <= shift[s] && open_q[s-1] && !close;
      end
    end
  end

  // The last slot of a column hands its total to the earlier slots still open
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_line
    logic signed [  MSG_W-1:0] c2v_q   [LANES] [Z];
    logic signed [TOTAL_W-1:0] total_q [    Z];
    logic        [      Z-1:0] hard_q;

    if (stage == 0) begin : g_load
      always_ff @(posedge clk_i) begin
        if (shift[0]) begin
          c2v_q   <= c2v_in;
          total_q <= total_in;
          for (int unsigned j = 0; j < Z; j++) begin
            hard_q[j] <= chan_c4_q[j][LLR_W-1];
          end
        end
      end
    end else begin : g_move
      always_ff @(posedge clk_i) begin
        if (shift[stage]) begin
          c2v_q  <= g_line[stage-1].c2v_q;
          hard_q <= g_line[stage-1].hard_q;
          if (close && open_q[stage-1]) begin
            total_q <= total_in;
          end else begin
            total_q <= g_line[stage-1].total_q;
          end
        end
      end
    end
  end

  assign line_total0 = g_line[0].total_q;

  // ---------------------------------------------------------------------------
  // Hold tap
  // ---------------------------------------------------------------------------
  slot_meta_t                tap_meta;
  logic signed [  MSG_W-1:0] tap_c2v  [LANES] [Z];
  logic signed [TOTAL_W-1:0] tap_total[    Z];
  logic        [      Z-1:0] tap_hard;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_tap
    assign tap[stage] = meta_q[stage].valid && (hold_q[stage] == HOLD_W'(stage));
  end

  // Stage data chain, the highest tapped stage wins
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_pick
    logic signed [  MSG_W-1:0] c2v   [LANES] [Z];
    logic signed [TOTAL_W-1:0] total [    Z];
    logic        [      Z-1:0] hard;

    if (stage == 0) begin : g_first
      always_comb begin
        c2v   = g_line[0].c2v_q;
        total = g_line[0].total_q;
        hard  = g_line[0].hard_q;
      end
    end else begin : g_next
      always_comb begin
        if (tap[stage]) begin
          c2v   = g_line[stage].c2v_q;
          total = g_line[stage].total_q;
          hard  = g_line[stage].hard_q;
        end else begin
          c2v   = g_pick[stage-1].c2v;
          total = g_pick[stage-1].total;
          hard  = g_pick[stage-1].hard;
        end
      end
    end
  end

  always_comb begin
    tap_meta  = '0;
    tap_c2v   = g_pick[STAGES-1].c2v;
    tap_total = g_pick[STAGES-1].total;
    tap_hard  = g_pick[STAGES-1].hard;
    for (int unsigned s = 0; s < STAGES; s++) begin
      if (tap[s]) begin
        tap_meta = meta_q[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 5 + H: posterior
  // ---------------------------------------------------------------------------
  logic signed [POST_W-1:0] post_clamped   [Z];
  logic        [     Z-1:0] post_saturated;

  // A clamp is needed when the bits above the posterior's sign are not all
  // copies of it
  always_comb begin
    for (int unsigned j = 0; j < Z; j++) begin
      post_saturated[j] = (tap_total[j][TOTAL_W-1:POST_W-1] != '0)
          && (tap_total[j][TOTAL_W-1:POST_W-1] != '1);
      if (post_saturated[j]) begin
        post_clamped[j] = {tap_total[j][TOTAL_W-1], {(POST_W - 1) {!tap_total[j][TOTAL_W-1]}}};
      end else begin
        post_clamped[j] = tap_total[j][POST_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Posterior stage, cycle 6 + H
  // ---------------------------------------------------------------------------
  slot_meta_t                post_meta_q;
  logic signed [ POST_W-1:0] post_q       [    Z];
  logic signed [  MSG_W-1:0] post_c2v_q   [LANES] [Z];
  logic        [      Z-1:0] flip_q;
  logic signed [ WIDE_W-1:0] limit_high_q;
  logic signed [ WIDE_W-1:0] limit_low_q;
  logic        [LIMIT_W-1:0] limit;

  assign limit = code_cfg_i[tap_meta.code].limit[LIMIT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_meta_q  <= '0;
      limit_high_q <= '0;
      limit_low_q  <= '0;
    end else begin
      post_meta_q  <= tap_meta;
      limit_high_q <= $signed(WIDE_W'(limit));
      limit_low_q  <= -$signed(WIDE_W'(limit));
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_meta.valid) begin
      post_q     <= post_clamped;
      post_c2v_q <= tap_c2v;
      for (int unsigned j = 0; j < Z; j++) begin
        flip_q[j] <= tap_total[j][TOTAL_W-1] ^ tap_hard[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 6 + H: v2c and flip groups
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
  // Output stage, cycle 7 + H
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

  assign column_end    = out_meta_q.valid && out_meta_q.col_last;
  assign hd_wr_valid_o = column_end;
  assign hd_wr_tag_o   = out_meta_q.tag;
  assign hd_wr_addr_o  = out_meta_q.col;
  assign hd_wr_data_o  = hd_q;

  // ---------------------------------------------------------------------------
  // Cycle 7 + H: flip total of the pass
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
  logic continues;

  assign continues = c2v_meta_i.valid && !c2v_meta_i.col_first && c2v_meta_i.col == meta_q[0].col
      && c2v_meta_i.tag == meta_q[0].tag && c2v_meta_i.code == meta_q[0].code;

  `QLD_ASSERT_KNOWN(a_meta_valid_known, c2v_meta_i.valid)
  `QLD_ASSERT(a_hold_range, c2v_meta_i.valid |-> 32'(hold_in) <= MAX_HOLD)
  `QLD_ASSERT(a_column_back_to_back, open_q[0] |-> continues)
  `QLD_ASSERT(a_column_opened, c2v_meta_i.valid && !c2v_meta_i.col_first |-> open_q[0])
  `QLD_ASSERT(a_tap_one_slot, $onehot0(tap))
  `QLD_ASSERT(a_chan_known, c2v_meta_i.valid |-> !$isunknown(chan_c4_q))
  `QLD_ASSERT(a_flips_no_wrap, out_meta_q.valid && !out_meta_q.pass_first |-> flips_d >= flips_q)
  `QLD_ASSERT(a_flips_known, pass_flips_valid_o |-> !$isunknown(pass_flips_o))
  `QLD_ASSERT(a_hd_known, hd_wr_valid_o |-> !$isunknown(hd_wr_data_o))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `QLD_ASSERT(a_c2v_known,
                c2v_meta_i.valid && c2v_meta_i.lane[lane].valid |-> !$isunknown(c2v_i[lane]))
  end

  // A column longer than its hold allows would leave with a partial total
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_check
    `QLD_ASSERT(a_tap_column_complete, tap[stage] |-> !open_q[stage])
    `QLD_COVER(c_tap, tap[stage])
    `QLD_COVER(c_tap_split, tap[stage] && !meta_q[stage].col_last)
  end

  `QLD_COVER(c_posterior_clamped, tap_meta.valid && |post_saturated)
  `QLD_COVER(c_pass_one_slot, out_meta_q.valid && out_meta_q.pass_first && out_meta_q.pass_last)

endmodule
