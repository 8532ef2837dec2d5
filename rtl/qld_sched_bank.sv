// =============================================================================
// qld_sched_bank.sv : bank B and bank S ownership
// =============================================================================

`include "qld_assert.svh"

module qld_sched_bank
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Context view
    input tag_t [NUM_CTX-1:0] ctx_tag_i,
    input logic [NUM_CTX-1:0] alive_i,
    input logic [NUM_CTX-1:0] inflight_i,
    input logic [NUM_CTX-1:0] job_end_i,
    input logic [NUM_CTX-1:0] b_drop_i,

    // Pass start, admission and staging
    input logic              fire_i,
    input tag_t              fire_tag_i,
    input fsrc_e             fire_f_src_i,
    input logic              fire_take_b_i,
    input logic  [CTX_W-1:0] pick_ctx_i,
    input logic              admit_i,
    input logic  [CTX_W-1:0] admit_ctx_i,
    input logic              stage_ok_i,
    input tag_t              stage_tag_i,
    input logic              restore_stop_i,
    input logic              quiet_i,

    // Bank state
    output logic               b_valid_o,
    output tag_t               b_tag_o,
    output logic               b_alive_o,
    output logic               take_pend_o,
    output tag_t               take_tag_o,
    output logic               drain_o,
    output tag_t               drain_tag_o,
    output logic               rest_o,
    output tag_t               rest_tag_o,
    output logic               hold_o,
    output tag_t               hold_tag_o,
    output logic [NUM_CTX-1:0] saved_o,
    output logic [NUM_CTX-1:0] s_busy_o,

    // qld_cnu
    output logic restore_valid_o,
    output tag_t restore_tag_o,
    output logic s_cancel_drain_o,
    output logic s_cancel_restore_o,
    input  logic s_loaded_i,
    input  tag_t s_loaded_tag_i,
    input  logic drain_done_i,
    input  logic restore_done_i
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic               b_valid_q;
  logic               b_valid_d;
  tag_t               b_tag_q;
  tag_t               b_tag_d;
  logic               take_pend_q;
  logic               take_pend_d;
  tag_t               take_tag_q;
  tag_t               take_tag_d;
  logic               drain_q;
  logic               drain_d;
  tag_t               drain_tag_q;
  tag_t               drain_tag_d;
  logic               rest_q;
  logic               rest_d;
  tag_t               rest_tag_q;
  tag_t               rest_tag_d;
  logic               hold_q;
  logic               hold_d;
  tag_t               hold_tag_q;
  tag_t               hold_tag_d;
  logic               mixed_q;
  logic               mixed_d;
  logic [NUM_CTX-1:0] saved_q;
  logic [NUM_CTX-1:0] saved_d;
  logic               cancel_drain_d;
  logic               cancel_drain_q;
  logic               cancel_restore_d;
  logic               cancel_restore_q;
  logic               restore_valid_q;
  tag_t               restore_tag_q;

  assign b_valid_o          = b_valid_q;
  assign b_tag_o            = b_tag_q;
  assign take_pend_o        = take_pend_q;
  assign take_tag_o         = take_tag_q;
  assign drain_o            = drain_q;
  assign drain_tag_o        = drain_tag_q;
  assign rest_o             = rest_q;
  assign rest_tag_o         = rest_tag_q;
  assign hold_o             = hold_q;
  assign hold_tag_o         = hold_tag_q;
  assign saved_o            = saved_q;
  assign restore_valid_o    = restore_valid_q;
  assign restore_tag_o      = restore_tag_q;
  assign s_cancel_drain_o   = cancel_drain_q;
  assign s_cancel_restore_o = cancel_restore_q;

  // ---------------------------------------------------------------------------
  // Liveness of the jobs that banks B and S name
  // ---------------------------------------------------------------------------
  logic b_alive;
  logic take_alive;
  logic drain_decided;

  always_comb begin
    b_alive       = 1'b0;
    take_alive    = 1'b0;
    drain_decided = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (b_tag_q == ctx_tag_i[c] && alive_i[c]) begin
        b_alive = b_valid_q;
      end
      if (take_tag_q == ctx_tag_i[c] && alive_i[c]) begin
        take_alive = 1'b1;
      end
      if (drain_tag_q.ctx == CTX_W'(c)) begin
        drain_decided = !inflight_i[c];
      end
    end
  end

  assign b_alive_o = b_alive;

  // ---------------------------------------------------------------------------
  // Restore start
  // ---------------------------------------------------------------------------
  // A restore starts only in a quiet cycle, one with no pass start, pass
  // result, take, abort or load end, because any of those can end a job and
  // cancel a transfer. The staged context must not already be in S.
  logic stage_in_s;
  logic stage_settled;
  logic restore_go;

  assign stage_in_s = (hold_q && hold_tag_q == stage_tag_i)
                   || (drain_q && drain_tag_q == stage_tag_i);

  assign stage_settled = !take_pend_q && !rest_q && !cancel_drain_q && !cancel_restore_q
                         && quiet_i && !s_loaded_i && (!drain_q || drain_decided);

  assign restore_go = stage_settled && stage_ok_i && !stage_in_s;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    b_valid_d        = b_valid_q;
    b_tag_d          = b_tag_q;
    take_pend_d      = take_pend_q;
    take_tag_d       = take_tag_q;
    drain_d          = drain_q;
    drain_tag_d      = drain_tag_q;
    rest_d           = rest_q;
    rest_tag_d       = rest_tag_q;
    hold_d           = hold_q;
    hold_tag_d       = hold_tag_q;
    mixed_d          = mixed_q;
    saved_d          = saved_q;
    cancel_drain_d   = 1'b0;
    cancel_restore_d = 1'b0;

    // S takes B
    if (s_loaded_i) begin
      take_pend_d = 1'b0;
      hold_d      = 1'b0;
      mixed_d     = 1'b0;
      if (take_alive) begin
        drain_d     = 1'b1;
        drain_tag_d = take_tag_q;
      end else begin
        cancel_drain_d = 1'b1;
      end
    end

    // A drain keeps a clean copy in S only if no restore shared the chain
    if (drain_done_i && drain_q) begin
      drain_d = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (drain_tag_q == ctx_tag_i[c]) begin
          saved_d[c] = 1'b1;
        end
      end
      if (!rest_q && !mixed_q) begin
        hold_d     = 1'b1;
        hold_tag_d = drain_tag_q;
      end
    end

    if (restore_done_i && rest_q) begin
      rest_d     = 1'b0;
      hold_d     = 1'b1;
      hold_tag_d = rest_tag_q;
    end

    // Job ends, against the S state of this cycle including the events above
    for (int c = 0; c < NUM_CTX; c++) begin
      if (job_end_i[c]) begin
        if ((drain_q && !drain_done_i && drain_tag_q == ctx_tag_i[c])
            || (s_loaded_i && take_alive && take_tag_q == ctx_tag_i[c])) begin
          cancel_drain_d = 1'b1;
        end
        if (rest_q && !restore_done_i && rest_tag_q == ctx_tag_i[c]) begin
          cancel_restore_d = 1'b1;
        end
        if (hold_d && hold_tag_d == ctx_tag_i[c]) begin
          hold_d = 1'b0;
        end
      end
      if (b_drop_i[c] && b_valid_q && b_tag_q == ctx_tag_i[c]) begin
        b_valid_d = 1'b0;
      end
    end

    // A latency pass 0 is waiting for S
    if (restore_stop_i && rest_q && !restore_done_i) begin
      cancel_restore_d = 1'b1;
    end

    if (cancel_drain_d) begin
      drain_d = 1'b0;
    end
    if (cancel_restore_d) begin
      rest_d = 1'b0;
    end

    if (restore_go) begin
      rest_d     = 1'b1;
      rest_tag_d = stage_tag_i;
      hold_d     = 1'b0;
      mixed_d    = drain_d;
    end

    // Pass start
    if (fire_i) begin
      if (fire_f_src_i == FSRC_S) begin
        hold_d = 1'b0;
      end
      if (fire_take_b_i) begin
        take_pend_d = 1'b1;
        take_tag_d  = b_tag_q;
      end
      b_valid_d = 1'b1;
      b_tag_d   = fire_tag_i;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pick_ctx_i == CTX_W'(c)) begin
          saved_d[c] = 1'b0;
        end
      end
    end

    if (admit_i) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (admit_ctx_i == CTX_W'(c)) begin
          saved_d[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q        <= 1'b0;
      b_tag_q          <= '0;
      take_pend_q      <= 1'b0;
      take_tag_q       <= '0;
      drain_q          <= 1'b0;
      drain_tag_q      <= '0;
      rest_q           <= 1'b0;
      rest_tag_q       <= '0;
      hold_q           <= 1'b0;
      hold_tag_q       <= '0;
      mixed_q          <= 1'b0;
      saved_q          <= '0;
      cancel_drain_q   <= 1'b0;
      cancel_restore_q <= 1'b0;
      restore_valid_q  <= 1'b0;
      restore_tag_q    <= '0;
    end else begin
      b_valid_q        <= b_valid_d;
      b_tag_q          <= b_tag_d;
      take_pend_q      <= take_pend_d;
      take_tag_q       <= take_tag_d;
      drain_q          <= drain_d;
      drain_tag_q      <= drain_tag_d;
      rest_q           <= rest_d;
      rest_tag_q       <= rest_tag_d;
      hold_q           <= hold_d;
      hold_tag_q       <= hold_tag_d;
      mixed_q          <= mixed_d;
      saved_q          <= saved_d;
      cancel_drain_q   <= cancel_drain_d;
      cancel_restore_q <= cancel_restore_d;
      restore_valid_q  <= restore_go;
      if (restore_go) begin
        restore_tag_q <= stage_tag_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Contexts that S still names
  // ---------------------------------------------------------------------------
  // A cancel blocks the save access of the cycle it reaches qld_cnu, so a
  // context is held until both cancel cycles have passed.
  logic cancel_any;

  assign cancel_any = cancel_drain_d || cancel_restore_d || cancel_drain_q || cancel_restore_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_busy
    assign s_busy_o[c] = (take_pend_q && take_tag_q == ctx_tag_i[c])
                      || (drain_q && drain_tag_q == ctx_tag_i[c])
                      || (rest_q && rest_tag_q == ctx_tag_i[c])
                      || (hold_q && hold_tag_q == ctx_tag_i[c]) || cancel_any;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic rest_busy;

  assign rest_busy = rest_q && !cancel_restore_d && !restore_done_i;

  `QLD_ASSERT(a_loaded_expected, s_loaded_i |-> take_pend_q && s_loaded_tag_i == take_tag_q)
  `QLD_ASSERT(a_drain_expected, drain_done_i |-> drain_q || cancel_drain_q)
  `QLD_ASSERT(a_restore_expected, restore_done_i |-> rest_q || cancel_restore_q)
  `QLD_ASSERT(a_take_s_free, fire_i && fire_take_b_i |-> !drain_q && !take_pend_q && !rest_busy)
  `QLD_ASSERT(a_fsrc_s_clean,
              fire_i && fire_f_src_i == FSRC_S |-> hold_q && hold_tag_q == fire_tag_i)
  `QLD_ASSERT(a_restore_not_drain, restore_go |-> !(drain_q && drain_tag_q == stage_tag_i))
  `QLD_ASSERT(a_restore_idle, restore_go |-> !rest_q && !take_pend_q)
  `QLD_ASSERT(a_restore_not_cancelled, restore_go |-> !cancel_restore_d)
  `QLD_ASSERT(a_hold_alone, hold_q |-> !drain_q && !rest_q)
  `QLD_ASSERT(a_hold_not_b, !(hold_q && b_valid_q && hold_tag_q == b_tag_q))
  `QLD_ASSERT(a_cancel_alone, !((s_cancel_drain_o || s_cancel_restore_o) && restore_valid_o))
  `QLD_ASSERT(a_cancel_drain_running, s_cancel_drain_o |-> $past(drain_q || s_loaded_i))
  `QLD_ASSERT(a_cancel_restore_running, s_cancel_restore_o |-> $past(rest_q))
  `QLD_ASSERT_KNOWN(a_restore_known, restore_valid_o)
  `QLD_ASSERT_KNOWN(a_cancel_drain_known, s_cancel_drain_o)
  `QLD_ASSERT_KNOWN(a_cancel_restore_known, s_cancel_restore_o)
  `QLD_COVER(c_overlap, restore_go && drain_q)
  `QLD_COVER(c_cancel_drain, s_cancel_drain_o)
  `QLD_COVER(c_cancel_restore, s_cancel_restore_o)
  `QLD_COVER(c_cancel_drain_keep_restore, s_cancel_drain_o && rest_q)
  `QLD_COVER(c_cancel_restore_keep_drain, s_cancel_restore_o && drain_q)
  `QLD_COVER(c_restore_stopped, restore_stop_i && rest_q && !restore_done_i)

endmodule
