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
    output logic       [NUM_QUEUES-1:0]            head_pop_o,
    input  queue_cfg_t [NUM_QUEUES-1:0]            queue_cfg_i,
    input  code_cfg_t  [CODE_SLOTS-1:0]            code_cfg_i,

    // Context table
    output ctx_info_t [NUM_CTX-1:0] ctx_info_o,

    // Admission
    output logic             admit_valid_o,
    output logic [CTX_W-1:0] admit_ctx_o,
    output logic [TBL_W-1:0] admit_tbl_o,

    // Sense requests
    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o,

    // Load completion
    input logic load_done_i,
    input tag_t load_done_tag_i,

    // Passes
    output logic         pass_start_o,
    output pass_cmd_t    pass_cmd_o,
    input  logic         seq_ready_i,
    input  logic         pass_result_valid_i,
    input  pass_result_t pass_result_i,

    // Bank S
    output logic restore_valid_o,
    output tag_t restore_tag_o,
    output logic s_cancel_o,
    input  logic s_loaded_i,
    input  tag_t s_loaded_tag_i,
    input  logic drain_done_i,
    input  logic restore_done_i,

    // Output release
    input logic             release_valid_i,
    input logic [CTX_W-1:0] release_ctx_i
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned PICK_N = 16;
  localparam int unsigned PICK_W = 4;
  localparam int unsigned PICK_GROUPS = PICK_N / 4;
  localparam int unsigned RESERVED = NUM_CTX - 1;
  localparam int unsigned REMAIN_W = NSLOT_W;

  typedef struct packed {
    logic              found;
    logic [PICK_W-1:0] index;
  } pick_t;

  // Lowest set bit, found per group of four and then across the groups
  function automatic pick_t first_set(input logic [PICK_N-1:0] cand);
    pick_t                        pick;
    logic  [PICK_GROUPS-1:0]      any;
    logic  [PICK_GROUPS-1:0][1:0] low;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      any[g] = |cand[4*g+:4];
      if (cand[4*g]) begin
        low[g] = 2'd0;
      end else if (cand[4*g+1]) begin
        low[g] = 2'd1;
      end else if (cand[4*g+2]) begin
        low[g] = 2'd2;
      end else begin
        low[g] = 2'd3;
      end
    end
    pick = '0;
    for (int g = PICK_GROUPS - 1; g >= 0; g--) begin
      if (any[g]) begin
        pick.found = 1'b1;
        pick.index = {(PICK_W - 2)'(g), low[g]};
      end
    end
    return pick;
  endfunction

  // Round robin: the first candidate above last, else the first one
  function automatic pick_t round_robin(input logic [PICK_N-1:0] cand,
                                        input logic [PICK_W-1:0] last);
    logic [PICK_N-1:0] upper;
    upper = cand & ~((PICK_N'(2) << last) - 1'b1);
    return (upper != '0) ? first_set(upper) : first_set(cand);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ctx_info_t [NUM_CTX-1:0] ctx_q;
  ctx_info_t [NUM_CTX-1:0] ctx_d;
  logic      [NUM_CTX-1:0] inflight_q;
  logic      [NUM_CTX-1:0] inflight_d;
  logic      [NUM_CTX-1:0] saved_q;
  logic      [NUM_CTX-1:0] saved_d;
  logic      [NUM_CTX-1:0] release_pend_q;
  logic      [NUM_CTX-1:0] release_pend_d;

  // Bank B owner: the context of the newest started pass
  logic                    b_valid_q;
  logic                    b_valid_d;
  tag_t                    b_tag_q;
  tag_t                    b_tag_d;

  // Bank S: a pending take of B, a drain, a restore and a clean copy
  logic                    take_pend_q;
  logic                    take_pend_d;
  tag_t                    take_tag_q;
  tag_t                    take_tag_d;
  logic                    drain_q;
  logic                    drain_d;
  tag_t                    drain_tag_q;
  tag_t                    drain_tag_d;
  logic                    rest_q;
  logic                    rest_d;
  tag_t                    rest_tag_q;
  tag_t                    rest_tag_d;
  logic                    hold_q;
  logic                    hold_d;
  tag_t                    hold_tag_q;
  tag_t                    hold_tag_d;
  logic                    cancel_d;
  logic                    s_cancel_q;
  logic                    restore_valid_q;
  tag_t                    restore_tag_q;

  assign ctx_info_o      = ctx_q;
  assign restore_valid_o = restore_valid_q;
  assign restore_tag_o   = restore_tag_q;
  assign s_cancel_o      = s_cancel_q;

  // ---------------------------------------------------------------------------
  // Context decode
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] is_free;
  logic [NUM_CTX-1:0] is_ready;
  logic [NUM_CTX-1:0] is_decoding;
  logic [NUM_CTX-1:0] is_done;
  logic [NUM_CTX-1:0] at_cap_q;
  logic [NUM_CTX-1:0] result_hit;
  logic [NUM_CTX-1:0] cont_now;
  logic [NUM_CTX-1:0] end_now;
  logic [NUM_CTX-1:0] release_hit;
  logic [NUM_CTX-1:0] load_hit;
  logic               syn_zero;

  assign syn_zero = (pass_result_i.syn_weight == '0);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_decode
    assign is_free[c] = (ctx_q[c].state == CTX_FREE);
    assign is_ready[c] = (ctx_q[c].state == CTX_READY);
    assign is_decoding[c] = (ctx_q[c].state == CTX_DECODING);
    assign is_done[c] = (ctx_q[c].state == CTX_DONE);
    assign result_hit[c]  = pass_result_valid_i && (pass_result_i.tag == ctx_q[c].tag)
                            && is_decoding[c] && inflight_q[c];
    assign cont_now[c] = result_hit[c] && !syn_zero && !at_cap_q[c];
    assign end_now[c] = result_hit[c] && (syn_zero || at_cap_q[c]);
    assign release_hit[c] = release_valid_i && (release_ctx_i == CTX_W'(c));
    assign load_hit[c]    = load_done_i && (load_done_tag_i == ctx_q[c].tag)
                            && (ctx_q[c].state == CTX_LOADING);
  end

  // Liveness of the jobs that banks B and S name
  logic b_alive;
  logic take_alive;
  logic drain_decided;

  always_comb begin
    b_alive       = 1'b0;
    take_alive    = 1'b0;
    drain_decided = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (b_tag_q == ctx_q[c].tag && is_decoding[c]) begin
        b_alive = b_valid_q;
      end
      if (take_tag_q == ctx_q[c].tag && is_decoding[c]) begin
        take_alive = 1'b1;
      end
      if (drain_tag_q.ctx == CTX_W'(c)) begin
        drain_decided = !inflight_q[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission pick
  // ---------------------------------------------------------------------------
  // Queue heads and free contexts are judged one cycle ahead of the pick.
  // Those registers lag the popped head and the new context state by one
  // cycle after an admission, so picks pause for that cycle too.
  logic  [NUM_QUEUES-1:0] queue_ok;
  logic  [NUM_QUEUES-1:0] queue_latency;
  logic  [NUM_QUEUES-1:0] latency_ready;
  logic                   bulk_waiting;
  logic                   latency_room;
  logic  [   NUM_CTX-1:0] shared_free;
  pick_t                  shared_pick;
  logic  [NUM_QUEUES-1:0] admit_cand;
  pick_t                  queue_pick;
  logic                   admit_go;

  logic  [NUM_QUEUES-1:0] ready_latency_q;
  logic  [NUM_QUEUES-1:0] ready_bulk_q;
  logic                   any_latency_q;
  logic  [     CTX_W-1:0] latency_ctx_q;
  logic  [     CTX_W-1:0] bulk_ctx_q;
  logic                   adm_pend_q;
  logic                   adm_hold_q;
  logic                   adm_latency_q;
  logic  [   QUEUE_W-1:0] adm_queue_q;
  logic  [     CTX_W-1:0] adm_ctx_q;
  logic  [    PICK_W-1:0] adm_last_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ok
    assign queue_ok[q] = head_valid_i[q] && queue_cfg_i[q].enable
                         && code_cfg_i[head_desc_i[q].code].enable
                         && (head_desc_i[q].sense == SENSE_HARD);
    assign queue_latency[q] = queue_cfg_i[q].latency;
  end

  always_comb begin
    shared_free           = is_free;
    shared_free[RESERVED] = 1'b0;
  end

  // While bulk work waits, latency jobs are held to the reserved context so
  // that a stream of them cannot take every shared context
  assign bulk_waiting  = |(queue_ok & ~queue_latency);
  assign latency_room  = is_free[RESERVED] || (!bulk_waiting && (|shared_free));
  assign latency_ready = queue_ok & queue_latency & {NUM_QUEUES{latency_room}};
  assign shared_pick   = first_set(PICK_N'(shared_free));

  // Latency jobs take the reserved context first, so shared ones stay for bulk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_latency_q <= '0;
      ready_bulk_q    <= '0;
      any_latency_q   <= 1'b0;
      latency_ctx_q   <= '0;
      bulk_ctx_q      <= '0;
    end else begin
      ready_latency_q <= latency_ready;
      ready_bulk_q    <= queue_ok & ~queue_latency & {NUM_QUEUES{|shared_free}};
      any_latency_q   <= |latency_ready;
      latency_ctx_q   <= is_free[RESERVED] ? CTX_W'(RESERVED) : CTX_W'(shared_pick.index);
      bulk_ctx_q      <= CTX_W'(shared_pick.index);
    end
  end

  assign admit_cand = any_latency_q ? ready_latency_q : ready_bulk_q;
  assign queue_pick = round_robin(PICK_N'(admit_cand), adm_last_q);
  assign admit_go   = !adm_pend_q && !adm_hold_q && (!sreq_valid_o || sreq_ready_i)
                      && queue_pick.found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_pend_q    <= 1'b0;
      adm_hold_q    <= 1'b0;
      adm_latency_q <= 1'b0;
      adm_queue_q   <= '0;
      adm_ctx_q     <= '0;
      adm_last_q    <= '0;
    end else begin
      adm_pend_q <= admit_go;
      adm_hold_q <= adm_pend_q;
      if (admit_go) begin
        adm_latency_q <= any_latency_q;
        adm_queue_q   <= QUEUE_W'(queue_pick.index);
        adm_ctx_q     <= any_latency_q ? latency_ctx_q : bulk_ctx_q;
        adm_last_q    <= queue_pick.index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  desc_t             adm_desc;
  logic  [SEQ_W-1:0] adm_seq;
  tag_t              adm_tag;

  always_comb begin
    adm_desc = '0;
    adm_seq  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (adm_queue_q == QUEUE_W'(q)) begin
        adm_desc = head_desc_i[q];
        adm_seq  = head_seq_i[q];
      end
    end
  end

  always_comb begin
    adm_tag = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (adm_ctx_q == CTX_W'(c)) begin
        adm_tag.ctx = CTX_W'(c);
        adm_tag.gen = ctx_q[c].tag.gen + 1'b1;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pop
    assign head_pop_o[q] = adm_pend_q && (adm_queue_q == QUEUE_W'(q));
  end

  assign admit_valid_o = adm_pend_q;
  assign admit_ctx_o   = adm_ctx_q;
  assign admit_tbl_o   = adm_desc.llr_tbl;

  // ---------------------------------------------------------------------------
  // Sense request
  // ---------------------------------------------------------------------------
  logic       sreq_valid_q;
  sense_req_t sreq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sreq_valid_q <= 1'b0;
      sreq_q       <= '0;
    end else if (adm_pend_q) begin
      sreq_valid_q     <= 1'b1;
      sreq_q.job       <= adm_desc.job;
      sreq_q.queue     <= adm_desc.queue;
      sreq_q.tag       <= adm_tag;
      sreq_q.planes_m1 <= adm_desc.sense[PLANE_W-1:0];
      sreq_q.latency   <= adm_latency_q;
      sreq_q.cols      <= code_cfg_i[adm_desc.code].cols;
    end else if (sreq_ready_i) begin
      sreq_valid_q <= 1'b0;
    end
  end

  assign sreq_valid_o = sreq_valid_q;
  assign sreq_o       = sreq_q;

  // ---------------------------------------------------------------------------
  // Pass candidates
  // ---------------------------------------------------------------------------
  // A pass may start from F = B (same context again), F = S (the clean copy
  // in S is this context's newest state) or with no F (pass 0). A pass that
  // leaves live state in B behind makes S take it at cycle 9 of its first
  // slot, so S must then be idle with nothing pending.
  logic [NUM_CTX-1:0] cand_self;
  logic [NUM_CTX-1:0] cand_stage;
  logic [NUM_CTX-1:0] cand_new;
  logic [NUM_CTX-1:0] cand;
  logic               s_free_for_take;

  assign s_free_for_take = !drain_q && !rest_q && !take_pend_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cand
    logic b_is_this;
    logic hold_is_this;

    assign b_is_this     = b_valid_q && (b_tag_q == ctx_q[c].tag);
    assign hold_is_this  = hold_q && (hold_tag_q == ctx_q[c].tag);
    assign cand_self[c]  = is_decoding[c] && b_is_this && (!inflight_q[c] || cont_now[c]);
    assign cand_stage[c] = is_decoding[c] && !inflight_q[c] && hold_is_this && !take_pend_q;
    assign cand_new[c]   = is_ready[c] && (!b_alive || s_free_for_take);
    assign cand[c]       = cand_self[c] || cand_stage[c] || cand_new[c];
  end

  // ---------------------------------------------------------------------------
  // Pass pick
  // ---------------------------------------------------------------------------
  // pass_start_o is registered, so the pick is made one cycle ahead of the
  // cycle in which qld_seq will be ready. remain_q counts the slots of the
  // running pass still to appear after this cycle. A pick made while it is 1
  // or less starts in the cycle of the last slot, so passes run back to back.
  logic                     pass_start_q;
  pass_cmd_t                pass_cmd_q;
  logic      [REMAIN_W-1:0] remain_q;
  logic      [  PICK_W-1:0] pass_last_q;
  pick_t                    pass_pick;
  logic      [   CTX_W-1:0] pick_ctx;
  logic                     fire;
  pass_cmd_t                fire_cmd;
  logic      [ NSLOT_W-1:0] fire_slots;

  assign pass_pick = round_robin(PICK_N'(cand), pass_last_q);
  assign pick_ctx  = CTX_W'(pass_pick.index);
  assign fire      = (|cand) && (remain_q <= REMAIN_W'(1));

  always_comb begin
    fire_cmd   = '0;
    fire_slots = '0;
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
        end
        fire_slots = code_cfg_i[ctx_q[c].code].slots;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_start_q <= 1'b0;
      pass_cmd_q   <= '0;
      remain_q     <= '0;
      pass_last_q  <= '0;
    end else begin
      pass_start_q <= fire;
      if (fire) begin
        pass_cmd_q  <= fire_cmd;
        remain_q    <= REMAIN_W'(fire_slots);
        pass_last_q <= pass_pick.index;
      end else if (remain_q != '0) begin
        remain_q <= remain_q - 1'b1;
      end
    end
  end

  assign pass_start_o = pass_start_q;
  assign pass_cmd_o   = pass_cmd_q;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  // The context to run after the current pass is chosen in round-robin order
  // and registered. Once S has settled, that context is restored into S if its
  // state is only in its save RAM, overlapping the drain of a decided context
  // when one runs. The registered choice is checked again before use.
  logic  [NUM_CTX-1:0] stage_cand;
  pick_t               stage_pick;
  pick_t               stage_q;
  logic                stage_ok;
  logic                stage_settled;
  logic                restore_go;
  tag_t                stage_tag;
  logic                stage_in_s;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_stage
    assign stage_cand[c] = is_decoding[c] && !inflight_q[c]
                           && !(b_valid_q && b_tag_q == ctx_q[c].tag);
  end

  assign stage_pick = round_robin(PICK_N'(stage_cand), pass_last_q);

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
      if (stage_q.index == PICK_W'(c)) begin
        stage_tag = ctx_q[c].tag;
        stage_ok  = stage_q.found && stage_cand[c] && saved_q[c];
      end
    end
  end

  assign stage_in_s = (hold_q && hold_tag_q == stage_tag) || (drain_q && drain_tag_q == stage_tag);

  // A cancel can only be decided in a cycle with a pass result or a take, so
  // no restore starts then
  assign stage_settled = !take_pend_q && !rest_q && !s_cancel_q && !fire
                         && !pass_result_valid_i && !s_loaded_i
                         && (!drain_q || drain_decided);

  assign restore_go = stage_settled && stage_ok && !stage_in_s;

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] s_names_now;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_s_names
    assign s_names_now[c] = (drain_q && !drain_done_i && drain_tag_q == ctx_q[c].tag)
                         || (s_loaded_i && take_alive && take_tag_q == ctx_q[c].tag)
                         || (hold_q && !s_loaded_i && hold_tag_q == ctx_q[c].tag)
                         || (drain_done_i && drain_q && !rest_q && drain_tag_q == ctx_q[c].tag)
                         || (restore_done_i && rest_q && rest_tag_q == ctx_q[c].tag);
  end

  always_comb begin
    b_valid_d   = b_valid_q;
    b_tag_d     = b_tag_q;
    take_pend_d = take_pend_q;
    take_tag_d  = take_tag_q;
    drain_d     = drain_q;
    drain_tag_d = drain_tag_q;
    rest_d      = rest_q;
    rest_tag_d  = rest_tag_q;
    hold_d      = hold_q;
    hold_tag_d  = hold_tag_q;
    saved_d     = saved_q;
    cancel_d    = 1'b0;

    // S takes B
    if (s_loaded_i) begin
      take_pend_d = 1'b0;
      hold_d      = 1'b0;
      if (take_alive) begin
        drain_d     = 1'b1;
        drain_tag_d = take_tag_q;
      end else begin
        cancel_d = 1'b1;
      end
    end

    // Drain and restore progress
    if (drain_done_i && drain_q) begin
      drain_d = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (drain_tag_q == ctx_q[c].tag) begin
          saved_d[c] = 1'b1;
        end
      end
      if (!rest_q) begin
        hold_d     = 1'b1;
        hold_tag_d = drain_tag_q;
      end
    end

    if (restore_done_i && rest_q) begin
      rest_d     = 1'b0;
      hold_d     = 1'b1;
      hold_tag_d = rest_tag_q;
    end

    // Job ends, checked against the S state of this cycle including the
    // take, drain and restore events above
    for (int c = 0; c < NUM_CTX; c++) begin
      if (end_now[c]) begin
        if (s_names_now[c]) begin
          cancel_d = 1'b1;
        end
        if (b_valid_q && b_tag_q == ctx_q[c].tag) begin
          b_valid_d = 1'b0;
        end
      end
    end

    if (cancel_d) begin
      drain_d = 1'b0;
      rest_d  = 1'b0;
      hold_d  = 1'b0;
    end

    // Restore start
    if (restore_go) begin
      rest_d     = 1'b1;
      rest_tag_d = stage_tag;
      hold_d     = 1'b0;
    end

    // Pass start
    if (fire) begin
      if (fire_cmd.f_src == FSRC_S) begin
        hold_d = 1'b0;
      end
      if (fire_cmd.s_take_b) begin
        take_pend_d = 1'b1;
        take_tag_d  = b_tag_q;
      end
      b_valid_d = 1'b1;
      b_tag_d   = fire_cmd.tag;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pick_ctx == CTX_W'(c)) begin
          saved_d[c] = 1'b0;
        end
      end
    end

    // Admission
    if (adm_pend_q) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (adm_ctx_q == CTX_W'(c)) begin
          saved_d[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q       <= 1'b0;
      b_tag_q         <= '0;
      take_pend_q     <= 1'b0;
      take_tag_q      <= '0;
      drain_q         <= 1'b0;
      drain_tag_q     <= '0;
      rest_q          <= 1'b0;
      rest_tag_q      <= '0;
      hold_q          <= 1'b0;
      hold_tag_q      <= '0;
      saved_q         <= '0;
      s_cancel_q      <= 1'b0;
      restore_valid_q <= 1'b0;
      restore_tag_q   <= '0;
    end else begin
      b_valid_q       <= b_valid_d;
      b_tag_q         <= b_tag_d;
      take_pend_q     <= take_pend_d;
      take_tag_q      <= take_tag_d;
      drain_q         <= drain_d;
      drain_tag_q     <= drain_tag_d;
      rest_q          <= rest_d;
      rest_tag_q      <= rest_tag_d;
      hold_q          <= hold_d;
      hold_tag_q      <= hold_tag_d;
      saved_q         <= saved_d;
      s_cancel_q      <= cancel_d;
      restore_valid_q <= restore_go;
      if (restore_go) begin
        restore_tag_q <= stage_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context release
  // ---------------------------------------------------------------------------
  // A finished context is freed once its status has left and neither bank S
  // nor a pending take of B still names its job.
  logic [NUM_CTX-1:0] free_now;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_free
    logic s_names_this;

    assign s_names_this = (take_pend_q && take_tag_q == ctx_q[c].tag)
                       || (drain_q && drain_tag_q == ctx_q[c].tag)
                       || (rest_q && rest_tag_q == ctx_q[c].tag)
                       || (hold_q && hold_tag_q == ctx_q[c].tag);
    assign free_now[c]  = is_done[c] && (release_pend_q[c] || release_hit[c])
                          && !s_names_this && !s_cancel_q && !cancel_d;
  end

  // ---------------------------------------------------------------------------
  // Context table update
  // ---------------------------------------------------------------------------
  always_comb begin
    ctx_d          = ctx_q;
    inflight_d     = inflight_q;
    release_pend_d = release_pend_q;

    for (int c = 0; c < NUM_CTX; c++) begin
      if (adm_pend_q && adm_ctx_q == CTX_W'(c)) begin
        ctx_d[c].state      = CTX_LOADING;
        ctx_d[c].tag        = adm_tag;
        ctx_d[c].job        = adm_desc.job;
        ctx_d[c].queue      = adm_desc.queue;
        ctx_d[c].seq        = adm_seq;
        ctx_d[c].code       = adm_desc.code;
        ctx_d[c].sense      = adm_desc.sense;
        ctx_d[c].latency    = adm_latency_q;
        ctx_d[c].iter_cap   = adm_desc.iter_cap;
        ctx_d[c].pass       = '0;
        ctx_d[c].result     = RES_CORRECTED;
        ctx_d[c].reason     = REASON_NONE;
        ctx_d[c].flips      = '0;
        ctx_d[c].syn_weight = '0;
      end

      if (load_hit[c]) begin
        ctx_d[c].state = CTX_READY;
      end

      if (result_hit[c]) begin
        inflight_d[c]       = 1'b0;
        ctx_d[c].flips      = pass_result_i.flips;
        ctx_d[c].syn_weight = pass_result_i.syn_weight;
        if (end_now[c]) begin
          ctx_d[c].state  = CTX_DONE;
          ctx_d[c].result = syn_zero ? RES_CORRECTED : RES_UNCORRECTABLE;
          ctx_d[c].reason = REASON_NONE;
        end else begin
          ctx_d[c].pass = ctx_q[c].pass + 1'b1;
        end
      end

      if (fire && pick_ctx == CTX_W'(c)) begin
        ctx_d[c].state = CTX_DECODING;
        inflight_d[c]  = 1'b1;
      end

      if (release_hit[c]) begin
        release_pend_d[c] = 1'b1;
      end

      if (free_now[c]) begin
        ctx_d[c].state    = CTX_FREE;
        release_pend_d[c] = 1'b0;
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
      at_cap_q       <= '1;
    end else begin
      ctx_q <= ctx_d;
      for (int c = 0; c < NUM_CTX; c++) begin
        at_cap_q[c] <= (ctx_d[c].pass == ctx_d[c].iter_cap);
      end
      inflight_q     <= inflight_d;
      release_pend_q <= release_pend_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Code-slot fields other than enable, cols and slots belong to other units
  logic unused_fields;
  assign unused_fields = ^{code_cfg_i};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] where_ok;
  logic [NUM_CTX-1:0] free_clean;
  logic [NUM_CTX-1:0] tag_ok;
  logic [NUM_CTX-1:0] cap_now;
  logic [NUM_CTX-1:0] pick_hot;
  logic [NUM_CTX-1:0] admit_hot;
  logic [NUM_CTX-1:0] cand_one;
  logic [NUM_CTX-1:0] hold_apart;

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
                             || inflight_q[c]);
    assign tag_ok[c] = (ctx_q[c].tag.ctx == CTX_W'(c));
    assign cap_now[c] = (ctx_q[c].pass == ctx_q[c].iter_cap);
    assign pick_hot[c] = (pick_ctx == CTX_W'(c));
    assign admit_hot[c] = (admit_ctx_o == CTX_W'(c));
    assign cand_one[c] = !((cand_self[c] && cand_stage[c]) || (cand_self[c] && cand_new[c])
                           || (cand_stage[c] && cand_new[c]));
    assign hold_apart[c] = !(hold_q && hold_tag_q == ctx_q[c].tag
                             && b_valid_q && b_tag_q == ctx_q[c].tag);
  end

  `QLD_ASSERT(a_tag_index, &tag_ok)
  `QLD_ASSERT(a_cap_flag, at_cap_q == cap_now)
  `QLD_ASSERT(a_state_where, &where_ok)
  `QLD_ASSERT(a_free_clean, &free_clean)
  `QLD_ASSERT(a_cand_unique, &cand_one)
  `QLD_ASSERT(a_hold_not_b, &hold_apart)
  `QLD_ASSERT(a_one_pass, fire |-> (pick_hot & inflight_q & ~cont_now) == '0)
  `QLD_ASSERT(a_release_done, (release_hit & ~is_done) == '0)
  `QLD_ASSERT(a_start_ready, pass_start_o |-> seq_ready_i)
  `QLD_ASSERT(a_result_known_ctx, pass_result_valid_i |-> |result_hit)
  `QLD_ASSERT(a_load_known_ctx, load_done_i |-> |load_hit)
  `QLD_ASSERT(a_loaded_expected, s_loaded_i |-> take_pend_q && s_loaded_tag_i == take_tag_q)
  `QLD_ASSERT(a_drain_expected, drain_done_i |-> drain_q || s_cancel_q)
  `QLD_ASSERT(a_restore_expected, restore_done_i |-> rest_q || s_cancel_q)
  `QLD_ASSERT(a_take_s_free, fire && fire_cmd.s_take_b |-> !drain_q && !rest_q && !take_pend_q)
  `QLD_ASSERT(a_fsrc_s_clean,
              fire && fire_cmd.f_src == FSRC_S |-> hold_q && hold_tag_q == fire_cmd.tag)
  `QLD_ASSERT(a_restore_not_drain, restore_go |-> !(drain_q && drain_tag_q == stage_tag))
  `QLD_ASSERT(a_restore_idle, restore_go |-> !rest_q && !take_pend_q)
  `QLD_ASSERT(a_cancel_no_restore, cancel_d |-> !rest_q)
  `QLD_ASSERT(a_hold_alone, hold_q |-> !drain_q && !rest_q)
  `QLD_ASSERT(a_cancel_alone, !(s_cancel_o && restore_valid_o))
  `QLD_ASSERT(a_pop_valid, (head_pop_o & ~head_valid_i) == '0)
  `QLD_ASSERT(a_admit_free, admit_valid_o |-> (admit_hot & ~is_free) == '0)
  `QLD_ASSERT(a_admit_class, admit_valid_o |-> adm_latency_q || !admit_hot[RESERVED])
  `QLD_ASSERT(a_shared_found, |shared_free |-> shared_pick.found)
  `QLD_ASSERT(a_pick_found, fire |-> pass_pick.found)
  `QLD_ASSERT(a_sreq_stable, sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o))
  `QLD_ASSERT(a_no_admit_over_sreq, admit_valid_o |-> !sreq_valid_o)
  `QLD_ASSERT_KNOWN(a_pass_start_known, pass_start_o)
  `QLD_ASSERT_KNOWN(a_restore_known, restore_valid_o)
  `QLD_ASSERT_KNOWN(a_cancel_known, s_cancel_o)
  `QLD_COVER(c_self_loop, fire && fire_cmd.f_src == FSRC_B)
  `QLD_COVER(c_from_s, fire && fire_cmd.f_src == FSRC_S)
  `QLD_COVER(c_take, fire && fire_cmd.s_take_b)
  `QLD_COVER(c_overlap, restore_go && drain_q)
  `QLD_COVER(c_cancel, s_cancel_o)

endmodule
