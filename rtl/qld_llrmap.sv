// =============================================================================
// qld_llrmap.sv : sense beats to channel LLR words
// =============================================================================

`include "qld_assert.svh"

module qld_llrmap
  import qld_pkg::*;
#(
    parameter int unsigned Z       = 256,
    parameter int unsigned NUM_CTX = 4
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Sense stream (the job field of the tag is not checked)
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic        [AXIS_W-1:0] s_axis_tdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sense_user_t              s_axis_tuser_i,
    input  logic                     s_axis_tlast_i,

    // Context table and codes (tag, code and sense are used)
    input ctx_info_t [   NUM_CTX-1:0]                             ctx_info_i,
    input code_cfg_t [CODE_SLOTS-1:0]                             code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables_i,
    input logic                                                   admit_valid_i,
    input logic      [     CTX_W-1:0]                             admit_ctx_i,
    input logic      [     TBL_W-1:0]                             admit_tbl_i,
    input logic      [ TIMEOUT_W-1:0]                             load_timeout_i,

    // Channel RAM requests
    output logic                              chan_wr_valid_o,
    output tag_t                              chan_wr_tag_o,
    output logic [      COL_W-1:0]            chan_wr_addr_o,
    output logic                              chan_wr_merge_o,
    output logic                              chan_wr_map_o,
    output logic [          Z-1:0][LLR_W-1:0] chan_wr_data_o,
    output logic [          Z-1:0]            chan_wr_soft_o,
    output logic [LLR_ENTRIES-1:0][LLR_W-1:0] chan_wr_table_o,
    input  logic                              chan_wr_ready_i,

    // Load progress, in block columns whose final LLRs are written
    output logic [NUM_CTX-1:0][COL_W-1:0] load_cols_o,

    // Load end and dropped beats
    output logic    load_end_valid_o,
    output tag_t    load_end_tag_o,
    output reason_e load_end_reason_o,
    output logic    stray_o
);

  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned SEG_W = $clog2(SEG_BEATS);

  typedef logic [LLR_ENTRIES-1:0][LLR_W-1:0] llr_table_t;

  // ---------------------------------------------------------------------------
  // Table copies, taken at admission
  // ---------------------------------------------------------------------------
  llr_table_t [NUM_CTX-1:0] table_q;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[ctx] <= '0;
      end else if (admit_valid_i && admit_ctx_i == CTX_W'(ctx)) begin
        table_q[ctx] <= llr_tables_i[admit_tbl_i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  // Two entries keep s_axis_tready_o a function of flops alone, so the chan
  // RAM back-pressure never reaches the stream port in the same cycle.
  sense_user_t [BUF_DEPTH-1:0]        buf_user_q;
  logic        [BUF_DEPTH-1:0]        buf_last_q;
  logic        [BUF_DEPTH-1:0][Z-1:0] buf_bits_q;
  logic                               buf_wr_ptr_q;
  logic                               buf_rd_ptr_q;
  logic        [          1:0]        buf_count_q;
  logic                               accept;
  logic                               pop;
  logic                               write_free;

  // The reset pin gates ready directly, so ready is low during reset and high
  // again in the first cycle after it.
  assign s_axis_tready_o = rst_ni && (buf_count_q != 2'(BUF_DEPTH));
  assign accept          = s_axis_tvalid_i && s_axis_tready_o;
  assign pop             = (buf_count_q != '0) && write_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_user_q   <= '0;
      buf_last_q   <= '0;
      buf_wr_ptr_q <= 1'b0;
      buf_rd_ptr_q <= 1'b0;
      buf_count_q  <= '0;
    end else begin
      if (accept) begin
        buf_user_q[buf_wr_ptr_q] <= s_axis_tuser_i;
        buf_last_q[buf_wr_ptr_q] <= s_axis_tlast_i;
        buf_wr_ptr_q             <= !buf_wr_ptr_q;
      end
      if (pop) begin
        buf_rd_ptr_q <= !buf_rd_ptr_q;
      end
      buf_count_q <= buf_count_q + 2'(accept) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      buf_bits_q[buf_wr_ptr_q] <= s_axis_tdata_i[Z-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Load state per context
  // ---------------------------------------------------------------------------
  logic        [NUM_CTX-1:0]                loading_q;
  logic        [NUM_CTX-1:0]                bad_q;
  logic        [NUM_CTX-1:0]                setup_q;
  logic        [NUM_CTX-1:0][    GEN_W-1:0] gen_q;
  logic        [NUM_CTX-1:0][  PLANE_W-1:0] last_plane_q;
  logic        [NUM_CTX-1:0][    COL_W-1:0] last_beat_q;
  logic        [NUM_CTX-1:0][  PLANE_W-1:0] plane_q;
  logic        [NUM_CTX-1:0][    COL_W-1:0] beat_q;
  logic        [NUM_CTX-1:0][    SEG_W-1:0] seg_q;
  logic        [NUM_CTX-1:0][TIMEOUT_W-1:0] idle_q;
  logic        [NUM_CTX-1:0][    COL_W-1:0] cols_q;
  logic        [NUM_CTX-1:0]                end_pend_q;
  reason_e     [NUM_CTX-1:0]                end_reason_q;

  // ---------------------------------------------------------------------------
  // Beat check
  // ---------------------------------------------------------------------------
  // The job field is carried for the sense source only
  /* verilator lint_off UNUSEDSIGNAL */
  sense_user_t                              head_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     head_last;
  logic        [      Z-1:0]                head_bits;
  logic        [NUM_CTX-1:0]                head_hot;
  logic                                     head_live;
  llr_table_t                               head_table;
  logic                                     head_bad;
  logic        [PLANE_W-1:0]                head_last_plane;
  logic        [  COL_W-1:0]                head_last_beat;
  logic        [PLANE_W-1:0]                head_plane;
  logic        [  COL_W-1:0]                head_beat;
  logic        [  SEG_W-1:0]                head_seg;
  logic                                     plane_end;
  logic                                     load_end;
  logic                                     order_ok;
  logic                                     framing_ok;
  logic                                     beat_bad;
  logic                                     beat_write;
  logic                                     beat_merge;
  logic                                     beat_map;
  logic                                     beat_final;
  logic        [      Z-1:0][    LLR_W-1:0] beat_data;

  assign head_user = buf_user_q[buf_rd_ptr_q];
  assign head_last = buf_last_q[buf_rd_ptr_q];
  assign head_bits = buf_bits_q[buf_rd_ptr_q];

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_head_hot
    assign head_hot[ctx] = (head_user.tag.ctx == CTX_W'(ctx));
  end

  always_comb begin
    head_live       = 1'b0;
    head_table      = '0;
    head_bad        = 1'b0;
    head_last_plane = '0;
    head_last_beat  = '0;
    head_plane      = '0;
    head_beat       = '0;
    head_seg        = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (head_hot[ctx]) begin
        head_live       = loading_q[ctx] && !setup_q[ctx] && (gen_q[ctx] == head_user.tag.gen);
        head_table      = table_q[ctx];
        head_bad        = bad_q[ctx];
        head_last_plane = last_plane_q[ctx];
        head_last_beat  = last_beat_q[ctx];
        head_plane      = plane_q[ctx];
        head_beat       = beat_q[ctx];
        head_seg        = seg_q[ctx];
      end
    end
  end

  // Every beat of a live load counts toward planes x cols, whether it is in
  // order or not, so a malformed load still ends once its beats are in
  assign plane_end  = (head_beat == head_last_beat);
  assign load_end   = plane_end && (head_plane == head_last_plane);
  assign order_ok   = (head_user.plane == head_plane) && (head_user.beat == head_beat);
  assign framing_ok = head_last || (!plane_end && head_seg != SEG_W'(SEG_BEATS - 1));
  assign beat_bad   = !order_ok || !framing_ok;
  assign beat_write = head_live && !head_bad && !beat_bad;
  assign beat_merge = (head_plane != '0);
  assign beat_map   = (head_plane == head_last_plane) && beat_merge;
  assign beat_final = (head_plane == head_last_plane);

  // Plane 0 of a hard load is mapped at once. Plane 0 of a soft load stores
  // the table index with a soft count of zero.
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      if (head_last_plane == '0) begin
        beat_data[i] = head_table[{head_bits[i], 2'b00}];
      end else begin
        beat_data[i] = LLR_W'({head_bits[i], 2'b00});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  logic                              wr_valid_q;
  logic                              wr_write_q;
  logic                              wr_end_q;
  reason_e                           wr_reason_q;
  tag_t                              wr_tag_q;
  logic       [COL_W-1:0]            wr_addr_q;
  logic                              wr_merge_q;
  logic                              wr_map_q;
  logic                              wr_final_q;
  logic       [    Z-1:0][LLR_W-1:0] wr_data_q;
  logic       [    Z-1:0]            wr_soft_q;
  llr_table_t                        wr_table_q;
  logic                              wr_open;
  logic                              wr_stall;
  logic                              wr_done;
  logic                              map_done_q;
  logic                              map_end_q;
  reason_e                           map_reason_q;
  logic       [CTX_W-1:0]            map_ctx_q;

  always_comb begin
    wr_open = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (wr_tag_q.ctx == CTX_W'(ctx)) begin
        wr_open = loading_q[ctx];
      end
    end
  end

  assign wr_stall   = chan_wr_valid_o && !chan_wr_ready_i;
  assign write_free = !wr_stall;
  assign wr_done    = wr_valid_q && write_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q  <= 1'b0;
      wr_write_q  <= 1'b0;
      wr_end_q    <= 1'b0;
      wr_reason_q <= REASON_NONE;
      wr_tag_q    <= '0;
      wr_addr_q   <= '0;
      wr_merge_q  <= 1'b0;
      wr_map_q    <= 1'b0;
      wr_final_q  <= 1'b0;
    end else if (write_free) begin
      wr_valid_q <= pop && head_live;
      if (pop) begin
        wr_write_q  <= beat_write;
        wr_end_q    <= load_end;
        wr_reason_q <= (head_bad || beat_bad) ? REASON_INPUT : REASON_NONE;
        wr_tag_q    <= head_user.tag;
        wr_addr_q   <= head_user.beat;
        wr_merge_q  <= beat_merge;
        wr_map_q    <= beat_map;
        wr_final_q  <= beat_final;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop && write_free) begin
      wr_data_q  <= beat_data;
      wr_soft_q  <= head_bits;
      wr_table_q <= head_table;
    end
  end

  // A beat of a load that timed out while it waited here is not written
  assign chan_wr_valid_o = wr_valid_q && wr_write_q && (wr_end_q || wr_open);
  assign chan_wr_tag_o   = wr_tag_q;
  assign chan_wr_addr_o  = wr_addr_q;
  assign chan_wr_merge_o = wr_merge_q;
  assign chan_wr_map_o   = wr_map_q;
  assign chan_wr_data_o  = wr_data_q;
  assign chan_wr_soft_o  = wr_soft_q;
  assign chan_wr_table_o = wr_table_q;

  // A mapping merge writes the RAM one cycle after it is taken, so its column
  // counts as written, and its load as ended, from then on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_done_q   <= 1'b0;
      map_end_q    <= 1'b0;
      map_reason_q <= REASON_NONE;
      map_ctx_q    <= '0;
    end else begin
      map_done_q   <= chan_wr_valid_o && chan_wr_ready_i && wr_map_q;
      map_end_q    <= chan_wr_valid_o && chan_wr_ready_i && wr_map_q && wr_end_q;
      map_reason_q <= wr_reason_q;
      map_ctx_q    <= wr_tag_q.ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Load state update
  // ---------------------------------------------------------------------------
  // The load timer restarts on the stream transfer of a beat of the load, so
  // a beat that waits inside the block does not count as silence
  logic [NUM_CTX-1:0] transfer_hot;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_transfer
    assign transfer_hot[ctx] = accept && (s_axis_tuser_i.tag.ctx == CTX_W'(ctx))
                               && (s_axis_tuser_i.tag.gen == gen_q[ctx]) && loading_q[ctx]
                               && !setup_q[ctx];
  end

  logic [NUM_CTX-1:0] admit_hot;
  logic [NUM_CTX-1:0] take_hot;
  logic [NUM_CTX-1:0] fail_hot;
  logic [NUM_CTX-1:0] timeout_hot;
  logic [NUM_CTX-1:0] written_hot;
  logic [NUM_CTX-1:0] wr_end_hot;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_load
    logic wr_here;
    logic timer_on;

    assign admit_hot[ctx] = admit_valid_i && (admit_ctx_i == CTX_W'(ctx));
    assign take_hot[ctx] = pop && head_live && head_hot[ctx];
    assign fail_hot[ctx] = take_hot[ctx] && !head_bad && beat_bad;
    assign wr_here = wr_valid_q && (wr_tag_q.ctx == CTX_W'(ctx));

    assign timer_on = loading_q[ctx] && !setup_q[ctx];
    assign timeout_hot[ctx] = timer_on && !transfer_hot[ctx] && !take_hot[ctx]
                              && (idle_q[ctx] >= load_timeout_i);

    assign written_hot[ctx] = (chan_wr_valid_o && chan_wr_ready_i && wr_here && wr_final_q
                               && !wr_map_q) || (map_done_q && map_ctx_q == CTX_W'(ctx));
    assign wr_end_hot[ctx] = (wr_done && wr_here && wr_end_q && !(chan_wr_valid_o && wr_map_q))
                             || (map_end_q && map_ctx_q == CTX_W'(ctx));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loading_q[ctx]    <= 1'b0;
        setup_q[ctx]      <= 1'b0;
        bad_q[ctx]        <= 1'b0;
        gen_q[ctx]        <= '0;
        last_plane_q[ctx] <= '0;
        last_beat_q[ctx]  <= '0;
        plane_q[ctx]      <= '0;
        beat_q[ctx]       <= '0;
        seg_q[ctx]        <= '0;
      end else if (admit_hot[ctx]) begin
        loading_q[ctx] <= 1'b1;
        setup_q[ctx]   <= 1'b1;
        bad_q[ctx]     <= 1'b0;
        plane_q[ctx]   <= '0;
        beat_q[ctx]    <= '0;
        seg_q[ctx]     <= '0;
      end else if (setup_q[ctx]) begin
        // The context table shows the new job from the cycle after admission
        setup_q[ctx]      <= 1'b0;
        gen_q[ctx]        <= ctx_info_i[ctx].tag.gen;
        last_plane_q[ctx] <= ctx_info_i[ctx].sense[PLANE_W-1:0];
        last_beat_q[ctx]  <= code_cfg_i[ctx_info_i[ctx].code].cols - 1'b1;
      end else if (take_hot[ctx]) begin
        seg_q[ctx] <= head_last ? '0 : seg_q[ctx] + 1'b1;
        if (plane_end) begin
          plane_q[ctx] <= plane_q[ctx] + 1'b1;
          beat_q[ctx]  <= '0;
        end else begin
          beat_q[ctx] <= beat_q[ctx] + 1'b1;
        end
        if (load_end) begin
          loading_q[ctx] <= 1'b0;
        end
        if (fail_hot[ctx]) begin
          bad_q[ctx] <= 1'b1;
        end
      end else if (timeout_hot[ctx]) begin
        loading_q[ctx] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        idle_q[ctx] <= '0;
      end else if (admit_hot[ctx] || transfer_hot[ctx]) begin
        idle_q[ctx] <= '0;
      end else if (timer_on && idle_q[ctx] < load_timeout_i) begin
        idle_q[ctx] <= idle_q[ctx] + 1'b1;
      end
    end

    // A failed load shows every column written, so a chased pass runs out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cols_q[ctx] <= '0;
      end else if (admit_hot[ctx]) begin
        cols_q[ctx] <= '0;
      end else if (fail_hot[ctx] || timeout_hot[ctx]) begin
        cols_q[ctx] <= last_beat_q[ctx] + 1'b1;
      end else if (written_hot[ctx] && !bad_q[ctx]) begin
        cols_q[ctx] <= cols_q[ctx] + 1'b1;
      end
    end
  end

  assign load_cols_o = cols_q;

  // ---------------------------------------------------------------------------
  // Load end report
  // ---------------------------------------------------------------------------
  // Ends of different contexts can meet in one cycle. The lowest index is
  // reported at once and the others wait in their own flags.
  logic    [NUM_CTX-1:0] end_req;
  reason_e [NUM_CTX-1:0] end_req_reason;
  logic    [NUM_CTX-1:0] end_pick;
  logic                  end_valid_q;
  tag_t                  end_tag_q;
  reason_e               end_reason;
  reason_e               end_out_reason_q;
  logic                  stray_q;


  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_end_req
    assign end_req[ctx] = end_pend_q[ctx] || wr_end_hot[ctx] || timeout_hot[ctx];
    assign end_req_reason[ctx] = end_pend_q[ctx] ? end_reason_q[ctx] :
        (map_end_q && map_ctx_q == CTX_W'(ctx)) ? map_reason_q :
        wr_end_hot[ctx] ? wr_reason_q : bad_q[ctx] ? REASON_INPUT : REASON_TIMEOUT;
  end

  always_comb begin
    end_pick   = '0;
    end_reason = REASON_NONE;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (end_req[ctx] && end_pick == '0) begin
        end_pick[ctx] = 1'b1;
        end_reason    = end_req_reason[ctx];
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        end_pend_q[ctx]   <= 1'b0;
        end_reason_q[ctx] <= REASON_NONE;
      end else begin
        end_pend_q[ctx]   <= end_req[ctx] && !end_pick[ctx];
        end_reason_q[ctx] <= end_req_reason[ctx];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q      <= 1'b0;
      end_tag_q        <= '0;
      end_out_reason_q <= REASON_NONE;
      stray_q          <= 1'b0;
    end else begin
      end_valid_q <= |end_pick;
      stray_q     <= pop && !head_live;
      if (|end_pick) begin
        end_out_reason_q <= end_reason;
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (end_pick[ctx]) begin
            end_tag_q <= '{ctx: CTX_W'(ctx), gen: gen_q[ctx]};
          end
        end
      end
    end
  end

  assign load_end_valid_o  = end_valid_q;
  assign load_end_tag_o    = end_tag_q;
  assign load_end_reason_o = end_out_reason_q;
  assign stray_o           = stray_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_in_hold, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i)
  `QLD_ASSERT(a_in_stable, s_axis_tvalid_i && !s_axis_tready_o |=> $stable(s_axis_tuser_i)
                           && $stable(s_axis_tlast_i) && $stable(s_axis_tdata_i))
  `QLD_ASSERT(a_buf_count, buf_count_q <= 2'(BUF_DEPTH))
  `QLD_ASSERT(a_buf_pointers, (buf_wr_ptr_q != buf_rd_ptr_q) == (buf_count_q == 2'd1))
  `QLD_ASSERT(a_wr_hold, wr_stall |=> wr_valid_q)
  `QLD_ASSERT(a_wr_stable, wr_stall |=> $stable(wr_tag_q) && $stable(wr_addr_q) && $stable
                           (chan_wr_data_o) && $stable(chan_wr_soft_o))
  `QLD_ASSERT(a_wr_range, chan_wr_valid_o |-> chan_wr_addr_o < COL_W'(MAX_COLS))
  `QLD_ASSERT(a_admit_range, admit_valid_i |-> {1'b0, admit_ctx_i} < (CTX_W + 1)'(NUM_CTX))
  `QLD_ASSERT(a_admit_idle, (admit_hot & (loading_q | end_pend_q)) == '0)
  `QLD_ASSERT(a_end_once, (wr_end_hot & timeout_hot) == '0)
  `QLD_ASSERT(a_end_free, ((wr_end_hot | timeout_hot) & end_pend_q) == '0)
  `QLD_ASSERT(a_end_one, $onehot0(end_pick))
  `QLD_ASSERT(a_cols_range, (|take_hot) |-> cols_q[head_user.tag.ctx] <= head_last_beat + 1'b1)
  `QLD_ASSERT_KNOWN(a_tready_known, s_axis_tready_o)
  `QLD_ASSERT_KNOWN(a_wr_valid_known, chan_wr_valid_o)
  `QLD_ASSERT_KNOWN(a_load_end_known, load_end_valid_o)
  `QLD_ASSERT_KNOWN(a_stray_known, stray_o)
  `QLD_COVER(c_stray, stray_o)
  `QLD_COVER(c_malformed, |fail_hot)
  `QLD_COVER(c_timeout, |timeout_hot)
  `QLD_COVER(c_end_wait, $countones(end_pend_q) > 1)
  `QLD_COVER(c_wr_wait, wr_stall)
  `QLD_COVER(c_buf_full, buf_count_q == 2'(BUF_DEPTH))

endmodule
