// =============================================================================
// qld_cover_ports.sv : functional cover points at the block ports
// =============================================================================

`include "qld_assert.svh"

module qld_cover_ports
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [APB_AW-1:0] paddr_i,
    input logic [APB_DW-1:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic              pready_o,
    input logic [APB_DW-1:0] prdata_o,
    input logic              pslverr_o,

    input logic                   desc_valid_i,
    input logic                   desc_ready_o,
    input desc_t                  desc_i,
    input logic  [NUM_QUEUES-1:0] desc_full_o,

    input logic                   m_axis_tvalid_o,
    input logic                   m_axis_tready_i,
    input logic      [AXIS_W-1:0] m_axis_tdata_o,
    input out_user_t              m_axis_tuser_o
);

  localparam int unsigned STAMP_W = 32;
  localparam int unsigned SLOT_IDX_W = 4;
  localparam int unsigned STAMPS = 1 << SLOT_IDX_W;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_AW-1:0] A_ID = 16'h0000;
  localparam logic [APB_AW-1:0] A_BUILD = 16'h0004;
  localparam logic [APB_AW-1:0] A_CTX_BUSY = 16'h0008;
  localparam logic [APB_AW-1:0] A_ERR_STATUS = 16'h0010;
  localparam logic [APB_AW-1:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_AW-1:0] A_STRAY_COUNT = 16'h0018;
  localparam logic [APB_AW-1:0] A_QUANTUM = 16'h0020;
  localparam logic [APB_AW-1:0] A_BUCKET_RATE = 16'h0024;
  localparam logic [APB_AW-1:0] A_BUCKET_DEPTH = 16'h0028;
  localparam logic [APB_AW-1:0] A_BUCKET_LEVEL = 16'h002C;
  localparam logic [APB_AW-1:0] A_STALL_PASSES = 16'h0030;
  localparam logic [APB_AW-1:0] A_LOAD_TIMEOUT = 16'h0034;
  localparam logic [APB_AW-1:0] A_SCHED_CTRL = 16'h0038;
  localparam logic [APB_AW-1:0] A_SCHED_STATUS = 16'h003C;
  localparam logic [APB_AW-1:0] A_ABORT = 16'h0040;
  localparam logic [APB_AW-1:0] A_ABORT_STATUS = 16'h0044;
  localparam logic [APB_AW-1:0] A_SHARE_LIMIT = 16'h0048;
  localparam logic [APB_AW-1:0] A_SHARE_GRACE = 16'h004C;
  localparam logic [APB_AW-1:0] A_PERF_CTRL = 16'h0800;
  localparam logic [APB_AW-1:0] A_PERF_HELD = 16'h0824;
  localparam logic [APB_AW-1:0] A_PERF_FORGIVEN = 16'h0828;

  // Queue register banks are 16 words apart, one word a queue
  function automatic logic in_bank(input logic [APB_AW-1:0] addr, input logic [APB_AW-1:0] base);
    return addr[APB_AW-1:6] == base[APB_AW-1:6];
  endfunction

  function automatic logic [3:0] bank_queue(input logic [APB_AW-1:0] addr);
    return addr[5:2];
  endfunction

  logic [APB_AW-1:0] addr;
  logic              aligned;
  logic              fixed_rw;
  logic              fixed_ro;
  logic              queue_reg;
  logic              queue_cfg;
  logic              queue_ro;
  logic              queue_missing;
  logic              llr_reg;
  logic              code_reg;
  logic [       2:0] code_word;
  logic              code_ctrl;
  logic              code_slots;
  logic              perf_ro;
  logic              table_reg;
  logic [       8:0] table_slot;
  logic [       2:0] table_word;
  logic              table_outside;
  logic              mapped;
  logic              read_only;

  assign addr = paddr_i;
  assign aligned = (addr[1:0] == 2'b00);

  assign fixed_rw      = addr inside {A_ERR_STATUS, A_IRQ_ENABLE, A_QUANTUM, A_BUCKET_RATE,
                                      A_BUCKET_DEPTH, A_STALL_PASSES, A_LOAD_TIMEOUT, A_SCHED_CTRL,
                                      A_ABORT, A_PERF_CTRL, A_SHARE_LIMIT, A_SHARE_GRACE};
  assign fixed_ro      = addr inside {A_ID, A_BUILD, A_CTX_BUSY, A_STRAY_COUNT, A_BUCKET_LEVEL,
                                      A_SCHED_STATUS, A_ABORT_STATUS};

  assign queue_cfg = in_bank(addr, 16'h0100);
  assign queue_ro = in_bank(addr, 16'h0140) || in_bank(addr, 16'h0840) || in_bank(addr, 16'h0880);
  assign queue_reg = queue_cfg || queue_ro;
  assign queue_missing = queue_reg && (32'(bank_queue(addr)) >= NUM_QUEUES);

  assign llr_reg = (addr[APB_AW-1:5] == 11'h010);
  assign code_word = addr[4:2];
  assign code_reg = (addr[APB_AW-1:6] == 10'h00C) && (code_word < 3'd4);
  assign code_ctrl = code_reg && (code_word == 3'd0);
  assign code_slots = code_reg && (code_word == 3'd2);
  assign perf_ro = (addr > A_PERF_CTRL) && (addr <= A_PERF_FORGIVEN);

  assign table_reg = (addr >= 16'h4000) && (addr < 16'hC000);
  assign table_slot = addr[13:5];
  assign table_word = addr[4:2];
  assign table_outside = table_reg && ((table_slot >= 9'(MAX_SLOTS)) || (table_word > 3'd4));

  assign mapped        = aligned && (fixed_rw || fixed_ro || (queue_reg && !queue_missing) || llr_reg
                                     || code_reg || perf_ro || (table_reg && !table_outside));
  assign read_only = fixed_ro || queue_ro || perf_ro;

  // ---------------------------------------------------------------------------
  // PSLVERR cases
  // ---------------------------------------------------------------------------
  logic apb_done;
  logic apb_error;
  logic write_ok;
  logic strobe_ok;

  assign apb_done  = psel_i && penable_i && pready_o;
  assign apb_error = apb_done && pslverr_o;
  assign write_ok  = apb_done && pwrite_i && !pslverr_o;
  assign strobe_ok = (pstrb_i == 4'hF);

  logic slots_bad;
  logic code_locked;

  assign slots_bad   = (pwdata_i[8:0] == '0) || (pwdata_i[8:0] > 9'(MAX_SLOTS))
                       || (pwdata_i[18:16] > 3'(MAX_HOLD));
  assign code_locked = (code_reg && !code_ctrl && !(code_slots && slots_bad))
                       || (table_reg && !table_outside);

  `QLD_COVER(cp_err_unmapped, apb_error && aligned && !mapped && !queue_missing && !table_outside)
  `QLD_COVER(cp_err_missing_queue, apb_error && aligned && queue_missing)
  `QLD_COVER(cp_err_table_outside, apb_error && aligned && table_outside)
  `QLD_COVER(cp_err_misaligned, apb_error && !aligned)
  `QLD_COVER(cp_err_strobe, apb_error && pwrite_i && mapped && !strobe_ok)
  `QLD_COVER(cp_err_read_only, apb_error && pwrite_i && mapped && strobe_ok && read_only)
  `QLD_COVER(cp_err_llr_sign, apb_error && pwrite_i && strobe_ok && llr_reg)
  `QLD_COVER(cp_err_weight_zero, apb_error && pwrite_i && strobe_ok && queue_cfg && !queue_missing)
  `QLD_COVER(cp_err_abort_queue, apb_error && pwrite_i && strobe_ok && addr == A_ABORT)
  `QLD_COVER(cp_err_slots_value, apb_error && pwrite_i && strobe_ok && code_slots && slots_bad)
  `QLD_COVER(cp_err_code_locked, apb_error && pwrite_i && strobe_ok && code_locked)
  `QLD_COVER(cp_err_ctrl_in_use, apb_error && pwrite_i && strobe_ok && code_ctrl)

  // ---------------------------------------------------------------------------
  // Queue class change
  // ---------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] latency_q;
  logic                  class_write;
  logic                  class_change;
  logic                  queue_busy;

  assign class_write  = write_ok && strobe_ok && queue_cfg && !queue_missing;
  assign class_change = class_write && (pwdata_i[1] != latency_q[bank_queue(addr)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q <= '0;
    end else if (class_write) begin
      latency_q[bank_queue(addr)] <= pwdata_i[1];
    end
  end

  `QLD_COVER(cp_class_to_latency, class_change && pwdata_i[1])
  `QLD_COVER(cp_class_to_bulk, class_change && !pwdata_i[1])
  `QLD_COVER(cp_class_change_busy, class_change && queue_busy)

  // ---------------------------------------------------------------------------
  // Held pass, read back as a PERF_HELD increment
  // ---------------------------------------------------------------------------
  `QLD_COVER(cp_held_pass,
             apb_done && !pwrite_i && !pslverr_o && addr == A_PERF_HELD && prdata_o != '0)

  // ---------------------------------------------------------------------------
  // Descriptors: sense modes and full queues
  // ---------------------------------------------------------------------------
  logic accept;

  assign accept = desc_valid_i && desc_ready_o;

  `QLD_COVER(cp_sense_hard, accept && desc_i.sense == SENSE_HARD)
  `QLD_COVER(cp_sense_soft1, accept && desc_i.sense == SENSE_SOFT1)
  `QLD_COVER(cp_sense_soft2, accept && desc_i.sense == SENSE_SOFT2)
  `QLD_COVER(cp_sense_soft3, accept && desc_i.sense == SENSE_SOFT3)
  `QLD_COVER(cp_queue_full, desc_full_o != '0)
  `QLD_COVER(cp_full_queue_blocks, desc_valid_i && !desc_ready_o)

  // ---------------------------------------------------------------------------
  // Results and reasons
  // ---------------------------------------------------------------------------
  status_t record;
  logic    status_beat;
  logic    aborted;

  assign record      = status_t'(m_axis_tdata_o[$bits(status_t)-1:0]);
  assign status_beat = m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o.status;
  assign aborted     = status_beat && record.result == RES_ABORTED;

  `QLD_COVER(cp_corrected, status_beat && record.result == RES_CORRECTED)
  `QLD_COVER(cp_uncorrectable, status_beat && record.result == RES_UNCORRECTABLE)
  `QLD_COVER(cp_stalled, status_beat && record.result == RES_STALLED)
  `QLD_COVER(cp_aborted_desc, aborted && record.reason == REASON_DESC)
  `QLD_COVER(cp_aborted_input, aborted && record.reason == REASON_INPUT)
  `QLD_COVER(cp_aborted_timeout, aborted && record.reason == REASON_TIMEOUT)
  `QLD_COVER(cp_aborted_abort, aborted && record.reason == REASON_ABORT)

  // ---------------------------------------------------------------------------
  // Completion order across queues
  // ---------------------------------------------------------------------------
  // Each accepted descriptor is stamped with its acceptance count. A record
  // leaves out of order when another queue still owes a record stamped earlier.
  logic [   STAMP_W-1:0]                          accepted_q;
  logic [NUM_QUEUES-1:0][ SEQ_W-1:0]              next_seq_q;
  logic [NUM_QUEUES-1:0][ SEQ_W-1:0]              sent_seq_q;
  logic [NUM_QUEUES-1:0][STAMPS-1:0][STAMP_W-1:0] stamp_q;
  logic                                           counted;
  logic [   STAMP_W-1:0]                          record_stamp;
  logic                                           older_waiting;

  assign counted      = accept && (32'(desc_i.queue) < NUM_QUEUES);
  assign queue_busy   = next_seq_q[bank_queue(addr)] != sent_seq_q[bank_queue(addr)];
  assign record_stamp = stamp_q[record.queue][record.seq[SLOT_IDX_W-1:0]];

  always_comb begin
    older_waiting = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q != int'(record.queue) && next_seq_q[q] != sent_seq_q[q]
          && stamp_q[q][sent_seq_q[q][SLOT_IDX_W-1:0]] < record_stamp) begin
        older_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      next_seq_q <= '0;
      sent_seq_q <= '0;
      stamp_q    <= '0;
    end else begin
      if (counted) begin
        accepted_q <= accepted_q + 1'b1;
        next_seq_q[desc_i.queue] <= next_seq_q[desc_i.queue] + 1'b1;
        stamp_q[desc_i.queue][next_seq_q[desc_i.queue][SLOT_IDX_W-1:0]] <= accepted_q;
      end
      if (status_beat && 32'(record.queue) < NUM_QUEUES) begin
        sent_seq_q[record.queue] <= record.seq + 1'b1;
      end
    end
  end

  `QLD_COVER(cp_order_across_queues, status_beat && older_waiting)

endmodule

bind qld_top qld_cover_ports #(.NUM_QUEUES(NUM_QUEUES)) u_cover_ports (.*);
