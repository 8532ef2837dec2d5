// =============================================================================
// qld_seq.sv : code tables and slot issue
// =============================================================================

`include "qld_assert.svh"

module qld_seq
  import qld_pkg::*;
(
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
    // Only the slot counts and enables of the code slots are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t   [CODE_SLOTS-1:0] code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pass control
    input  logic      pass_start_i,
    input  pass_cmd_t pass_cmd_i,
    output logic      seq_ready_o,

    // Bank F load, one cycle ahead of the first slot
    output logic  f_load_o,
    output fsrc_e f_src_o,

    // Issued slot
    output slot_meta_t slot_o
);

  localparam int unsigned ENTRY_W = $bits(slot_entry_t);

  // ---------------------------------------------------------------------------
  // Pass start
  // ---------------------------------------------------------------------------
  slot_meta_t                   slot_q;
  slot_meta_t                   slot_d;
  tag_t                         tag_q;
  logic                         code_q;
  logic        [    ITER_W-1:0] pass_q;
  logic        [    SLOT_W-1:0] remain_q;
  logic        [    SLOT_W-1:0] remain_d;
  logic        [    SLOT_W-1:0] fetch_addr_q;
  logic        [    SLOT_W-1:0] fetch_left_q;
  slot_entry_t [CODE_SLOTS-1:0] head_q;
  slot_entry_t [CODE_SLOTS-1:0] ram_rdata;
  logic                         start;
  logic        [   NSLOT_W-1:0] start_slots;
  logic        [    SLOT_W-1:0] start_last;
  logic                         start_single;
  logic                         continue_pass;
  slot_entry_t                  next_entry;

  assign seq_ready_o  = !slot_q.valid || slot_q.pass_last;
  assign start        = pass_start_i && seq_ready_o;

  // The slot count is 1 to 256, so its low byte minus one is the last index
  assign start_slots  = code_cfg_i[pass_cmd_i.code].slots;
  assign start_last   = SLOT_W'(start_slots - 1'b1);
  assign start_single = (start_slots == NSLOT_W'(1));

  assign f_load_o     = start && (pass_cmd_i.f_src == FSRC_S || pass_cmd_i.f_src == FSRC_B);
  assign f_src_o      = start ? pass_cmd_i.f_src : FSRC_NONE;

  // ---------------------------------------------------------------------------
  // Slot fetch
  // ---------------------------------------------------------------------------
  // Slot 0 of each code is kept in flops, so a pass can start on the cycle its
  // command arrives. Slot n is read from the table in cycle n - 2, so slot 1 is
  // read in the start cycle itself and the table has at least one free cycle
  // per pass for register accesses.
  logic                  fetch_en;
  logic                  fetch_code;
  logic [    SLOT_W-1:0] fetch_addr;
  logic [CODE_SLOTS-1:0] fetch_busy;

  assign fetch_en   = start ? !start_single : (fetch_left_q != '0);
  assign fetch_code = start ? pass_cmd_i.code : code_q;
  assign fetch_addr = start ? SLOT_W'(1) : fetch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
    end else if (start) begin
      fetch_addr_q <= SLOT_W'(2);
      fetch_left_q <= start_single ? '0 : SLOT_W'(start_slots - 2'd2);
    end else if (fetch_left_q != '0) begin
      fetch_addr_q <= fetch_addr_q + 1'b1;
      fetch_left_q <= fetch_left_q - 1'b1;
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

    qld_ram_sp #(
        .WORDS     (MAX_SLOTS),
        .WIDTH     (ENTRY_W),
        .HOLD_RDATA(1'b0)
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
        head_q[code] <= '0;
      end else if (ram_we && ctab_slot_i == '0) begin
        head_q[code] <= ctab_wdata_i;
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
  assign ctab_rdata_o  = ram_rdata[ctab_code_q];

  // ---------------------------------------------------------------------------
  // Slot issue
  // ---------------------------------------------------------------------------
  assign continue_pass = slot_q.valid && !slot_q.pass_last;
  assign next_entry    = start ? head_q[pass_cmd_i.code] : ram_rdata[code_q];

  always_comb begin
    slot_d   = '0;
    remain_d = remain_q;

    if (start) begin
      slot_d.valid      = 1'b1;
      slot_d.tag        = pass_cmd_i.tag;
      slot_d.code       = pass_cmd_i.code;
      slot_d.pass       = pass_cmd_i.pass;
      slot_d.pass_first = 1'b1;
      slot_d.pass_last  = start_single;
      slot_d.s_take_b   = pass_cmd_i.s_take_b;
      remain_d          = start_last;
    end else if (continue_pass) begin
      slot_d.valid        = 1'b1;
      slot_d.tag          = tag_q;
      slot_d.code         = code_q;
      slot_d.pass         = pass_q;
      slot_d.pass_last    = (remain_q == SLOT_W'(1));
      slot_d.split_second = slot_q.split_first;
      remain_d            = remain_q - 1'b1;
    end

    if (start || continue_pass) begin
      slot_d.split_first = next_entry.split_first;
      slot_d.col         = next_entry.col;
      slot_d.lane        = next_entry.lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= '0;
      tag_q    <= '0;
      code_q   <= 1'b0;
      pass_q   <= '0;
      remain_q <= '0;
    end else begin
      slot_q   <= slot_d;
      remain_q <= remain_d;
      if (start) begin
        tag_q  <= pass_cmd_i.tag;
        code_q <= pass_cmd_i.code;
        pass_q <= pass_cmd_i.pass;
      end
    end
  end

  assign slot_o = slot_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_start_ready, pass_start_i |-> seq_ready_o)
  `QLD_ASSERT(a_start_enabled, start |-> code_cfg_i[pass_cmd_i.code].enable)
  `QLD_ASSERT(a_start_slots, start |-> start_slots != '0 && start_slots <= NSLOT_W'(MAX_SLOTS))
  `QLD_ASSERT(a_start_fetch_idle, start |-> fetch_left_q == '0)
  `QLD_ASSERT(a_first_slot, start |=> slot_q.valid && slot_q.pass_first)
  `QLD_ASSERT(a_slot_next, continue_pass |=> slot_q.valid && !slot_q.pass_first)
  `QLD_ASSERT(a_slot_same_pass, continue_pass |=> $stable(slot_q.tag) && $stable(slot_q.pass))
  `QLD_ASSERT(a_slot_count, continue_pass |=> remain_q == $past(remain_q) - 1'b1)
  `QLD_ASSERT(a_slot_end, slot_q.valid && slot_q.pass_last && !start |=> !slot_q.valid)
  `QLD_ASSERT(a_last_remain, slot_q.valid |-> slot_q.pass_last == (remain_q == '0))
  `QLD_ASSERT(a_split_pair, slot_q.valid && slot_q.split_first |-> !slot_q.pass_last)
  `QLD_ASSERT(a_ctab_gnt, ctab_gnt_o |-> ctab_req_i)
  `QLD_ASSERT(a_ctab_one_user, !(ctab_gnt_o && fetch_busy[ctab_code_i]))
  `QLD_ASSERT_KNOWN(a_ready_known, seq_ready_o)
  `QLD_ASSERT_KNOWN(a_slot_valid_known, slot_o.valid)
  `QLD_ASSERT_KNOWN(a_f_load_known, f_load_o)
  `QLD_COVER(c_back_to_back, slot_q.valid && slot_q.pass_last && start)
  `QLD_COVER(c_ctab_wait, ctab_req_i && !ctab_gnt_o)

endmodule
