// =============================================================================
// qld_seq.sv : code tables and slot issue
// =============================================================================

`include "qld_assert.svh"

module qld_seq
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Code table access
    input  logic                         ctab_req_i,
    input  logic                         ctab_write_i,
    input  logic                         ctab_code_i,
    input  logic        [    SLOT_W-1:0] ctab_slot_i,
    input  slot_entry_t                  ctab_wdata_i,
    output logic                         ctab_gnt_o,
    output logic                         ctab_rvalid_o,
    output slot_entry_t                  ctab_rdata_o,
    // Only the slot counts, holds and enables of the code slots are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t   [CODE_SLOTS-1:0] code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pass control
    input  logic      pass_start_i,
    input  pass_cmd_t pass_cmd_i,
    output logic      seq_ready_o,
    output logic      seq_ready_next_o,

    // Load progress, in block columns written per context
    input logic [NUM_CTX-1:0][COL_W-1:0] load_cols_i,

    // Bank F load, one cycle ahead of the first slot
    output logic  f_load_o,
    output fsrc_e f_src_o,

    // Issued slot
    output slot_meta_t slot_o,

    // A chased pass given up in this cycle, then with the closing slot on slot_o
    output logic give_up_o,
    output logic abandon_valid_o,
    output tag_t abandon_tag_o
);

  localparam int unsigned ENTRY_W = $bits(slot_entry_t);
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned FIFO_CNT_W = 2;
  localparam int unsigned BUBBLE_CNT_W = $clog2(CHASE_LIMIT + 1);
  localparam int unsigned FIRST_FETCH = 2;

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  // index_q is the slot that issues next. Slots 0 and 1 of each code are kept
  // in flops, and later slots come through a short queue filled from the
  // table, so the issue check reads only registers.
  slot_meta_t                     slot_q;
  slot_meta_t                     slot_d;
  logic                           active_q;
  logic                           active_d;
  tag_t                           tag_q;
  logic                           code_q;
  logic        [      ITER_W-1:0] pass_q;
  logic                           chase_q;
  logic                           take_q;
  logic        [      SLOT_W-1:0] index_q;
  logic        [      SLOT_W-1:0] last_q;
  logic        [BUBBLE_CNT_W-1:0] bubble_count_q;
  logic        [      HOLD_W-1:0] min_hold_q;
  logic                           in_column_q;
  slot_entry_t [  CODE_SLOTS-1:0] head0_q;
  slot_entry_t [  CODE_SLOTS-1:0] head1_q;
  slot_entry_t [  CODE_SLOTS-1:0] ram_rdata;

  logic                           start;
  logic        [     NSLOT_W-1:0] start_slots;
  logic        [      SLOT_W-1:0] start_last;
  logic        [     NSLOT_W-1:0] start_reads;

  assign seq_ready_o = !active_q;
  assign start = pass_start_i && seq_ready_o;

  // The slot count is 1 to MAX_SLOTS, so the last index fits in SLOT_W bits
  assign start_slots = code_cfg_i[pass_cmd_i.code].slots;
  assign start_last = SLOT_W'(start_slots - 1'b1);
  assign start_reads = (start_slots > NSLOT_W'(FIRST_FETCH)) ?
      start_slots - NSLOT_W'(FIRST_FETCH) : '0;

  assign f_load_o = start && (pass_cmd_i.f_src == FSRC_S || pass_cmd_i.f_src == FSRC_B);
  assign f_src_o = start ? pass_cmd_i.f_src : FSRC_NONE;

  // ---------------------------------------------------------------------------
  // Entry queue
  // ---------------------------------------------------------------------------
  slot_entry_t [FIFO_DEPTH-1:0] fifo_q;
  logic        [FIFO_PTR_W-1:0] fifo_rd_q;
  logic        [FIFO_PTR_W-1:0] fifo_wr_q;
  logic        [FIFO_CNT_W-1:0] fifo_count_q;
  logic                         fifo_push;
  logic                         fifo_pop;
  logic                         flush;
  logic                         flush_q;

  // ---------------------------------------------------------------------------
  // Slot fetch
  // ---------------------------------------------------------------------------
  // Slot n of a pass is read from the table in cycle n - 2 at the earliest,
  // so slot 2 is read in the start cycle. A read is made only while the queue
  // has room for it and for the read still returning, which keeps the table
  // free for register accesses whenever a chased pass stalls.
  logic                         fetch_en;
  logic                         fetch_code;
  logic        [    SLOT_W-1:0] fetch_addr;
  logic        [    SLOT_W-1:0] fetch_addr_q;
  logic        [   NSLOT_W-1:0] fetch_left_q;
  logic                         fetch_room;
  logic                         read_q;
  logic                         read_code_q;
  logic        [CODE_SLOTS-1:0] fetch_busy;

  assign fetch_room = (32'(fifo_count_q) + 32'(read_q)) < FIFO_DEPTH;
  assign fetch_en   = start ? (start_reads != '0) : (fetch_left_q != '0 && fetch_room);
  assign fetch_code = start ? pass_cmd_i.code : code_q;
  assign fetch_addr = start ? SLOT_W'(FIRST_FETCH) : fetch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      read_q       <= 1'b0;
      read_code_q  <= 1'b0;
    end else begin
      read_q <= fetch_en;
      if (fetch_en) begin
        read_code_q  <= fetch_code;
        fetch_addr_q <= fetch_addr + 1'b1;
        fetch_left_q <= (start ? start_reads : fetch_left_q) - 1'b1;
      end
      if (flush) begin
        fetch_left_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code-table RAMs
  // ---------------------------------------------------------------------------
  logic ctab_rvalid_q;
  logic ctab_code_q;

  for (genvar code = 0; code < CODE_SLOTS; code++) begin : g_code
    logic              ram_en;
    logic              ram_we;
    logic              ctab_hit;
    logic [SLOT_W-1:0] ram_addr;

    assign fetch_busy[code] = fetch_en && (fetch_code == code[0]);
    assign ctab_hit         = ctab_gnt_o && (ctab_code_i == code[0]);
    assign ram_en           = fetch_busy[code] || ctab_hit;
    assign ram_we           = ctab_hit && ctab_write_i;
    assign ram_addr         = fetch_busy[code] ? fetch_addr : ctab_slot_i;

    // The table takes nine 128x64 macros. The area choice would give 25
    // 64x28 macros, whose halos crowd the core of the unit layout.
    qld_ram_sp #(
        .WORDS      (MAX_SLOTS),
        .WIDTH      (ENTRY_W),
        .HOLD_RDATA (1'b0),
        .MACRO_WORDS(128),
        .MACRO_BITS (64)
    ) u_table_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ctab_wdata_i),
        .rdata_o(ram_rdata[code])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head0_q[code] <= '0;
        head1_q[code] <= '0;
      end else if (ram_we && ctab_slot_i == SLOT_W'(0)) begin
        head0_q[code] <= ctab_wdata_i;
      end else if (ram_we && ctab_slot_i == SLOT_W'(1)) begin
        head1_q[code] <= ctab_wdata_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  assign ctab_gnt_o = ctab_req_i && !fetch_busy[ctab_code_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctab_rvalid_q <= 1'b0;
      ctab_code_q   <= 1'b0;
    end else begin
      ctab_rvalid_q <= ctab_gnt_o && !ctab_write_i;
      if (ctab_gnt_o) begin
        ctab_code_q <= ctab_code_i;
      end
    end
  end

  assign ctab_rvalid_o = ctab_rvalid_q;
  assign ctab_rdata_o = ram_rdata[ctab_code_q];

  // ---------------------------------------------------------------------------
  // Entry queue update
  // ---------------------------------------------------------------------------
  // A read still returning when a pass is given up belongs to that pass, so
  // the queue drops it in the cycle after the flush.
  assign fifo_push = read_q && !flush && !flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
      fifo_count_q <= '0;
      flush_q      <= 1'b0;
    end else begin
      flush_q <= flush;
      if (flush) begin
        fifo_rd_q    <= '0;
        fifo_wr_q    <= '0;
        fifo_count_q <= '0;
      end else begin
        if (fifo_push) begin
          fifo_wr_q <= (fifo_wr_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_wr_q + 1'b1;
        end
        if (fifo_pop) begin
          fifo_rd_q <= (fifo_rd_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_rd_q + 1'b1;
        end
        fifo_count_q <= fifo_count_q + FIFO_CNT_W'(fifo_push) - FIFO_CNT_W'(fifo_pop);
      end
    end
  end

  // Entries are a data path and are read only below the count
  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= ram_rdata[read_code_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue check
  // ---------------------------------------------------------------------------
  // A chased pass issues a slot only once its column is written and sends a
  // bubble otherwise. The load only grows, so the later slots of a column
  // follow its first back to back. After CHASE_LIMIT bubbles in total the
  // pass is given up with a closing slot that carries no circulant, reads the
  // written column 0 and ends the pass, so the units behind see a normal pass
  // end.
  //
  // A slot must not leave the split-column hold before a slot issued earlier,
  // so min_hold_q is the lowest hold that may issue in this cycle. It takes
  // the hold of every issued slot and falls by one in every other cycle. A
  // pass of a smaller hold therefore starts with uncharged hold bubbles.
  logic                     cur_active;
  tag_t                     cur_tag;
  logic                     cur_code;
  logic        [ITER_W-1:0] cur_pass;
  logic                     cur_chase;
  logic                     cur_take;
  logic        [SLOT_W-1:0] cur_index;
  logic        [SLOT_W-1:0] cur_last;
  slot_entry_t              cur_entry;
  logic                     issue;
  logic                     bubble;
  logic                     give_up;
  logic                     pass_end;
  logic        [HOLD_W-1:0] cur_hold;
  logic                     hold_ok;
  logic                     chase_bubble;
  logic                     at_limit;

  assign cur_active = start || active_q;
  assign cur_tag    = start ? pass_cmd_i.tag : tag_q;
  assign cur_code   = start ? pass_cmd_i.code : code_q;
  assign cur_pass   = start ? pass_cmd_i.pass : pass_q;
  assign cur_chase  = start ? pass_cmd_i.chase : chase_q;
  assign cur_take   = start ? pass_cmd_i.s_take_b : take_q;
  assign cur_index  = start ? '0 : index_q;
  assign cur_last   = start ? start_last : last_q;

  // Running pass, from registers only
  slot_entry_t              run_entry;
  logic        [ COL_W-1:0] run_written;
  logic        [HOLD_W-1:0] run_hold;
  logic                     run_hold_ok;
  logic                     run_have_entry;
  logic                     run_issue;
  logic                     run_give_up;
  logic                     run_end;

  always_comb begin
    if (index_q == SLOT_W'(0)) begin
      run_entry = head0_q[code_q];
    end else if (index_q == SLOT_W'(1)) begin
      run_entry = head1_q[code_q];
    end else begin
      run_entry = fifo_q[fifo_rd_q];
    end
  end

  always_comb begin
    run_written = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (tag_q.ctx == CTX_W'(c)) begin
        run_written = load_cols_i[c];
      end
    end
  end

  assign run_hold = code_cfg_i[code_q].hold;
  assign run_hold_ok = run_hold >= min_hold_q;
  assign run_have_entry = (index_q < SLOT_W'(FIRST_FETCH)) || (fifo_count_q != '0);
  assign run_issue      = active_q && run_hold_ok && run_have_entry
                          && (!chase_q || (run_entry.col < run_written));
  assign at_limit = bubble_count_q == BUBBLE_CNT_W'(CHASE_LIMIT);
  assign run_give_up = active_q && !run_issue && run_hold_ok && chase_q && at_limit;
  assign run_end = (run_issue && index_q == last_q) || run_give_up;

  // Pass starting now, at slot 0. A new pass has sent no bubble, so it is
  // never given up in its start cycle.
  slot_entry_t              start_entry;
  logic        [ COL_W-1:0] start_written;
  logic        [HOLD_W-1:0] start_hold;
  logic                     start_hold_ok;
  logic                     start_issue;

  always_comb begin
    start_written = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pass_cmd_i.tag.ctx == CTX_W'(c)) begin
        start_written = load_cols_i[c];
      end
    end
  end

  assign start_entry = head0_q[pass_cmd_i.code];
  assign start_hold = code_cfg_i[pass_cmd_i.code].hold;
  assign start_hold_ok = start_hold >= min_hold_q;
  assign start_issue   = start && start_hold_ok
                         && (!pass_cmd_i.chase || (start_entry.col < start_written));

  // Both together
  assign cur_entry = start ? start_entry : run_entry;
  assign cur_hold = start ? start_hold : run_hold;
  assign hold_ok = start ? start_hold_ok : run_hold_ok;
  assign issue = start ? start_issue : run_issue;
  assign give_up = !start && run_give_up;
  assign bubble = cur_active && !issue;
  assign chase_bubble = bubble && hold_ok && cur_chase && !at_limit;
  assign pass_end = (issue && cur_index == cur_last) || give_up;
  assign fifo_pop = issue && (cur_index >= SLOT_W'(FIRST_FETCH));
  assign flush = give_up;
  assign active_d = cur_active && !pass_end;

  // A pass starting in this cycle is left out, so that pass_start_i never
  // returns to the pick of qld_sched in one cycle. qld_sched makes no pick in
  // a start cycle, and a pass of one slot is followed by one idle cycle.
  assign seq_ready_next_o = !active_q || run_end;
  assign give_up_o = run_give_up;

  // ---------------------------------------------------------------------------
  // Slot issue
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_d = '0;
    if (issue || give_up) begin
      slot_d.valid      = 1'b1;
      slot_d.tag        = cur_tag;
      slot_d.code       = cur_code;
      slot_d.pass       = cur_pass;
      slot_d.pass_first = (cur_index == '0);
      slot_d.pass_last  = pass_end;
      slot_d.s_take_b   = cur_take && (cur_index == '0);
      slot_d.col_first  = 1'b1;
      slot_d.col_last   = 1'b1;
    end
    if (issue) begin
      slot_d.col_first = cur_entry.col_first;
      slot_d.col_last  = cur_entry.col_last;
      slot_d.col       = cur_entry.col;
      slot_d.lane      = cur_entry.lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '0;
      active_q       <= 1'b0;
      tag_q          <= '0;
      code_q         <= 1'b0;
      pass_q         <= '0;
      chase_q        <= 1'b0;
      take_q         <= 1'b0;
      index_q        <= '0;
      last_q         <= '0;
      bubble_count_q <= '0;
      min_hold_q     <= '0;
      in_column_q    <= 1'b0;
    end else begin
      slot_q   <= slot_d;
      active_q <= active_d;
      if (start) begin
        tag_q   <= pass_cmd_i.tag;
        code_q  <= pass_cmd_i.code;
        pass_q  <= pass_cmd_i.pass;
        chase_q <= pass_cmd_i.chase;
        take_q  <= pass_cmd_i.s_take_b;
        last_q  <= start_last;
      end
      index_q <= issue ? cur_index + 1'b1 : cur_index;

      if (pass_end) begin
        bubble_count_q <= '0;
      end else if (chase_bubble) begin
        bubble_count_q <= bubble_count_q + 1'b1;
      end

      if (issue || give_up) begin
        min_hold_q <= cur_hold;
      end else if (min_hold_q != '0) begin
        min_hold_q <= min_hold_q - 1'b1;
      end

      if (pass_end) begin
        in_column_q <= 1'b0;
      end else if (issue) begin
        in_column_q <= !cur_entry.col_last;
      end
    end
  end

  assign slot_o = slot_q;

  // ---------------------------------------------------------------------------
  // Abandon report
  // ---------------------------------------------------------------------------
  logic abandon_q;
  tag_t abandon_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_q     <= 1'b0;
      abandon_tag_q <= '0;
    end else begin
      abandon_q <= give_up;
      if (give_up) begin
        abandon_tag_q <= cur_tag;
      end
    end
  end

  assign abandon_valid_o = abandon_q;
  assign abandon_tag_o   = abandon_tag_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_start_ready, pass_start_i |-> seq_ready_o)
  `QLD_ASSERT(a_start_enabled, start |-> code_cfg_i[pass_cmd_i.code].enable)
  `QLD_ASSERT(a_start_slots, start |-> start_slots != '0 && start_slots <= NSLOT_W'(MAX_SLOTS))
  `QLD_ASSERT(a_start_fetch_idle, start |-> fetch_left_q == '0 && fifo_count_q == '0)
  `QLD_ASSERT(a_start_read_idle, start |-> !read_q || flush_q)
  `QLD_ASSERT(a_chase_pass0,
              start && pass_cmd_i.chase |-> pass_cmd_i.pass == '0 && pass_cmd_i.f_src == FSRC_NONE)
  `QLD_ASSERT(a_start_hold, start |-> 32'(cur_hold) <= MAX_HOLD)
  `QLD_ASSERT(a_plain_no_bubble, cur_active && !cur_chase && hold_ok |-> issue)
  `QLD_ASSERT(a_hold_at_start, cur_active && !hold_ok |-> cur_index == '0)
  `QLD_ASSERT(a_entry_ready, active_q |-> run_have_entry)
  `QLD_ASSERT(a_column_back_to_back, in_column_q |-> issue)
  `QLD_ASSERT(a_first_slot,
              start && !pass_cmd_i.chase && hold_ok |=> slot_q.valid && slot_q.pass_first)
  `QLD_ASSERT(a_slot_same_pass, active_q && slot_q.valid && issue |=> $stable(slot_q.tag)
                                && $stable(slot_q.pass))
  `QLD_ASSERT(a_last_index, issue |-> cur_index <= cur_last)
  `QLD_ASSERT(a_give_up_chase, give_up |-> cur_chase)
  `QLD_ASSERT(a_closing_written, give_up |-> run_written != '0)
  `QLD_ASSERT(a_fifo_count, 32'(fifo_count_q) <= FIFO_DEPTH)
  `QLD_ASSERT(a_fifo_no_overrun, fifo_push |-> 32'(fifo_count_q) < FIFO_DEPTH || fifo_pop)
  `QLD_ASSERT(a_ctab_gnt, ctab_gnt_o |-> ctab_req_i)
  `QLD_ASSERT(a_ctab_one_user, !(ctab_gnt_o && fetch_busy[ctab_code_i]))
  `QLD_ASSERT_KNOWN(a_ready_known, seq_ready_o)
  `QLD_ASSERT_KNOWN(a_ready_next_known, seq_ready_next_o)
  `QLD_ASSERT_KNOWN(a_slot_valid_known, slot_o.valid)
  `QLD_ASSERT_KNOWN(a_f_load_known, f_load_o)
  `QLD_ASSERT_KNOWN(a_abandon_known, abandon_valid_o)
  `QLD_ASSERT_KNOWN(a_give_up_known, give_up_o)
  `QLD_COVER(c_back_to_back, slot_q.valid && slot_q.pass_last && start)
  `QLD_COVER(c_ctab_wait, ctab_req_i && !ctab_gnt_o)
  `QLD_COVER(c_chase_bubble, chase_bubble)
  `QLD_COVER(c_give_up, give_up)
  `QLD_COVER(c_give_up_first, give_up && cur_index == '0)
  `QLD_COVER(c_hold_bubble, cur_active && !hold_ok)
  `QLD_COVER(c_hold_bubbles_four, start && min_hold_q == HOLD_W'(MAX_HOLD) && cur_hold == '0)
  `QLD_COVER(c_chase_split_column, cur_chase && in_column_q && issue)

endmodule
