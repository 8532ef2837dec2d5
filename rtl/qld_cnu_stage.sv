// =============================================================================
// qld_cnu_stage.sv : bank S chain, take, drain and restore
// =============================================================================

`include "qld_assert.svh"

module qld_cnu_stage
  import qld_pkg::*;
#(
    parameter  int unsigned Z           = 256,
    parameter  int unsigned MSG_W       = 5,
    parameter  int unsigned MAX_ROWS    = 20,
    localparam int unsigned BANK_W      = MAX_ROWS * Z * check_state_width(MSG_W),
    localparam int unsigned SAVE_CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS),
    localparam int unsigned SAVE_AW     = clog2_min1(SAVE_CHUNKS)
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Take of bank B
    input  logic              issue_valid_i,
    input  logic              take_request_i,
    input  logic              acc_valid_i,
    input  tag_t              b_tag_i,
    input  logic [BANK_W-1:0] bank_b_i,
    output logic [BANK_W-1:0] bank_s_o,
    output logic              s_holds_o,
    output tag_t              s_owner_o,

    // Control
    input  logic restore_valid_i,
    input  tag_t restore_tag_i,
    input  logic s_cancel_drain_i,
    input  logic s_cancel_restore_i,
    output logic s_loaded_o,
    output tag_t s_loaded_tag_o,
    output logic drain_done_o,
    output logic restore_done_o,

    // Save RAM port
    output logic               save_wr_valid_o,
    output tag_t               save_wr_tag_o,
    output logic [SAVE_AW-1:0] save_wr_addr_o,
    output logic [ SAVE_W-1:0] save_wr_data_o,
    output logic               save_rd_valid_o,
    output tag_t               save_rd_tag_o,
    output logic [SAVE_AW-1:0] save_rd_addr_o,
    input  logic [ SAVE_W-1:0] save_rd_data_i
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CHAIN_W = SAVE_CHUNKS * SAVE_W;
  localparam int unsigned FLIGHT_MAX = ST_ACC + MAX_HOLD + 1;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);

  localparam logic [SAVE_AW-1:0] LAST_CHUNK = SAVE_AW'(SAVE_CHUNKS - 1);

  // ---------------------------------------------------------------------------
  // Take timing
  // ---------------------------------------------------------------------------
  // S takes B in the cycle after the last accumulate of every slot issued
  // before the first slot that asks for the take, and never earlier than the
  // cycle after that slot issues. The outgoing pass therefore fixes the time,
  // whatever the hold of the incoming code.
  logic [FLIGHT_W-1:0] flight_d;
  logic [FLIGHT_W-1:0] flight_q;
  logic                take_pend_d;
  logic                take_pend_q;
  logic [FLIGHT_W-1:0] take_wait_d;
  logic [FLIGHT_W-1:0] take_wait_q;
  logic                take_q;

  always_comb begin
    flight_d    = flight_q + FLIGHT_W'(issue_valid_i) - FLIGHT_W'(acc_valid_i);
    take_pend_d = take_pend_q && !take_q;
    take_wait_d = take_wait_q;
    if (take_pend_q && acc_valid_i && take_wait_q != '0) begin
      take_wait_d = take_wait_q - 1'b1;
    end
    if (take_request_i) begin
      take_pend_d = 1'b1;
      take_wait_d = flight_q - FLIGHT_W'(acc_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q    <= '0;
      take_pend_q <= 1'b0;
      take_wait_q <= '0;
      take_q      <= 1'b0;
    end else begin
      flight_q    <= flight_d;
      take_pend_q <= take_pend_d;
      take_wait_q <= take_wait_d;
      take_q      <= take_pend_d && take_wait_d == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain and restore sequencing
  // ---------------------------------------------------------------------------
  logic               drain_active_d;
  logic               drain_active_q;
  logic [SAVE_AW-1:0] drain_index_d;
  logic [SAVE_AW-1:0] drain_index_q;
  tag_t               drain_tag_d;
  tag_t               drain_tag_q;
  logic               drain_finish;
  logic               drain_done_q;

  logic               restore_read_d;
  logic               restore_read_q;
  logic [SAVE_AW-1:0] restore_index_d;
  logic [SAVE_AW-1:0] restore_index_q;
  tag_t               restore_tag_d;
  tag_t               restore_tag_q;
  logic               restore_read_last;
  logic               restore_fill_q;
  logic               restore_fill_last_q;
  logic               restore_busy;
  logic               restore_done_q;
  logic               chain_fill;
  logic               chain_shift;

  logic               s_loaded_q;
  tag_t               s_loaded_tag_q;
  logic               s_holds_d;
  logic               s_holds_q;
  tag_t               s_owner_d;
  tag_t               s_owner_q;

  // A cancel acts on the transfer already running. A take or a restore
  // request in the same cycle still starts, because it names new state.
  always_comb begin
    drain_finish   = drain_active_q && (drain_index_q == LAST_CHUNK) && !s_cancel_drain_i;
    drain_active_d = drain_active_q;
    drain_index_d  = drain_index_q;
    drain_tag_d    = drain_tag_q;
    if (take_q) begin
      drain_active_d = 1'b1;
      drain_index_d  = '0;
      drain_tag_d    = b_tag_i;
    end else if (s_cancel_drain_i || drain_finish) begin
      drain_active_d = 1'b0;
    end else if (drain_active_q) begin
      drain_index_d = drain_index_q + 1'b1;
    end
  end

  always_comb begin
    restore_read_last = restore_read_q && (restore_index_q == LAST_CHUNK);
    restore_read_d    = restore_read_q;
    restore_index_d   = restore_index_q;
    restore_tag_d     = restore_tag_q;
    if (restore_valid_i) begin
      restore_read_d  = 1'b1;
      restore_index_d = '0;
      restore_tag_d   = restore_tag_i;
    end else if (s_cancel_restore_i || restore_read_last) begin
      restore_read_d = 1'b0;
    end else if (restore_read_q) begin
      restore_index_d = restore_index_q + 1'b1;
    end
  end

  assign restore_busy = restore_read_q || restore_fill_q;
  assign chain_fill   = restore_fill_q && !s_cancel_restore_i;
  assign chain_shift  = drain_active_q || restore_fill_q;

  // Contents of S: either cancel leaves nothing usable, and a finished
  // restore or a take leaves one whole context, in order once a drain ends
  always_comb begin
    s_holds_d = s_holds_q;
    s_owner_d = s_owner_q;
    if (s_cancel_drain_i || s_cancel_restore_i) begin
      s_holds_d = 1'b0;
    end
    if (chain_fill && restore_fill_last_q) begin
      s_holds_d = 1'b1;
      s_owner_d = restore_tag_q;
    end
    if (take_q) begin
      s_holds_d = 1'b1;
      s_owner_d = b_tag_i;
    end
    if (restore_valid_i) begin
      s_holds_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q      <= 1'b0;
      drain_index_q       <= '0;
      drain_tag_q         <= '0;
      drain_done_q        <= 1'b0;
      restore_read_q      <= 1'b0;
      restore_index_q     <= '0;
      restore_tag_q       <= '0;
      restore_fill_q      <= 1'b0;
      restore_fill_last_q <= 1'b0;
      restore_done_q      <= 1'b0;
      s_loaded_q          <= 1'b0;
      s_loaded_tag_q      <= '0;
      s_holds_q           <= 1'b0;
      s_owner_q           <= '0;
    end else begin
      drain_active_q      <= drain_active_d;
      drain_index_q       <= drain_index_d;
      drain_tag_q         <= drain_tag_d;
      drain_done_q        <= drain_finish;
      restore_read_q      <= restore_read_d;
      restore_index_q     <= restore_index_d;
      restore_tag_q       <= restore_tag_d;
      restore_fill_q      <= save_rd_valid_o;
      restore_fill_last_q <= restore_read_last;
      restore_done_q      <= chain_fill && restore_fill_last_q;
      s_loaded_q          <= take_q;
      s_holds_q           <= s_holds_d;
      s_owner_q           <= s_owner_d;
      if (take_q) begin
        s_loaded_tag_q <= b_tag_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain
  // ---------------------------------------------------------------------------
  // The chain shifts toward chunk 0. A take loads it in flat order, and a
  // drain recirculates the head, so after SAVE_CHUNKS shifts the context is
  // back in order. A restore fill replaces only chunks the drain has written.
  logic [SAVE_CHUNKS-1:0][SAVE_W-1:0] chain_q;

  always_ff @(posedge clk_i) begin
    if (take_q) begin
      chain_q <= CHAIN_W'(bank_b_i);
    end else if (chain_shift) begin
      for (int k = 0; k < SAVE_CHUNKS - 1; k++) begin
        chain_q[k] <= chain_q[k+1];
      end
      chain_q[SAVE_CHUNKS-1] <= restore_fill_q ? save_rd_data_i : chain_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign bank_s_o        = BANK_W'(chain_q);
  assign s_holds_o       = s_holds_q && !drain_active_q;
  assign s_owner_o       = s_owner_q;
  assign s_loaded_o      = s_loaded_q;
  assign s_loaded_tag_o  = s_loaded_tag_q;
  assign drain_done_o    = drain_done_q;
  assign restore_done_o  = restore_done_q;

  // A cancel also blocks the save access of its own cycle, so the context
  // can be freed in that cycle without a late write or read
  assign save_wr_valid_o = drain_active_q && !s_cancel_drain_i;
  assign save_wr_tag_o   = drain_tag_q;
  assign save_wr_addr_o  = drain_index_q;
  assign save_wr_data_o  = chain_q[0];

  assign save_rd_valid_o = restore_read_q && !s_cancel_restore_i;
  assign save_rd_tag_o   = restore_tag_q;
  assign save_rd_addr_o  = restore_index_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic drain_continues;

  assign drain_continues = drain_active_q && !drain_finish && !s_cancel_drain_i;

  `QLD_ASSERT_KNOWN(a_take_request_known, take_request_i)
  `QLD_ASSERT_KNOWN(a_restore_known, restore_valid_i)
  `QLD_ASSERT_KNOWN(a_cancel_drain_known, s_cancel_drain_i)
  `QLD_ASSERT_KNOWN(a_cancel_restore_known, s_cancel_restore_i)
  `QLD_ASSERT_KNOWN(a_save_wr_known, save_wr_valid_o)
  `QLD_ASSERT_KNOWN(a_save_rd_known, save_rd_valid_o)

  // Take timing
  `QLD_ASSERT(a_flight_count, flight_q <= FLIGHT_W'(FLIGHT_MAX))
  `QLD_ASSERT(a_flight_under, !acc_valid_i || flight_q != '0)
  `QLD_ASSERT(a_take_request_once, !take_request_i || !take_pend_q || take_q)
  `QLD_ASSERT(a_take_wait_count, !take_pend_q || take_wait_q <= flight_q)

  // Moves into and out of S
  `QLD_ASSERT(a_take_drain_done, !take_q || !drain_active_q || drain_index_q == LAST_CHUNK)
  `QLD_ASSERT(a_take_restore_idle, !take_q || !restore_busy)
  `QLD_ASSERT(a_restore_idle, !restore_valid_i || !restore_busy || s_cancel_restore_i)
  `QLD_ASSERT(a_restore_not_drain,
              !restore_valid_i || !drain_continues || restore_tag_i.ctx != drain_tag_q.ctx)
  `QLD_ASSERT(a_restore_not_taken, !restore_valid_i || !take_q || restore_tag_i.ctx != b_tag_i.ctx)
  `QLD_ASSERT(a_save_ports_apart,
              !save_wr_valid_o || !save_rd_valid_o || save_wr_tag_o.ctx != save_rd_tag_o.ctx)

  `QLD_COVER(c_take, take_q)
  `QLD_COVER(c_take_waits, take_request_i && take_wait_d != '0)
  `QLD_COVER(c_take_on_last_chunk, take_q && drain_active_q)
  `QLD_COVER(c_restore_in_drain, restore_valid_i && drain_active_q)
  `QLD_COVER(c_cancel_drain, s_cancel_drain_i && drain_active_q)
  `QLD_COVER(c_cancel_restore, s_cancel_restore_i && restore_busy)
  `QLD_COVER(c_cancel_drain_in_restore, s_cancel_drain_i && drain_active_q && restore_busy)
  `QLD_COVER(c_cancel_restore_in_drain, s_cancel_restore_i && drain_active_q && restore_busy)
`endif

endmodule
