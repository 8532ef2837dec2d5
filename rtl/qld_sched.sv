// =============================================================================
// qld_sched.sv : context table, admission, pass picks and bank S
// =============================================================================

`include "qld_assert.svh"

module qld_sched
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue heads and configuration
    input  logic       [NUM_QUEUES-1:0]            head_valid_i,
    input  desc_t      [NUM_QUEUES-1:0]            head_desc_i,
    input  logic       [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_i,
    input  reason_e    [NUM_QUEUES-1:0]            head_reason_i,
    output logic       [NUM_QUEUES-1:0]            head_pop_o,
    input  queue_cfg_t [NUM_QUEUES-1:0]            queue_cfg_i,
    input  code_cfg_t  [CODE_SLOTS-1:0]            code_cfg_i,
    input  sched_cfg_t                             sched_cfg_i,

    // Queue abort
    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    // Context table and code slots in use
    output ctx_info_t [   NUM_CTX-1:0] ctx_info_o,
    output logic      [CODE_SLOTS-1:0] code_busy_o,

    // Admission
    output logic             admit_valid_o,
    output logic [CTX_W-1:0] admit_ctx_o,
    output logic [TBL_W-1:0] admit_tbl_o,

    // Sense requests
    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o,

    // Load progress and end
    input logic    [NUM_CTX-1:0][COL_W-1:0] load_cols_i,
    input logic                             load_end_valid_i,
    input tag_t                             load_end_tag_i,
    input reason_e                          load_end_reason_i,

    // Passes
    output logic         pass_start_o,
    output pass_cmd_t    pass_cmd_o,
    input  logic         seq_ready_i,
    input  logic         seq_ready_next_i,
    // Only the valid, tag, pass and first-slot fields of the issued slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_meta_t   slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         give_up_i,
    input  logic         abandon_valid_i,
    input  tag_t         abandon_tag_i,
    input  logic         pass_result_valid_i,
    input  pass_result_t pass_result_i,

    // Bank S
    output logic restore_valid_o,
    output tag_t restore_tag_o,
    output logic s_cancel_drain_o,
    output logic s_cancel_restore_o,
    input  logic s_loaded_i,
    input  tag_t s_loaded_tag_i,
    input  logic drain_done_i,
    input  logic restore_done_i,

    // Output progress and release
    input logic [NUM_CTX-1:0] out_started_i,
    input logic               release_valid_i,
    input logic [  CTX_W-1:0] release_ctx_i,

    // Counters, deficits and tokens
    input  logic                                  perf_snapshot_i,
    input  logic                                  perf_clear_i,
    output perf_t                                 perf_o,
    output logic  [NUM_QUEUES-1:0][   PERF_W-1:0] charged_o,
    output logic  [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o,
    output logic  [   TOKEN_W+1:0]                tokens_o,
    output logic                                  reserve_effect_o
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             found;
    logic [CTX_W-1:0] index;
  } ctx_pick_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ctx_info_t [NUM_CTX-1:0] ctx_q;
  ctx_info_t [NUM_CTX-1:0] ctx_d;
  logic      [NUM_CTX-1:0] inflight_q;
  logic      [NUM_CTX-1:0] inflight_d;
  logic      [NUM_CTX-1:0] release_pend_q;
  logic      [NUM_CTX-1:0] release_pend_d;

  // Chasing: a chased pass runs, a chase was given up, a result is void
  logic      [NUM_CTX-1:0] chase_q;
  logic      [NUM_CTX-1:0] chase_d;
  logic      [NUM_CTX-1:0] gave_up_q;
  logic      [NUM_CTX-1:0] gave_up_d;
  logic      [NUM_CTX-1:0] discard_q;
  logic      [NUM_CTX-1:0] discard_d;
  logic      [NUM_CTX-1:0] occupied_q;
  logic      [NUM_CTX-1:0] occupied_d;

  // Queue abort waiting for a pass or a load to end
  logic      [NUM_CTX-1:0] abort_q;
  logic      [NUM_CTX-1:0] abort_d;

  // Banks B and S, kept in qld_sched_bank
  logic                    b_valid_q;
  tag_t                    b_tag_q;
  logic                    b_alive;
  logic                    take_pend_q;
  tag_t                    take_tag_q;
  logic                    drain_q;
  tag_t                    drain_tag_q;
  logic                    rest_q;
  tag_t                    rest_tag_q;
  logic                    hold_q;
  tag_t                    hold_tag_q;
  logic      [NUM_CTX-1:0] saved_q;
  logic      [NUM_CTX-1:0] s_busy;

  assign ctx_info_o = ctx_q;

  // ---------------------------------------------------------------------------
  // Context decode
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] is_free;
  logic [NUM_CTX-1:0] is_loading;
  logic [NUM_CTX-1:0] is_ready;
  logic [NUM_CTX-1:0] is_decoding;
  logic [NUM_CTX-1:0] is_done;
  logic [NUM_CTX-1:0] alive;
  logic [NUM_CTX-1:0] at_cap_q;
  logic [NUM_CTX-1:0] result_hit;
  logic [NUM_CTX-1:0] discard_hit;
  logic [NUM_CTX-1:0] decide_hit;
  logic [NUM_CTX-1:0] stall_now;
  logic [NUM_CTX-1:0] first_pass;
  logic [NUM_CTX-1:0] cont_now;
  logic [NUM_CTX-1:0] end_now;
  logic [NUM_CTX-1:0] abandon_hit;
  logic [NUM_CTX-1:0] release_hit;
  logic [NUM_CTX-1:0] load_hit;
  logic [NUM_CTX-1:0] abort_hit;
  logic [NUM_CTX-1:0] abort_end;
  logic               syn_zero;
  logic               load_failed;

  assign syn_zero    = (pass_result_i.syn_weight == '0);
  assign load_failed = (load_end_reason_i != REASON_NONE);

  // A chased pass keeps its context LOADING, so a running chase counts as
  // live state for the bank moves until it is given up
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_decode
    assign is_free[c] = (ctx_q[c].state == CTX_FREE);
    assign is_loading[c] = (ctx_q[c].state == CTX_LOADING);
    assign is_ready[c] = (ctx_q[c].state == CTX_READY);
    assign is_decoding[c] = (ctx_q[c].state == CTX_DECODING);
    assign is_done[c] = (ctx_q[c].state == CTX_DONE);
    assign alive[c] = is_decoding[c] || (chase_q[c] && !give_up_i);
    assign result_hit[c]  = pass_result_valid_i && (pass_result_i.tag == ctx_q[c].tag)
                            && inflight_q[c];
    // A chased pass can finish before its load ends only when the load failed
    // and the loader marked every column written, so its result is void
    assign discard_hit[c] = result_hit[c] && (discard_q[c] || is_loading[c]);
    assign decide_hit[c] = result_hit[c] && !discard_q[c] && !is_loading[c];
    assign first_pass[c] = (ctx_q[c].pass == '0);
    assign abort_hit[c] = abort_valid_i && (abort_queue_i == ctx_q[c].queue) && !is_free[c];
    assign abort_end[c] = abort_q[c] || abort_hit[c];
    assign end_now[c] = decide_hit[c] && (syn_zero || at_cap_q[c] || stall_now[c] || abort_end[c]);
    assign cont_now[c] = decide_hit[c] && !end_now[c];
    assign abandon_hit[c] = abandon_valid_i && (abandon_tag_i == ctx_q[c].tag) && chase_q[c];
    assign release_hit[c] = release_valid_i && (release_ctx_i == CTX_W'(c));
    assign load_hit[c]    = load_end_valid_i && (load_end_tag_i == ctx_q[c].tag)
                            && (ctx_q[c].state == CTX_LOADING);
  end

  // ---------------------------------------------------------------------------
  // Fair share and pick order
  // ---------------------------------------------------------------------------
  // A context is occupied from the first slot of its first pass to its
  // final decision. A chased pass that is given up does not count.
  logic   [   NUM_CTX-1:0]                 first_slot;
  logic   [   NUM_CTX-1:0]                 occupied_now;
  logic   [   NUM_CTX-1:0][   NUM_CTX-1:0] ctx_ahead;
  logic   [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead;
  logic   [   NUM_CTX-1:0]                 urgent;
  logic   [   NUM_CTX-1:0][   NUM_CTX-1:0] owed;
  logic   [   NUM_CTX-1:0]                 keep_q;
  logic                                    held_pass;
  logic   [     CTX_W-1:0]                 pass_last_q;
  logic   [   QUEUE_W-1:0]                 adm_last;
  admit_t                                  admission;
  logic   [NUM_QUEUES-1:0]                 share_backlog;
  logic   [NUM_QUEUES-1:0]                 share_owed;
  logic   [NUM_QUEUES-1:0]                 share_at_limit;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_occupied
    assign first_slot[c] = slot_i.valid && slot_i.pass_first && (slot_i.pass == '0)
                           && (slot_i.tag == ctx_q[c].tag);
  end

  assign occupied_now = occupied_q | first_slot;

  qld_share #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_share (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_cfg_i    (queue_cfg_i),
      .code_cfg_i     (code_cfg_i),
      .sched_cfg_i    (sched_cfg_i),
      .ctx_info_i     (ctx_q),
      .head_valid_i   (head_valid_i),
      .slot_i         (slot_i),
      .occupied_i     (occupied_now),
      .pass_last_i    (pass_last_q),
      .adm_last_i     (adm_last),
      .ctx_ahead_o    (ctx_ahead),
      .queue_ahead_o  (queue_ahead),
      .ctx_urgent_o   (urgent),
      .ctx_owed_o     (owed),
      .keep_i         (keep_q),
      .held_pass_i    (held_pass),
      .tokens_o       (tokens_o),
      .backlog_o      (share_backlog),
      .owed_o         (share_owed),
      .at_limit_o     (share_at_limit),
      .perf_snapshot_i(perf_snapshot_i),
      .perf_clear_i   (perf_clear_i),
      .perf_o         (perf_o),
      .charged_o      (charged_o),
      .deficit_o      (deficit_o)
  );

  // The winner is the candidate that no other candidate is ahead of
  function automatic logic [NUM_CTX-1:0] ctx_wins(input logic [NUM_CTX-1:0] cand);
    logic [NUM_CTX-1:0] win;
    for (int i = 0; i < NUM_CTX; i++) begin
      win[i] = cand[i];
      for (int j = 0; j < NUM_CTX; j++) begin
        if (j != i && cand[j] && !ctx_ahead[i][j]) begin
          win[i] = 1'b0;
        end
      end
    end
    return win;
  endfunction

  function automatic ctx_pick_t ctx_encode(input logic [NUM_CTX-1:0] win);
    ctx_pick_t pick;
    pick = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (win[i]) begin
        pick.found = 1'b1;
        pick.index = pick.index | CTX_W'(i);
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  qld_admit #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_admit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (head_valid_i),
      .head_desc_i     (head_desc_i),
      .head_seq_i      (head_seq_i),
      .head_reason_i   (head_reason_i),
      .head_pop_o      (head_pop_o),
      .queue_cfg_i     (queue_cfg_i),
      .code_cfg_i      (code_cfg_i),
      .abort_valid_i   (abort_valid_i),
      .abort_queue_i   (abort_queue_i),
      .reserve_i       (sched_cfg_i.reserve),
      .reserve_effect_o(reserve_effect_o),
      .ctx_info_i      (ctx_q),
      .backlog_i       (share_backlog),
      .owed_i          (share_owed),
      .at_limit_i      (share_at_limit),
      .queue_ahead_i   (queue_ahead),
      .adm_last_o      (adm_last),
      .admission_o     (admission),
      .admit_valid_o   (admit_valid_o),
      .admit_ctx_o     (admit_ctx_o),
      .admit_tbl_o     (admit_tbl_o),
      .sreq_valid_o    (sreq_valid_o),
      .sreq_ready_i    (sreq_ready_i),
      .sreq_o          (sreq_o)
  );

  // ---------------------------------------------------------------------------
  // Pass candidates
  // ---------------------------------------------------------------------------
  // A pass may start from F = B (same context again), F = S (the clean copy
  // in S is this context's newest state) or with no F (pass 0). A pass that
  // leaves live state in B behind makes S take it at cycle 9 of its first
  // slot, so S must then be idle with nothing pending. A latency-class hard
  // job still loading may chase its load once its first column is written.
  // Bulk jobs do not chase: with a one-port channel RAM a chase runs at half
  // rate and ends no earlier than a pass started after the load.
  logic [NUM_CTX-1:0] cand_self;
  logic [NUM_CTX-1:0] cand_stage;
  logic [NUM_CTX-1:0] cand_new;
  logic [NUM_CTX-1:0] chase_ok;
  logic [NUM_CTX-1:0] cand_chase;
  logic [NUM_CTX-1:0] cand_base;
  logic [NUM_CTX-1:0] cand_all;
  logic [NUM_CTX-1:0] cand;
  logic [NUM_CTX-1:0] held;
  logic               s_free_for_take;
  logic               latency_first;

  assign s_free_for_take = !drain_q && !take_pend_q && (!rest_q || latency_first);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cand
    logic b_is_this;
    logic hold_is_this;

    assign b_is_this = b_valid_q && (b_tag_q == ctx_q[c].tag);
    assign hold_is_this = hold_q && (hold_tag_q == ctx_q[c].tag);
    assign cand_self[c] = is_decoding[c] && b_is_this && (!inflight_q[c] || cont_now[c]);
    assign cand_stage[c] = is_decoding[c] && !inflight_q[c] && hold_is_this && !take_pend_q;
    assign cand_new[c] = is_ready[c] && !inflight_q[c] && (!b_alive || s_free_for_take);
    assign chase_ok[c]   = is_loading[c] && !inflight_q[c] && !gave_up_q[c] && !abort_q[c]
                           && (ctx_q[c].sense == SENSE_HARD) && (load_cols_i[c] != '0)
                           && (!b_alive || s_free_for_take);
    assign cand_chase[c] = chase_ok[c] && ctx_q[c].latency;
  end

  assign cand_base = cand_self | cand_stage | cand_new;
  assign cand_all  = cand_base | cand_chase;

  // A latency-class context with priority keeps the pipeline until its
  // decision, so it runs again after the self-loop turnaround instead of
  // waiting for a whole pass of another context. A chase given up in this
  // cycle holds nothing, so the next pass follows its closing slot at once.
  logic [NUM_CTX-1:0] held_latency;
  logic [NUM_CTX-1:0] held_bulk;

  assign held_latency = urgent & inflight_q & ~discard_q & ~(chase_q &{NUM_CTX{give_up_i}});

  // A bulk context whose queue is owed more than a pass beyond the queue of
  // every other candidate holds the pipeline the same way (a held pass),
  // unless its running pass is its last. Only a code of S >= 9 x (14 + H)
  // slots holds, so back-to-back held passes still issue above 90%.
  logic [CODE_SLOTS-1:0] hold_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_code_q <= '0;
    end else begin
      for (int k = 0; k < CODE_SLOTS; k++) begin
        hold_code_q[k] <= code_cfg_i[k].slots
                          >= NSLOT_W'(9) * (NSLOT_W'(14) + NSLOT_W'(code_cfg_i[k].hold));
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_held
    logic [NUM_CTX-1:0] rivals;

    assign rivals = cand_all & ~(NUM_CTX'(1) << c);
    assign held_bulk[c] = is_decoding[c] && inflight_q[c] && !discard_q[c] && !at_cap_q[c]
                          && !abort_q[c] && hold_code_q[ctx_q[c].code] && (rivals != '0)
                          && ((rivals & ~owed[c]) == '0) && ((rivals & urgent) == '0);
  end

  assign held = held_latency | held_bulk;
  assign cand = (held != '0) ? (cand_all & held) : cand_all;

  // ---------------------------------------------------------------------------
  // Pass pick
  // ---------------------------------------------------------------------------
  // pass_start_o is registered, so the pick is made in the cycle before
  // qld_seq is ready, which it reports on seq_ready_next_i. A chased pass can
  // stall, so the end of a pass is known only from qld_seq. seq_ready_next_i
  // does not see the pass that starts in this cycle, so no pick is made then.
  logic                    pass_start_q;
  pass_cmd_t               pass_cmd_q;
  logic      [NUM_CTX-1:0] pass_win;
  ctx_pick_t               pass_pick;
  logic      [  CTX_W-1:0] pick_ctx;
  logic                    fire;
  pass_cmd_t               fire_cmd;

  assign pass_win  = ctx_wins(cand);
  assign pass_pick = ctx_encode(pass_win);
  assign pick_ctx  = pass_pick.index;
  assign fire      = (|cand) && seq_ready_next_i && !pass_start_q;

  always_comb begin
    fire_cmd = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pick_ctx == CTX_W'(c)) begin
        fire_cmd.tag  = ctx_q[c].tag;
        fire_cmd.code = ctx_q[c].code;
        fire_cmd.pass = cont_now[c] ? ctx_q[c].pass + 1'b1 : ctx_q[c].pass;
        if (cand_self[c]) begin
          fire_cmd.f_src = FSRC_B;
        end else if (cand_stage[c]) begin
          fire_cmd.f_src    = FSRC_S;
          fire_cmd.s_take_b = b_alive;
        end else begin
          fire_cmd.f_src    = FSRC_NONE;
          fire_cmd.s_take_b = b_alive;
          fire_cmd.chase    = cand_chase[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_start_q <= 1'b0;
      pass_cmd_q   <= '0;
      pass_last_q  <= '0;
    end else begin
      pass_start_q <= fire;
      if (fire) begin
        pass_cmd_q  <= fire_cmd;
        pass_last_q <= pick_ctx;
      end
    end
  end

  assign pass_start_o = pass_start_q;
  assign pass_cmd_o   = pass_cmd_q;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  // The context to run after the current pass is chosen in pick order and
  // registered. Once S has settled, that context is restored into S if its
  // state is only in its save RAM, overlapping the drain of a decided context
  // when one runs. The registered choice is checked again before use.
  logic      [NUM_CTX-1:0] stage_cand;
  ctx_pick_t               stage_pick;
  ctx_pick_t               stage_q;
  logic                    stage_ok;
  tag_t                    stage_tag;

  // Nothing is staged while a latency-class pass 0 waits with tokens, and a
  // restore begun before it is cancelled. Its pass goes first at the next
  // boundary and needs S free to take B, and a restore still running there
  // would hold it off a whole pass. A load that paused a chase until it was
  // given up stops nothing, because that pass 0 can start only once the load
  // is complete, and the bulk contexts keep S busy meanwhile.
  assign latency_first = |(urgent & ((is_loading & ~gave_up_q) | is_ready) & ~inflight_q);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_stage
    assign stage_cand[c] = is_decoding[c] && !inflight_q[c] && !latency_first
                           && !(b_valid_q && b_tag_q == ctx_q[c].tag);
  end

  assign stage_pick = ctx_encode(ctx_wins(stage_cand));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_pick;
    end
  end

  always_comb begin
    stage_tag = '0;
    stage_ok  = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (stage_q.index == CTX_W'(c)) begin
        stage_tag = ctx_q[c].tag;
        stage_ok  = stage_q.found && stage_cand[c] && saved_q[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job ends
  // ---------------------------------------------------------------------------
  // A job ends at a final decision, at the end of a load that failed or was
  // aborted, or at once when its queue is aborted while it has no pass in the
  // pipeline and no load running. A pass that starts in the abort cycle is
  // in progress, so it finishes first. A loaded context that waits on the
  // void result of an abandoned chase ends when that result returns.
  logic [NUM_CTX-1:0] fire_hit;
  logic [NUM_CTX-1:0] adm_hit;
  logic [NUM_CTX-1:0] pass_busy;
  logic [NUM_CTX-1:0] abort_now;
  logic [NUM_CTX-1:0] load_stop;
  logic [NUM_CTX-1:0] job_end;
  logic [NUM_CTX-1:0] b_drop;
  logic               quiet;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_end
    assign fire_hit[c]  = fire && (pick_ctx == CTX_W'(c));
    assign adm_hit[c]   = admission.valid && (admission.ctx == CTX_W'(c));
    assign pass_busy[c] = (inflight_q[c] && !result_hit[c]) || fire_hit[c];
    assign abort_now[c] = abort_end[c] && (is_ready[c] || is_decoding[c]) && !pass_busy[c];
    assign load_stop[c] = load_hit[c] && (load_failed || abort_end[c]);
    assign job_end[c]   = end_now[c] || abort_now[c] || load_stop[c];
    assign b_drop[c]    = job_end[c] || discard_hit[c];
  end

  assign quiet = !fire && !pass_result_valid_i && !abort_valid_i && !load_end_valid_i;

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  tag_t [NUM_CTX-1:0] ctx_tag;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_tag
    assign ctx_tag[c] = ctx_q[c].tag;
  end

  qld_sched_bank #(
      .NUM_CTX(NUM_CTX)
  ) u_bank (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctx_tag_i         (ctx_tag),
      .alive_i           (alive),
      .inflight_i        (inflight_q),
      .job_end_i         (job_end),
      .b_drop_i          (b_drop),
      .fire_i            (fire),
      .fire_tag_i        (fire_cmd.tag),
      .fire_f_src_i      (fire_cmd.f_src),
      .fire_take_b_i     (fire_cmd.s_take_b),
      .pick_ctx_i        (pick_ctx),
      .admit_i           (admission.valid),
      .admit_ctx_i       (admission.ctx),
      .stage_ok_i        (stage_ok),
      .restore_stop_i    (latency_first),
      .stage_tag_i       (stage_tag),
      .quiet_i           (quiet),
      .b_valid_o         (b_valid_q),
      .b_tag_o           (b_tag_q),
      .b_alive_o         (b_alive),
      .take_pend_o       (take_pend_q),
      .take_tag_o        (take_tag_q),
      .drain_o           (drain_q),
      .drain_tag_o       (drain_tag_q),
      .rest_o            (rest_q),
      .rest_tag_o        (rest_tag_q),
      .hold_o            (hold_q),
      .hold_tag_o        (hold_tag_q),
      .saved_o           (saved_q),
      .s_busy_o          (s_busy),
      .restore_valid_o   (restore_valid_o),
      .restore_tag_o     (restore_tag_o),
      .s_cancel_drain_o  (s_cancel_drain_o),
      .s_cancel_restore_o(s_cancel_restore_o),
      .s_loaded_i        (s_loaded_i),
      .s_loaded_tag_i    (s_loaded_tag_i),
      .drain_done_i      (drain_done_i),
      .restore_done_i    (restore_done_i)
  );

  // ---------------------------------------------------------------------------
  // Context release
  // ---------------------------------------------------------------------------
  // A finished context is freed once its status has left, its last pass has
  // returned and bank S no longer names its job
  logic [NUM_CTX-1:0] free_now;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_free
    assign free_now[c] = is_done[c] && (release_pend_q[c] || release_hit[c]) && !inflight_q[c]
                         && !s_busy[c];
  end

  // ---------------------------------------------------------------------------
  // Held passes and kept priority
  // ---------------------------------------------------------------------------
  // A held pass is counted when the pipeline was free and another context
  // could have started. A latency job that starts pass 0 with priority keeps
  // it until the job ends.
  logic               blocked;
  logic               blocked_q;
  logic [NUM_CTX-1:0] keep_d;

  assign blocked = seq_ready_next_i && !pass_start_q && ((cand_all & ~held) != '0) && (held != '0);
  assign held_pass = fire && ((pass_win & held) != '0) && (blocked || blocked_q);

  always_comb begin
    keep_d = keep_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (fire_hit[c] && urgent[c] && fire_cmd.pass == '0) begin
        keep_d[c] = 1'b1;
      end
      if (job_end[c] || free_now[c]) begin
        keep_d[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
      keep_q    <= '0;
    end else begin
      blocked_q <= !fire && (blocked || blocked_q);
      keep_q    <= keep_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Context table update
  // ---------------------------------------------------------------------------
  // A chased pass leaves its context LOADING, because the loader writes only
  // to LOADING contexts. The end of the load moves it to DECODING while the
  // chase runs, or to READY when it was given up or never started.
  always_comb begin
    ctx_d          = ctx_q;
    inflight_d     = inflight_q;
    release_pend_d = release_pend_q;
    chase_d        = chase_q;
    gave_up_d      = gave_up_q;
    discard_d      = discard_q;
    abort_d        = abort_q;
    occupied_d     = occupied_q | first_slot;

    for (int c = 0; c < NUM_CTX; c++) begin
      if (adm_hit[c]) begin
        ctx_d[c].state      = admission.record ? CTX_DONE : CTX_LOADING;
        ctx_d[c].tag        = admission.tag;
        ctx_d[c].job        = admission.desc.job;
        ctx_d[c].queue      = admission.desc.queue;
        ctx_d[c].seq        = admission.seq;
        ctx_d[c].code       = admission.desc.code;
        ctx_d[c].sense      = admission.desc.sense;
        ctx_d[c].latency    = admission.latency;
        ctx_d[c].iter_cap   = admission.desc.iter_cap;
        ctx_d[c].pass       = '0;
        ctx_d[c].result     = admission.record ? RES_ABORTED : RES_CORRECTED;
        ctx_d[c].reason     = admission.record ? admission.reason : REASON_NONE;
        ctx_d[c].flips      = '0;
        ctx_d[c].syn_weight = '0;
        gave_up_d[c]        = 1'b0;
        abort_d[c]          = 1'b0;
      end

      if (abandon_hit[c]) begin
        chase_d[c]   = 1'b0;
        gave_up_d[c] = 1'b1;
        discard_d[c] = 1'b1;
      end

      if (discard_hit[c]) begin
        inflight_d[c] = 1'b0;
        discard_d[c]  = 1'b0;
        occupied_d[c] = 1'b0;
        if (is_loading[c]) begin
          chase_d[c]   = 1'b0;
          gave_up_d[c] = 1'b1;
        end
      end

      if (decide_hit[c]) begin
        inflight_d[c]       = 1'b0;
        ctx_d[c].flips      = pass_result_i.flips;
        ctx_d[c].syn_weight = pass_result_i.syn_weight;
        if (end_now[c]) begin
          ctx_d[c].state = CTX_DONE;
          ctx_d[c].result = syn_zero ? RES_CORRECTED
                          : at_cap_q[c] ? RES_UNCORRECTABLE : RES_STALLED;
          ctx_d[c].reason = REASON_NONE;
          occupied_d[c] = 1'b0;
        end else begin
          ctx_d[c].pass = ctx_q[c].pass + 1'b1;
        end
      end

      if (fire_hit[c]) begin
        inflight_d[c] = 1'b1;
        if (fire_cmd.chase) begin
          chase_d[c] = 1'b1;
        end else begin
          ctx_d[c].state = CTX_DECODING;
        end
      end

      if (load_hit[c]) begin
        ctx_d[c].state = chase_d[c] ? CTX_DECODING : CTX_READY;
        chase_d[c]     = 1'b0;
      end

      // A failed load ends the job. A chased pass still in the pipeline runs
      // out on the columns the loader marks written, and its result is void.
      if (load_stop[c]) begin
        ctx_d[c].state  = CTX_DONE;
        ctx_d[c].result = RES_ABORTED;
        ctx_d[c].reason = load_end_reason_i;
        if (pass_busy[c]) begin
          discard_d[c] = 1'b1;
        end else begin
          occupied_d[c] = 1'b0;
        end
      end

      if (abort_now[c]) begin
        ctx_d[c].state = CTX_DONE;
        occupied_d[c]  = 1'b0;
      end

      if (abort_hit[c] && !job_end[c] && !is_done[c]) begin
        abort_d[c] = 1'b1;
      end

      // Every job of an aborted queue ends ABORTED, except one whose output
      // packet has started
      if ((abort_end[c] && (end_now[c] || abort_now[c] || load_stop[c]))
          || (abort_hit[c] && is_done[c] && !out_started_i[c])) begin
        ctx_d[c].state      = CTX_DONE;
        ctx_d[c].result     = RES_ABORTED;
        ctx_d[c].reason     = REASON_ABORT;
        ctx_d[c].pass       = '0;
        ctx_d[c].flips      = '0;
        ctx_d[c].syn_weight = '0;
      end

      if (load_stop[c] && !abort_end[c]) begin
        ctx_d[c].pass       = '0;
        ctx_d[c].flips      = '0;
        ctx_d[c].syn_weight = '0;
      end

      if (release_hit[c]) begin
        release_pend_d[c] = 1'b1;
      end

      if (free_now[c]) begin
        ctx_d[c].state    = CTX_FREE;
        release_pend_d[c] = 1'b0;
        abort_d[c]        = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_q[c]     <= '0;
        ctx_q[c].tag <= '{ctx: CTX_W'(c), gen: '0};
      end
      inflight_q     <= '0;
      release_pend_q <= '0;
      chase_q        <= '0;
      gave_up_q      <= '0;
      discard_q      <= '0;
      abort_q        <= '0;
      occupied_q     <= '0;
      at_cap_q       <= '1;
    end else begin
      ctx_q <= ctx_d;
      for (int c = 0; c < NUM_CTX; c++) begin
        at_cap_q[c] <= (ctx_d[c].pass == ctx_d[c].iter_cap);
      end
      inflight_q     <= inflight_d;
      release_pend_q <= release_pend_d;
      chase_q        <= chase_d;
      gave_up_q      <= gave_up_d;
      discard_q      <= discard_d;
      abort_q        <= abort_d;
      occupied_q     <= occupied_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stall stop
  // ---------------------------------------------------------------------------
  qld_sched_stall #(
      .NUM_CTX(NUM_CTX)
  ) u_stall (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stall_passes_i(sched_cfg_i.stall_passes),
      .decide_i      (decide_hit),
      .first_pass_i  (first_pass),
      .weight_i      (pass_result_i.syn_weight),
      .stall_o       (stall_now)
  );

  // ---------------------------------------------------------------------------
  // Code slots in use
  // ---------------------------------------------------------------------------
  logic [CODE_SLOTS-1:0] code_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_busy_q <= '0;
    end else begin
      for (int k = 0; k < CODE_SLOTS; k++) begin
        code_busy_q[k] <= 1'b0;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_d[c].state != CTX_FREE && ctx_d[c].code == 1'(k)) begin
            code_busy_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  assign code_busy_o = code_busy_q;

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Code-slot fields other than enable, cols, slots and hold belong to other units.
  // A free context is checked against the context field of the restore tag only.
  logic unused_fields;
  assign unused_fields = ^{code_cfg_i, rest_tag_q.gen};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] where_ok;
  logic [NUM_CTX-1:0] free_clean;
  logic [NUM_CTX-1:0] tag_ok;
  logic [NUM_CTX-1:0] cap_now;
  logic [NUM_CTX-1:0] pick_hot;
  logic [NUM_CTX-1:0] cand_one;
  logic [NUM_CTX-1:0][3:0] cand_kinds;
  logic [NUM_CTX-1:0] chase_state;
  logic [NUM_CTX-1:0] hold_only;
  logic [NUM_CTX-1:0] abort_state;
  logic [NUM_CTX-1:0] code_held;
  logic [NUM_CTX-1:0] keep_ok;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    // A decided, decoding context always has its newest state somewhere
    assign where_ok[c] = !(is_decoding[c] && !inflight_q[c])
                      || (b_valid_q && b_tag_q == ctx_q[c].tag)
                      || (take_pend_q && take_tag_q == ctx_q[c].tag)
                      || (drain_q && drain_tag_q == ctx_q[c].tag)
                      || saved_q[c];
    assign free_clean[c] = !is_free[c]
                        || !((take_pend_q && take_tag_q.ctx == CTX_W'(c))
                             || (drain_q && drain_tag_q.ctx == CTX_W'(c))
                             || (rest_q && rest_tag_q.ctx == CTX_W'(c))
                             || (hold_q && hold_tag_q.ctx == CTX_W'(c))
                             || inflight_q[c] || occupied_q[c] || chase_q[c] || discard_q[c]
                             || abort_q[c]);
    assign tag_ok[c] = (ctx_q[c].tag.ctx == CTX_W'(c));
    assign cap_now[c] = (ctx_q[c].pass == ctx_q[c].iter_cap);
    assign pick_hot[c] = (pick_ctx == CTX_W'(c));
    assign cand_kinds[c] = {cand_self[c], cand_stage[c], cand_new[c], cand_chase[c]};
    assign cand_one[c] = (cand_kinds[c] & (cand_kinds[c] - 1'b1)) == '0;
    // A held context is the only one that may start
    assign hold_only[c] = !(fire && pick_hot[c] && held != '0) || held[c];
    // A chase runs only in a loading context with a pass in flight
    assign chase_state[c] = !chase_q[c] || (is_loading[c] && inflight_q[c] && !discard_q[c]);
    // An abort waits only on a load or a pass, and its job ends ABORTED
    assign abort_state[c] = !abort_q[c] || is_loading[c] || (inflight_q[c] && !is_done[c])
                         || (is_done[c] && ctx_q[c].result == RES_ABORTED
                             && ctx_q[c].reason == REASON_ABORT);
    assign code_held[c] = is_free[c] || code_busy_q[ctx_q[c].code];
    assign keep_ok[c] = !keep_q[c] || (ctx_q[c].latency && !is_free[c]);
  end

  `QLD_ASSERT(a_tag_index, &tag_ok)
  `QLD_ASSERT(a_cap_flag, at_cap_q == cap_now)
  `QLD_ASSERT(a_state_where, &where_ok)
  `QLD_ASSERT(a_free_clean, &free_clean)
  `QLD_ASSERT(a_cand_unique, &cand_one)
  `QLD_ASSERT(a_chase_state, &chase_state)
  `QLD_ASSERT(a_hold_only, &hold_only)
  `QLD_ASSERT(a_keep_latency, &keep_ok)
  `QLD_ASSERT(a_abort_state, &abort_state)
  `QLD_ASSERT(a_code_busy, &code_held)
  `QLD_ASSERT(a_one_pass, fire |-> (pick_hot & inflight_q & ~cont_now) == '0)
  `QLD_ASSERT(a_one_winner, $onehot0(pass_win) && ((cand != '0) == (pass_win != '0)))
  `QLD_ASSERT(a_pick_candidate, fire |-> (pick_hot & cand) != '0)
  `QLD_ASSERT(a_pick_not_done, fire |-> (pick_hot & is_done) == '0)
  `QLD_ASSERT(a_decide_decoding, (decide_hit & ~is_decoding) == '0)
  `QLD_ASSERT(a_discard_idle, (discard_q & ~inflight_q) == '0)
  `QLD_ASSERT(a_free_idle, (free_now & inflight_q) == '0)
  `QLD_ASSERT(a_abandon_known_ctx, abandon_valid_i |-> |abandon_hit)
  `QLD_ASSERT(a_release_done, (release_hit & ~is_done) == '0)
  `QLD_ASSERT(a_start_ready, pass_start_o |-> seq_ready_i)
  `QLD_ASSERT(a_result_known_ctx, pass_result_valid_i |-> |result_hit)
  `QLD_ASSERT(a_load_known_ctx, load_end_valid_i |-> |load_hit)
  `QLD_ASSERT(a_chase_hard, fire && fire_cmd.chase |-> fire_cmd.pass == '0)
  `QLD_ASSERT(a_pick_found, fire |-> pass_pick.found)
  `QLD_ASSERT_KNOWN(a_pass_start_known, pass_start_o)
  `QLD_ASSERT_KNOWN(a_code_busy_known, code_busy_o)
  `QLD_COVER(c_self_loop, fire && fire_cmd.f_src == FSRC_B)
  `QLD_COVER(c_from_s, fire && fire_cmd.f_src == FSRC_S)
  `QLD_COVER(c_take, fire && fire_cmd.s_take_b)
  `QLD_COVER(c_chase, fire && fire_cmd.chase)
  `QLD_COVER(c_chase_done, |(load_hit & chase_q))
  `QLD_COVER(c_chase_abandon, |abandon_hit)
  `QLD_COVER(c_latency_hold, held_latency != '0 && cand_all != '0 && cand == '0)
  `QLD_COVER(c_bulk_hold, held_bulk != '0 && cand_all != '0 && cand == '0)
  `QLD_COVER(c_held_pass, held_pass)
  `QLD_COVER(c_keep_start, fire && fire_cmd.pass == '0 && (pass_win & urgent) != '0)
  `QLD_COVER(c_stall, |(end_now & stall_now & ~abort_end))
  `QLD_COVER(c_load_failed, |(load_stop & ~abort_end))
  `QLD_COVER(c_load_failed_chase, |(load_stop & chase_q))
  `QLD_COVER(c_abort_at_once, |abort_now)
  `QLD_COVER(c_abort_in_pass, |(abort_hit & pass_busy))
  `QLD_COVER(c_abort_loading, |(abort_hit & is_loading))
  `QLD_COVER(c_abort_done, |(abort_hit & is_done & ~out_started_i))

endmodule
