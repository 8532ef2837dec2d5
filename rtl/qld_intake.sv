// =============================================================================
// qld_intake.sv : APB register file, error status and queue abort
// =============================================================================

`include "qld_assert.svh"

module qld_intake
  import qld_pkg::*;
#(
    parameter int unsigned Z          = 256,
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned MSG_W      = 5,
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned MAX_ROWS   = 20
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    input  logic [       2:0] pprot_i,
    output logic              pready_o,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pslverr_o,

    // Descriptor port
    input  logic                   desc_valid_i,
    output logic                   desc_ready_o,
    input  desc_t                  desc_i,
    output logic  [NUM_QUEUES-1:0] desc_full_o,

    // Queue heads
    output logic    [NUM_QUEUES-1:0]            head_valid_o,
    output desc_t   [NUM_QUEUES-1:0]            head_desc_o,
    output logic    [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_o,
    output reason_e [NUM_QUEUES-1:0]            head_reason_o,
    input  logic    [NUM_QUEUES-1:0]            head_pop_i,

    // Queue abort
    output logic               abort_valid_o,
    output logic [QUEUE_W-1:0] abort_queue_o,

    // Configuration
    output queue_cfg_t [NUM_QUEUES-1:0]                             queue_cfg_o,
    output code_cfg_t  [CODE_SLOTS-1:0]                             code_cfg_o,
    output logic       [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables_o,
    input  logic       [CODE_SLOTS-1:0]                             code_busy_i,

    // Context table
    input ctx_info_t [NUM_CTX-1:0] ctx_info_i,

    // Code table access
    output logic                     ctab_req_o,
    output logic                     ctab_write_o,
    output logic                     ctab_code_o,
    output logic        [SLOT_W-1:0] ctab_slot_o,
    output slot_entry_t              ctab_wdata_o,
    input  logic                     ctab_gnt_i,
    input  logic                     ctab_rvalid_i,
    input  slot_entry_t              ctab_rdata_i,

    // Scheduling configuration, counters and deficits
    output sched_cfg_t                                 sched_cfg_o,
    output logic                                       perf_snapshot_o,
    output logic                                       perf_clear_o,
    input  perf_t                                      perf_i,
    input  logic       [NUM_QUEUES-1:0][   PERF_W-1:0] charged_i,
    input  logic       [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_i,
    input  logic       [   TOKEN_W+1:0]                tokens_i,
    input  logic                                       reserve_effect_i,

    // Error events and records sent
    input logic                  stray_i,
    input logic                  load_end_valid_i,
    input reason_e               load_end_reason_i,
    input logic                  record_valid_i,
    input logic    [QUEUE_W-1:0] record_queue_i,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned LANE_W = $bits(lane_entry_t);
  localparam int unsigned ARITH_USE = MSG_W - 1;
  localparam int unsigned TABLE_WORDS = LANES + 1;

  localparam logic [APB_DW-1:0] ID_VALUE = 32'h514C_4401;
  localparam logic [APB_DW-1:0] BUILD_VALUE = {
    5'd0, 5'(MAX_ROWS), 5'(NUM_QUEUES), 3'(MSG_W), 4'(NUM_CTX), 10'(Z)
  };

  // Entries 0 to 3 reset to +1 and entries 4 to 7 to -1
  localparam logic [APB_DW-1:0] LLR_RESET = 32'hFFFF_1111;
  localparam logic [APB_DW-1:0] LLR_SIGN_MASK = 32'h8888_8888;
  localparam logic [APB_DW-1:0] LLR_SIGN_RULE = 32'h8888_0000;

  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);
  localparam logic [ARITH_W-1:0] ARITH_MASK = ARITH_W'((1 << ARITH_USE) - 1);
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 8'd1;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 20'd65536;
  localparam logic [NSLOT_W-1:0] SLOTS_LIMIT = NSLOT_W'(MAX_SLOTS);
  localparam logic [HOLD_W-1:0] HOLD_LIMIT = HOLD_W'(MAX_HOLD);

  // ERR_STATUS bits
  localparam int unsigned ERR_W = 5;
  localparam int unsigned ERR_STRAY = 0;
  localparam int unsigned ERR_INPUT = 1;
  localparam int unsigned ERR_TIMEOUT = 2;
  localparam int unsigned ERR_DESC = 3;
  localparam int unsigned ERR_QUEUE = 4;

  // Field positions
  localparam int unsigned WEIGHT_LSB = 8;
  localparam int unsigned FULL_OUT_BIT = 1;
  localparam int unsigned IN_USE_BIT = 8;
  localparam int unsigned COLS_LSB = 8;
  localparam int unsigned DATA_COLS_LSB = 16;
  localparam int unsigned HOLD_LSB = 16;
  localparam int unsigned LIMIT_LSB = 8;
  localparam int unsigned DEBT_LSB = 16;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTX_BUSY,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
    REG_STRAY_COUNT,
    REG_QUANTUM,
    REG_BUCKET_RATE,
    REG_BUCKET_DEPTH,
    REG_BUCKET_LEVEL,
    REG_STALL_PASSES,
    REG_LOAD_TIMEOUT,
    REG_SCHED_CTRL,
    REG_SCHED_STATUS,
    REG_SHARE_LIMIT,
    REG_SHARE_GRACE,
    REG_ABORT,
    REG_ABORT_STATUS,
    REG_PERF_CTRL,
    REG_PERF_COUNT,
    REG_PERF_CHARGED,
    REG_QUEUE_DEFICIT,
    REG_QUEUE_CFG,
    REG_QUEUE_LEVEL,
    REG_LLR_TABLE,
    REG_CODE_CTRL,
    REG_CODE_GEOM,
    REG_CODE_SLOTS,
    REG_CODE_ARITH,
    REG_CODE_TABLE
  } reg_e;

  // ---------------------------------------------------------------------------
  // Context status
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] ctx_busy;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx_busy
    assign ctx_busy[ctx] = (ctx_info_i[ctx].state != CTX_FREE);
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg_e               reg_sel;
  logic [QUEUE_W-1:0] reg_queue;
  logic [  TBL_W-1:0] reg_table;
  logic               reg_code;
  logic [ SLOT_W-1:0] reg_slot;
  logic [        2:0] reg_word;
  logic               table_area;

  assign table_area = (paddr_i[15:14] == 2'b01) || (paddr_i[15:14] == 2'b10);
  assign reg_queue  = paddr_i[2+:QUEUE_W];
  assign reg_table  = paddr_i[2+:TBL_W];
  assign reg_word   = paddr_i[4:2];
  assign reg_slot   = paddr_i[5+:SLOT_W];
  assign reg_code   = table_area ? paddr_i[15] : paddr_i[5];

  always_comb begin
    reg_sel = REG_NONE;
    if (paddr_i[1:0] == 2'b00) begin
      if (table_area) begin
        if (32'(reg_slot) < MAX_SLOTS && 32'(reg_word) < TABLE_WORDS) begin
          reg_sel = REG_CODE_TABLE;
        end
      end else if (paddr_i[15:6] == 10'h000) begin
        unique case (paddr_i[5:2])
          4'd0:    reg_sel = REG_ID;
          4'd1:    reg_sel = REG_BUILD;
          4'd2:    reg_sel = REG_CTX_BUSY;
          4'd4:    reg_sel = REG_ERR_STATUS;
          4'd5:    reg_sel = REG_IRQ_ENABLE;
          4'd6:    reg_sel = REG_STRAY_COUNT;
          4'd8:    reg_sel = REG_QUANTUM;
          4'd9:    reg_sel = REG_BUCKET_RATE;
          4'd10:   reg_sel = REG_BUCKET_DEPTH;
          4'd11:   reg_sel = REG_BUCKET_LEVEL;
          4'd12:   reg_sel = REG_STALL_PASSES;
          4'd13:   reg_sel = REG_LOAD_TIMEOUT;
          4'd14:   reg_sel = REG_SCHED_CTRL;
          4'd15:   reg_sel = REG_SCHED_STATUS;
          default: reg_sel = REG_NONE;
        endcase
      end else if (paddr_i[15:6] == 10'h001) begin
        unique case (paddr_i[5:2])
          4'd0:    reg_sel = REG_ABORT;
          4'd1:    reg_sel = REG_ABORT_STATUS;
          4'd2:    reg_sel = REG_SHARE_LIMIT;
          4'd3:    reg_sel = REG_SHARE_GRACE;
          default: reg_sel = REG_NONE;
        endcase
      end else if (paddr_i[15:6] == 10'h020) begin
        if (reg_queue == '0) begin
          reg_sel = REG_PERF_CTRL;
        end else if (32'(reg_queue) <= PERF_REGS) begin
          reg_sel = REG_PERF_COUNT;
        end
      end else if (paddr_i[15:6] == 10'h021) begin
        if ({1'b0, reg_queue} < QUEUE_LIMIT) begin
          reg_sel = REG_PERF_CHARGED;
        end
      end else if (paddr_i[15:6] == 10'h022) begin
        if ({1'b0, reg_queue} < QUEUE_LIMIT) begin
          reg_sel = REG_QUEUE_DEFICIT;
        end
      end else if (paddr_i[15:6] == 10'h004) begin
        if ({1'b0, reg_queue} < QUEUE_LIMIT) begin
          reg_sel = REG_QUEUE_CFG;
        end
      end else if (paddr_i[15:6] == 10'h005) begin
        if ({1'b0, reg_queue} < QUEUE_LIMIT) begin
          reg_sel = REG_QUEUE_LEVEL;
        end
      end else if (paddr_i[15:5] == 11'h010) begin
        reg_sel = REG_LLR_TABLE;
      end else if (paddr_i[15:6] == 10'h00C) begin
        unique case (reg_word)
          3'd0:    reg_sel = REG_CODE_CTRL;
          3'd1:    reg_sel = REG_CODE_GEOM;
          3'd2:    reg_sel = REG_CODE_SLOTS;
          3'd3:    reg_sel = REG_CODE_ARITH;
          default: reg_sel = REG_NONE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  queue_cfg_t  [NUM_QUEUES-1:0]              queue_cfg_q;
  code_cfg_t   [CODE_SLOTS-1:0]              code_cfg_q;
  logic        [LLR_TABLES-1:0][ APB_DW-1:0] llr_q;
  lane_entry_t [     LANES-1:0]              stage_q;
  sched_cfg_t                                sched_cfg_q;
  logic        [     ERR_W-1:0]              err_q;
  logic        [     ERR_W-1:0]              irq_enable_q;
  logic        [    APB_DW-1:0]              stray_count_q;
  logic                                      irq_q;
  logic                                      abort_valid_q;
  logic        [   QUEUE_W-1:0]              abort_queue_q;

  logic        [NUM_QUEUES-1:0][LEVEL_W-1:0] level;
  logic        [NUM_QUEUES-1:0]              abort_busy;
  logic        [CODE_SLOTS-1:0]              code_waiting;
  logic        [CODE_SLOTS-1:0]              code_in_use;
  logic        [NUM_QUEUES-1:0]              queue_enable;
  logic        [CODE_SLOTS-1:0]              code_enable;
  logic                                      desc_bad;
  logic                                      desc_dropped;

  assign queue_cfg_o = queue_cfg_q;
  assign code_cfg_o  = code_cfg_q;
  assign sched_cfg_o = sched_cfg_q;
  assign code_in_use = code_waiting | code_busy_i;

  for (genvar t = 0; t < LLR_TABLES; t++) begin : g_llr_out
    assign llr_tables_o[t] = llr_q[t];
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_enable
    assign queue_enable[q] = queue_cfg_q[q].enable;
  end

  for (genvar k = 0; k < CODE_SLOTS; k++) begin : g_code_enable
    assign code_enable[k] = code_cfg_q[k].enable;
  end

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  code_cfg_t               sel_code_cfg;
  logic                    sel_in_use;
  logic                    code_locked;
  logic                    ctrl_locked;
  logic                    slots_bad;
  logic                    llr_sign_ok;
  logic                    write_error;
  logic                    access_error;
  logic      [QUEUE_W-1:0] abort_queue;
  logic      [NSLOT_W-1:0] write_slots;
  logic      [ HOLD_W-1:0] write_hold;

  assign sel_code_cfg = code_cfg_q[reg_code];
  assign sel_in_use = code_in_use[reg_code];
  assign code_locked = sel_code_cfg.enable || sel_in_use;
  assign ctrl_locked  = sel_in_use && ((sel_code_cfg.enable && !pwdata_i[0])
                                       || (sel_code_cfg.full_out != pwdata_i[FULL_OUT_BIT]));

  assign write_slots = pwdata_i[NSLOT_W-1:0];
  assign write_hold = pwdata_i[HOLD_LSB+:HOLD_W];
  assign slots_bad    = (write_slots == '0) || (write_slots > SLOTS_LIMIT) || (write_hold > HOLD_LIMIT);
  assign llr_sign_ok = (pwdata_i & LLR_SIGN_MASK) == LLR_SIGN_RULE;
  assign abort_queue = pwdata_i[QUEUE_W-1:0];

  always_comb begin
    write_error = (pstrb_i != 4'hF);
    unique case (reg_sel)
      REG_ID, REG_BUILD, REG_CTX_BUSY, REG_STRAY_COUNT, REG_BUCKET_LEVEL, REG_SCHED_STATUS,
      REG_ABORT_STATUS, REG_QUEUE_LEVEL, REG_PERF_COUNT, REG_PERF_CHARGED, REG_QUEUE_DEFICIT:
      write_error = 1'b1;
      REG_LLR_TABLE: if (!llr_sign_ok) write_error = 1'b1;
      REG_QUEUE_CFG: if (pwdata_i[WEIGHT_LSB+:WEIGHT_W] == '0) write_error = 1'b1;
      REG_ABORT: if ({1'b0, abort_queue} >= QUEUE_LIMIT) write_error = 1'b1;
      REG_CODE_CTRL: if (ctrl_locked) write_error = 1'b1;
      REG_CODE_SLOTS: if (slots_bad || code_locked) write_error = 1'b1;
      REG_CODE_GEOM, REG_CODE_ARITH, REG_CODE_TABLE: begin
        if (code_locked) write_error = 1'b1;
      end
      default: ;
    endcase
  end

  assign access_error = (reg_sel == REG_NONE) || (pwrite_i && write_error);

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  logic       [ APB_DW-1:0] read_value;
  queue_cfg_t               sel_queue_cfg;
  logic       [LEVEL_W-1:0] sel_level;
  logic       [ PERF_W-1:0] sel_charged;
  logic       [ PERF_W-1:0] sel_deficit;
  logic       [ PERF_W-1:0] sel_count;

  always_comb begin
    sel_queue_cfg = '0;
    sel_level     = '0;
    sel_charged   = '0;
    sel_deficit   = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (reg_queue == QUEUE_W'(q)) begin
        sel_queue_cfg = queue_cfg_q[q];
        sel_level     = level[q];
        sel_charged   = charged_i[q];
        sel_deficit   = deficit_i[q];
      end
    end
  end

  // PERF_CYCLES is word 1 of the counter block
  always_comb begin
    sel_count = '0;
    for (int r = 0; r < PERF_REGS; r++) begin
      if (reg_queue == QUEUE_W'(r + 1)) begin
        sel_count = perf_i[r*PERF_W+:PERF_W];
      end
    end
  end

  always_comb begin
    read_value = '0;
    unique case (reg_sel)
      REG_ID:            read_value = ID_VALUE;
      REG_BUILD:         read_value = BUILD_VALUE;
      REG_CTX_BUSY:      read_value[NUM_CTX-1:0] = ctx_busy;
      REG_ERR_STATUS:    read_value[ERR_W-1:0] = err_q;
      REG_IRQ_ENABLE:    read_value[ERR_W-1:0] = irq_enable_q;
      REG_STRAY_COUNT:   read_value = stray_count_q;
      REG_QUANTUM:       read_value[QUANTUM_W-1:0] = sched_cfg_q.quantum;
      REG_BUCKET_RATE:   read_value[TOKEN_W-1:0] = sched_cfg_q.bucket_rate;
      REG_BUCKET_DEPTH:  read_value[TOKEN_W-1:0] = sched_cfg_q.bucket_depth;
      REG_BUCKET_LEVEL:  read_value = APB_DW'($signed(tokens_i));
      REG_STALL_PASSES:  read_value[STALL_W-1:0] = sched_cfg_q.stall_passes;
      REG_LOAD_TIMEOUT:  read_value[TIMEOUT_W-1:0] = sched_cfg_q.load_timeout;
      REG_SCHED_CTRL:    read_value[0] = sched_cfg_q.reserve;
      REG_SCHED_STATUS:  read_value[0] = reserve_effect_i;
      REG_SHARE_LIMIT: begin
        read_value[SHARE_LIMIT_W-1:0]       = sched_cfg_q.credit_limit;
        read_value[DEBT_LSB+:SHARE_LIMIT_W] = sched_cfg_q.debt_limit;
      end
      REG_SHARE_GRACE:   read_value[GRACE_W-1:0] = sched_cfg_q.grace;
      REG_ABORT_STATUS:  read_value[NUM_QUEUES-1:0] = abort_busy;
      REG_QUEUE_CFG: begin
        read_value[0]                    = sel_queue_cfg.enable;
        read_value[1]                    = sel_queue_cfg.latency;
        read_value[WEIGHT_LSB+:WEIGHT_W] = sel_queue_cfg.weight;
      end
      REG_QUEUE_LEVEL:   read_value[LEVEL_W-1:0] = sel_level;
      REG_PERF_COUNT:    read_value = sel_count;
      REG_PERF_CHARGED:  read_value = sel_charged;
      REG_QUEUE_DEFICIT: read_value = sel_deficit;
      REG_LLR_TABLE:     read_value = llr_q[reg_table];
      REG_CODE_CTRL: begin
        read_value[0]            = sel_code_cfg.enable;
        read_value[FULL_OUT_BIT] = sel_code_cfg.full_out;
        read_value[IN_USE_BIT]   = sel_in_use;
      end
      REG_CODE_GEOM: begin
        read_value[ROW_W-1:0]            = sel_code_cfg.rows;
        read_value[COLS_LSB+:COL_W]      = sel_code_cfg.cols;
        read_value[DATA_COLS_LSB+:COL_W] = sel_code_cfg.data_cols;
      end
      REG_CODE_SLOTS: begin
        read_value[NSLOT_W-1:0]      = sel_code_cfg.slots;
        read_value[HOLD_LSB+:HOLD_W] = sel_code_cfg.hold;
      end
      REG_CODE_ARITH: begin
        read_value[ARITH_W-1:0]        = sel_code_cfg.offset;
        read_value[LIMIT_LSB+:ARITH_W] = sel_code_cfg.limit;
      end
      default:           read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB transfer control
  // ---------------------------------------------------------------------------
  // A transfer is decoded in the first cycle it is seen with psel_i high and
  // answered one cycle later, which is the access phase of a normal transfer.
  // Word 4 of CODE_TABLE is posted to the sequencer. Only a later table read,
  // word 4 write or CODE_CTRL write waits for its grant, so the enable never
  // changes under a table write.
  logic                     pready_q;
  logic                     pslverr_q;
  logic        [APB_DW-1:0] prdata_q;
  logic                     ctab_req_q;
  logic                     ctab_write_q;
  logic                     ctab_code_q;
  logic        [SLOT_W-1:0] ctab_slot_q;
  slot_entry_t              ctab_wdata_q;
  logic                     read_wait_q;
  logic        [       2:0] read_word_q;
  logic                     posted_wait;
  logic                     start;
  logic                     reg_write;
  logic                     table_read;
  logic                     table_commit;
  logic                     table_stage;

  assign posted_wait = ctab_req_q && ((reg_sel == REG_CODE_CTRL) || ((reg_sel == REG_CODE_TABLE)
                                       && (!pwrite_i || reg_word == 3'(LANES))));

  assign start = psel_i && !pready_q && !read_wait_q && !posted_wait;
  assign reg_write = start && pwrite_i && !access_error;
  assign table_read = start && !pwrite_i && !access_error && (reg_sel == REG_CODE_TABLE);
  assign table_commit = reg_write && (reg_sel == REG_CODE_TABLE) && (reg_word == 3'(LANES));
  assign table_stage = reg_write && (reg_sel == REG_CODE_TABLE) && (32'(reg_word) < LANES);

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      read_wait_q <= 1'b0;
      read_word_q <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;

      if (start && !table_read) begin
        pready_q  <= 1'b1;
        pslverr_q <= access_error;
        prdata_q  <= (pwrite_i || access_error) ? '0 : read_value;
      end

      if (table_read) begin
        read_wait_q <= 1'b1;
        read_word_q <= reg_word;
      end

      if (read_wait_q && ctab_rvalid_i) begin
        read_wait_q <= 1'b0;
        pready_q    <= 1'b1;
        prdata_q    <= '0;
        if (read_word_q == 3'(LANES)) begin
          prdata_q[COL_W-1:0] <= ctab_rdata_i.col;
          prdata_q[COL_W]     <= ctab_rdata_i.col_first;
          prdata_q[COL_W+1]   <= ctab_rdata_i.col_last;
        end else begin
          prdata_q[LANE_W-1:0] <= ctab_rdata_i.lane[read_word_q[1:0]];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code table port
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctab_req_q   <= 1'b0;
      ctab_write_q <= 1'b0;
      ctab_code_q  <= 1'b0;
      ctab_slot_q  <= '0;
      ctab_wdata_q <= '0;
      stage_q      <= '0;
    end else begin
      if (ctab_req_q && ctab_gnt_i) begin
        ctab_req_q <= 1'b0;
      end

      if (table_stage) begin
        stage_q[reg_word[1:0]] <= pwdata_i[LANE_W-1:0];
      end

      if (table_read || table_commit) begin
        ctab_req_q   <= 1'b1;
        ctab_write_q <= table_commit;
        ctab_code_q  <= reg_code;
        ctab_slot_q  <= reg_slot;
      end

      if (table_commit) begin
        ctab_wdata_q.col_last  <= pwdata_i[COL_W+1];
        ctab_wdata_q.col_first <= pwdata_i[COL_W];
        ctab_wdata_q.col       <= pwdata_i[COL_W-1:0];
        ctab_wdata_q.lane      <= stage_q;
      end
    end
  end

  assign ctab_req_o   = ctab_req_q;
  assign ctab_write_o = ctab_write_q;
  assign ctab_code_o  = ctab_code_q;
  assign ctab_slot_o  = ctab_slot_q;
  assign ctab_wdata_o = ctab_wdata_q;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_cfg_q[q].enable  <= 1'b0;
        queue_cfg_q[q].latency <= 1'b0;
        queue_cfg_q[q].weight  <= WEIGHT_RESET;
      end
      for (int t = 0; t < LLR_TABLES; t++) begin
        llr_q[t] <= LLR_RESET;
      end
      code_cfg_q               <= '0;
      sched_cfg_q.quantum      <= QUANTUM_RESET;
      sched_cfg_q.bucket_rate  <= '0;
      sched_cfg_q.bucket_depth <= '0;
      sched_cfg_q.bucket_fill  <= 1'b0;
      sched_cfg_q.stall_passes <= '0;
      sched_cfg_q.load_timeout <= TIMEOUT_RESET;
      sched_cfg_q.reserve      <= 1'b1;
      sched_cfg_q.credit_limit <= CREDIT_LIMIT_RESET;
      sched_cfg_q.debt_limit   <= DEBT_LIMIT_RESET;
      sched_cfg_q.grace        <= GRACE_RESET;
    end else if (reg_write) begin
      sched_cfg_q.bucket_fill <= (reg_sel == REG_BUCKET_DEPTH);
      unique case (reg_sel)
        REG_QUEUE_CFG: begin
          for (int q = 0; q < NUM_QUEUES; q++) begin
            if (reg_queue == QUEUE_W'(q)) begin
              queue_cfg_q[q].enable  <= pwdata_i[0];
              queue_cfg_q[q].latency <= pwdata_i[1];
              queue_cfg_q[q].weight  <= pwdata_i[WEIGHT_LSB+:WEIGHT_W];
            end
          end
        end
        REG_LLR_TABLE:    llr_q[reg_table] <= pwdata_i;
        REG_CODE_CTRL: begin
          code_cfg_q[reg_code].enable   <= pwdata_i[0];
          code_cfg_q[reg_code].full_out <= pwdata_i[FULL_OUT_BIT];
        end
        REG_CODE_GEOM: begin
          code_cfg_q[reg_code].rows      <= pwdata_i[ROW_W-1:0];
          code_cfg_q[reg_code].cols      <= pwdata_i[COLS_LSB+:COL_W];
          code_cfg_q[reg_code].data_cols <= pwdata_i[DATA_COLS_LSB+:COL_W];
        end
        REG_CODE_SLOTS: begin
          code_cfg_q[reg_code].slots <= write_slots;
          code_cfg_q[reg_code].hold  <= write_hold;
        end
        REG_CODE_ARITH: begin
          code_cfg_q[reg_code].offset <= pwdata_i[ARITH_W-1:0] & ARITH_MASK;
          code_cfg_q[reg_code].limit  <= pwdata_i[LIMIT_LSB+:ARITH_W] & ARITH_MASK;
        end
        REG_QUANTUM:      sched_cfg_q.quantum <= pwdata_i[QUANTUM_W-1:0];
        REG_BUCKET_RATE:  sched_cfg_q.bucket_rate <= pwdata_i[TOKEN_W-1:0];
        REG_BUCKET_DEPTH: sched_cfg_q.bucket_depth <= pwdata_i[TOKEN_W-1:0];
        REG_STALL_PASSES: sched_cfg_q.stall_passes <= pwdata_i[STALL_W-1:0];
        REG_LOAD_TIMEOUT: sched_cfg_q.load_timeout <= pwdata_i[TIMEOUT_W-1:0];
        REG_SCHED_CTRL:   sched_cfg_q.reserve <= pwdata_i[0];
        REG_SHARE_LIMIT: begin
          sched_cfg_q.credit_limit <= pwdata_i[SHARE_LIMIT_W-1:0];
          sched_cfg_q.debt_limit   <= pwdata_i[DEBT_LSB+:SHARE_LIMIT_W];
        end
        REG_SHARE_GRACE:  sched_cfg_q.grace <= pwdata_i[GRACE_W-1:0];
        default:          ;
      endcase
    end else begin
      sched_cfg_q.bucket_fill <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queues
  // ---------------------------------------------------------------------------
  qld_queues #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_queues (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_valid_i  (desc_valid_i),
      .desc_ready_o  (desc_ready_o),
      .desc_i        (desc_i),
      .desc_full_o   (desc_full_o),
      .queue_enable_i(queue_enable),
      .code_enable_i (code_enable),
      .desc_bad_o    (desc_bad),
      .desc_dropped_o(desc_dropped),
      .head_valid_o  (head_valid_o),
      .head_desc_o   (head_desc_o),
      .head_seq_o    (head_seq_o),
      .head_reason_o (head_reason_o),
      .head_pop_i    (head_pop_i),
      .abort_valid_i (abort_valid_q),
      .abort_queue_i (abort_queue_q),
      .record_valid_i(record_valid_i),
      .record_queue_i(record_queue_i),
      .abort_busy_o  (abort_busy),
      .level_o       (level),
      .code_waiting_o(code_waiting)
  );

  // ---------------------------------------------------------------------------
  // Queue abort
  // ---------------------------------------------------------------------------
  // The abort pulse is registered, so it falls in the cycle in which pready_o
  // answers the ABORT write. The queues mark their entries in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_queue_q <= '0;
    end else begin
      abort_valid_q <= reg_write && (reg_sel == REG_ABORT);
      if (reg_write && (reg_sel == REG_ABORT)) begin
        abort_queue_q <= abort_queue;
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_queue_o = abort_queue_q;

  // ---------------------------------------------------------------------------
  // Error status and interrupt
  // ---------------------------------------------------------------------------
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic [ERR_W-1:0] err_d;
  logic [ERR_W-1:0] irq_enable_d;

  always_comb begin
    err_set              = '0;
    err_set[ERR_STRAY]   = stray_i;
    err_set[ERR_INPUT]   = load_end_valid_i && (load_end_reason_i == REASON_INPUT);
    err_set[ERR_TIMEOUT] = load_end_valid_i && (load_end_reason_i == REASON_TIMEOUT);
    err_set[ERR_DESC]    = desc_bad;
    err_set[ERR_QUEUE]   = desc_dropped;
  end

  assign err_clear = (reg_write && (reg_sel == REG_ERR_STATUS)) ? pwdata_i[ERR_W-1:0] : '0;
  assign err_d = (err_q & ~err_clear) | err_set;
  assign irq_enable_d = (reg_write && (reg_sel == REG_IRQ_ENABLE)) ? pwdata_i[ERR_W-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      irq_enable_q  <= '0;
      irq_q         <= 1'b0;
      stray_count_q <= '0;
    end else begin
      err_q        <= err_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(err_d & irq_enable_d);
      if (stray_i) begin
        stray_count_q <= stray_count_q + 1'b1;
      end
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Counter control
  // ---------------------------------------------------------------------------
  logic perf_snapshot_q;
  logic perf_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_snapshot_q <= 1'b0;
      perf_clear_q    <= 1'b0;
    end else begin
      perf_snapshot_q <= reg_write && (reg_sel == REG_PERF_CTRL) && pwdata_i[0];
      perf_clear_q    <= reg_write && (reg_sel == REG_PERF_CTRL) && pwdata_i[1];
    end
  end

  assign perf_snapshot_o = perf_snapshot_q;
  assign perf_clear_o    = perf_clear_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // pprot_i carries no meaning here, and penable_i is implied by the one-cycle
  // response after the decode cycle
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, penable_i};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic ctab_stall;
  assign ctab_stall = ctab_req_o && !ctab_gnt_i;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check_queue
    `QLD_ASSERT(a_weight_nonzero, queue_cfg_q[q].weight != '0)
  end

  `QLD_ASSERT(a_ready_in_access, pready_q |-> psel_i && penable_i)
  `QLD_ASSERT(a_ctab_held, ctab_stall |=> ctab_req_o)
  `QLD_ASSERT(a_ctab_stable, ctab_stall |=> $stable({ctab_write_o, ctab_code_o, ctab_slot_o}))
  `QLD_ASSERT(a_ctab_data_stable, ctab_stall |=> $stable(ctab_wdata_o))
  `QLD_ASSERT(a_rvalid_expected, ctab_rvalid_i |-> read_wait_q)
  `QLD_ASSERT(a_no_write_enabled, ctab_req_o && ctab_write_o |-> !code_cfg_q[ctab_code_o].enable)
  `QLD_ASSERT(a_abort_one_cycle, abort_valid_o |=> !abort_valid_o)
  `QLD_ASSERT(a_abort_in_range, abort_valid_o |-> {1'b0, abort_queue_o} < QUEUE_LIMIT)
  `QLD_ASSERT(a_fill_with_ready, sched_cfg_o.bucket_fill |-> pready_o && !pslverr_o)
  `QLD_ASSERT(a_irq_matches, irq_o == |(err_q & irq_enable_q))
  `QLD_ASSERT_KNOWN(a_pready_known, pready_o)
  `QLD_ASSERT_KNOWN(a_irq_known, irq_o)
  `QLD_COVER(c_table_wait, ctab_req_o && !ctab_gnt_i)
  `QLD_COVER(c_posted_wait, psel_i && !pready_q && posted_wait)
  `QLD_COVER(c_in_use_refused, start && pwrite_i && code_locked && (reg_sel == REG_CODE_TABLE))
  `QLD_COVER(c_clear_with_event, (err_clear & err_set) != '0)

endmodule
