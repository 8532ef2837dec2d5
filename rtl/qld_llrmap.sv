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

    // Sense stream
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic        [AXIS_W-1:0] s_axis_tdata_i,
    // The job field and TLAST are carried for order checks not built here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sense_user_t              s_axis_tuser_i,
    input  logic                     s_axis_tlast_i,

    // Context table, codes and tables (state, tag, code, sense and cols are used)
    input ctx_info_t [   NUM_CTX-1:0]                             ctx_info_i,
    input code_cfg_t [CODE_SLOTS-1:0]                             code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables_i,
    input logic                                                   admit_valid_i,
    input logic      [     CTX_W-1:0]                             admit_ctx_i,
    input logic      [     TBL_W-1:0]                             admit_tbl_i,

    // Channel RAM writes
    output logic                        chan_wr_valid_o,
    output tag_t                        chan_wr_tag_o,
    output logic [COL_W-1:0]            chan_wr_addr_o,
    output logic [    Z-1:0][LLR_W-1:0] chan_wr_data_o,
    input  logic                        chan_wr_ready_i,

    // Load progress, in plane 0 block columns written per context
    output logic [NUM_CTX-1:0][COL_W-1:0] load_cols_o,

    // Load completion
    output logic load_done_o,
    output tag_t load_done_tag_o
);

  localparam int unsigned BUF_DEPTH = 2;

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
      buf_wr_ptr_q <= 1'b0;
      buf_rd_ptr_q <= 1'b0;
      buf_count_q  <= '0;
    end else begin
      if (accept) begin
        buf_user_q[buf_wr_ptr_q] <= s_axis_tuser_i;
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
  // Map
  // ---------------------------------------------------------------------------
  sense_user_t                          head_user;
  logic        [      Z-1:0]            head_bits;
  llr_table_t                           head_table;
  logic                                 head_code;
  logic        [PLANE_W-1:0]            head_planes_m1;
  logic        [  COL_W-1:0]            head_cols;
  logic                                 head_last;
  logic        [      Z-1:0][LLR_W-1:0] map_data;

  assign head_user = buf_user_q[buf_rd_ptr_q];
  assign head_bits = buf_bits_q[buf_rd_ptr_q];

  // The sense mode value is the number of planes minus one
  always_comb begin
    head_table     = '0;
    head_code      = 1'b0;
    head_planes_m1 = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (head_user.tag.ctx == CTX_W'(ctx)) begin
        head_table     = table_q[ctx];
        head_code      = ctx_info_i[ctx].code;
        head_planes_m1 = ctx_info_i[ctx].sense[PLANE_W-1:0];
      end
    end
  end

  assign head_cols = code_cfg_i[head_code].cols;
  assign head_last = (head_user.plane == head_planes_m1) && (head_user.beat == head_cols - 1'b1);

  // Hard reads only, so the soft count in the table index is zero
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      map_data[i] = head_table[{head_bits[i], 2'b00}];
    end
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  logic                           wr_valid_q;
  sense_user_t                    wr_user_q;
  logic                           wr_last_q;
  logic        [Z-1:0][LLR_W-1:0] wr_data_q;
  ctx_state_e                     wr_state;
  tag_t                           wr_owner;
  logic                           wr_live;
  logic                           wr_write;
  logic                           wr_stall;
  logic                           load_done_q;
  tag_t                           load_done_tag_q;

  always_comb begin
    wr_state = CTX_FREE;
    wr_owner = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (wr_user_q.tag.ctx == CTX_W'(ctx)) begin
        wr_state = ctx_info_i[ctx].state;
        wr_owner = ctx_info_i[ctx].tag;
      end
    end
  end

  // A beat is checked against the context table as it is written, so a beat
  // that waited on the chan RAM is dropped if its load ended meanwhile.
  assign wr_live    = wr_valid_q && wr_state == CTX_LOADING && wr_owner == wr_user_q.tag;
  assign wr_write   = wr_live && (wr_user_q.plane == '0);
  assign wr_stall   = wr_write && !chan_wr_ready_i;
  assign write_free = !wr_stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_user_q  <= '0;
      wr_last_q  <= 1'b0;
    end else if (write_free) begin
      wr_valid_q <= pop;
      if (pop) begin
        wr_user_q <= head_user;
        wr_last_q <= head_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      wr_data_q <= map_data;
    end
  end

  assign chan_wr_valid_o = wr_write;
  assign chan_wr_tag_o   = wr_user_q.tag;
  assign chan_wr_addr_o  = wr_user_q.beat;
  assign chan_wr_data_o  = wr_data_q;

  // ---------------------------------------------------------------------------
  // Load progress
  // ---------------------------------------------------------------------------
  // Plane 0 beats arrive in column order, so a count of the columns written
  // in order tells a chased pass which columns it may read. A beat out of
  // order does not advance it.
  logic [NUM_CTX-1:0][COL_W-1:0] cols_q;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_progress
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cols_q[ctx] <= '0;
      end else if (admit_valid_i && admit_ctx_i == CTX_W'(ctx)) begin
        cols_q[ctx] <= '0;
      end else if (wr_write && !wr_stall && wr_user_q.tag.ctx == CTX_W'(ctx)
                   && wr_user_q.beat == cols_q[ctx]) begin
        cols_q[ctx] <= cols_q[ctx] + 1'b1;
      end
    end
  end

  assign load_cols_o = cols_q;

  // ---------------------------------------------------------------------------
  // Load completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_done_q     <= 1'b0;
      load_done_tag_q <= '0;
    end else begin
      load_done_q <= wr_live && wr_last_q && write_free;
      if (wr_live && wr_last_q && write_free) begin
        load_done_tag_q <= wr_user_q.tag;
      end
    end
  end

  assign load_done_o     = load_done_q;
  assign load_done_tag_o = load_done_tag_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_in_hold, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i)
  `QLD_ASSERT(a_in_stable, s_axis_tvalid_i && !s_axis_tready_o |=> $stable(s_axis_tuser_i)
                           && $stable(s_axis_tlast_i) && $stable(s_axis_tdata_i))
  `QLD_ASSERT(a_buf_count, buf_count_q <= 2'(BUF_DEPTH))
  `QLD_ASSERT(a_buf_pointers, (buf_wr_ptr_q != buf_rd_ptr_q) == (buf_count_q == 2'd1))
  `QLD_ASSERT(a_wr_hold, wr_stall |=> wr_valid_q)
  `QLD_ASSERT(a_wr_stable, wr_stall |=> $stable(wr_user_q) && $stable(chan_wr_data_o))
  `QLD_ASSERT(a_wr_range, chan_wr_valid_o |-> chan_wr_addr_o < COL_W'(MAX_COLS))
  `QLD_ASSERT(a_admit_range, admit_valid_i |-> {1'b0, admit_ctx_i} < (CTX_W + 1)'(NUM_CTX))
  `QLD_ASSERT_KNOWN(a_tready_known, s_axis_tready_o)
  `QLD_ASSERT_KNOWN(a_wr_valid_known, chan_wr_valid_o)
  `QLD_ASSERT_KNOWN(a_load_done_known, load_done_o)
  `QLD_COVER(c_beat_dropped, wr_valid_q && !wr_live)
  `QLD_COVER(c_wr_wait, wr_stall)
  `QLD_COVER(c_buf_full, buf_count_q == 2'(BUF_DEPTH))

endmodule
