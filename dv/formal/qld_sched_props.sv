// =============================================================================
// qld_sched_props.sv : pass picks and bank S ownership
// =============================================================================

`include "qld_prop.svh"

module qld_sched_props
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    // Only some fields of the structured ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    input ctx_info_t [NUM_CTX-1:0] ctx_info_o,

    input logic             admit_valid_o,
    input logic [CTX_W-1:0] admit_ctx_o,

    input logic         pass_start_o,
    input pass_cmd_t    pass_cmd_o,
    input logic         seq_ready_i,
    input slot_meta_t   slot_i,
    input logic         abandon_valid_i,
    input logic         pass_result_valid_i,
    input pass_result_t pass_result_i,

    input logic load_end_valid_i,

    input logic restore_valid_o,
    input tag_t restore_tag_o,
    input logic s_loaded_i,
    input tag_t s_loaded_tag_i,
    input logic drain_done_i,
    input logic restore_done_i,

    input logic [NUM_CTX-1:0] out_started_i,
    input logic               release_valid_i,
    input logic [  CTX_W-1:0] release_ctx_i,

    // Picks and bank state
    input logic                    fire,
    input pass_cmd_t               fire_cmd,
    input logic      [  CTX_W-1:0] pick_ctx,
    input logic      [NUM_CTX-1:0] abandon_hit,
    input logic      [NUM_CTX-1:0] load_hit,
    input logic                    take_pend_q,
    input tag_t                    take_tag_q,
    input logic                    drain_q,
    input tag_t                    drain_tag_q,
    input logic                    rest_q,
    input tag_t                    rest_tag_q,
    input logic                    hold_q,
    input tag_t                    hold_tag_q,
    input logic                    cancel_drain_q,
    input logic                    cancel_restore_q,
    input logic                    s_cancel_restore_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Passes started and not yet returned
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] running_q;
  tag_t [NUM_CTX-1:0] running_tag_q;
  logic [NUM_CTX-1:0] released_q;
  logic [NUM_CTX-1:0] done;
  logic [NUM_CTX-1:0] free;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_state
    assign done[c] = (ctx_info_o[c].state == CTX_DONE);
    assign free[c] = (ctx_info_o[c].state == CTX_FREE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= '0;
      running_tag_q <= '0;
      released_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pass_result_valid_i && pass_result_i.tag.ctx == CTX_W'(c)) begin
          running_q[c] <= 1'b0;
        end
        if (pass_start_o && pass_cmd_o.tag.ctx == CTX_W'(c)) begin
          running_q[c]     <= 1'b1;
          running_tag_q[c] <= pass_cmd_o.tag;
        end
        if (!done[c]) begin
          released_q[c] <= 1'b0;
        end else if (release_valid_i && release_ctx_i == CTX_W'(c)) begin
          released_q[c] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // The pipeline returns one result per pass and issues slots only for passes
  // in flight, qld_seq is ready when it said so a cycle before, qld_cnu
  // reports only the bank moves it was asked for and takes as long for a
  // restore as for a drain, so a restore, which starts after the drain it
  // overlaps, never ends first. The loader ends only loads
  // that run, and qld_out releases only finished jobs, once each. The started
  // flags are read only for DONE contexts and stay free.
  logic result_known;
  logic slot_known;
  logic release_known;

  always_comb begin
    result_known  = 1'b0;
    slot_known    = 1'b0;
    release_known = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pass_result_i.tag.ctx == CTX_W'(c)) begin
        result_known = running_q[c] && running_tag_q[c] == pass_result_i.tag;
      end
      if (slot_i.tag.ctx == CTX_W'(c)) begin
        slot_known = running_q[c] && running_tag_q[c] == slot_i.tag;
      end
      if (release_ctx_i == CTX_W'(c)) begin
        release_known = done[c] && !released_q[c];
      end
    end
  end

  `QLD_REQUIRE(m_result_known, !pass_result_valid_i || result_known)
  `QLD_REQUIRE(m_slot_known, !slot_i.valid || slot_known)
  `QLD_REQUIRE(m_seq_ready, !pass_start_o || seq_ready_i)
  `QLD_REQUIRE(m_loaded_asked, !s_loaded_i || (take_pend_q && s_loaded_tag_i == take_tag_q))
  `QLD_REQUIRE(m_drain_asked, !drain_done_i || drain_q || cancel_drain_q)
  `QLD_REQUIRE(m_restore_asked, !restore_done_i || rest_q || cancel_restore_q)
  `QLD_REQUIRE(m_restore_last, !restore_done_i || !drain_q || drain_done_i)
  `QLD_REQUIRE(m_abandon_chase, !abandon_valid_i || abandon_hit != '0)
  `QLD_REQUIRE(m_load_running, !load_end_valid_i || load_hit != '0)
  `QLD_REQUIRE(m_abort_range, !abort_valid_i || {1'b0, abort_queue_i} < QUEUE_LIMIT)
  `QLD_REQUIRE(m_release_done, !release_valid_i || release_known)

  // A take may meet a running restore only if the restore is cancelled in
  // that cycle, which qld_cnu sees a cycle later
  logic take_over_restore_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_over_restore_q <= 1'b0;
    end else begin
      take_over_restore_q <= fire && fire_cmd.s_take_b && rest_q && !restore_done_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs named by bank S
  // ---------------------------------------------------------------------------
  function automatic logic names_job(input ctx_info_t [NUM_CTX-1:0] info, input tag_t tag);
    logic found;
    found = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (info[c].tag == tag && info[c].state != CTX_FREE) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Picks and starts
  // ---------------------------------------------------------------------------
  logic pick_live;
  logic start_live;
  logic start_running;
  logic admit_free;

  always_comb begin
    admit_free    = 1'b0;
    pick_live     = 1'b0;
    start_live    = 1'b0;
    start_running = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (admit_ctx_o == CTX_W'(c)) begin
        admit_free = free[c];
      end
      if (pick_ctx == CTX_W'(c)) begin
        pick_live = !free[c] && !done[c] && fire_cmd.tag == ctx_info_o[c].tag;
      end
      if (pass_cmd_o.tag.ctx == CTX_W'(c)) begin
        start_live    = !free[c] && ctx_info_o[c].tag == pass_cmd_o.tag;
        start_running = running_q[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A job is admitted only to a free context, and a pass picks a live context
  // that has no pass in flight
  `QLD_PROVE(p_admit_free, !admit_valid_o || admit_free)
  `QLD_PROVE(p_pick_live, !fire || pick_live)
  `QLD_PROVE(p_start_live, !pass_start_o || start_live)
  `QLD_PROVE(p_one_pass, !pass_start_o || !start_running)

  // Bank S holds one job, and every job it names is live
  `QLD_PROVE(p_hold_alone, !hold_q || (!drain_q && !rest_q))
  `QLD_PROVE(p_drain_restore_apart, !(drain_q && rest_q) || drain_tag_q != rest_tag_q)
  `QLD_PROVE(p_restore_apart, !(restore_valid_o && drain_q) || restore_tag_o != drain_tag_q)
  `QLD_PROVE(p_take_live, !take_pend_q || names_job(ctx_info_o, take_tag_q))
  `QLD_PROVE(p_drain_live, !drain_q || names_job(ctx_info_o, drain_tag_q))
  `QLD_PROVE(p_restore_live, !rest_q || names_job(ctx_info_o, rest_tag_q))
  `QLD_PROVE(p_hold_live, !hold_q || names_job(ctx_info_o, hold_tag_q))
  `QLD_PROVE(p_from_s_held,
             !(fire && fire_cmd.f_src == FSRC_S) || (hold_q && hold_tag_q == fire_cmd.tag))
  `QLD_PROVE(p_take_s_idle, !(fire && fire_cmd.s_take_b) || (!drain_q && !take_pend_q))
  `QLD_PROVE(p_take_stops_restore, !take_over_restore_q || s_cancel_restore_o)

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_second_pass, pass_start_o && pass_cmd_o.pass == 8'd1)
  `QLD_REACH(r_start_from_s, pass_start_o && pass_cmd_o.f_src == FSRC_S)
  `QLD_REACH(r_restore_beside_drain, restore_valid_o && drain_q)
  `QLD_REACH(r_take, pass_start_o && pass_cmd_o.s_take_b)
  `QLD_REACH(r_freed_after_s, release_valid_i && hold_q)
  `QLD_REACH(r_take_over_restore, take_over_restore_q)

endmodule

bind qld_sched qld_sched_props #(
    .NUM_CTX   (NUM_CTX),
    .NUM_QUEUES(NUM_QUEUES)
) u_sched_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .abort_valid_i      (abort_valid_i),
    .abort_queue_i      (abort_queue_i),
    .ctx_info_o         (ctx_info_o),
    .admit_valid_o      (admit_valid_o),
    .admit_ctx_o        (admit_ctx_o),
    .pass_start_o       (pass_start_o),
    .pass_cmd_o         (pass_cmd_o),
    .seq_ready_i        (seq_ready_i),
    .slot_i             (slot_i),
    .abandon_valid_i    (abandon_valid_i),
    .pass_result_valid_i(pass_result_valid_i),
    .pass_result_i      (pass_result_i),
    .load_end_valid_i   (load_end_valid_i),
    .restore_valid_o    (restore_valid_o),
    .restore_tag_o      (restore_tag_o),
    .s_loaded_i         (s_loaded_i),
    .s_loaded_tag_i     (s_loaded_tag_i),
    .drain_done_i       (drain_done_i),
    .restore_done_i     (restore_done_i),
    .out_started_i      (out_started_i),
    .release_valid_i    (release_valid_i),
    .release_ctx_i      (release_ctx_i),
    .fire               (fire),
    .fire_cmd           (fire_cmd),
    .pick_ctx           (pick_ctx),
    .abandon_hit        (abandon_hit),
    .load_hit           (load_hit),
    .take_pend_q        (take_pend_q),
    .take_tag_q         (take_tag_q),
    .drain_q            (drain_q),
    .drain_tag_q        (drain_tag_q),
    .rest_q             (rest_q),
    .rest_tag_q         (rest_tag_q),
    .hold_q             (hold_q),
    .hold_tag_q         (hold_tag_q),
    .cancel_drain_q     (s_cancel_drain_o),
    .cancel_restore_q   (s_cancel_restore_o),
    .s_cancel_restore_o (s_cancel_restore_o)
);
