// =============================================================================
// intake_bench.sv : qld_intake against a register-level reference
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module intake_bench
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned MSG_W      = 5,
    parameter int unsigned SEED       = 1,
    parameter int          CYCLES     = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned Z = 64;
  localparam int unsigned MAX_ROWS = 20;
  localparam int MAX_REPORTS = 12;
  localparam int TABLE_READ_LIMIT = 40;
  localparam int PHASE_CYCLES = 1500;

  localparam logic [31:0] ID_VALUE = 32'h514C_4401;
  localparam logic [31:0] LLR_RESET = 32'hFFFF_1111;
  localparam logic [19:0] TIMEOUT_RESET = 20'd65536;
  localparam logic [15:0] QUANTUM_VALUE = 16'd8;
  localparam logic [15:0] CREDIT_LIMIT_VALUE = 16'd640;
  localparam logic [15:0] DEBT_LIMIT_VALUE = 16'd1280;
  localparam logic [19:0] GRACE_VALUE = 20'd2048;

  // Register addresses
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CTX_BUSY = 16'h0008;
  localparam logic [15:0] A_ERR_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_STRAY_COUNT = 16'h0018;
  localparam logic [15:0] A_QUANTUM = 16'h0020;
  localparam logic [15:0] A_BUCKET_RATE = 16'h0024;
  localparam logic [15:0] A_BUCKET_DEPTH = 16'h0028;
  localparam logic [15:0] A_BUCKET_LEVEL = 16'h002C;
  localparam logic [15:0] A_STALL_PASSES = 16'h0030;
  localparam logic [15:0] A_LOAD_TIMEOUT = 16'h0034;
  localparam logic [15:0] A_SCHED_CTRL = 16'h0038;
  localparam logic [15:0] A_SCHED_STATUS = 16'h003C;
  localparam logic [15:0] A_ABORT = 16'h0040;
  localparam logic [15:0] A_ABORT_STATUS = 16'h0044;
  localparam logic [15:0] A_SHARE_LIMIT = 16'h0048;
  localparam logic [15:0] A_QUEUE_CFG = 16'h0100;
  localparam logic [15:0] A_QUEUE_LEVEL = 16'h0140;
  localparam logic [15:0] A_LLR_TABLE = 16'h0200;
  localparam logic [15:0] A_CODE_CTRL = 16'h0300;
  localparam logic [15:0] A_CODE_GEOM = 16'h0304;
  localparam logic [15:0] A_CODE_SLOTS = 16'h0308;
  localparam logic [15:0] A_CODE_ARITH = 16'h030C;
  localparam logic [15:0] A_PERF_CTRL = 16'h0800;
  localparam logic [15:0] A_PERF_CHARGED = 16'h0840;
  localparam logic [15:0] A_QUEUE_DEFICIT = 16'h0880;
  localparam logic [15:0] A_CODE_TABLE = 16'h4000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                     rst_ni;
  logic                                                     psel;
  logic                                                     penable;
  logic                                                     pwrite;
  logic        [    APB_AW-1:0]                             paddr;
  logic        [    APB_DW-1:0]                             pwdata;
  logic        [           3:0]                             pstrb;
  logic                                                     pready;
  logic        [    APB_DW-1:0]                             prdata;
  logic                                                     pslverr;
  logic                                                     desc_valid;
  logic                                                     desc_ready;
  desc_t                                                    desc;
  logic        [NUM_QUEUES-1:0]                             desc_full;
  logic        [NUM_QUEUES-1:0]                             head_valid;
  desc_t       [NUM_QUEUES-1:0]                             head_desc;
  logic        [NUM_QUEUES-1:0][      SEQ_W-1:0]            head_seq;
  reason_e     [NUM_QUEUES-1:0]                             head_reason;
  logic        [NUM_QUEUES-1:0]                             head_pop;
  logic                                                     abort_valid;
  logic        [   QUEUE_W-1:0]                             abort_queue;
  queue_cfg_t  [NUM_QUEUES-1:0]                             queue_cfg;
  code_cfg_t   [CODE_SLOTS-1:0]                             code_cfg;
  logic        [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables;
  logic        [CODE_SLOTS-1:0]                             code_busy;
  ctx_info_t   [   NUM_CTX-1:0]                             ctx_info;
  logic                                                     ctab_req;
  logic                                                     ctab_write;
  logic                                                     ctab_code;
  logic        [    SLOT_W-1:0]                             ctab_slot;
  slot_entry_t                                              ctab_wdata;
  logic                                                     ctab_gnt;
  logic                                                     ctab_rvalid;
  slot_entry_t                                              ctab_rdata;
  sched_cfg_t                                               sched_cfg;
  logic                                                     perf_snapshot;
  logic                                                     perf_clear;
  perf_t                                                    perf;
  logic        [NUM_QUEUES-1:0][     PERF_W-1:0]            charged;
  logic        [NUM_QUEUES-1:0][  DEFICIT_W-1:0]            deficit;
  logic        [   TOKEN_W+1:0]                             tokens;
  logic                                                     reserve_effect;
  logic                                                     stray;
  logic                                                     load_end_valid;
  reason_e                                                  load_end_reason;
  logic                                                     record_valid;
  logic        [   QUEUE_W-1:0]                             record_queue;
  logic                                                     irq;

  qld_intake #(
      .Z         (Z),
      .NUM_CTX   (NUM_CTX),
      .MSG_W     (MSG_W),
      .NUM_QUEUES(NUM_QUEUES),
      .MAX_ROWS  (MAX_ROWS)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .desc_valid_i     (desc_valid),
      .desc_ready_o     (desc_ready),
      .desc_i           (desc),
      .desc_full_o      (desc_full),
      .head_valid_o     (head_valid),
      .head_desc_o      (head_desc),
      .head_seq_o       (head_seq),
      .head_reason_o    (head_reason),
      .head_pop_i       (head_pop),
      .abort_valid_o    (abort_valid),
      .abort_queue_o    (abort_queue),
      .queue_cfg_o      (queue_cfg),
      .code_cfg_o       (code_cfg),
      .llr_tables_o     (llr_tables),
      .code_busy_i      (code_busy),
      .ctx_info_i       (ctx_info),
      .ctab_req_o       (ctab_req),
      .ctab_write_o     (ctab_write),
      .ctab_code_o      (ctab_code),
      .ctab_slot_o      (ctab_slot),
      .ctab_wdata_o     (ctab_wdata),
      .ctab_gnt_i       (ctab_gnt),
      .ctab_rvalid_i    (ctab_rvalid),
      .ctab_rdata_i     (ctab_rdata),
      .sched_cfg_o      (sched_cfg),
      .perf_snapshot_o  (perf_snapshot),
      .perf_clear_o     (perf_clear),
      .perf_i           (perf),
      .charged_i        (charged),
      .deficit_i        (deficit),
      .tokens_i         (tokens),
      .reserve_effect_i (reserve_effect),
      .stray_i          (stray),
      .load_end_valid_i (load_end_valid),
      .load_end_reason_i(load_end_reason),
      .record_valid_i   (record_valid),
      .record_queue_i   (record_queue),
      .irq_o            (irq)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  logic [63:0] rng_state;

  function automatic logic [31:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int below(int limit);
    return int'(next_random() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int cycle;
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      if (failed < MAX_REPORTS) begin
        $display("intake[%0d queues]: cycle %0d: %s", NUM_QUEUES, cycle, what);
      end
      failed++;
    end
  endfunction

  // Cases that the run must reach
  typedef enum int {
    CV_ABORT_MARKS,
    CV_ABORT_DESC_DECODE,
    CV_ABORT_DESC_SAME,
    CV_ABORT_POP_SAME,
    CV_ABORT_STATUS_CLEARED,
    CV_BAD_QUEUE,
    CV_BAD_CODE,
    CV_BAD_SENSE,
    CV_DROPPED,
    CV_FULL_BLOCKED,
    CV_IN_USE_REFUSED,
    CV_IN_USE_BY_ACCEPT,
    CV_CTRL_REFUSED,
    CV_TABLE_WRITE,
    CV_TABLE_READ,
    CV_POSTED_WAIT,
    CV_CLEAR_WITH_EVENT,
    CV_IRQ_RISE,
    CV_RESET_TRAFFIC,
    CV_WEIGHT_ZERO,
    CV_SLOTS_BAD,
    CV_LLR_BAD,
    CV_STROBE_BAD,
    CV_UNMAPPED,
    CV_READ_ONLY,
    CV_ABORT_BAD,
    CV_SHARE_WRITE,
    CV_DEPTH_SAME,
    CV_DEPTH_REFUSED,
    CV_COUNT
  } cover_e;

  int seen[CV_COUNT];

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    desc_t      desc;
    logic [7:0] seq;
    logic       bad;
    logic       aborted;
  } entry_t;

  typedef struct packed {
    logic              write;
    logic              code;
    logic [SLOT_W-1:0] slot;
    slot_entry_t       data;
  } table_op_t;

  queue_cfg_t  [NUM_QUEUES-1:0]       m_queue_cfg;
  code_cfg_t   [CODE_SLOTS-1:0]       m_code_cfg;
  logic        [LLR_TABLES-1:0][31:0] m_llr;
  sched_cfg_t                         m_sched;
  logic        [           4:0]       m_err;
  logic        [           4:0]       m_irq_enable;
  logic                               m_irq;
  logic        [          31:0]       m_stray_count;
  lane_entry_t [     LANES-1:0]       m_stage;
  slot_entry_t                        m_table         [CODE_SLOTS] [MAX_SLOTS];
  entry_t                             m_fifo          [NUM_QUEUES] [        $];
  logic        [           7:0]       m_next_seq      [NUM_QUEUES];
  int                                 m_outstanding   [NUM_QUEUES];
  int                                 m_abort_wait    [NUM_QUEUES];
  table_op_t                          m_table_ops     [         $];
  logic                               m_abort_next;
  logic        [   QUEUE_W-1:0]       m_abort_queue;
  logic                               m_snapshot_next;
  logic                               m_clear_next;

  // APB reference: decoded access waiting for pready
  typedef enum int {
    ACC_NONE,
    ACC_NEXT,
    ACC_TABLE_READ
  } access_e;

  access_e            m_access;
  int                 m_access_age;
  logic               m_expect_error;
  logic        [31:0] m_expect_data;
  logic               m_decoded;

  // Scheduler stand-in: jobs popped from each queue whose record is not out
  logic               s_popped_code  [NUM_QUEUES][        $];
  slot_entry_t        ram            [CODE_SLOTS][MAX_SLOTS];
  logic               read_return;
  slot_entry_t        read_data;

  function automatic void reset_reference();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_queue_cfg[q] = '{weight: 8'd1, latency: 1'b0, enable: 1'b0};
      m_fifo[q].delete();
      m_next_seq[q]    = '0;
      m_outstanding[q] = 0;
      m_abort_wait[q]  = 0;
      s_popped_code[q].delete();
    end
    m_code_cfg = '0;
    for (int t = 0; t < LLR_TABLES; t++) m_llr[t] = LLR_RESET;
    m_sched              = '0;
    m_sched.quantum      = QUANTUM_VALUE;
    m_sched.load_timeout = TIMEOUT_RESET;
    m_sched.credit_limit = CREDIT_LIMIT_VALUE;
    m_sched.debt_limit   = DEBT_LIMIT_VALUE;
    m_sched.grace        = GRACE_VALUE;
    m_sched.reserve      = 1'b1;
    m_err                = '0;
    m_irq_enable         = '0;
    m_irq                = 1'b0;
    m_stray_count        = '0;
    m_stage              = '0;
    m_table_ops.delete();
    m_abort_next    = 1'b0;
    m_abort_queue   = '0;
    m_snapshot_next = 1'b0;
    m_clear_next    = 1'b0;
    m_access        = ACC_NONE;
    m_access_age    = 0;
    m_decoded       = 1'b0;
  endfunction

  function automatic bit table_pending();
    return m_table_ops.size() != 0;
  endfunction

  function automatic bit code_waiting(int k);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int e = 0; e < m_fifo[q].size(); e++) begin
        if (m_fifo[q][e].desc.code == 1'(k)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference decode
  // ---------------------------------------------------------------------------
  typedef enum int {
    R_NONE,
    R_ID,
    R_BUILD,
    R_CTX_BUSY,
    R_ERR_STATUS,
    R_IRQ_ENABLE,
    R_STRAY_COUNT,
    R_QUANTUM,
    R_BUCKET_RATE,
    R_BUCKET_DEPTH,
    R_BUCKET_LEVEL,
    R_STALL_PASSES,
    R_LOAD_TIMEOUT,
    R_SCHED_CTRL,
    R_SCHED_STATUS,
    R_ABORT,
    R_ABORT_STATUS,
    R_SHARE_LIMIT,
    R_SHARE_GRACE,
    R_QUEUE_CFG,
    R_QUEUE_LEVEL,
    R_LLR_TABLE,
    R_CODE_CTRL,
    R_CODE_GEOM,
    R_CODE_SLOTS,
    R_CODE_ARITH,
    R_PERF_CTRL,
    R_PERF_COUNT,
    R_PERF_CHARGED,
    R_QUEUE_DEFICIT,
    R_CODE_TABLE
  } name_e;

  typedef struct {
    name_e name;
    int    index;
    int    code;
    int    slot;
    int    word;
  } target_t;

  function automatic target_t find_register(logic [15:0] addr);
    target_t found;
    int      a;
    found = '{R_NONE, 0, 0, 0, 0};
    a     = int'(addr);
    if (a % 4 != 0) return found;
    if (a >= 'h4000 && a < 'hC000) begin
      found.code = (a - 'h4000) / 'h4000;
      found.slot = ((a - 'h4000) % 'h4000) / 32;
      found.word = (a % 32) / 4;
      if (found.slot < int'(MAX_SLOTS) && found.word <= 4) found.name = R_CODE_TABLE;
      return found;
    end
    case (a)
      'h0000:  found.name = R_ID;
      'h0004:  found.name = R_BUILD;
      'h0008:  found.name = R_CTX_BUSY;
      'h0010:  found.name = R_ERR_STATUS;
      'h0014:  found.name = R_IRQ_ENABLE;
      'h0018:  found.name = R_STRAY_COUNT;
      'h0020:  found.name = R_QUANTUM;
      'h0024:  found.name = R_BUCKET_RATE;
      'h0028:  found.name = R_BUCKET_DEPTH;
      'h002C:  found.name = R_BUCKET_LEVEL;
      'h0030:  found.name = R_STALL_PASSES;
      'h0034:  found.name = R_LOAD_TIMEOUT;
      'h0038:  found.name = R_SCHED_CTRL;
      'h003C:  found.name = R_SCHED_STATUS;
      'h0040:  found.name = R_ABORT;
      'h0044:  found.name = R_ABORT_STATUS;
      'h0048:  found.name = R_SHARE_LIMIT;
      'h004C:  found.name = R_SHARE_GRACE;
      'h0800:  found.name = R_PERF_CTRL;
      default: ;
    endcase
    if (a >= 'h0804 && a <= 'h0828) begin
      found.name  = R_PERF_COUNT;
      found.index = (a - 'h0804) / 4;
    end
    if (a >= 'h0100 && a < 'h0100 + 4 * int'(NUM_QUEUES)) begin
      found.name  = R_QUEUE_CFG;
      found.index = (a - 'h0100) / 4;
    end
    if (a >= 'h0140 && a < 'h0140 + 4 * int'(NUM_QUEUES)) begin
      found.name  = R_QUEUE_LEVEL;
      found.index = (a - 'h0140) / 4;
    end
    if (a >= 'h0840 && a < 'h0840 + 4 * int'(NUM_QUEUES)) begin
      found.name  = R_PERF_CHARGED;
      found.index = (a - 'h0840) / 4;
    end
    if (a >= 'h0880 && a < 'h0880 + 4 * int'(NUM_QUEUES)) begin
      found.name  = R_QUEUE_DEFICIT;
      found.index = (a - 'h0880) / 4;
    end
    if (a >= 'h0200 && a < 'h0220) begin
      found.name  = R_LLR_TABLE;
      found.index = (a - 'h0200) / 4;
    end
    if (a >= 'h0300 && a < 'h0340 && (a % 32) < 16) begin
      found.code = (a - 'h0300) / 32;
      case ((a % 32) / 4)
        0: found.name = R_CODE_CTRL;
        1: found.name = R_CODE_GEOM;
        2: found.name = R_CODE_SLOTS;
        default: found.name = R_CODE_ARITH;
      endcase
    end
    return found;
  endfunction

  function automatic bit read_only(name_e name);
    return name inside {R_ID, R_BUILD, R_CTX_BUSY, R_STRAY_COUNT, R_BUCKET_LEVEL, R_SCHED_STATUS,
                        R_ABORT_STATUS, R_QUEUE_LEVEL, R_PERF_COUNT, R_PERF_CHARGED,
                        R_QUEUE_DEFICIT};
  endfunction

  function automatic logic [31:0] table_word(slot_entry_t entry, int word);
    if (word == 4) return {22'd0, entry.col_last, entry.col_first, entry.col};
    return {1'b0, entry.lane[word]};
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of one decoded access
  // ---------------------------------------------------------------------------
  // Returns the PSLVERR of the access and applies nothing. accepted_code is
  // the code slot of a descriptor accepted in this cycle, or -1.
  function automatic bit access_refused(target_t t, logic write, logic [31:0] data,
                                        logic [3:0] strb, int accepted_code, output bit by_use,
                                        output bit by_accept);
    bit               in_use;
    bit               in_use_before;
    bit               locked;
    code_cfg_t        cfg;
    logic      [31:0] sign;
    by_use    = 1'b0;
    by_accept = 1'b0;
    if (t.name == R_NONE) begin
      seen[CV_UNMAPPED]++;
      return 1'b1;
    end
    if (!write) return 1'b0;
    if (strb != 4'hF) begin
      seen[CV_STROBE_BAD]++;
      return 1'b1;
    end
    if (read_only(t.name)) begin
      seen[CV_READ_ONLY]++;
      return 1'b1;
    end
    cfg           = m_code_cfg[t.code];
    in_use_before = code_waiting(t.code) || code_busy[t.code];
    in_use        = in_use_before || (accepted_code == t.code);
    locked        = cfg.enable || in_use;
    case (t.name)
      R_LLR_TABLE: begin
        for (int e = 0; e < LLR_ENTRIES; e++) begin
          sign[e] = data[4*e+3];
        end
        if (sign[7:0] != 8'hF0) begin
          seen[CV_LLR_BAD]++;
          return 1'b1;
        end
      end
      R_QUEUE_CFG: begin
        if (data[15:8] == 8'd0) begin
          seen[CV_WEIGHT_ZERO]++;
          return 1'b1;
        end
      end
      R_ABORT: begin
        if (int'(data[3:0]) >= int'(NUM_QUEUES)) begin
          seen[CV_ABORT_BAD]++;
          return 1'b1;
        end
      end
      R_CODE_SLOTS, R_CODE_GEOM, R_CODE_ARITH, R_CODE_TABLE: begin
        if (t.name == R_CODE_SLOTS && (data[8:0] == 0 || data[8:0] > 296 || data[18:16] > 4)) begin
          seen[CV_SLOTS_BAD]++;
          return 1'b1;
        end
        if (locked) begin
          by_use    = !cfg.enable;
          by_accept = !cfg.enable && !in_use_before;
          return 1'b1;
        end
      end
      R_CODE_CTRL: begin
        if (in_use && ((cfg.enable && !data[0]) || (cfg.full_out != data[1]))) begin
          by_use    = 1'b1;
          by_accept = !in_use_before;
          seen[CV_CTRL_REFUSED]++;
          return 1'b1;
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  function automatic logic [31:0] read_value(target_t t, int accepted_code);
    logic [31:0] value;
    value = '0;
    case (t.name)
      R_ID:            value = ID_VALUE;
      R_BUILD:         value = {5'd0, 5'(MAX_ROWS), 5'(NUM_QUEUES), 3'(MSG_W), 4'(NUM_CTX), 10'(Z)};
      R_CTX_BUSY: begin
        for (int x = 0; x < int'(NUM_CTX); x++) value[x] = ctx_info[x].state != CTX_FREE;
      end
      R_ERR_STATUS:    value = 32'(m_err);
      R_IRQ_ENABLE:    value = 32'(m_irq_enable);
      R_STRAY_COUNT:   value = m_stray_count;
      R_QUANTUM:       value = 32'(m_sched.quantum);
      R_BUCKET_RATE:   value = 32'(m_sched.bucket_rate);
      R_BUCKET_DEPTH:  value = 32'(m_sched.bucket_depth);
      R_BUCKET_LEVEL:  value = 32'($signed(tokens));
      R_STALL_PASSES:  value = 32'(m_sched.stall_passes);
      R_LOAD_TIMEOUT:  value = 32'(m_sched.load_timeout);
      R_SCHED_CTRL:    value = 32'(m_sched.reserve);
      R_SCHED_STATUS:  value = 32'(reserve_effect);
      R_SHARE_LIMIT:   value = {m_sched.debt_limit, m_sched.credit_limit};
      R_SHARE_GRACE:   value = 32'(m_sched.grace);
      R_ABORT:         value = '0;
      R_ABORT_STATUS: begin
        for (int q = 0; q < int'(NUM_QUEUES); q++) value[q] = m_abort_wait[q] != 0;
      end
      R_QUEUE_CFG: begin
        value[0]    = m_queue_cfg[t.index].enable;
        value[1]    = m_queue_cfg[t.index].latency;
        value[15:8] = m_queue_cfg[t.index].weight;
      end
      R_QUEUE_LEVEL:   value = m_fifo[t.index].size();
      R_LLR_TABLE:     value = m_llr[t.index];
      R_CODE_CTRL: begin
        value[0] = m_code_cfg[t.code].enable;
        value[1] = m_code_cfg[t.code].full_out;
        value[8] = code_waiting(t.code) || code_busy[t.code] || (accepted_code == t.code);
      end
      R_CODE_GEOM: begin
        value[4:0]   = m_code_cfg[t.code].rows;
        value[15:8]  = m_code_cfg[t.code].cols;
        value[23:16] = m_code_cfg[t.code].data_cols;
      end
      R_CODE_SLOTS: begin
        value[8:0]   = m_code_cfg[t.code].slots;
        value[18:16] = m_code_cfg[t.code].hold;
      end
      R_CODE_ARITH: begin
        value[4:0]  = m_code_cfg[t.code].offset;
        value[12:8] = m_code_cfg[t.code].limit;
      end
      R_PERF_COUNT:    value = perf[t.index*PERF_W+:PERF_W];
      R_PERF_CHARGED:  value = charged[t.index];
      R_QUEUE_DEFICIT: value = deficit[t.index];
      R_CODE_TABLE:    value = table_word(m_table[t.code][t.slot], t.word);
      default:         value = '0;
    endcase
    return value;
  endfunction

  function automatic void apply_write(target_t t, logic [31:0] data);
    logic [4:0] arith_mask;
    arith_mask = 5'((1 << (MSG_W - 1)) - 1);
    case (t.name)
      R_IRQ_ENABLE:   m_irq_enable = data[4:0];
      R_QUANTUM:      m_sched.quantum = data[15:0];
      R_BUCKET_RATE:  m_sched.bucket_rate = data[15:0];
      R_BUCKET_DEPTH: begin
        if (data[15:0] == m_sched.bucket_depth) seen[CV_DEPTH_SAME]++;
        m_sched.bucket_depth = data[15:0];
        m_sched.bucket_fill  = 1'b1;
      end
      R_STALL_PASSES: m_sched.stall_passes = data[7:0];
      R_LOAD_TIMEOUT: m_sched.load_timeout = data[19:0];
      R_SCHED_CTRL:   m_sched.reserve = data[0];
      R_SHARE_LIMIT: begin
        m_sched.credit_limit = data[15:0];
        m_sched.debt_limit   = data[31:16];
        seen[CV_SHARE_WRITE]++;
      end
      R_SHARE_GRACE: begin
        m_sched.grace = data[19:0];
        seen[CV_SHARE_WRITE]++;
      end
      R_ABORT: begin
        m_abort_next  = 1'b1;
        m_abort_queue = data[3:0];
      end
      R_QUEUE_CFG: begin
        m_queue_cfg[t.index].enable  = data[0];
        m_queue_cfg[t.index].latency = data[1];
        m_queue_cfg[t.index].weight  = data[15:8];
      end
      R_LLR_TABLE:    m_llr[t.index] = data;
      R_CODE_CTRL: begin
        m_code_cfg[t.code].enable   = data[0];
        m_code_cfg[t.code].full_out = data[1];
      end
      R_CODE_GEOM: begin
        m_code_cfg[t.code].rows      = data[4:0];
        m_code_cfg[t.code].cols      = data[15:8];
        m_code_cfg[t.code].data_cols = data[23:16];
      end
      R_CODE_SLOTS: begin
        m_code_cfg[t.code].slots = data[8:0];
        m_code_cfg[t.code].hold  = data[18:16];
      end
      R_CODE_ARITH: begin
        m_code_cfg[t.code].offset = data[4:0] & arith_mask;
        m_code_cfg[t.code].limit  = data[12:8] & arith_mask;
      end
      R_PERF_CTRL: begin
        m_snapshot_next = data[0];
        m_clear_next    = data[1];
      end
      R_CODE_TABLE: begin
        if (t.word < 4) begin
          m_stage[t.word] = data[30:0];
        end else begin
          m_table_ops.push_back(
              '{write: 1'b1, code: 1'(t.code), slot: SLOT_W'(t.slot),
              data: '{col_last: data[9], col_first: data[8], col: data[7:0], lane: m_stage}});
          seen[CV_TABLE_WRITE]++;
        end
      end
      default:        ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  logic [15:0] apb_addr;
  logic        apb_write;
  logic [31:0] apb_data;
  logic [ 3:0] apb_strb;
  bit          apb_active;
  bit          apb_setup;
  bit          apb_done;
  int          phase;
  bit          drain_phase;
  int          reset_left;
  int          resets_done;
  int          reset_at           [2];
  bit          grant_slow;
  bit          table_active;
  int          table_code;
  int          table_slot;
  int          table_step;
  bit          desc_taken;
  int          abort_decode_queue;

  function automatic logic [15:0] random_address(output logic [31:0] data, output int write);
    int          pick;
    int          q;
    int          k;
    int          s;
    logic [31:0] value;
    value = next_random();
    q     = below(16);
    k     = below(2);
    pick  = below(100);
    write = chance(60);

    // Table programming runs while the queues drain: words 0 to 4 of one slot,
    // then a read of each word, often straight after the posted word 4
    if (!table_active && drain_phase && chance(
            30
        ) && !m_code_cfg[k].enable && !code_waiting(
            k
        ) && !code_busy[k]) begin
      table_active = 1'b1;
      table_code   = k;
      table_slot   = chance(20) ? 295 : below(296);
      table_step   = 0;
    end
    if (table_active) begin
      data  = (table_step < 5) ? next_random() : '0;
      s     = table_step % 5;
      write = table_step < 5;
      table_step++;
      if (table_step == 10) table_active = 1'b0;
      return A_CODE_TABLE + 16'('h4000 * table_code) + 16'(32 * table_slot) + 16'(4 * s);
    end

    if (pick < 6) begin
      data = value;
      return 16'(A_ERR_STATUS);
    end else if (pick < 9) begin
      data = value;
      return 16'(A_IRQ_ENABLE);
    end else if (pick < 15) begin
      data = chance(80) ? 32'(below(int'(NUM_QUEUES))) : value;
      return A_ABORT;
    end else if (pick < 18) begin
      data = value;
      return chance(50) ? A_ABORT_STATUS : A_STRAY_COUNT;
    end else if (pick < 28) begin
      data = {value[31:16], chance(10) ? 8'd0 : value[15:8], value[7:2], chance(70), value[0]};
      return A_QUEUE_CFG + 16'(4 * q);
    end else if (pick < 31) begin
      data = chance(60) ? (value & 32'h7777_7777) | 32'h8888_0000 : value;
      return A_LLR_TABLE + 16'(4 * below(8));
    end else if (pick < 41) begin
      data = {
        value[31:2],
        chance(40) ? value[1] : m_code_cfg[k].full_out,
        drain_phase ? chance(5) : chance(60)
      };
      return A_CODE_CTRL + 16'(32 * k);
    end else if (pick < 47) begin
      data = value;
      if (chance(70)) data = {13'd0, 3'(below(chance(80) ? 5 : 8)), 7'd0, 9'(below(320))};
      return A_CODE_SLOTS + 16'(32 * k);
    end else if (pick < 51) begin
      data = value;
      return chance(50) ? A_CODE_GEOM + 16'(32 * k) : A_CODE_ARITH + 16'(32 * k);
    end else if (pick < 68) begin
      data = value;
      case (below(
          6
      ))
        0: s = 295;
        1: s = 296 + below(20);
        2: s = 0;
        default: s = below(296);
      endcase
      return A_CODE_TABLE + 16'('h4000 * k) + 16'(32 * s) + 16'(4 * below(chance(85) ? 5 : 8));
    end else if (pick < 72) begin
      data = value;
      case (below(
          4
      ))
        0: return A_STALL_PASSES;
        1: return A_LOAD_TIMEOUT;
        2: return A_SCHED_CTRL;
        default: return A_SCHED_STATUS;
      endcase
    end else if (pick < 76) begin
      data = value & 32'h3;
      return A_PERF_CTRL + (chance(50) ? 16'(4 * below(11)) : 16'd0);
    end else if (pick < 80) begin
      data = value;
      return chance(50) ? A_PERF_CHARGED + 16'(4 * q) : A_QUEUE_DEFICIT + 16'(4 * q);
    end else if (pick < 86) begin
      data = value;
      return chance(50) ? A_QUEUE_LEVEL + 16'(4 * q) : A_ID + 16'(4 * below(4));
    end else if (pick < 92) begin
      data = value;
      if (chance(60)) begin
        s = below(4);
        // BUCKET_DEPTH, half the time with its current value
        if (s == 2 && value[31]) data[15:0] = m_sched.bucket_depth;
        return A_QUANTUM + 16'(4 * s);
      end
      return A_SHARE_LIMIT + 16'(4 * below(3));
    end else if (pick < 95) begin
      data = value;
      return A_BUILD + 16'(chance(50) ? 1 + below(3) : 4 * below(20));
    end else begin
      data = value;
      return value[31:16];
    end
  endfunction

  function automatic desc_t random_desc(int queue);
    desc_t value;
    value       = desc_t'(35'({next_random(), next_random()}));
    value.queue = QUEUE_W'(queue);
    value.sense = chance(10) ? 3'(4 + below(4)) : 3'(below(4));
    return value;
  endfunction

  function automatic int random_queue();
    if (NUM_QUEUES < 16 && chance(4)) return int'(NUM_QUEUES) + below(16 - int'(NUM_QUEUES));
    return below(int'(NUM_QUEUES));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  // Inputs are driven at the falling edge and every check of a cycle is made
  // right after, so the reference sees the same cycle as the next rising edge.
  initial begin
    rng_state = 64'(SEED) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    cycle = 0;
    passed = 0;
    failed = 0;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    for (int i = 0; i < CV_COUNT; i++) seen[i] = 0;
    for (int k = 0; k < int'(CODE_SLOTS); k++) begin
      for (int s = 0; s < int'(MAX_SLOTS); s++) begin
        ram[k][s]     = '0;
        m_table[k][s] = '0;
      end
    end

    rst_ni          = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = 4'hF;
    desc_valid      = 1'b0;
    desc_taken      = 1'b0;
    desc            = '0;
    head_pop        = '0;
    code_busy       = '0;
    ctx_info        = '0;
    ctab_gnt        = 1'b0;
    ctab_rvalid     = 1'b0;
    ctab_rdata      = '0;
    perf            = '0;
    charged         = '0;
    deficit         = '0;
    tokens          = '0;
    reserve_effect  = 1'b0;
    stray           = 1'b0;
    load_end_valid  = 1'b0;
    load_end_reason = REASON_NONE;
    record_valid    = 1'b0;
    record_queue    = '0;
    apb_active      = 1'b0;
    apb_setup       = 1'b0;
    apb_done        = 1'b0;
    read_return     = 1'b0;
    read_data       = '0;
    phase           = 0;
    drain_phase     = 1'b0;
    reset_left      = 4;
    resets_done     = 0;
    reset_at[0]     = CYCLES / 4 + below(CYCLES / 8);
    reset_at[1]     = CYCLES * 5 / 8 + below(CYCLES / 8);
    grant_slow      = 1'b0;
    table_active    = 1'b0;
    table_code      = 0;
    table_slot      = 0;
    table_step      = 0;
    reset_reference();

    while (cycle < CYCLES) begin
      @(negedge clk_i);
      cycle++;
      drive_cycle();
      #1;
      check_cycle();
    end

    finish_run();
  end

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task automatic drive_cycle();
    int q;
    int write_pick;

    // Phases: fill the queues, then drain them so code slots fall idle
    if (cycle % PHASE_CYCLES == 0) begin
      phase++;
      drain_phase = (phase % 2) == 0;
      grant_slow  = chance(50);
    end

    // Reset twice in the run, at points chosen by the seed
    if (resets_done < 2 && cycle == reset_at[resets_done]) reset_left = 2 + below(3);
    if (reset_left > 0) begin
      rst_ni = 1'b0;
      reset_left--;
      if (reset_left == 0) resets_done++;
      if (cycle > 10) seen[CV_RESET_TRAFFIC]++;
    end else begin
      rst_ni = 1'b1;
    end

    // Slowly varying inputs
    if (chance(10)) begin
      perf    = perf_t'({PERF_REGS{next_random()}});
      charged = {NUM_QUEUES{next_random()}};
      deficit = {NUM_QUEUES{next_random()}};
      tokens  = 18'(next_random());
      reserve_effect = chance(50);
      for (int x = 0; x < int'(NUM_CTX); x++) ctx_info[x].state = ctx_state_e'(below(5));
    end

    // Error events
    stray           = chance(2);
    load_end_valid  = chance(2);
    load_end_reason = reason_e'(below(5));

    // Code-table port stand-in
    if (!rst_ni) read_return = 1'b0;
    ctab_rvalid = read_return;
    ctab_rdata  = read_data;
    read_return = 1'b0;
    ctab_gnt    = rst_ni && ctab_req && (grant_slow ? chance(25) : chance(80));

    // APB requester
    if (apb_done) begin
      apb_done   = 1'b0;
      apb_active = 1'b0;
      psel       = 1'b0;
      penable    = 1'b0;
    end
    if (!rst_ni) begin
      apb_active = 1'b0;
      apb_setup  = 1'b0;
      psel       = 1'b0;
      penable    = 1'b0;
    end else if (apb_active && apb_setup) begin
      apb_setup = 1'b0;
      penable   = 1'b1;
      if (pready) apb_done = 1'b1;
    end else if (apb_active) begin
      if (pready) apb_done = 1'b1;
    end else if (chance(45)) begin
      apb_addr   = random_address(apb_data, write_pick);
      apb_write  = write_pick != 0;
      apb_strb   = chance(3) ? 4'(below(15)) : 4'hF;
      apb_active = 1'b1;
      apb_setup  = 1'b1;
      psel       = 1'b1;
      penable    = 1'b0;
      pwrite     = apb_write;
      paddr      = apb_addr;
      pwdata     = apb_data;
      pstrb      = apb_strb;
    end

    // A quarter of the BUCKET_DEPTH writes carry a partial strobe and are refused
    if (apb_setup && apb_write && apb_addr == A_BUCKET_DEPTH && apb_data[30:29] == 2'b00) begin
      apb_strb = 4'h7;
      pstrb    = 4'h7;
    end

    // Descriptors, held until taken. Some are aimed at the queue or code
    // slot of the access in its setup cycle, to meet it in one cycle.
    if (!desc_valid || desc_taken) begin
      desc_valid = 1'b0;
      if (!drain_phase ? chance(45) : chance(1)) begin
        q          = random_queue();
        desc_valid = 1'b1;
        desc       = random_desc(q);
      end
      if (psel && !penable && apb_write && chance(40)) begin
        if (paddr == A_ABORT) begin
          desc_valid = 1'b1;
          desc       = random_desc(int'(pwdata[3:0]) % int'(NUM_QUEUES));
        end else if (paddr >= A_CODE_CTRL && paddr < A_CODE_CTRL + 16'h40) begin
          desc_valid = 1'b1;
          desc       = random_desc(below(int'(NUM_QUEUES)));
          desc.code  = paddr[5];
        end else if (paddr >= A_CODE_TABLE) begin
          desc_valid = 1'b1;
          desc       = random_desc(below(int'(NUM_QUEUES)));
          desc.code  = paddr[15];
        end
      end
      if (m_abort_next && chance(50)) begin
        desc_valid = 1'b1;
        desc       = random_desc(int'(m_abort_queue));
      end
    end
    if (!rst_ni && chance(50)) begin
      desc_valid = 1'b1;
      desc       = random_desc(random_queue());
    end

    // Scheduler stand-in: admissions and records
    head_pop     = '0;
    record_valid = 1'b0;
    if (rst_ni) begin
      for (int p = 0; p < int'(NUM_QUEUES); p++) begin
        if (m_fifo[p].size() != 0 && (drain_phase ? chance(15) : chance(3))) head_pop[p] = 1'b1;
      end
      if (m_abort_next && m_fifo[m_abort_queue].size() != 0 && chance(40)) begin
        head_pop[m_abort_queue] = 1'b1;
      end
      q = below(int'(NUM_QUEUES));
      for (int p = 0; p < int'(NUM_QUEUES) && s_popped_code[q].size() == 0; p++) begin
        q = (q + 1) % int'(NUM_QUEUES);
      end
      if (s_popped_code[q].size() != 0 && chance(drain_phase ? 60 : 20)) begin
        record_valid = 1'b1;
        record_queue = QUEUE_W'(q);
      end
    end

    code_busy = '0;
    for (int p = 0; p < int'(NUM_QUEUES); p++) begin
      for (int j = 0; j < s_popped_code[p].size(); j++) code_busy[s_popped_code[p][j]] = 1'b1;
    end
    if (!rst_ni) code_busy = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Check and step the reference
  // ---------------------------------------------------------------------------
  task automatic check_cycle();
    bit              accept;
    bit              in_range;
    bit              full;
    int              accepted_code;
    bit              decode;
    target_t         target;
    bit              refused;
    bit              by_use;
    bit              by_accept;
    logic      [4:0] err_set;
    logic      [4:0] err_clear;
    entry_t          entry;
    table_op_t       op;
    bit              grant;
    bit              pending;

    desc_taken = 1'b0;
    if (!rst_ni) begin
      reset_reference();
      check(!desc_ready, "desc_ready_o high in reset");
      check(!pready, "pready_o high in reset");
      check(!abort_valid && !irq && !ctab_req, "control output high in reset");
      check(desc_full == '0 && head_valid == '0, "queue state visible in reset");
      return;
    end

    // Registered outputs against the reference at the start of the cycle
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      check(head_valid[q] == (m_fifo[q].size() != 0), $sformatf("head_valid_o[%0d]", q));
      check(desc_full[q] == (m_fifo[q].size() == QUEUE_DEPTH), $sformatf("desc_full_o[%0d]", q));
      if (m_fifo[q].size() != 0) begin
        entry = m_fifo[q][0];
        check(head_desc[q] == entry.desc, $sformatf("head_desc_o[%0d]", q));
        check(head_seq[q] == entry.seq, $sformatf(
              "head_seq_o[%0d] %0d, expected %0d", q, head_seq[q], entry.seq));
        check(
            head_reason[q] == (entry.aborted ? REASON_ABORT : entry.bad ? REASON_DESC
                                  : REASON_NONE),
            $sformatf(
            "head_reason_o[%0d] %0d, expected abort %0d bad %0d",
            q,
            head_reason[q],
            entry.aborted,
            entry.bad
            ));
      end
      check(queue_cfg[q] == m_queue_cfg[q], $sformatf("queue_cfg_o[%0d]", q));
    end
    check(code_cfg == m_code_cfg, "code_cfg_o");
    check(sched_cfg.bucket_fill == m_sched.bucket_fill, $sformatf(
          "bucket fill strobe %0d, expected %0d", sched_cfg.bucket_fill, m_sched.bucket_fill));
    check(sched_cfg == m_sched, "sched_cfg_o");
    for (int t = 0; t < LLR_TABLES; t++) check(llr_tables[t] == m_llr[t], "llr_tables_o");
    check(irq == m_irq, $sformatf("irq_o %0d, expected %0d", irq, m_irq));
    check(abort_valid == m_abort_next, "abort_valid_o");
    if (m_abort_next) check(abort_queue == m_abort_queue, "abort_queue_o");
    check(perf_snapshot == m_snapshot_next && perf_clear == m_clear_next, "perf control pulses");
    check(ctab_req == table_pending(), "ctab_req_o");

    // APB response
    if (m_access == ACC_NEXT) begin
      check(pready, "register access took a wait state");
      if (pready) begin
        check(pslverr == m_expect_error, $sformatf(
              "pslverr_o %0d at 0x%04x, expected %0d", pslverr, paddr, m_expect_error));
        check(prdata == m_expect_data, $sformatf(
              "prdata_o 0x%08x at 0x%04x, expected 0x%08x", prdata, paddr, m_expect_data));
      end
      m_access = ACC_NONE;
    end else if (m_access == ACC_TABLE_READ) begin
      m_access_age++;
      check(m_access_age < TABLE_READ_LIMIT, "code-table read never completed");
      if (pready) begin
        check(!pslverr && prdata == m_expect_data, $sformatf(
              "code-table read at 0x%04x gave 0x%08x error %0d, expected 0x%08x",
              paddr,
              prdata,
              pslverr,
              m_expect_data
              ));
        m_access = ACC_NONE;
        seen[CV_TABLE_READ]++;
      end
    end else begin
      check(!pready, "pready_o without an access");
    end

    // Code-table port, after the wait decision of this cycle is taken
    pending = table_pending();
    grant   = ctab_req && ctab_gnt;
    if (grant && table_pending()) begin
      op = m_table_ops.pop_front();
      check(ctab_write == op.write && ctab_code == op.code && ctab_slot == op.slot, $sformatf(
            "code-table request write %0d code %0d slot %0d, expected %0d %0d %0d",
            ctab_write,
            ctab_code,
            ctab_slot,
            op.write,
            op.code,
            op.slot
            ));
      if (op.write) begin
        check(ctab_wdata == op.data, "code-table write data");
        ram[op.code][op.slot]     = ctab_wdata;
        m_table[op.code][op.slot] = op.data;
      end else begin
        read_return = 1'b1;
        read_data   = ram[ctab_code][ctab_slot];
      end
    end

    // Descriptor acceptance, with the registers of this cycle
    in_range      = int'(desc.queue) < int'(NUM_QUEUES);
    full          = in_range && m_fifo[desc.queue].size() == QUEUE_DEPTH;
    accept        = desc_valid && !full;
    accepted_code = (accept && in_range) ? int'(desc.code) : -1;
    check(desc_ready == !full, "desc_ready_o");
    desc_taken = accept;
    if (desc_valid && full) seen[CV_FULL_BLOCKED]++;

    // Access decode
    decode = psel && !m_decoded && m_access == ACC_NONE;
    target = find_register(paddr);
    if (decode && pending && (target.name == R_CODE_CTRL || (target.name == R_CODE_TABLE
                                                                      && (!pwrite || target.word == 4)))) begin
      decode = 1'b0;
      seen[CV_POSTED_WAIT]++;
    end
    refused = 1'b0;
    if (decode) begin
      refused = access_refused(target, pwrite, pwdata, pstrb, accepted_code, by_use, by_accept);
      if (by_use) seen[CV_IN_USE_REFUSED]++;
      if (by_accept) seen[CV_IN_USE_BY_ACCEPT]++;
      if (pwrite && refused && target.name == R_BUCKET_DEPTH) seen[CV_DEPTH_REFUSED]++;
      if (pwrite && !refused && target.name == R_ABORT && accept && in_range
          && int'(desc.queue) == int'(pwdata[3:0])) begin
        seen[CV_ABORT_DESC_DECODE]++;
      end
      m_decoded      = 1'b1;
      m_expect_error = refused;
      m_expect_data  = (pwrite || refused) ? '0 : read_value(target, accepted_code);
      if (!pwrite && !refused && target.name == R_CODE_TABLE) begin
        m_access     = ACC_TABLE_READ;
        m_access_age = 0;
        m_table_ops.push_back('{write: 1'b0, code: 1'(target.code), slot: SLOT_W'(target.slot),
                              data: '0});
      end else begin
        m_access = ACC_NEXT;
      end
    end
    if (apb_done) m_decoded = 1'b0;

    // Abort cycle: marks go on the entries present now, and the records of
    // this cycle count as sent before it
    if (m_abort_next) begin
      if (m_fifo[m_abort_queue].size() != 0) seen[CV_ABORT_MARKS]++;
      if (head_pop[m_abort_queue]) seen[CV_ABORT_POP_SAME]++;
      if (accept && in_range && desc.queue == m_abort_queue) seen[CV_ABORT_DESC_SAME]++;
      for (int e = 0; e < m_fifo[m_abort_queue].size(); e++) begin
        entry                    = m_fifo[m_abort_queue][e];
        entry.aborted            = 1'b1;
        m_fifo[m_abort_queue][e] = entry;
      end
    end

    if (record_valid) begin
      check(m_outstanding[record_queue] > 0, "record without a job");
      m_outstanding[record_queue]--;
      if (m_abort_wait[record_queue] > 0) begin
        m_abort_wait[record_queue]--;
        if (m_abort_wait[record_queue] == 0) seen[CV_ABORT_STATUS_CLEARED]++;
      end
      void'(s_popped_code[record_queue].pop_front());
    end

    if (m_abort_next) m_abort_wait[m_abort_queue] = m_outstanding[m_abort_queue];
    m_abort_next = 1'b0;

    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      if (head_pop[q]) begin
        entry = m_fifo[q].pop_front();
        s_popped_code[q].push_back(entry.desc.code);
      end
    end

    err_set = '0;
    if (accept && in_range) begin
      entry.desc = desc;
      entry.seq = m_next_seq[desc.queue];
      entry.bad     = !m_queue_cfg[desc.queue].enable || !m_code_cfg[desc.code].enable
                      || desc.sense > 3;
      entry.aborted = 1'b0;
      m_fifo[desc.queue].push_back(entry);
      m_next_seq[desc.queue]++;
      m_outstanding[desc.queue]++;
      err_set[3] = entry.bad;
      if (!m_queue_cfg[desc.queue].enable) seen[CV_BAD_QUEUE]++;
      if (!m_code_cfg[desc.code].enable) seen[CV_BAD_CODE]++;
      if (desc.sense > 3) seen[CV_BAD_SENSE]++;
    end else if (accept) begin
      err_set[4] = 1'b1;
      seen[CV_DROPPED]++;
    end

    // Error status, counters and the write of this cycle
    err_set[0] = stray;
    err_set[1] = load_end_valid && load_end_reason == REASON_INPUT;
    err_set[2] = load_end_valid && load_end_reason == REASON_TIMEOUT;
    err_clear  = (decode && pwrite && !refused && target.name == R_ERR_STATUS) ? pwdata[4:0] : '0;
    if ((err_clear & err_set) != '0) seen[CV_CLEAR_WITH_EVENT]++;
    m_err = (m_err & ~err_clear) | err_set;
    if (stray) m_stray_count++;

    m_snapshot_next     = 1'b0;
    m_clear_next        = 1'b0;
    m_sched.bucket_fill = 1'b0;
    if (decode && pwrite && !refused) apply_write(target, pwdata);

    if (!m_irq && |(m_err & m_irq_enable)) seen[CV_IRQ_RISE]++;
    m_irq = |(m_err & m_irq_enable);
  endtask

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  task automatic finish_run();
    string  missing;
    cover_e item;
    missing = "";
    for (int i = 0; i < CV_COUNT; i++) begin
      item = cover_e'(i);
      if (seen[i] == 0 && !((item == CV_DROPPED || item == CV_ABORT_BAD) && NUM_QUEUES == 16)) begin
        missing = {missing, " ", item.name()};
      end
    end
    check(missing == "", {"cases never reached:", missing});
    $display(
        "intake[%0d queues]: %0d cycles, %0d resets, %0d table writes, %0d table reads, %0d aborts with entries, %0d in-use refusals, %0d bad descriptors",
        NUM_QUEUES, cycle, resets_done, seen[CV_TABLE_WRITE], seen[CV_TABLE_READ],
        seen[CV_ABORT_MARKS], seen[CV_IN_USE_REFUSED],
        seen[CV_BAD_QUEUE] + seen[CV_BAD_CODE] + seen[CV_BAD_SENSE]);
    done_o   = 1'b1;
    passed_o = passed;
    failed_o = failed;
  endtask

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
