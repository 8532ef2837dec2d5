// =============================================================================
// qld_out_props.sv : one ordered status record per job
// =============================================================================

`include "qld_prop.svh"

module qld_out_props
  import qld_pkg::*;
#(
    parameter  int unsigned NUM_CTX    = 4,
    parameter  int unsigned NUM_QUEUES = 16,
    localparam int unsigned BEAT_W     = AXIS_W + $bits(out_user_t) + 1
) (
    // Only some fields of the structured ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk_i,
    input logic                       rst_ni,
    input ctx_info_t [   NUM_CTX-1:0] ctx_info_i,
    input code_cfg_t [CODE_SLOTS-1:0] code_cfg_i,

    input logic hd_rd_valid_o,
    input tag_t hd_rd_tag_o,

    input logic                   m_axis_tvalid_o,
    input logic                   m_axis_tready_i,
    input logic      [AXIS_W-1:0] m_axis_tdata_o,
    input out_user_t              m_axis_tuser_o,

    input logic [NUM_CTX-1:0] started_o,
    input logic               release_valid_o,
    input logic [  CTX_W-1:0] release_ctx_o,

    // Packet state, for the inductive step
    input logic    [           2:0]             state_q,
    input logic    [     CTX_W-1:0]             cur_ctx_q,
    input tag_t                                 cur_tag_q,
    input status_t                              cur_status_q,
    input logic    [     JOB_W-1:0]             cur_job_q,
    input logic    [   QUEUE_W-1:0]             cur_queue_q,
    input logic                                 iss_valid_q,
    input logic                                 iss_status_q,
    input logic    [           1:0][BEAT_W-1:0] skid_q,
    input logic    [           1:0]             skid_count_q,
    input logic                                 skid_rd_q,
    input logic                                 skid_wr_q,
    input logic    [NUM_QUEUES-1:0][ SEQ_W-1:0] next_seq_q,
    input logic    [   NUM_CTX-1:0]             released_q,
    input logic    [   NUM_CTX-1:0]             eligible_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [2:0] OUT_IDLE = 3'd0;
  localparam logic [2:0] OUT_LOAD = 3'd1;
  localparam logic [2:0] OUT_WAIT = 3'd4;
  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Context table history
  // ---------------------------------------------------------------------------
  logic                                  first_q;
  ctx_info_t [   NUM_CTX-1:0]            info_q;
  code_cfg_t [CODE_SLOTS-1:0]            code_q;
  logic      [   NUM_CTX-1:0]            done;
  logic      [   NUM_CTX-1:0]            done_q;
  logic      [   NUM_CTX-1:0]            started_q;
  logic      [   NUM_CTX-1:0]            live;
  logic      [   NUM_CTX-1:0]            freed_by_release_q;
  logic      [   NUM_CTX-1:0]            sent_q;
  logic      [   NUM_CTX-1:0]            release_hit;
  logic      [NUM_QUEUES-1:0][SEQ_W-1:0] records_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign done[c]        = (ctx_info_i[c].state == CTX_DONE);
    assign live[c]        = (ctx_info_i[c].state != CTX_FREE);
    assign release_hit[c] = release_valid_o && (release_ctx_o == CTX_W'(c));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q   <= 1'b1;
      info_q    <= '0;
      code_q    <= '0;
      done_q    <= '0;
      started_q <= '0;
    end else begin
      first_q   <= 1'b0;
      info_q    <= ctx_info_i;
      code_q    <= code_cfg_i;
      done_q    <= done;
      started_q <= started_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // qld_sched leaves reset with every context FREE, keeps a DONE job's
  // identity, rewrites its record only before the packet starts, frees the
  // context only after its release, and never holds two live jobs with one
  // queue and sequence number. The sizes of a code slot in use never change.
  // A record may still change in the cycle in which the started flag rises,
  // because the pick reads it only in the next cycle.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_contract
    logic keep_id;
    logic keep_record;

    assign keep_id = ctx_info_i[c].tag == info_q[c].tag && ctx_info_i[c].job == info_q[c].job
        && ctx_info_i[c].queue == info_q[c].queue && ctx_info_i[c].seq == info_q[c].seq
        && ctx_info_i[c].code == info_q[c].code && ctx_info_i[c].latency == info_q[c].latency;
    assign keep_record = ctx_info_i[c].result == info_q[c].result
        && ctx_info_i[c].reason == info_q[c].reason && ctx_info_i[c].pass == info_q[c].pass
        && ctx_info_i[c].flips == info_q[c].flips
        && ctx_info_i[c].syn_weight == info_q[c].syn_weight;

    `QLD_REQUIRE(m_reset_free, !first_q || !live[c])
    `QLD_REQUIRE(m_tag_index, ctx_info_i[c].tag.ctx == CTX_W'(c))
    `QLD_REQUIRE(m_queue_range, {1'b0, ctx_info_i[c].queue} < QUEUE_LIMIT)
    `QLD_REQUIRE(m_done_id, !(done_q[c] && done[c]) || keep_id)
    `QLD_REQUIRE(m_done_record, !(done_q[c] && done[c] && started_q[c]) || keep_record)
    `QLD_REQUIRE(m_free_after_release, !(done_q[c] && !done[c]) || freed_by_release_q[c])
    `QLD_REQUIRE(m_done_leaves_free, !(done_q[c] && !done[c]) || !live[c])

    for (genvar d = c + 1; d < NUM_CTX; d++) begin : g_pair
      `QLD_REQUIRE(m_distinct,
                   !(live[c] && live[d])
                   || ctx_info_i[c].queue != ctx_info_i[d].queue
                   || ctx_info_i[c].seq != ctx_info_i[d].seq)
    end

    for (genvar k = 0; k < CODE_SLOTS; k++) begin : g_code
      logic code_used;
      assign code_used = done_q[c] && done[c] && ctx_info_i[c].code == 1'(k);
      `QLD_REQUIRE(m_code_stable,
                   !code_used || (code_cfg_i[k].cols == code_q[k].cols
                   && code_cfg_i[k].data_cols == code_q[k].data_cols
                   && code_cfg_i[k].full_out == code_q[k].full_out))
    end
  end

  // ---------------------------------------------------------------------------
  // Records sent
  // ---------------------------------------------------------------------------
  logic                  status_beat;
  logic                  data_beat;
  status_t               record;
  logic    [NUM_CTX-1:0] match;
  logic    [NUM_CTX-1:0] owner;

  assign status_beat = m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o.status;
  assign data_beat   = m_axis_tvalid_o && m_axis_tready_i && !m_axis_tuser_o.status;
  assign record      = status_t'(m_axis_tdata_o[$bits(status_t)-1:0]);

  // Selections by a context or queue field
  logic [SEQ_W-1:0] beat_record_count;
  logic             read_live;
  logic             release_live;

  always_comb begin
    beat_record_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (m_axis_tuser_o.queue == QUEUE_W'(q)) begin
        beat_record_count = records_q[q];
      end
    end
  end

  always_comb begin
    read_live    = 1'b0;
    release_live = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (hd_rd_tag_o.ctx == CTX_W'(c)) begin
        read_live = done[c] && ctx_info_i[c].tag == hd_rd_tag_o;
      end
      if (release_ctx_o == CTX_W'(c)) begin
        release_live = done[c] && sent_q[c] && !freed_by_release_q[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_match
    assign owner[c] = done[c] && !sent_q[c] && ctx_info_i[c].job == m_axis_tuser_o.job
                      && ctx_info_i[c].queue == m_axis_tuser_o.queue;
    assign match[c] = owner[c] && ctx_info_i[c].seq == record.seq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q             <= '0;
      freed_by_release_q <= '0;
      records_q          <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!done[c]) begin
          sent_q[c]             <= 1'b0;
          freed_by_release_q[c] <= 1'b0;
        end else begin
          if (status_beat && match[c]) begin
            sent_q[c] <= 1'b1;
          end
          if (release_hit[c]) begin
            freed_by_release_q[c] <= 1'b1;
          end
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (status_beat && m_axis_tuser_o.queue == QUEUE_W'(q)) begin
          records_q[q] <= records_q[q] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  `QLD_PROVE(p_record_order, !status_beat || record.seq == beat_record_count)
  `QLD_PROVE(
      p_record_tag,
      !status_beat || (record.job == m_axis_tuser_o.job && record.queue == m_axis_tuser_o.queue))
  `QLD_PROVE(p_record_once, !status_beat || (match != '0 && (match & (match - 1'b1)) == '0))
  `QLD_PROVE(p_data_owner, !data_beat || owner != '0)
  `QLD_PROVE(p_read_owner, !hd_rd_valid_o || read_live)

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_record
    `QLD_PROVE(p_record_fields,
               !(status_beat && match[c])
               || (record.result == ctx_info_i[c].result && record.reason == ctx_info_i[c].reason
                   && record.iterations == ctx_info_i[c].pass
                   && record.flips == ctx_info_i[c].flips
                   && record.syn_weight == ctx_info_i[c].syn_weight))
    `QLD_PROVE(p_release_after_record, !release_hit[c] || (done[c] && sent_q[c]))
    `QLD_PROVE(p_release_once, !release_hit[c] || !freed_by_release_q[c])
  end

  // ---------------------------------------------------------------------------
  // Packet state invariants
  // ---------------------------------------------------------------------------
  // These carry the induction. A beat in flight sits in the issue register,
  // the skid buffer or the output register.
  localparam int unsigned USER_LSB = 1;
  localparam int unsigned DATA_LSB = USER_LSB + $bits(out_user_t);

  function automatic logic pending_owner(
      input ctx_info_t [NUM_CTX-1:0] info, input logic [NUM_CTX-1:0] open,
      input logic [JOB_W-1:0] job, input logic [QUEUE_W-1:0] queue);
    logic found;
    found = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (open[c] && info[c].job == job && info[c].queue == queue) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Only the record fields of the current context are compared
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_info_t             cur_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  cur_valid;
  logic      [SEQ_W-1:0] cur_next_seq;
  logic      [SEQ_W-1:0] info_next_seq;
  logic      [      1:0] skid_live;
  out_user_t [      1:0] skid_user;
  status_t   [      1:0] skid_record;
  logic      [      2:0] status_flight;
  logic                  issue_status_beat;

  always_comb begin
    cur_info = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cur_ctx_q == CTX_W'(c)) begin
        cur_info = ctx_info_i[c];
      end
    end
  end

  always_comb begin
    cur_valid = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cur_ctx_q == CTX_W'(c)) begin
        cur_valid = done[c] && started_o[c] && !sent_q[c] && !released_q[c];
      end
    end
  end

  always_comb begin
    cur_next_seq  = '0;
    info_next_seq = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cur_queue_q == QUEUE_W'(q)) begin
        cur_next_seq = next_seq_q[q];
      end
      if (cur_info.queue == QUEUE_W'(q)) begin
        info_next_seq = next_seq_q[q];
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_skid
    logic offset;
    assign offset           = 1'(i) ^ skid_rd_q;
    assign skid_live[i]     = ({1'b0, offset} < skid_count_q);
    assign skid_user[i]     = out_user_t'(skid_q[i][DATA_LSB-1:USER_LSB]);
    assign skid_record[i]   = status_t'(skid_q[i][DATA_LSB+:$bits(status_t)]);
    assign status_flight[i] = skid_live[i] && skid_user[i].status;
    `QLD_PROVE(p_skid_status,
               !status_flight[i] || (skid_record[i] == cur_status_q
               && skid_user[i].job == cur_job_q && skid_user[i].queue == cur_queue_q))
    `QLD_PROVE(p_skid_status_last,
               !status_flight[i] || (!iss_valid_q && (skid_count_q == 2'd1 || offset)))
    `QLD_PROVE(p_skid_data, !skid_live[i] || skid_user[i].status || pending_owner(
               ctx_info_i, done & ~sent_q, skid_user[i].job, skid_user[i].queue))
  end

  assign issue_status_beat = iss_valid_q && iss_status_q;
  assign status_flight[2]  = m_axis_tvalid_o && m_axis_tuser_o.status;

  `QLD_PROVE(p_skid_pointers, skid_wr_q == (skid_rd_q ^ skid_count_q[0]))
  `QLD_PROVE(p_skid_room, 32'(skid_count_q) + 32'(iss_valid_q) <= 2)
  `QLD_PROVE(p_wait_status, (state_q == OUT_WAIT) == (issue_status_beat || status_flight != '0))
  `QLD_PROVE(p_status_single, 32'(issue_status_beat) + 32'($countones(status_flight)) <= 1)
  `QLD_PROVE(p_out_status_last, !status_flight[2] || (skid_count_q == '0 && !iss_valid_q))
  `QLD_PROVE(
      p_out_status,
      !status_flight[2] || (record == cur_status_q && m_axis_tuser_o.job == cur_job_q && m_axis_tuser_o.queue == cur_queue_q))
  `QLD_PROVE(p_out_data, !m_axis_tvalid_o || m_axis_tuser_o.status || pending_owner(
             ctx_info_i, done & ~sent_q, m_axis_tuser_o.job, m_axis_tuser_o.queue))
  `QLD_PROVE(p_issue_data, !iss_valid_q || iss_status_q || pending_owner(
             ctx_info_i, done & ~sent_q, cur_job_q, cur_queue_q))
  `QLD_PROVE(p_state_range, state_q <= OUT_WAIT)
  `QLD_PROVE(p_current, state_q == OUT_IDLE || cur_valid)
  `QLD_PROVE(
      p_current_fields,
      state_q == OUT_IDLE || state_q == OUT_LOAD || (cur_job_q == cur_info.job && cur_queue_q == cur_info.queue && cur_status_q.job == cur_info.job && cur_status_q.queue == cur_info.queue && cur_status_q.seq == cur_info.seq && cur_status_q.result == cur_info.result && cur_status_q.reason == cur_info.reason && cur_status_q.iterations == cur_info.pass && cur_status_q.flips == cur_info.flips && cur_status_q.syn_weight == cur_info.syn_weight && cur_status_q.seq == cur_next_seq && cur_tag_q == cur_info.tag))
  `QLD_PROVE(p_current_order, state_q == OUT_IDLE || cur_info.seq == info_next_seq)
  `QLD_PROVE(p_sent_released, sent_q == released_q)
  `QLD_PROVE(p_release_pending, !release_valid_o || release_live)

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_state
    logic [SEQ_W-1:0] own_next_seq;

    always_comb begin
      own_next_seq = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ctx_info_i[c].queue == QUEUE_W'(q)) begin
          own_next_seq = next_seq_q[q];
        end
      end
    end

    `QLD_PROVE(p_freed_sent, !freed_by_release_q[c] || sent_q[c])
    `QLD_PROVE(p_eligible_order,
               !(eligible_q[c] && done[c] && !released_q[c]) || ctx_info_i[c].seq == own_next_seq)
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_order
    `QLD_PROVE(p_next_seq, next_seq_q[q] == records_q[q])
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_two_records, status_beat && record.seq == 8'd1)
  `QLD_REACH(r_release_busy, |(release_hit & done_q & sent_q) && |(done & ~sent_q))
  `QLD_REACH(r_data_then_record, status_beat && record.result == RES_CORRECTED)
  `QLD_REACH(r_stalled_stream, m_axis_tvalid_o && !m_axis_tready_i && m_axis_tuser_o.status)

endmodule

bind qld_out qld_out_props #(
    .NUM_CTX   (NUM_CTX),
    .NUM_QUEUES(NUM_QUEUES)
) u_out_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_info_i     (ctx_info_i),
    .code_cfg_i     (code_cfg_i),
    .hd_rd_valid_o  (hd_rd_valid_o),
    .hd_rd_tag_o    (hd_rd_tag_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .started_o      (started_o),
    .release_valid_o(release_valid_o),
    .release_ctx_o  (release_ctx_o),
    .state_q        (state_q),
    .cur_ctx_q      (cur_ctx_q),
    .cur_tag_q      (cur_tag_q),
    .cur_status_q   (cur_status_q),
    .cur_job_q      (cur_job_q),
    .cur_queue_q    (cur_queue_q),
    .iss_valid_q    (iss_valid_q),
    .iss_status_q   (iss_status_q),
    .skid_q         (skid_q),
    .skid_count_q   (skid_count_q),
    .skid_rd_q      (skid_rd_q),
    .skid_wr_q      (skid_wr_q),
    .next_seq_q     (next_seq_q),
    .released_q     (released_q),
    .eligible_q     (eligible_q)
);
