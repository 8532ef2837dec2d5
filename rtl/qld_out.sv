// =============================================================================
// qld_out.sv : ordered output segments and status records
// =============================================================================

`include "qld_assert.svh"

module qld_out
  import qld_pkg::*;
#(
    parameter int unsigned Z          = 256,
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input ctx_info_t [   NUM_CTX-1:0] ctx_info_i,
    input code_cfg_t [CODE_SLOTS-1:0] code_cfg_i,

    // Hard-decision reads
    output logic             hd_rd_valid_o,
    output tag_t             hd_rd_tag_o,
    output logic [COL_W-1:0] hd_rd_addr_o,
    input  logic [    Z-1:0] hd_rdata_i,

    // Output stream
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic      [AXIS_W-1:0] m_axis_tdata_o,
    output out_user_t              m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    // Packets started, and context release after the status beat
    output logic [NUM_CTX-1:0] started_o,
    output logic               release_valid_o,
    output logic [  CTX_W-1:0] release_ctx_o
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned PICK_N = 8;
  localparam int unsigned PICK_W = 3;
  localparam int unsigned PICK_GROUPS = PICK_N / 4;
  localparam int unsigned SKID = 2;
  localparam int unsigned SKID_CNT_W = 2;

  typedef struct packed {
    logic              found;
    logic [PICK_W-1:0] index;
  } pick_t;

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    out_user_t         user;
    logic              last;
  } beat_t;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_LOAD,
    OUT_DATA,
    OUT_STATUS,
    OUT_WAIT
  } out_state_e;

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
  // Queue order
  // ---------------------------------------------------------------------------
  // A finished job may send once its sequence number is the next one of its
  // queue. released_q keeps a sent context out of the pick until it leaves
  // DONE, which also covers the one-cycle-old eligibility register.
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] next_seq_q;
  logic [   NUM_CTX-1:0]            is_done;
  logic [   NUM_CTX-1:0]            in_order;
  logic [   NUM_CTX-1:0]            eligible_q;
  logic [   NUM_CTX-1:0]            released_q;
  logic [   NUM_CTX-1:0]            latency;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      is_done[c]  = (ctx_info_i[c].state == CTX_DONE);
      latency[c]  = ctx_info_i[c].latency;
      in_order[c] = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ctx_info_i[c].queue == QUEUE_W'(q)) begin
          in_order[c] = (ctx_info_i[c].seq == next_seq_q[q]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= is_done & in_order & ~released_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet pick
  // ---------------------------------------------------------------------------
  // A pick is made at every segment boundary where a latency-class packet
  // waits and the running one is bulk, and at every packet end. Latency
  // packets go first, then packets already started, so a packet put aside
  // for a latency one resumes next.
  out_state_e                          state_q;
  logic       [ PICK_W-1:0]            last_q;
  logic       [NUM_CTX-1:0]            avail;
  logic       [NUM_CTX-1:0]            avail_latency;
  logic       [NUM_CTX-1:0]            avail_aside;
  logic       [NUM_CTX-1:0]            pick_cand;
  pick_t                               pick;
  logic       [  CTX_W-1:0]            pick_ctx;
  ctx_info_t                           pick_info;
  logic       [  COL_W-1:0]            pick_beats;
  logic       [NUM_CTX-1:0]            aside_q;
  logic       [NUM_CTX-1:0]            begun_q;
  logic       [NUM_CTX-1:0][COL_W-1:0] resume_col_q;

  assign avail         = eligible_q & ~released_q & is_done;
  assign avail_latency = avail & latency;
  assign avail_aside   = avail & aside_q;

  always_comb begin
    if (avail_latency != '0) begin
      pick_cand = avail_latency;
    end else if (avail_aside != '0) begin
      pick_cand = avail_aside;
    end else begin
      pick_cand = avail;
    end
  end

  assign pick     = round_robin(PICK_N'(pick_cand), last_q);
  assign pick_ctx = CTX_W'(pick.index);

  // The picked context is registered first and its record read a cycle later
  logic [CTX_W-1:0] cur_ctx_q;

  always_comb begin
    pick_info = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cur_ctx_q == CTX_W'(c)) begin
        pick_info = ctx_info_i[c];
      end
    end
  end

  always_comb begin
    pick_beats = '0;
    if (pick_info.result == RES_CORRECTED) begin
      pick_beats = code_cfg_i[pick_info.code].full_out ? code_cfg_i[pick_info.code].cols
                 : code_cfg_i[pick_info.code].data_cols;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet sequencing
  // ---------------------------------------------------------------------------
  tag_t                       cur_tag_q;
  logic      [     JOB_W-1:0] cur_job_q;
  logic      [   QUEUE_W-1:0] cur_queue_q;
  status_t                    cur_status_q;
  logic      [     COL_W-1:0] beats_q;
  logic      [     COL_W-1:0] col_q;
  logic                       cur_latency_q;
  logic      [     COL_W-1:0] resume_col;
  logic                       resumed;
  logic                       seg_end;
  logic                       preempt;
  logic                       issue_ok;
  logic                       issue_data;
  logic                       issue_status;
  logic                       start;
  logic                       status_sent;

  logic                       iss_valid_q;
  logic                       iss_status_q;
  logic      [     COL_W-1:0] iss_col_q;

  logic      [SKID_CNT_W-1:0] skid_count_q;
  logic                       out_valid_q;
  logic      [    AXIS_W-1:0] out_data_q;
  out_user_t                  out_user_q;
  logic                       out_last_q;

  assign start        = (state_q == OUT_IDLE) && pick.found;
  assign issue_ok     = (32'(skid_count_q) + 32'(iss_valid_q)) < SKID;
  assign issue_data   = (state_q == OUT_DATA) && issue_ok;
  assign issue_status = (state_q == OUT_STATUS) && issue_ok;
  assign status_sent  = out_valid_q && m_axis_tready_i && out_user_q.status;
  assign seg_end      = (col_q[3:0] == 4'hF) && (col_q != beats_q - 1'b1);
  assign preempt      = !cur_latency_q && (avail_latency != '0);

  always_comb begin
    resume_col = '0;
    resumed    = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cur_ctx_q == CTX_W'(c) && aside_q[c]) begin
        resume_col = resume_col_q[c];
        resumed    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= OUT_IDLE;
      last_q        <= '0;
      cur_ctx_q     <= '0;
      cur_tag_q     <= '0;
      cur_job_q     <= '0;
      cur_queue_q   <= '0;
      cur_status_q  <= '0;
      cur_latency_q <= 1'b0;
      beats_q       <= '0;
      col_q         <= '0;
    end else begin
      unique case (state_q)
        OUT_IDLE: begin
          if (start) begin
            state_q   <= OUT_LOAD;
            last_q    <= pick.index;
            cur_ctx_q <= pick_ctx;
          end
        end
        OUT_LOAD: begin
          state_q                 <= (pick_beats != '0) ? OUT_DATA : OUT_STATUS;
          cur_latency_q           <= pick_info.latency;
          cur_tag_q               <= pick_info.tag;
          cur_job_q               <= pick_info.job;
          cur_queue_q             <= pick_info.queue;
          cur_status_q.seq        <= pick_info.seq;
          cur_status_q.syn_weight <= pick_info.syn_weight;
          cur_status_q.flips      <= pick_info.flips;
          cur_status_q.iterations <= pick_info.pass;
          cur_status_q.reason     <= pick_info.reason;
          cur_status_q.result     <= pick_info.result;
          cur_status_q.queue      <= pick_info.queue;
          cur_status_q.job        <= pick_info.job;
          beats_q                 <= pick_beats;
          col_q                   <= resume_col;
        end
        OUT_DATA: begin
          if (issue_data) begin
            col_q <= col_q + 1'b1;
            if (col_q == beats_q - 1'b1) begin
              state_q <= OUT_STATUS;
            end else if (seg_end && preempt) begin
              state_q <= OUT_IDLE;
            end
          end
        end
        OUT_STATUS: begin
          if (issue_status) begin
            state_q <= OUT_WAIT;
          end
        end
        OUT_WAIT: begin
          if (status_sent) begin
            state_q <= OUT_IDLE;
          end
        end
        default: state_q <= OUT_IDLE;
      endcase
    end
  end

  assign hd_rd_valid_o = issue_data;
  assign hd_rd_tag_o   = cur_tag_q;
  assign hd_rd_addr_o  = col_q;

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------
  // Read data arrives the cycle after the read and is never held, so every
  // beat read is kept: a read is issued only while the skid buffer has room
  // for it and for the one still returning.
  beat_t incoming;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q  <= 1'b0;
      iss_status_q <= 1'b0;
      iss_col_q    <= '0;
    end else begin
      iss_valid_q  <= issue_data || issue_status;
      iss_status_q <= issue_status;
      iss_col_q    <= issue_status ? '0 : col_q;
    end
  end

  always_comb begin
    incoming.data        = iss_status_q ? AXIS_W'(cur_status_q) : AXIS_W'(hd_rdata_i);
    incoming.user.job    = cur_job_q;
    incoming.user.queue  = cur_queue_q;
    incoming.user.status = iss_status_q;
    incoming.user.beat   = iss_col_q;
    incoming.last        = iss_status_q || (iss_col_q[3:0] == 4'hF);
  end

  // ---------------------------------------------------------------------------
  // Skid buffer and output register
  // ---------------------------------------------------------------------------
  beat_t [SKID-1:0] skid_q;
  logic             skid_rd_q;
  logic             skid_wr_q;
  logic             out_free;
  logic             skid_pop;
  logic             skid_push;

  assign out_free  = !out_valid_q || m_axis_tready_i;
  assign skid_pop  = out_free && (skid_count_q != '0);
  assign skid_push = iss_valid_q && !(out_free && (skid_count_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_rd_q    <= 1'b0;
      skid_wr_q    <= 1'b0;
      skid_count_q <= '0;
      out_valid_q  <= 1'b0;
      out_user_q   <= '0;
      out_last_q   <= 1'b0;
    end else begin
      if (skid_pop) begin
        skid_rd_q <= !skid_rd_q;
      end
      if (skid_push) begin
        skid_wr_q <= !skid_wr_q;
      end
      if (skid_push && !skid_pop) begin
        skid_count_q <= skid_count_q + 1'b1;
      end else if (!skid_push && skid_pop) begin
        skid_count_q <= skid_count_q - 1'b1;
      end

      if (out_free) begin
        out_valid_q <= skid_pop || iss_valid_q;
        if (skid_pop) begin
          out_user_q <= skid_q[skid_rd_q].user;
          out_last_q <= skid_q[skid_rd_q].last;
        end else if (iss_valid_q) begin
          out_user_q <= incoming.user;
          out_last_q <= incoming.last;
        end
      end
    end
  end

  // Beat data is a data path and is not reset
  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_wr_q] <= incoming;
    end
    if (skid_pop) begin
      out_data_q <= skid_q[skid_rd_q].data;
    end else if (out_free && iss_valid_q) begin
      out_data_q <= incoming.data;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tuser_o  = out_user_q;
  assign m_axis_tlast_o  = out_last_q;

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  logic             release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aside_q      <= '0;
      resume_col_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!is_done[c]) begin
          aside_q[c] <= 1'b0;
        end else if (issue_data && seg_end && preempt && cur_ctx_q == CTX_W'(c)) begin
          aside_q[c]      <= 1'b1;
          resume_col_q[c] <= col_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_ctx_q   <= '0;
      released_q      <= '0;
      next_seq_q      <= '0;
    end else begin
      release_valid_q <= status_sent;
      if (status_sent) begin
        release_ctx_q <= cur_ctx_q;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!is_done[c]) begin
          released_q[c] <= 1'b0;
        end else if (status_sent && cur_ctx_q == CTX_W'(c)) begin
          released_q[c] <= 1'b1;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (status_sent && cur_queue_q == QUEUE_W'(q)) begin
          next_seq_q[q] <= next_seq_q[q] + 1'b1;
        end
      end
    end
  end

  // A packet has started once it is picked, because its record is read in
  // the next cycle. qld_sched may rewrite the record of a DONE context only
  // while this flag is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!is_done[c]) begin
          begun_q[c] <= 1'b0;
        end else if (start && pick_ctx == CTX_W'(c)) begin
          begun_q[c] <= 1'b1;
        end
      end
    end
  end

  assign started_o       = begun_q;
  assign release_valid_o = release_valid_q;
  assign release_ctx_o   = release_ctx_q;

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Only the sizes and the output mode of a code slot matter here, and only the
  // finished-job fields of a context
  logic unused_fields;
  assign unused_fields = ^{code_cfg_i, pick_info};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] cur_hot;
  logic               stream_stall;

  assign stream_stall = m_axis_tvalid_o && !m_axis_tready_i;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_hot
    assign cur_hot[c] = (cur_ctx_q == CTX_W'(c));
  end

  `QLD_ASSERT(a_stream_held, stream_stall |=> m_axis_tvalid_o)
  `QLD_ASSERT(a_stream_data_stable, stream_stall |=> $stable(m_axis_tdata_o))
  `QLD_ASSERT(a_stream_user_stable, stream_stall |=> $stable({m_axis_tuser_o, m_axis_tlast_o}))
  `QLD_ASSERT(a_skid_room, skid_push |-> skid_count_q < SKID_CNT_W'(SKID) || skid_pop)
  `QLD_ASSERT(a_one_status, status_sent |-> (cur_hot & released_q) == '0)
  `QLD_ASSERT(a_sending_done, state_q != OUT_IDLE |-> (cur_hot & ~is_done) == '0)
  `QLD_ASSERT(a_read_owner, hd_rd_valid_o |-> hd_rd_tag_o.ctx == cur_ctx_q)
  `QLD_ASSERT(a_status_last, m_axis_tvalid_o && m_axis_tuser_o.status |-> m_axis_tlast_o)
  `QLD_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o)
  `QLD_ASSERT_KNOWN(a_release_known, release_valid_o)
  `QLD_ASSERT(a_preempt_bulk, issue_data && seg_end && preempt |-> !cur_latency_q)
  `QLD_ASSERT(a_begun_sending, state_q != OUT_IDLE |-> (cur_hot & ~begun_q) == '0)
  `QLD_ASSERT(a_begun_before_aside, (aside_q & ~begun_q) == '0)
  `QLD_ASSERT(a_resume_data, state_q == OUT_LOAD && resumed |-> resume_col < pick_beats)
  `QLD_COVER(c_backpressure, m_axis_tvalid_o && !m_axis_tready_i)
  `QLD_COVER(c_preempt, issue_data && seg_end && preempt)
  `QLD_COVER(c_skid_full, skid_count_q == SKID_CNT_W'(SKID))

endmodule
