// =============================================================================
// qld_cover_seq.sv : cover points on the sequencer ports
// =============================================================================

`include "qld_assert.svh"

module qld_cover_seq
  import qld_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input code_cfg_t  [CODE_SLOTS-1:0] code_cfg_i,
    input slot_meta_t                  slot_o
);

  localparam int unsigned SPAN_W = 3;

  // ---------------------------------------------------------------------------
  // Passes by split-column hold
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0] hold;
  logic              pass_begin;

  assign hold       = code_cfg_i[slot_o.code].hold;
  assign pass_begin = slot_o.valid && slot_o.pass_first;

  `QLD_COVER(cp_hold_0, pass_begin && hold == 3'd0)
  `QLD_COVER(cp_hold_1, pass_begin && hold == 3'd1)
  `QLD_COVER(cp_hold_2, pass_begin && hold == 3'd2)
  `QLD_COVER(cp_hold_3, pass_begin && hold == 3'd3)
  `QLD_COVER(cp_hold_4, pass_begin && hold == 3'd4)

  // ---------------------------------------------------------------------------
  // Columns by issued slots
  // ---------------------------------------------------------------------------
  logic [SPAN_W-1:0] span_q;
  logic [SPAN_W-1:0] span;
  logic              column_end;

  assign span       = slot_o.col_first ? SPAN_W'(1) : span_q + 1'b1;
  assign column_end = slot_o.valid && slot_o.col_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
    end else if (slot_o.valid) begin
      span_q <= span;
    end
  end

  `QLD_COVER(cp_column_1, column_end && span == 3'd1)
  `QLD_COVER(cp_column_2, column_end && span == 3'd2)
  `QLD_COVER(cp_column_3, column_end && span == 3'd3)
  `QLD_COVER(cp_column_4, column_end && span == 3'd4)
  `QLD_COVER(cp_column_5, column_end && span == 3'd5)

endmodule

bind qld_seq qld_cover_seq u_cover_seq (.*);
