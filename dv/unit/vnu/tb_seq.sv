// =============================================================================
// tb_seq.sv : qld_seq issue, hold bubbles and chasing into qld_vnu
// =============================================================================

module tb_seq;
  import qld_pkg::*;

  localparam int unsigned Z = 16;
  localparam int unsigned MSG_W = 5;
  localparam int unsigned NUM_CTX = 2;
  localparam time PERIOD = 10ns;
  localparam int HOLDS = MAX_HOLD + 1;
  localparam int PHASES = HOLDS * HOLDS;
  localparam int PASSES = 14;
  localparam int MAX_SHOW = 10;
  localparam int WATCHDOG = 200000;

  // Cycles from issue to the c2v at qld_vnu, and from the flips to the pass
  // result of qld_cnu, which this bench stands in for
  localparam int C2V_DELAY = ST_INV;
  localparam int RESULT_DELAY = ST_RESULT - ST_FLIPS;

  // Start modes of a pass
  typedef enum int {
    START_AT_READY,
    START_AFTER_GAP,
    START_SELF_LOOP
  } start_mode_e;

  // Load modes of a chased pass
  typedef enum int {
    LOAD_FULL_RATE,
    LOAD_HALF_RATE,
    LOAD_THIRD_RATE,
    LOAD_PAUSE
  } load_mode_e;

  typedef struct {
    pass_cmd_t   cmd;
    start_mode_e mode;
    load_mode_e  load;
    int          gap;
  } request_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                               ctab_req;
  logic                                               ctab_write;
  logic                                               ctab_code;
  logic        [    SLOT_W-1:0]                       ctab_slot;
  slot_entry_t                                        ctab_wdata;
  logic                                               ctab_gnt;
  logic                                               ctab_rvalid;
  slot_entry_t                                        ctab_rdata;
  code_cfg_t   [CODE_SLOTS-1:0]                       code_cfg;
  logic                                               pass_start;
  pass_cmd_t                                          pass_cmd;
  logic                                               seq_ready;
  logic                                               seq_ready_next;
  logic        [   NUM_CTX-1:0][COL_W-1:0]            load_cols;
  logic                                               f_load;
  fsrc_e                                              f_src;
  slot_meta_t                                         slot;
  logic                                               give_up;
  logic                                               abandon_valid;
  tag_t                                               abandon_tag;

  slot_meta_t                                         c2v_meta;
  logic        [     LANES-1:0][    Z-1:0][MSG_W-1:0] c2v;
  logic        [         Z-1:0][LLR_W-1:0]            chan;
  slot_meta_t                                         v2c_meta;
  logic                                               hd_wr_valid;
  tag_t                                               hd_wr_tag;
  logic        [     COL_W-1:0]                       hd_wr_addr;
  logic                                               flips_valid;

  // Values are checked by the qld_vnu testbench, timing here
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     LANES-1:0][    Z-1:0][  MSG_W:0] v2c;
  logic        [         Z-1:0]                       hd_wr_data;
  logic        [   COUNT_W-1:0]                       flips;
  /* verilator lint_on UNUSEDSIGNAL */

  qld_seq #(
      .NUM_CTX(NUM_CTX)
  ) u_seq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctab_req_i      (ctab_req),
      .ctab_write_i    (ctab_write),
      .ctab_code_i     (ctab_code),
      .ctab_slot_i     (ctab_slot),
      .ctab_wdata_i    (ctab_wdata),
      .ctab_gnt_o      (ctab_gnt),
      .ctab_rvalid_o   (ctab_rvalid),
      .ctab_rdata_o    (ctab_rdata),
      .code_cfg_i      (code_cfg),
      .pass_start_i    (pass_start),
      .pass_cmd_i      (pass_cmd),
      .seq_ready_o     (seq_ready),
      .seq_ready_next_o(seq_ready_next),
      .load_cols_i     (load_cols),
      .f_load_o        (f_load),
      .f_src_o         (f_src),
      .slot_o          (slot),
      .give_up_o       (give_up),
      .abandon_valid_o (abandon_valid),
      .abandon_tag_o   (abandon_tag)
  );

  qld_vnu #(
      .Z    (Z),
      .MSG_W(MSG_W)
  ) u_vnu (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .code_cfg_i        (code_cfg),
      .chan_rdata_i      (chan),
      .c2v_meta_i        (c2v_meta),
      .c2v_i             (c2v),
      .v2c_meta_o        (v2c_meta),
      .v2c_o             (v2c),
      .hd_wr_valid_o     (hd_wr_valid),
      .hd_wr_tag_o       (hd_wr_tag),
      .hd_wr_addr_o      (hd_wr_addr),
      .hd_wr_data_o      (hd_wr_data),
      .pass_flips_valid_o(flips_valid),
      .pass_flips_o      (flips)
  );

  // ---------------------------------------------------------------------------
  // Pipeline stand-in between the two
  // ---------------------------------------------------------------------------
  // The channel word depends on the column only, as the channel RAM would give
  slot_meta_t meta_pipe_q[C2V_DELAY];
  logic [31:0] noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < C2V_DELAY; i++) meta_pipe_q[i] <= '0;
      noise_q <= 32'h1234_5678;
    end else begin
      meta_pipe_q[0] <= slot;
      for (int i = 1; i < C2V_DELAY; i++) meta_pipe_q[i] <= meta_pipe_q[i-1];
      noise_q <= {noise_q[30:0], noise_q[31] ^ noise_q[21] ^ noise_q[1] ^ noise_q[0]};
    end
  end

  always_comb begin
    c2v_meta = meta_pipe_q[C2V_DELAY-1];
    for (int j = 0; j < int'(Z); j++) begin
      chan[j] = LLR_W'(int'(meta_pipe_q[0].col) * 7 + j);
      for (int l = 0; l < int'(LANES); l++) begin
        c2v[l][j] = noise_q[(j+l)%32] ? MSG_W'(j + l) : MSG_W'(-(j + 3 * l));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Random source (splitmix64)
  // ---------------------------------------------------------------------------
  longint unsigned rng_state = 64'd296;

  function automatic longint unsigned next_random();
    longint unsigned value;
    rng_state = rng_state + 64'h9e37_79b9_7f4a_7c15;
    value = rng_state;
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic int below(int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void report(bit ok, int cycle, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_SHOW) $display("seq cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Code tables
  // ---------------------------------------------------------------------------
  slot_entry_t table_copy [CODE_SLOTS] [MAX_SLOTS];
  int          table_slots[CODE_SLOTS];
  int          table_cols [CODE_SLOTS];
  int          table_hold [CODE_SLOTS];

  // Columns take 1 to hold + 1 slots, often the most. A full table ends with
  // a column cut short so that it has exactly MAX_SLOTS slots.
  function automatic void make_table(bit code, int hold, bit full);
    int slots = 0;
    int col = 0;
    int target = full ? int'(MAX_SLOTS) : between(2, 48);
    while (slots < target && col < int'(MAX_COLS)) begin
      int span = below(2) == 0 ? hold + 1 : between(1, hold + 1);
      if (slots + span > target) span = target - slots;
      for (int s = 0; s < span; s++) begin
        slot_entry_t entry;
        entry = slot_entry_t'($bits(slot_entry_t)'({next_random(), next_random(), next_random()}));
        entry.col = COL_W'(col);
        entry.col_first = s == 0;
        entry.col_last = s == span - 1;
        for (int l = 0; l < int'(LANES); l++) entry.lane[l].valid = below(5) != 0;
        table_copy[code][slots+s] = entry;
      end
      slots += span;
      col++;
    end
    table_slots[code] = slots;
    table_cols[code]  = col;
    table_hold[code]  = hold;
  endfunction

  task automatic write_table(bit code);
    for (int s = 0; s < table_slots[code]; s++) begin
      ctab_req   = 1'b1;
      ctab_write = 1'b1;
      ctab_code  = code;
      ctab_slot  = SLOT_W'(s);
      ctab_wdata = table_copy[code][s];
      #1ns;
      report(ctab_gnt === 1'b1, s, "table write not granted while idle");
      @(negedge clk);
    end
    ctab_req = 1'b0;
    for (int s = 0; s < table_slots[code]; s++) begin
      ctab_req   = 1'b1;
      ctab_write = 1'b0;
      ctab_code  = code;
      ctab_slot  = SLOT_W'(s);
      @(negedge clk);
      ctab_req = 1'b0;
      report(ctab_rvalid === 1'b1 && ctab_rdata === table_copy[code][s], s, $sformatf(
             "code %0d slot %0d reads back wrong", code, s));
    end
    ctab_req   = 1'b0;
    ctab_write = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference issue
  // ---------------------------------------------------------------------------
  // Every slot must leave the hold after all slots issued before it. exit_at
  // is the latest issue cycle plus hold of any slot so far.
  bit         ref_active;
  /* verilator lint_off UNUSEDSIGNAL */
  pass_cmd_t  ref_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  int         ref_index;
  int         ref_bubbles;
  int         ref_run;
  int         ref_max_run;
  bit         ref_in_column;
  int         exit_at;
  slot_meta_t expected_slot;
  bit         expected_abandon;
  int         hold_bubbles;

  // Statistics that the run must reach
  int         back_to_back     [HOLDS] [HOLDS];
  int         turnaround       [HOLDS];
  int         give_up_spread;
  int         give_up_in_row;
  int         chase_complete;
  int         chase_split;
  int         full_passes;

  function automatic slot_meta_t closing_slot();
    slot_meta_t meta = '0;
    meta.valid      = 1'b1;
    meta.tag        = ref_cmd.tag;
    meta.code       = ref_cmd.code;
    meta.pass       = ref_cmd.pass;
    meta.pass_first = ref_index == 0;
    meta.pass_last  = 1'b1;
    meta.s_take_b   = ref_cmd.s_take_b && ref_index == 0;
    meta.col_first  = 1'b1;
    meta.col_last   = 1'b1;
    return meta;
  endfunction

  function automatic slot_meta_t table_slot(slot_entry_t entry);
    slot_meta_t meta = '0;
    meta.valid      = 1'b1;
    meta.tag        = ref_cmd.tag;
    meta.code       = ref_cmd.code;
    meta.pass       = ref_cmd.pass;
    meta.pass_first = ref_index == 0;
    meta.pass_last  = ref_index == table_slots[ref_cmd.code] - 1;
    meta.s_take_b   = ref_cmd.s_take_b && ref_index == 0;
    meta.col_first  = entry.col_first;
    meta.col_last   = entry.col_last;
    meta.col        = entry.col;
    meta.lane       = entry.lane;
    return meta;
  endfunction

  // Inputs of cycle now give the slot of cycle now + 1
  function automatic void reference_step(int now);
    int          hold;
    slot_entry_t entry;
    int          written;

    expected_slot    = '0;
    expected_abandon = 1'b0;
    if (pass_start && seq_ready) begin
      ref_active    = 1'b1;
      ref_cmd       = pass_cmd;
      ref_index     = 0;
      ref_bubbles   = 0;
      ref_run       = 0;
      ref_max_run   = 0;
      ref_in_column = 1'b0;
    end
    if (!ref_active) return;

    hold    = table_hold[ref_cmd.code];
    entry   = table_copy[ref_cmd.code][ref_index];
    written = int'(load_cols[ref_cmd.tag.ctx]);
    if (now + 1 + hold <= exit_at) begin
      hold_bubbles++;
    end else if (ref_cmd.chase && !ref_in_column && int'(entry.col) >= written) begin
      if (ref_bubbles == int'(CHASE_LIMIT)) begin
        expected_slot    = closing_slot();
        expected_abandon = 1'b1;
        exit_at          = now + 1 + hold;
        ref_active       = 1'b0;
        if (ref_max_run < int'(CHASE_LIMIT)) give_up_spread++;
        else give_up_in_row++;
      end else begin
        ref_bubbles++;
        ref_run++;
        if (ref_run > ref_max_run) ref_max_run = ref_run;
      end
    end else begin
      expected_slot = table_slot(entry);
      exit_at       = now + 1 + hold;
      ref_run       = 0;
      if (ref_cmd.chase && ref_in_column) chase_split++;
      ref_in_column = !entry.col_last;
      ref_index++;
      if (ref_index == table_slots[ref_cmd.code]) begin
        ref_active = 1'b0;
        if (ref_cmd.chase) chase_complete++;
        if (table_slots[ref_cmd.code] == int'(MAX_SLOTS)) full_passes++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Downstream expectations
  // ---------------------------------------------------------------------------
  slot_meta_t v2c_due          [int];
  int         flips_due        [int];
  int         last_slot_cycle;
  int         last_flips_cycle;
  int         passes_ended;
  int         flips_seen;
  int         loop_hold;

  function automatic void check_downstream(int now);
    report(v2c_meta.valid === v2c_due.exists(now), now, "v2c valid");
    if (v2c_due.exists(now)) begin
      report(v2c_meta === v2c_due[now], now, "v2c meta");
      report(
          hd_wr_valid === v2c_due[now].col_last && hd_wr_addr === v2c_due[now].col
             && hd_wr_tag === v2c_due[now].tag,
          now, "hard-decision write");
      v2c_due.delete(now);
    end else begin
      report(hd_wr_valid === 1'b0, now, "hard-decision write valid");
    end
    report(flips_valid === flips_due.exists(now), now, "pass flips valid");
    if (flips_valid === 1'b1) begin
      last_flips_cycle = now;
      flips_seen++;
    end
    if (flips_due.exists(now)) flips_due.delete(now);
  endfunction

  function automatic void note_slot(int now);
    int hold;
    if (slot.valid !== 1'b1) return;
    hold = table_hold[slot.code];
    if (slot.pass_first && last_slot_cycle >= 0 && loop_hold >= 0) begin
      turnaround[loop_hold] = now - last_slot_cycle;
      report(turnaround[loop_hold] == 14 + loop_hold, now, $sformatf(
             "hold %0d turnaround %0d", loop_hold, turnaround[loop_hold]));
      loop_hold = -1;
    end
    v2c_due[now+ST_V2C+hold] = slot;
    if (slot.pass_last) begin
      flips_due[now+ST_FLIPS+hold] = 1;
      last_slot_cycle = now;
      passes_ended++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pass requests and load progress
  // ---------------------------------------------------------------------------
  request_t   requests     [$];
  request_t   current;
  bit         have_current;
  int         ready_since;
  int         chase_ctx;
  bit         chase_code;
  int         load_finish;
  load_mode_e chase_load;
  int         load_tick;
  int         pause_at;

  // A self-loop runs the context and code of the pass before it again
  function automatic void queue_phase_passes();
    request_t previous;
    for (int p = 0; p < PASSES; p++) begin
      request_t request;
      request.cmd          = '0;
      request.cmd.tag.ctx  = CTX_W'(below(int'(NUM_CTX)));
      request.cmd.tag.gen  = GEN_W'(next_random());
      request.cmd.code     = below(2) == 1;
      request.cmd.s_take_b = below(2) == 1;
      request.mode         = p == 0 ? START_AFTER_GAP : start_mode_e'(below(3));
      request.load         = load_mode_e'(below(4));
      request.gap          = between(1, 6);
      if (request.mode == START_SELF_LOOP) begin
        request.cmd.tag  = previous.cmd.tag;
        request.cmd.code = previous.cmd.code;
      end
      if (request.mode != START_SELF_LOOP && below(4) == 0) begin
        request.cmd.chase = 1'b1;
        request.cmd.pass  = '0;
        request.cmd.f_src = FSRC_NONE;
      end else begin
        request.cmd.pass  = ITER_W'(between(0, 40));
        request.cmd.f_src = fsrc_e'(below(3));
      end
      requests.push_back(request);
      previous = request;
    end
  endfunction

  // A self-loop starts as qld_sched would: the cycle after the pass result,
  // which follows the flips of the pass before by RESULT_DELAY cycles
  function automatic bit may_start(int now);
    if (!have_current || !seq_ready) return 1'b0;
    case (current.mode)
      START_AT_READY: return 1'b1;
      START_AFTER_GAP: return now - ready_since >= current.gap;
      default: return flips_seen == passes_ended && now >= last_flips_cycle + RESULT_DELAY + 1;
    endcase
  endfunction

  // The chased context gains written columns at the rate of its load mode,
  // and its load completes once the chased pass ends
  function automatic void advance_load();
    if (load_finish >= 0) begin
      load_cols[load_finish] = COL_W'(table_cols[chase_code]);
      load_finish = -1;
    end
    if (chase_ctx < 0) return;
    load_tick++;
    case (chase_load)
      LOAD_FULL_RATE:  load_cols[chase_ctx] = load_cols[chase_ctx] + 1'b1;
      LOAD_HALF_RATE:  if (load_tick % 2 == 0) load_cols[chase_ctx] = load_cols[chase_ctx] + 1'b1;
      LOAD_THIRD_RATE: if (load_tick % 3 == 0) load_cols[chase_ctx] = load_cols[chase_ctx] + 1'b1;
      default: begin
        if (int'(load_cols[chase_ctx]) < pause_at || load_tick > pause_at + int'(CHASE_LIMIT) + 8) begin
          load_cols[chase_ctx] = load_cols[chase_ctx] + 1'b1;
        end
      end
    endcase
    if (int'(load_cols[chase_ctx]) > table_cols[chase_code]) begin
      load_cols[chase_ctx] = COL_W'(table_cols[chase_code]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  int now;

  task automatic run_passes();
    int idle = 0;
    while (requests.size() != 0 || have_current || ref_active || idle < 24) begin
      @(negedge clk);
      now++;

      // Outputs of this cycle
      report(slot === expected_slot, now, $sformatf(
             "slot valid %0b col %0d, expected valid %0b col %0d",
             slot.valid,
             slot.col,
             expected_slot.valid,
             expected_slot.col
             ));
      report(abandon_valid === expected_abandon, now, "abandon valid");
      if (expected_abandon) report(abandon_tag === ref_cmd.tag, now, "abandon tag");
      report(seq_ready === !ref_active, now, "seq_ready_o");
      note_slot(now);
      check_downstream(now);

      // Inputs of this cycle
      if (!have_current && requests.size() != 0) begin
        current      = requests.pop_front();
        have_current = 1'b1;
        ready_since  = now;
      end
      if (!seq_ready) ready_since = now;

      pass_start = may_start(now);
      pass_cmd   = have_current ? current.cmd : '0;
      advance_load();
      if (pass_start) begin
        have_current = 1'b0;
        if (current.mode == START_SELF_LOOP) loop_hold = table_hold[current.cmd.code];
        if (current.mode == START_AT_READY && slot.valid && slot.pass_last) begin
          back_to_back[table_hold[slot.code]][table_hold[current.cmd.code]]++;
        end
        if (current.cmd.chase) begin
          chase_ctx            = int'(current.cmd.tag.ctx);
          chase_code           = current.cmd.code;
          chase_load           = current.load;
          load_tick            = 0;
          pause_at             = between(2, 6);
          load_cols[chase_ctx] = COL_W'(1);
        end
      end

      #1ns;
      report(f_load === (pass_start && pass_cmd.f_src != FSRC_NONE), now, "f_load_o");
      report(f_src === (pass_start ? pass_cmd.f_src : FSRC_NONE), now, "f_src_o");
      reference_step(now);
      report(give_up === expected_abandon, now, "give_up_o");
      // A pass starting in this cycle is not seen on seq_ready_next_o
      report(seq_ready_next === (!ref_active || (pass_start && seq_ready)), now,
             "seq_ready_next_o");
      if (chase_ctx >= 0 && !ref_active) begin
        load_finish = chase_ctx;
        chase_ctx   = -1;
      end
      idle = (ref_active || have_current) ? 0 : idle + 1;
      if (now > WATCHDOG) begin
        report(1'b0, now, "watchdog");
        return;
      end
    end
    pass_start = 1'b0;
  endtask

  initial begin
    bit full;
    int hold;

    rst_n            = 1'b0;
    ctab_req         = 1'b0;
    ctab_write       = 1'b0;
    ctab_code        = 1'b0;
    ctab_slot        = '0;
    ctab_wdata       = '0;
    code_cfg         = '0;
    pass_start       = 1'b0;
    pass_cmd         = '0;
    load_cols        = '0;

    ref_active       = 1'b0;
    exit_at          = -1;
    hold_bubbles     = 0;
    have_current     = 1'b0;
    chase_ctx        = -1;
    chase_code       = 1'b0;
    load_finish      = -1;
    last_slot_cycle  = -1;
    last_flips_cycle = -1;
    passes_ended     = 0;
    flips_seen       = 0;
    loop_hold        = -1;
    give_up_spread   = 0;
    give_up_in_row   = 0;
    chase_complete   = 0;
    chase_split      = 0;
    full_passes      = 0;
    for (int h = 0; h < HOLDS; h++) begin
      turnaround[h] = -1;
      for (int k = 0; k < HOLDS; k++) back_to_back[h][k] = 0;
    end
    expected_slot    = '0;
    expected_abandon = 1'b0;

    now = 0;
    repeat (3) @(posedge clk);
    #1ns rst_n = 1'b1;
    @(negedge clk);

    // Every pair of holds, then one phase with full tables
    for (int phase = 0; phase <= PHASES; phase++) begin
      full = phase == PHASES;
      for (int code = 0; code < int'(CODE_SLOTS); code++) begin
        hold = full ? int'(MAX_HOLD) - code : (code == 0 ? phase / HOLDS : phase % HOLDS);
        make_table(code[0], hold, full);
        code_cfg[code] = '0;
        write_table(code[0]);
        code_cfg[code].enable = 1'b1;
        code_cfg[code].slots  = NSLOT_W'(table_slots[code]);
        code_cfg[code].hold   = HOLD_W'(hold);
        code_cfg[code].limit  = ARITH_W'(7);
      end
      queue_phase_passes();
      run_passes();
    end

    for (int h = 0; h < HOLDS; h++) begin
      report(turnaround[h] == 14 + h, h, $sformatf("hold %0d turnaround %0d", h, turnaround[h]));
      $display("seq hold %0d: self-loop turnaround %0d cycles", h, turnaround[h]);
      for (int k = 0; k < h; k++) begin
        report(back_to_back[h][k] != 0, h, $sformatf(
               "no pass of hold %0d started at ready after hold %0d", k, h));
      end
    end
    report(give_up_spread != 0, 0, "no chase given up on bubbles spread over the pass");
    report(give_up_in_row != 0, 0, "no chase given up on bubbles in a row");
    report(chase_complete != 0, 0, "no chase completed");
    report(chase_split != 0, 0, "no split column issued during a chase");
    report(full_passes != 0, 0, "no pass of a full table");
    $display("seq: hold bubbles %0d, chases given up %0d spread and %0d in a row, %0d completed",
             hold_bubbles, give_up_spread, give_up_in_row, chase_complete);
    $display("seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
